Onehunga-IMC interface specification
====================================

Onehunga-IMC is an inline memory compression and tiering controller for one
DDR5 channel. It sits between a coherent fabric, which sees a flat physical
space of 4 KiB pages, and a DRAM controller. Behind the block every page is a
set of up to eight 512-byte chunks taken from a pool in DRAM, and a 128-byte
metadata entry per page says where each of its 64 lines lives and how it is
encoded. An unpacked (hot) page holds eight chunks with every line raw in a
fixed slot. A packed (cold) page holds zero to eight chunks, with each line
compressed into a slot of 0 to 4 granules of 16 bytes.

This document specifies everything that can be seen at the ports, in the
registers and in DRAM. You can verify the block from it alone.

Clock, reset and parameters
---------------------------

The block has one clock, ``i_clk`` (425 MHz in the default build), and one
synchronous active-low reset, ``i_rst_n``. Every output is a function of state
clocked by ``i_clk``, with two exceptions: ``i_rst_n`` low forces every ready
and valid low within the cycle (see Reset), and ``o_apb_prdata`` and
``o_apb_pslverr`` follow ``i_apb_psel`` and ``i_apb_penable``.

.. list-table:: Parameters
   :header-rows: 1

   * - Parameter
     - Default
     - Range
     - Meaning
   * - META_ENTRIES
     - 512
     - 128 to 1024, power of two
     - Metadata cache entries (4 ways; page p is in set p mod
       (META_ENTRIES / 4))
   * - READ_TRACKERS
     - 96
     - 32 to 96
     - Read line operations in flight
   * - WRITE_TRACKERS
     - 48
     - 16 to 48
     - Write line operations in flight
   * - BASE_ENTRIES
     - 64
     - 16 to 64
     - Base-line cache entries
   * - REGIONS
     - 8
     - 1 to 8
     - Region table entries
   * - PAGE_BITS
     - 24
     - 12 to 28
     - Width of the page number, so the flat space is 2^(PAGE_BITS+12) bytes
   * - DN_QUIET_CYCLES
     - 512
     - 16 and up
     - Cycles after reset in which the downstream port is quiet

Ports
-----

.. list-table:: Port groups
   :header-rows: 1

   * - Group
     - Signals
     - Protocol
   * - Clock and reset
     - ``i_clk``, ``i_rst_n``
     - one clock, synchronous active-low reset
   * - Upstream
     - ``i_up_aw*``, ``i_up_w*``, ``o_up_b*``, ``i_up_ar*``, ``o_up_r*`` and
       the matching ready and valid signals
     - AXI4 slave, 512-bit data, 40-bit address, 8-bit ID
   * - Downstream
     - ``o_dn_aw*``, ``o_dn_w*``, ``i_dn_b*``, ``o_dn_ar*``, ``i_dn_r*``
     - AXI4 master, 512-bit data, 40-bit address, 8-bit ID
   * - Registers
     - ``i_apb_*``, ``o_apb_*``
     - APB4 slave, 32-bit data, 12-bit address
   * - Interrupt
     - ``o_irq``
     - level, active high

The upstream AxLOCK, AxCACHE, AxPROT and AxQOS inputs are accepted and
ignored. An exclusive access is handled as a normal one and gets OKAY, never
EXOKAY. ``i_apb_pprot`` is ignored, and ``i_apb_pstrb`` must be all ones on a
write (other values write the whole word).

Upstream transactions
---------------------

Address decoding
~~~~~~~~~~~~~~~~

An upstream byte address splits into a page number (bits 39:12), a line
(bits 11:6) and a byte within the line (bits 5:0). Every beat of a burst is
handled as its own line operation on the line that holds the beat's address.
Bursts of type INCR, WRAP and FIXED, every size from 1 to 64 bytes and every
length from 1 to 256 beats are supported, with the beat addresses that AXI4
defines. A burst may cross lines.

AXI4 forbids a burst that crosses a 4 KiB boundary, and the block does not
check for one. It serves every beat at the address that AXI4's formula for
the burst type gives, so an INCR burst that runs past the end of a page goes
on into the next page. Each beat gets the response of its own address (DECERR
for a beat past PAGE_COUNT), and the burst's B response combines them as
below.

A read beat returns the whole 64-byte line that holds its address on all 64
byte lanes, so the lanes that AXI4 defines for a narrow beat carry the right
bytes. A write beat writes the bytes whose strobes are set.

.. list-table:: Responses of a beat
   :header-rows: 1

   * - Condition, in priority order
     - Read beat
     - Write beat
   * - ENABLE is 0
     - SLVERR, data zero
     - SLVERR, nothing written
   * - Page number at or above PAGE_COUNT, or address at or above
       2^(PAGE_BITS+12)
     - DECERR, data zero
     - DECERR, nothing written
   * - The line is POISON (see Errors)
     - SLVERR, data zero
     - A write with every strobe set replaces the line and gets OKAY. A
       partial write gets SLVERR and writes nothing.
   * - A downstream error while the beat was served
     - SLVERR, data zero
     - SLVERR (see Errors for what the line holds afterwards)
   * - Otherwise
     - OKAY, the line's data
     - OKAY

The B response of a burst is DECERR if any beat got DECERR, otherwise SLVERR
if any beat got SLVERR, otherwise OKAY. It is sent once every beat of the
burst has finished. R beats and B responses are returned in AXI order for
each ID. Responses for different IDs can come back in any order.

