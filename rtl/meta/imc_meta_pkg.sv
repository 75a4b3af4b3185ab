// Metadata cache internal types

package imc_meta_pkg;

  // Outcome of a slot placement
  typedef enum logic [2:0] {
    PL_ISSUE,
    PL_ZERO,
    PL_REPLAY,
    PL_CHUNK,
    PL_UNPACK
  } place_e;

  // Sources of a lookup
  typedef enum logic [1:0] {
    LSRC_LK,
    LSRC_WR,
    LSRC_LOCK
  } lookup_src_e;

  // Foreground write in the write buffer, its data and strobes still at granule 0
  typedef struct packed {
    imc_pkg::dn_w_t w;
    logic [1:0] gran;
  } slot_write_t;

  // Operations that can wait for a fill: reads by tag, writes by tag and the lock slots
  localparam int unsigned WAITER_WRITE_BASE = 2 ** imc_pkg::RTAG_W;
  localparam int unsigned WAITER_LOCK_BASE = WAITER_WRITE_BASE + 2 ** imc_pkg::WTAG_W;
  localparam int unsigned WAITERS = WAITER_LOCK_BASE + 2;
  localparam int unsigned WAITER_W = $clog2(WAITERS);

endpackage
