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

endpackage