Ordering of line operations
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A read line operation is created when its AR beat is split off the burst. A
write line operation is created when both its AW and its W beat have been
accepted, so write line operations are created in the order of the W beats.
The outcome wherever operations meet on one line is as follows.

* Operations on one line take effect in the order in which they were created.
  A read and a write created in the same cycle are ordered write first.
* A read therefore returns, for every byte, the value of the last write to
  that byte created before the read. Because the upstream read and write
  channels are not ordered against each other, a testbench can only rely on
  this for a read whose AR handshake follows the B of the write. For a read
  that overlaps a write to the same bytes in time, either the old or the new
  value is correct, and the line returned is never a mix of values that did
  not exist.
* Two writes to one byte leave the value of the write whose W beat was
  accepted last.
* Operations on different lines are not ordered against each other, apart
  from the AXI response order per ID.

Throughput and latency
~~~~~~~~~~~~~~~~~~~~~~

The block accepts one full-line operation per cycle. A partial write holds its
write tracker through a DRAM read and a write, and partial writes to one line
run one after another. With a metadata hit, the read
latency from the AR handshake to the first R beat is the downstream latency
plus at most 6 cycles for a RAW line and 10 for a compressed line. A ZERO line
is answered without a DRAM access, still in AXI order.

Downstream transactions
-----------------------

The block issues single-beat 64-byte transfers (AxSIZE 6, INCR, AxLEN 0),
except metadata fills and write-backs, which are two-beat bursts of 128 bytes
(AxLEN 1). It uses IDs 0 to 255 and relies on the controller returning
responses in order per ID only. Foreground traffic and page operations
share each channel: page operations take at most MIG_SHARE of every eight grants on a channel while
foreground requests wait, and idle slots go to whoever asks.

For DN_QUIET_CYCLES cycles after reset the block issues nothing downstream
and accepts and drops every response, without counting or reporting it.

A request is outstanding from its AR or AW handshake until its last response
beat. A response whose ID has nothing outstanding, including one that arrives
before the handshake of the request it would answer, is accepted, dropped,
counted in DN_DROPPED and reported in ERR_STATUS.

DRAM layout
-----------

Firmware places three things in DRAM.

* The metadata table, at META_BASE (a multiple of 128), holds one 128-byte
  entry per page: page p at META_BASE + 128p.
* The free ring, at RING_BASE (a multiple of 64), holds RING_ENTRIES 32-bit
  chunk indices, little-endian, entry k at RING_BASE + 4k. RING_ENTRIES is a
  multiple of 16.
* The chunk pool. Chunk c is the 512 bytes at byte address 512c. Firmware
  adds chunks with POOL_ADD and keeps them clear of the two tables.

Metadata entry
~~~~~~~~~~~~~~

An entry is 1024 bits, stored little-endian (bit 0 is bit 0 of the byte at
the entry's address).

.. list-table:: Metadata entry
   :header-rows: 1

   * - Bits
     - Field
   * - 12L+11 : 12L, for L = 0 to 63
     - Line L's field: code in bits 11:8, granule offset in bits 7:0
   * - 768+28k+27 : 768+28k, for k = 0 to 7
     - Chunk pointer k (a chunk index)
   * - 992
     - State: 0 PACKED, 1 UNPACKED
   * - 996 : 993
     - Chunk count, 0 to 8
   * - 1002 : 997
     - Base-line index
   * - 1003
     - Base valid
   * - 1012 : 1004
     - Bump: the next free granule, 0 to 256
   * - 1021 : 1013
     - Dead count: granules below the bump that no line owns
   * - 1023 : 1022
     - Reserved, zero

An all-zero entry is a PACKED page with no chunks whose lines are all ZERO,
so a zeroed table reads as zeroed memory.

A line with offset o lives in chunk pointer o[7:5], at granule o[4:0] of that
chunk, so its slot starts at byte address 512 * pointer + 16 * o[4:0]. A slot
never crosses a 64-byte boundary. ZERO and POISON lines in a packed page own
no space and have offset 0.

These rules hold for every entry in DRAM after a FLUSH that ends with
CMD_DONE:

* UNPACKED: chunk count 8, every line RAW or POISON at offset 4L, bump 256,
  dead 0, base valid 0.
* PACKED: the sum of the slot sizes of all lines plus the dead count equals
  the bump; the chunk count is the bump divided by 32, rounded up; every slot
  lies below the bump; no two slots overlap; pointers at and above the chunk
  count are zero or stale and are never used.
* A page with no chunks holds no base.

Line encodings
--------------

The code of a line implies its slot size, so the 12-bit field alone says how
much space the line owns.

.. list-table:: Codes
   :header-rows: 1

   * - Code
     - Name
     - Encoded bytes
     - Slot (granules)
   * - 0
     - ZERO
     - 0
     - 0
   * - 1
     - REPEAT
     - 8
     - 1
   * - 2
     - B8D1
     - 17
     - 2
   * - 3
     - B8D2
     - 25
     - 2
   * - 4
     - B8D4
     - 41
     - 3
   * - 5
     - B4D1
     - 22
     - 2
   * - 6
     - B4D2
     - 38
     - 3
   * - 7
     - B2D1
     - 38
     - 3
   * - 8
     - BASE1
     - 16
     - 1
   * - 9
     - BASE2
     - 32
     - 2
   * - 10
     - BASE3
     - 48
     - 3
   * - 11
     - RAW
     - 64
     - 4
   * - 12 to 14
     - invalid
     - none
     - 0
   * - 15
     - POISON
     - none
     - 0

Byte formats
~~~~~~~~~~~~

Byte j of a line is ``b[j]``. Multi-byte values are little-endian. The
encoded bytes start at the first byte of the slot, and the slot's bytes past
the encoded length are zero.

ZERO
   Every byte of the line is zero. Nothing is stored.

REPEAT
   The line is one 8-byte value repeated eight times. The encoding is that
   value (``b[0..7]``).

BkDd (B8D1, B8D2, B8D4, B4D1, B4D2, B2D1)
   The line is n = 64/k elements of k bytes, e[i] = bytes ``b[ki .. ki+k-1]``.
   The explicit base B is e[0]. Each element is coded against the implicit
   zero base when e[i], read as a signed k-byte value, fits a signed d-byte
   value, and then its mask bit is 1 and its delta is the low d bytes of e[i].
   Otherwise it is coded against B: its mask bit is 0 and its delta is the low
   d bytes of (e[i] - B) modulo 2^(8k), which must fit a signed d-byte value.
   The code applies only when every element fits one of the two. The encoding
   is B (k bytes), then the mask (n bits in ceil(n/8) bytes, bit i in byte
   i/8 at bit i mod 8), then the n deltas of d bytes each in element order.
   Decoding sign-extends each delta to k bytes and adds B where the mask bit
   is 0, modulo 2^(8k).

BASE1, BASE2, BASE3
   These need the page's base line, a 64-byte line in the base-line cache.
   Mask bit j is set when ``b[j]`` differs from byte j of the base line. The
   encoding is the 64-bit mask (bytes 0 to 7, bit j in byte j/8 at bit j mod
   8), then the differing bytes in increasing j. BASE1 holds up to 8
   differing bytes, BASE2 up to 24 and BASE3 up to 40.

RAW
   The 64 bytes of the line.

Selection
~~~~~~~~~

The compressor chooses, among the codes that apply to a line, the one with
the smallest slot, and among equal slots the lowest code. BASE codes apply
only when the page holds a valid base. RAW always applies.

The decoder rejects none of codes 0 to 11. A page holds a base only after a
PACK or REPACK has given it one from its region (see Page operations), so
foreground writes to other pages never choose BASE1, BASE2 or BASE3.

Slot placement
--------------

A foreground write to a page places the new line as follows.

UNPACKED page
   The line is written RAW at granule offset 4L. The field changes only when
   it was POISON, and then becomes RAW at 4L.

PACKED page
   Let g_new be the slot of the new code and g_old the slot the line owns now
   (0 for ZERO and POISON).

   1. If g_new <= g_old, the line is written in place at its old offset and
      g_old - g_new granules are added to the dead count. A new ZERO line
      writes no DRAM, and its field becomes ZERO at offset 0.
   2. Otherwise the line is placed at the bump b. If b mod 4 + g_new > 4, the
      bump first skips to the next multiple of 4 and the skipped granules are
      added to the dead count. If the slot then starts in chunk b/32 equal to
      the chunk count, a new chunk is taken from the pool and becomes that
      pointer. The bump advances by g_new and g_old is added to the dead
      count.
   3. If the page already holds eight chunks and the slot does not fit, the
      page is unpacked (see Page operations) and the write is then replayed
      into the unpacked page. Other reads, writes and page operations go on
      while the write waits for the unpack. If another page operation writes
      the page's entry first, the unpack is dropped and the write is
      replayed into the new entry, where it asks again if it still does not
      fit.

A foreground write may not take a chunk when the free count is at or below
RESERVE. It then waits until chunks are added or freed.

Page operations
---------------

Page operations run in the background, at most two at a time. Each claims
every chunk it needs in one atomic step before it locks the page, waits until
no foreground write is in progress on the page, does its work, writes the new
entry in one step, unlocks the page and frees the old chunks. Foreground
operations on a locked page wait and then continue on the new entry, so no
data is lost or stale at any point. Once it holds the lock, a page operation never aborts: a line whose read or
write fails is stored as POISON and the error is recorded.

An operation locks its page through the metadata cache, which fetches the
page's entry first if it is not cached. If that fill fails, or the page's set
has no way to give because every way keeps failing its write-back (see
Errors), the lock is refused. The operation then does nothing else: it returns its claimed chunks,
leaves the page and its entry as they were, and the fill error is recorded
(ERR_STATUS bit 2). A PAGE_OP ends with CMD_ERROR. A walker visit that fails
this way is skipped, and the WALK or REGION_COMMIT that made it goes on with
its other visits and ends with CMD_ERROR instead of CMD_DONE. A policy
request is dropped. A full-page UNPACK wanted by writes is dropped too, and
every write that waits for it looks its line up again at once, which fetches
the entry again (a fill that fails again ends the write with SLVERR). No
operation retries a refused lock by itself, so a persistent error on one
entry holds up no other page and no later command, with one exception: a
page whose entry cannot be read keeps its reference on its base line, so a
BASE_RETIRE of that base waits until a later WALK or REPACK rewrites the
page.

INIT
   Writes all-zero entries for a page range. It is refused while ENABLE is 1
   or a base line is loaded. It drops every cached metadata entry, including
   a dirty entry whose write-back failed, so that entry's changes are lost.
   Before its first write it waits for the response of every metadata
   write-back that is still outstanding.

UNPACK
   Moves a page into eight fresh chunks, line L RAW at offset 4L. Every line
   is written, ZERO lines as zero beats, because fresh chunks hold another
   page's old data. The old chunks return to the pool after a grace period
   that outlasts every read which resolved an address before the switch. A
   full page is unpacked when a write needs the room. Firmware can force one
   with PAGE_OP.

PACK
   Packs an UNPACKED page into fresh chunks. The lines are compressed in
   line order and placed with the rule of case 2 under Slot placement,
   starting from an empty page (bump 0, no chunks). A line whose slot would
   cross a 64-byte boundary moves to the next one, and the granules it skips
   count as dead. A fresh chunk is taken each time the bump enters a new
   chunk, so the page ends with ceil(bump/32) chunks. ZERO lines take no
   space and POISON lines stay POISON. A page that ends with no chunks holds
   no base.

REPACK
   Packs a PACKED page again in the same way, which reclaims its dead
   granules and changes or drops its base.

PACK and REPACK write each 64-byte block of the new chunks once, as one
beat that holds every slot in the block. The strobes cover the occupied
granules only, and a block that holds no slot is not written. Each slot
holds the encoded bytes from its first byte, followed by zeros up to the end
of the slot.

PACK and REPACK use the base of the page's region when the region enables
its base and that base is loaded and not retiring in the cycle the operation
decides under the lock. The operation takes a reference on the base in that
cycle and compresses every line against it. When the new entry is written,
the reference of the old entry's base is released, and the new reference
passes to the entry if the page ends with chunks or is released otherwise.
UNPACK releases the old base in the same way, and an operation that does
nothing takes no reference. A base therefore holds one reference for each
entry that names it and one for each pack that has selected it and not yet
written its entry. A base that starts retiring after a pack has selected it
is still written into that page, and its BASE_RETIRE completes only once a
later operation has rewritten the page.

A failed line read leaves the line POISON. A failed block write leaves every
line of the block POISON, and the granules of those lines count as dead.

Every operation takes its decision once it holds the lock, against the page
state and the active region table at that moment. The region of a page is
the lowest-numbered active region r with FIRST_PAGE <= page < FIRST_PAGE +
PAGE_COUNT. An operation that is no longer needed, or that conflicts with the
region's target, unlocks the page without writing the entry and changes
nothing.

.. list-table:: When a page operation runs
   :header-rows: 1

   * - Request
     - Runs when
   * - UNPACK of a full page, for a write
     - the page is PACKED with eight chunks and no other operation has
       written its entry since the write asked
   * - PAGE_OP
     - UNPACK and REPACK need a PACKED page, PACK an UNPACKED one. The
       region plays no part.
   * - Policy UNPACK
     - the page is PACKED and its region is ADAPTIVE, or UNCOMPRESSED with
       the page holding chunks
   * - Policy PACK
     - the page is UNPACKED and its region is COMPRESSED or ADAPTIVE
   * - Policy REPACK
     - the page is PACKED with chunks and its region is COMPRESSED or
       ADAPTIVE, or the page's base is retiring
   * - Walker visit
     - see the walker targets below

The policy queues requests from metadata cache events. It is best effort:
a request is dropped when its queue of eight is full, and pages outside
every region get none.

.. list-table:: Policy triggers
   :header-rows: 1

   * - Event
     - Region mode
     - Request
   * - A PACKED page reaches HOT_THRESHOLD accesses while cached
     - ADAPTIVE
     - UNPACK
   * - A PACKED page holding chunks is evicted
     - UNCOMPRESSED
     - UNPACK
   * - An UNPACKED page is evicted with fewer than COLD_THRESHOLD accesses
     - ADAPTIVE
     - PACK
   * - An UNPACKED page is evicted
     - COMPRESSED
     - PACK
   * - A PACKED page is evicted with more than DEAD_THRESHOLD dead granules
     - COMPRESSED or ADAPTIVE
     - REPACK

An access is one foreground line operation served from the cached entry. A
page's count starts at 0 when its entry is filled or rewritten by a page
operation, and saturates at 65,535.

The walker visits a page range in increasing page order, and leaves out
pages at or above PAGE_COUNT. Each visit locks the page as an operation
does, so a visit to a locked page waits for the lock. Visits can overlap
with the next page's visit or with other operations. The walker brings each
page to its region's target.

.. list-table:: Walker targets
   :header-rows: 1

   * - Region mode
     - Page state
     - Operation
   * - COMPRESSED
     - UNPACKED
     - PACK
   * - COMPRESSED
     - PACKED, with a base other than the region's usable base (none for a
       page without chunks)
     - REPACK
   * - UNCOMPRESSED
     - PACKED, holding chunks
     - UNPACK
   * - any, or no region
     - PACKED, with a retiring base
     - REPACK

In an UNCOMPRESSED region a page with a retiring base and chunks is unpacked
instead, which also releases its base. To retire a base, start BASE_RETIRE
and then a WALK over every page that may hold it.

Every operation claims eight chunks, the worst case of PACK and REPACK.
It is admitted only when the free count minus 8 stays at or above RESERVE,
except the unpack of a full page for a write, which needs only eight free
chunks. That unpack can use the reserve, so it always completes. It starts
ahead of other waiting requests, and while one operation waits for chunks
above the reserve no other such operation starts, so a slot stays free for
it. An operation already started on the page that such an unpack waits for
is admitted like the unpack, since the unpack cannot start before it ends.
An operation on a full page frees at least the chunks it takes.

Claimed chunks that an operation does not use return to the free count once
every write of the operation has its response. The UNPACK, PACK and REPACK
counters count the operations that wrote a new entry.

Free-chunk accounting
---------------------

The allocator keeps free chunks in the ring, in an on-chip prefetch buffer
and in a gather line. FREE_CHUNKS counts every chunk that can be allocated.
POOL_CHUNKS counts every chunk added since reset. After a FLUSH that ends
with CMD_DONE, with no traffic and no page operation running, the ring holds
every free chunk: the
FREE_CHUNKS entries starting at position RING_HEAD, wrapping at
RING_ENTRIES, and RING_TAIL equals (RING_HEAD + FREE_CHUNKS) modulo
RING_ENTRIES. Free chunks plus chunks referenced by pages (below each packed
page's chunk count, and all eight of an unpacked page) equal POOL_CHUNKS, and
no chunk is referenced twice. The chunks of a page whose metadata write-back
fails stay referenced by its cached entry. A chunk reaches the DRAM image with
the first successful write-back of the entry that is issued after the chunk
was taken.

Registers
---------

Registers are 32 bits wide at word addresses. APB transfers complete with no
wait state. An access to an unmapped address gets PSLVERR, reads zero and
writes nothing. Registers marked W1C are cleared bit by bit by writing 1.

.. list-table:: Register map
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Contents
   * - 0x000
     - ID
     - RO
     - 0x494D4301
     - Block identifier
   * - 0x004
     - VERSION
     - RO
     - 0x00010000
     - Version
   * - 0x008
     - PARAMS0
     - RO
     - build
     - 31:24 WRITE_TRACKERS, 23:16 READ_TRACKERS, 15:0 META_ENTRIES
   * - 0x00C
     - PARAMS1
     - RO
     - build
     - 23:16 PAGE_BITS, 15:8 REGIONS, 7:0 BASE_ENTRIES
   * - 0x010
     - CTRL
     - RW
     - 0
     - 0 ENABLE
   * - 0x014
     - STATUS
     - RO
     - 0x6
     - 0 enabled, 1 pool low (FREE_CHUNKS is at or below RESERVE),
       2 downstream quiet period running. After
       reset the pool is empty, so bit 1 is set, and bit 2 is set until the
       quiet period ends.
   * - 0x020
     - META_BASE_LO
     - RW
     - 0
     - Address bits 31:7 of the metadata table (bits 6:0 read zero)
   * - 0x024
     - META_BASE_HI
     - RW
     - 0
     - 7:0 address bits 39:32
   * - 0x028
     - RING_BASE_LO
     - RW
     - 0
     - Address bits 31:6 of the free ring (bits 5:0 read zero)
   * - 0x02C
     - RING_BASE_HI
     - RW
     - 0
     - 7:0 address bits 39:32
   * - 0x030
     - RING_ENTRIES
     - RW
     - 0
     - Ring size in entries, a multiple of 16 (bits 3:0 read zero)
   * - 0x034
     - PAGE_COUNT
     - RW
     - 0
     - Pages of the flat space in use
   * - 0x038
     - RESERVE
     - RW
     - 8
     - Chunks kept for page operations, at least 8 (smaller values store 8)
   * - 0x03C
     - MIG_SHARE
     - RW
     - 2
     - 3:0 grants of every eight that page operations may take, 0 to 8
       (larger values store 8)
   * - 0x040
     - HOT_THRESHOLD
     - RW
     - 64
     - 15:0 accesses that make a packed page of an adaptive region hot
       (see Policy triggers for what an access is)
   * - 0x044
     - COLD_THRESHOLD
     - RW
     - 4
     - 15:0 accesses below which an evicted page is cold
   * - 0x048
     - DEAD_THRESHOLD
     - RW
     - 64
     - 8:0 dead granules past which a page is repacked
   * - 0x060
     - CMD
     - WO
     - 0
     - Command bits (table below). Writing 1 starts the command. Reads
       zero.
   * - 0x064
     - CMD_BUSY
     - RO
     - 0
     - Command bits, 1 while the command runs
   * - 0x068
     - CMD_DONE
     - W1C
     - 0
     - Command bits, set when the command completes
   * - 0x06C
     - CMD_ERROR
     - W1C
     - 0
     - Command bits, set when the command is refused or fails
   * - 0x080
     - INIT_FIRST
     - RW
     - 0
     - First page for INIT
   * - 0x084
     - INIT_COUNT
     - RW
     - 0
     - Page count for INIT
   * - 0x088
     - POOL_BASE
     - RW
     - 0
     - 27:0 first chunk index for POOL_ADD
   * - 0x08C
     - POOL_COUNT
     - RW
     - 0
     - Chunk count for POOL_ADD
   * - 0x090
     - WALK_FIRST
     - RW
     - 0
     - First page for WALK
   * - 0x094
     - WALK_COUNT
     - RW
     - 0
     - Page count for WALK
   * - 0x098
     - PAGE_OP_PAGE
     - RW
     - 0
     - Page for PAGE_OP
   * - 0x09C
     - PAGE_OP_KIND
     - RW
     - 0
     - 2:0 operation: 2 PACK, 3 UNPACK, 4 REPACK
   * - 0x0A0
     - BASE_INDEX
     - RW
     - 0
     - 5:0 base-line entry for BASE_LOAD and BASE_RETIRE
   * - 0x0C0 to 0x0FC
     - BASE_DATA0 to BASE_DATA15
     - RW
     - 0
     - Base line for BASE_LOAD, word k holds bytes 4k to 4k+3, byte 4k in
       bits 7:0
   * - 0x100
     - ERR_STATUS
     - W1C
     - 0
     - One bit per error kind (table below)
   * - 0x104
     - ERR_ADDR_LO
     - RO
     - 0
     - Address bits 31:0 of the first error report while ERR_STATUS was 0
   * - 0x108
     - ERR_ADDR_HI
     - RO
     - 0
     - 7:0 address bits 39:32 of that error
   * - 0x10C
     - ERR_COUNT
     - RW
     - 0
     - Error reports counted from the last written value, saturating at
       2^32 - 1. Write 0 to clear it.
   * - 0x110
     - IRQ_ENABLE
     - RW
     - 0
     - Interrupt sources, as IRQ_STATUS
   * - 0x114
     - IRQ_STATUS
     - W1C
     - 0x8
     - 0 a command completed, 1 a command failed, 2 an error was recorded,
       3 pool low (follows the pool-low state, not cleared by writing)
   * - 0x180 + 4i
     - Counters
     - RO
     - 0
     - Counter i (table below)
   * - 0x200 + 16r
     - Shadow region r
     - RW
     - 0
     - +0 FIRST_PAGE, +4 PAGE_COUNT, +8 MODE (1:0, value 3 is reserved
       and must not be written), +12 BASE (5:0 index, 8 enable)
   * - 0x300 + 16r
     - Active region r
     - RO
     - 0
     - As the shadow region, copied by REGION_COMMIT

``o_irq`` is high while any bit is set in both IRQ_STATUS and IRQ_ENABLE.

.. list-table:: Commands
   :header-rows: 1

   * - Bit
     - Command
     - Effect
   * - 0
     - INIT
     - Zero the entries of INIT_COUNT pages from INIT_FIRST. Refused while
       ENABLE is 1 or a base line is loaded.
   * - 1
     - POOL_ADD
     - Add chunks POOL_BASE to POOL_BASE + POOL_COUNT - 1 to the pool while
       traffic runs. Refused when POOL_COUNT is 0 or when the chunks added
       since reset plus POOL_COUNT would exceed RING_ENTRIES.
   * - 2
     - FLUSH
     - Write back every dirty metadata entry and every buffered free chunk,
       so the DRAM image alone describes every page and every free chunk.
       Issue it with no upstream traffic and no page operation running. It
       ends with CMD_ERROR when a dirty entry is still unwritten at its end
       because its write-back failed (see Errors).
   * - 3
     - REGION_COMMIT
     - Copy every shadow region to the active table, drop the queued policy
       requests of each region whose range, mode or base changed, and walk
       the old and then the new range of each such region, region by region.
       A page that lies in both ranges can be visited once. CMD_DONE sets
       once every visit of the walk has finished. REGION_COMMIT
       and WALK are both busy while either walk runs, and each is refused
       then. A REGION_COMMIT that ends with CMD_ERROR because a visit failed
       has copied the table, so a second one finds no change. Bring the
       pages it skipped to target with a WALK over the old and the new range
       of each changed region.
   * - 4
     - WALK
     - Bring the WALK_COUNT pages from WALK_FIRST to their region's target
       (see Page operations). CMD_DONE sets once every visit has finished.
   * - 5
     - PAGE_OP
     - Run PAGE_OP_KIND (PACK, UNPACK or REPACK) on PAGE_OP_PAGE, whatever
       its region. It completes without a change when the page state makes
       the operation meaningless, such as UNPACK of an UNPACKED page. Other
       kinds, and pages at or above PAGE_COUNT, are refused.
   * - 6
     - BASE_LOAD
     - Load BASE_DATA into base entry BASE_INDEX. It completes in the cycle
       it starts. It is refused when the entry is valid or retiring, or when
       BASE_INDEX is at or above BASE_ENTRIES. An entry can be loaded again
       once its BASE_RETIRE has set CMD_DONE.
   * - 7
     - BASE_RETIRE
     - Retire base entry BASE_INDEX. From the start no new PACK or REPACK
       selects the entry. The command completes, and the entry becomes free,
       once no page and no running page operation holds a reference to it
       and every read that could still decode with it has finished. Pages
       that use it keep reading correctly until a WALK or REPACK moves them
       off it. It is refused when the entry is not valid or already retiring,
       and while another retirement runs.

Each bit written as 1 starts its command as if it were written alone. A
command started while it is busy is refused. WALK written together with
REGION_COMMIT is refused, because REGION_COMMIT makes it busy. A refused
command sets its CMD_ERROR bit at once, so the next APB read shows it, and
does nothing else. A command that completes sets its CMD_DONE bit, even if
lines failed on the way. A PAGE_OP, WALK or REGION_COMMIT of which a page
operation could not lock its page (see Page operations), and a FLUSH that
leaves a metadata entry unwritten, end with their CMD_ERROR bit instead. Every
command ends with exactly one of the two bits.

.. list-table:: Error kinds in ERR_STATUS
   :header-rows: 1

   * - Bit
     - Error
     - Address recorded
   * - 0
     - Downstream error on a foreground read, or on the read of a partial
       write
     - DRAM address of the read
   * - 1
     - Downstream error on a foreground write
     - Flat address of the line
   * - 2
     - Downstream error on a metadata fill
     - DRAM address of the entry
   * - 3
     - Invalid code in an entry
     - none (zero)
   * - 4
     - Downstream response that matches nothing outstanding
     - none (zero)
   * - 5
     - Downstream error on a page operation's read
     - Flat address of the line
   * - 6
     - Downstream error on a page operation's write, or on an INIT entry
       write
     - Flat address of the line, or DRAM address of the entry
   * - 7
     - Downstream error on a metadata write-back
     - DRAM address of the entry
   * - 8
     - Downstream error on a free-ring access
     - DRAM address of the ring line

.. list-table:: Counters
   :header-rows: 1

   * - Index
     - Counter
   * - 0
     - RD_LINES: read line operations completed
   * - 1
     - WR_LINES: write line operations completed
   * - 2
     - META_HIT: foreground metadata lookups that hit
   * - 3
     - META_MISS: foreground metadata lookups that missed
   * - 4
     - GROW: chunks taken by foreground writes
   * - 5
     - UNPACK: unpack operations completed
   * - 6
     - PACK: pack operations completed
   * - 7
     - REPACK: repack operations completed
   * - 8
     - FREE_CHUNKS: chunks that can be allocated now
   * - 9
     - POOL_CHUNKS: chunks added since reset
   * - 10
     - RING_HEAD: ring position of the oldest free chunk held in the ring
   * - 11
     - RING_TAIL: ring position of the next chunk to write
   * - 12
     - DN_DROPPED: downstream responses dropped

Event counters count up from zero and wrap. Writes to counters are ignored.
META_HIT and META_MISS count a replay of a waiting operation again, and do not
count the lookups of page operations.
RD_LINES and WR_LINES are for monitoring, and whether a beat that ends in an
error is counted is not specified.

Bringing the block up
---------------------

After reset, program the geometry, then:

1. Write INIT_FIRST and INIT_COUNT for the pages in use, start INIT and wait
   for its CMD_DONE bit.
2. Write POOL_BASE and POOL_COUNT, start POOL_ADD and wait for its CMD_DONE
   bit. The pool must hold at least RESERVE + 8 chunks for a full page to be
   unpacked.
3. Set ENABLE.

The geometry registers must not change while ENABLE is 1.

Metadata cache ways
-------------------

A miss takes a way of its page's set for the fill. It replaces only a clean
way that is not locked, not held by a write in progress and not taken by
another miss. After a good fill the way stays with its miss until every
operation that waited for that fill has looked the page up again, whatever
the lookup then finds, or until INIT drops the cached entries. Each of them
therefore finds the page, however many pages of the set miss at the same
time. The operations that wait for a fill
are the reads, writes and page locks whose lookup started the fill, or
joined it while it was pending. A failed fill gives its way back at once.

A miss that finds no way to take waits for a way. It looks its page up again
when a way is given back, a write-back ends, a write finishes, a page is
unlocked or the service of a set ends (below).

The operations that wait for a way are served one set at a time. A turn goes
round the 194 operations (the 128 read tags, the 64 write tags and the two
page lock slots) and moves on by one operation a cycle while no set is
served. When it reaches an operation that waits for a way, the service of that
operation's set begins. Every operation that waits for a way of the set at
that moment is a first waiter of the service. Until each first waiter has
looked its page up again and taken a way, found its page, joined a pending
fill or ended, no other miss takes a way of the set. Such a miss waits for a
way as if the set had none, and becomes a waiter itself. A first waiter whose
lookup again finds no way, or no free MSHR, stays a first waiter. The service
ends when no first waiter is left, and the turn moves on from the operation
that began it. Misses of other sets are not held back.

Every way of the set that becomes free during a service goes to a first
waiter, so the service ends after at most as many ways as it has first
waiters. An operation that keeps waiting for a way becomes a first waiter
within one round of the turn, that is after at most 194 services. A page lock
that is refused after a failed fill stops waiting, and INIT ends every wait
and every service.

Errors
------

Each event in the table below is one error report. A downstream request
that gets an error response is one event, however many of its beats or lines
carry the error, and a fill that several operations wait on is one event. A
refused page lock makes no report of its own beyond its fill's. Each
unmatched R beat or B is one event. A page operation's failed block write
reports the flat address of the block's first line.

A report sets the bit of its kind in ERR_STATUS and adds one to ERR_COUNT.
ERR_ADDR_LO and ERR_ADDR_HI take the address of a report that arrives while
ERR_STATUS is 0, or in the cycle in which a write clears ERR_STATUS to 0, and
keep it until ERR_STATUS is cleared again. When several reports arrive in that
cycle, they hold the address of one of them. A report sets its bit even in the
cycle in which a write clears that bit, and a report in the cycle of a write
to ERR_COUNT is counted on top of the written value. No report is lost,
however close together reports come, so ERR_COUNT counts every event even
when its bit was already set. A report reaches the registers at most two
cycles after the upstream response or the command bit that its event causes.
POOL_ADD ends without waiting for its ring writes, so the report of a failed
ring write can come after its CMD_DONE.

.. list-table:: Error responses
   :header-rows: 1

   * - Event
     - Response
   * - Downstream error on a foreground read
     - SLVERR on that beat, ERR_STATUS bit 0
   * - Downstream error on a metadata fill
     - SLVERR for every operation waiting on the fill, nothing cached, bit 2.
       A later access to the page tries the fill again. A page operation
       waiting for the lock of the page does not run (see Page operations).
   * - Downstream error on a foreground write
     - SLVERR on the B. The line becomes POISON, so every later read of it
       gets SLVERR until a full write replaces it. Bit 1.
   * - Downstream error on the read of a partial write
     - SLVERR on the B, nothing written, metadata unchanged, bit 0. A read
       behind the write fetches the line itself.
   * - Invalid code in an entry
     - SLVERR on that beat, bit 3. A page operation that meets the code
       stores the line as POISON and reports it the same way.
   * - Downstream error in a page operation
     - The line becomes POISON, the operation completes, bit 5 or 6
   * - Downstream error on a free-ring access
     - The chunks that the failed read or write carried are lost and never
       handed out, so FREE_CHUNKS drops by their number (and reads zero while
       page operations hold claims on more chunks than are left), and FLUSH
       still gathers every remaining free chunk from RING_HEAD. While five
       failed writes wait for the ring head to pass them, a further failed
       write also loses the chunks written between it and the previous one.
       Bit 8.
   * - Downstream error on a metadata write-back
     - Bit 7. The entry in DRAM keeps its old content, and the cached entry
       stays resident and dirty, so every line still reads as last written
       and every chunk of the page stays referenced. Its way is not replaced
       until a write-back of the entry succeeds. See Failed metadata
       write-backs below.
   * - Downstream error on an INIT entry write
     - Bit 6 with the DRAM address of the entry, one report for each failed
       request. The entry in DRAM can be left partly written, so INIT the
       page again before use.
   * - Unmatched downstream response
     - Dropped, bit 4, DN_DROPPED counts it

A POISON line in a packed page owns no space. It is replaced by the next full
write of the line.

Failed metadata write-backs
~~~~~~~~~~~~~~~~~~~~~~~~~~~

When the set of a miss has no clean way to take, the miss asks for the
write-back of a dirty way whose last write-back did not fail, and looks its
page up again when that write-back ends. From the moment the write-back
that the miss asked for is issued, the way is reserved for misses of the set.
Writes and page locks of the way's page wait until a miss of the set claims a
way, or until the write-back ends without cleaning the entry (it failed, or
the entry changed after the write-back read it), so new writes cannot make the
entry dirty again before it is replaced. Reads of the page go on. A claim in
the set after the write-back was asked for and before it is issued ends the
reservation too, and the way is then written back without one. A FLUSH
write-back never reserves its way.

A write-back cleans its entry only if the entry did not change after the
write-back read it. An entry that changed stays dirty and is written again.

When every way of the set failed its last write-back, the miss tries one of
those write-backs at once, and that try reports like any other. If it fails
again, the miss ends like a failed fill without a report of its own. Every
operation waiting on it gets SLVERR, and a page lock is refused, so a
PAGE_OP, WALK or REGION_COMMIT that needed it ends with CMD_ERROR (see Page
operations). The next miss to the set tries again.

While ENABLE is 1 and no FLUSH or INIT runs, the block retries failed entries
by itself, without a limit on the number of tries. It starts one retry every
META_ENTRIES cycles for the whole block and takes the failed entries in turn.
When nothing else holds the write-back port, a retry starts exactly
META_ENTRIES cycles after the previous one. An automatic retry that fails
again makes no report, so a persistent fault raises the interrupt once. A try
made by a FLUSH or for a miss reports every failure.

A FLUSH tries every failed entry once more. It still writes every other dirty
entry and every buffered free chunk. When it ends with CMD_ERROR, only the
entries that are still unwritten hold their content from their last
successful write-back in DRAM. The rest of the image is complete.

Reset
-----

``i_rst_n`` is the reset of the block and of both its AXI4 interfaces, as
AXI4 defines an interface reset. The fabric's master on the upstream port, the
DRAM controller's slave port on the downstream port and the APB requester must
be reset together with the block, so no transfer on any port survives a
reset. A transfer that was accepted, or half sent, before the reset is
neither completed nor answered after it.

Reset clears the metadata cache, the allocator, the base lines, the
registers and every command, and leaves the block disabled. While
``i_rst_n`` is low no port accepts a transfer and no valid is driven. Every
port accepts a transfer in the first cycle after reset ends, which is the
first cycle in which ``i_rst_n`` is high. The quiet period counts from that
cycle. Upstream
accesses are answered with SLVERR until firmware sets ENABLE.

The content of the flat space is lost with the reset. Firmware starts again
with INIT and POOL_ADD.

The quiet period of DN_QUIET_CYCLES cycles after reset (see Downstream
transactions) guards against a controller that leaves its reset later than
the block. A response that arrives then is dropped without being counted or
reported.
