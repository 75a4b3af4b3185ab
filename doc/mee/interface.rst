Memory encryption engine interface specification
================================================

The memory encryption engine sits between the compression controller's
downstream port and the DDR5 controller of one channel. It encrypts every
64-byte line of a protected region of DRAM with AES-256 in counter mode, stores
a 64-bit tag for every line, and keeps the line counters fresh with a tree of
counters whose root stays on chip. A bit flip in DRAM, a line or node moved to
another address, and an older line replayed with its older tag and counters
are all caught before any plaintext leaves the engine.

You can verify the engine from this document alone. Everything that can be
seen at its ports, in its registers and in DRAM is given here.

Clock, reset and parameters
---------------------------

The engine has one clock, ``i_clk`` (425 MHz in the default build), and one
synchronous active-low reset, ``i_rst_n``. The reset is also the reset of both
AXI4 interfaces: you must reset the fabric side and the DRAM controller with
the engine. While ``i_rst_n`` is low, every ready and valid output is low, so
no port accepts a transfer. The first cycle after reset is an ordinary cycle,
and the registers accept an APB access in it.

After reset the key is unloaded, the engine is disabled, the root is zero and
both caches are empty. Protected memory must be initialised again (KEY_LOAD,
then INIT) before it can be used, because the root that described it is lost.

.. list-table:: Parameters
   :header-rows: 1

   * - Parameter
     - Default
     - Range
     - Meaning
   * - CTR_ENTRIES
     - 256
     - 64 to 512, power of two
     - Counter cache entries of 64 bytes (4 ways)
   * - TAG_ENTRIES
     - 512
     - 128 to 1024, power of two
     - Tag cache entries of eight tags (4 ways)
   * - READ_TRACKERS
     - 96
     - 32 to 96
     - Read line operations in flight
   * - WRITE_TRACKERS
     - 96
     - 96
     - Write line operations in flight

Ports
-----

.. list-table::
   :header-rows: 1

   * - Group
     - Protocol
     - Signals
   * - Clock and reset
     - 
     - ``i_clk``, ``i_rst_n``
   * - Upstream
     - AXI4 slave, 512-bit data, 40-bit address, 8-bit ID
     - ``i_up_aw*``, ``i_up_w*``, ``o_up_b*``, ``i_up_ar*``, ``o_up_r*``
   * - Downstream
     - AXI4 master, 512-bit data, 40-bit address, 8-bit ID
     - ``o_dn_aw*``, ``o_dn_w*``, ``i_dn_b*``, ``o_dn_ar*``, ``i_dn_r*``
   * - Registers
     - APB4 slave, 32-bit data, 12-bit address
     - ``i_apb_psel``, ``i_apb_penable``, ``i_apb_pwrite``, ``i_apb_paddr``,
       ``i_apb_pwdata``, ``i_apb_pstrb``, ``i_apb_pprot``, ``o_apb_pready``,
       ``o_apb_prdata``, ``o_apb_pslverr``
   * - Interrupt
     - level, active high
     - ``o_irq``

The AXI4 signal names follow the compression controller's top (``awid``,
``awaddr``, ``awlen``, ``awsize``, ``awburst``, ``awlock``, ``awcache``,
``awprot``, ``awqos``, ``wdata``, ``wstrb``, ``wlast``, ``bid``, ``bresp``
and the read channel's counterparts). There are no user, region or
write-data ID signals.

Upstream
~~~~~~~~

The upstream port takes INCR, WRAP and FIXED bursts of every size and length
that AXI4 allows. An exclusive access is treated as a normal one and gets OKAY,
never EXOKAY. AxCACHE, AxPROT and AxQOS are ignored. Each burst is split into
line operations, one for every 64-byte line that a beat touches, in beat
order. Consecutive beats of a burst that fall in one line form one line
operation, and a merged write carries the union of their strobes. A burst
that crosses from one region into another is split the same
way, and each line gets the answer of its own region. An INCR burst that runs
past a 4 KiB boundary is treated at the addresses that AXI4's formula gives.

R beats of one ID come back in AR order, and B responses of one ID in AW
order. Beats and responses of different IDs can be interleaved in any order.
A burst's RRESP is given per beat. A write burst's BRESP is the worst of its
lines (DECERR above SLVERR above OKAY).

Downstream
~~~~~~~~~~

Every downstream transfer is a single beat of 64 bytes (AxLEN 0, AxSIZE 6,
INCR), at a 64-byte aligned address. Writes carry full strobes, except the
plaintext writes of the bypass path, which carry the upstream strobes of
their line. AxLOCK, AxCACHE, AxPROT and AxQOS are driven to zero.

Every write to one line address carries the same AWID, which is bits 13:6 of
its address, so the DRAM controller keeps the order of writes to one line.
Read IDs are chosen by the engine and carry no meaning. The engine sends each
W beat in the cycle of its AW or later, and never more W beats than AWs. The
engine keeps BREADY and RREADY high except during reset.

Protected memory
----------------

Regions
~~~~~~~

Firmware places four regions in DRAM while the engine is disabled. The
hardware computes the tree's shape from DATA_PAGES.

.. list-table::
   :header-rows: 1

   * - Region
     - Base (alignment)
     - Size in bytes
     - Contents
   * - Data
     - DATA_BASE (4 KiB)
     - 4096 × DATA_PAGES
     - Encrypted lines
   * - Counter
     - CTR_BASE (64 bytes)
     - 64 × DATA_PAGES
     - One leaf block per page
   * - Tag
     - TAG_BASE (64 bytes)
     - 512 × DATA_PAGES
     - One tag block per eight lines
   * - Tree
     - TREE_BASE (64 bytes)
     - TREE_BYTES
     - Internal nodes, one level after another

DATA_PAGES ranges from 1 to 2\ :sup:`24`. An upstream access whose line falls
in the data region is protected. An access to a line inside the counter, tag
or tree region gets SLVERR and never reaches DRAM. Any other address is
passed through in plaintext when BYPASS_EN is set, and gets DECERR otherwise.
While the engine is disabled or locked down, every upstream access gets
SLVERR.

In the data region, page p and line m of a line at byte address A are
p = (A − DATA_BASE) >> 12 and m = bits 11:6 of A. The region line index is
r = 64p + m. The line's DRAM line address is a = A >> 6 (34 bits).

Tree shape
~~~~~~~~~~

Level 0 holds the DATA_PAGES leaf blocks. Level k + 1 has one node for every
eight nodes of level k, so its node count is N(k+1) = ceil(N(k) / 8). The
tree stops at the first level T whose node count is at most 64. T is
TREE_LEVELS, the number of internal levels, and it ranges from 0 to 6. The
root holds one counter for each node of level T, so with T = 0 it holds one
counter per leaf block.

.. list-table:: Node addresses
   :header-rows: 1

   * - Node
     - Byte address
   * - Leaf block of page p
     - CTR_BASE + 64p
   * - Node i of level k, 1 ≤ k ≤ T
     - TREE_BASE + offset(k) + 64i
   * - Tag block j
     - TAG_BASE + 64j

offset(1) is 0 and offset(k + 1) = offset(k) + 64 × N(k). TREE_BYTES is
offset(T + 1). Page p's leaf block has the parent node p >> 3 of level 1, and
in general node i of level k < T has the parent node i >> 3 of level k + 1,
whose counter i mod 8 belongs to it. Node i of level T belongs to root counter
i. With T = 0, leaf block p belongs to root counter p.

For example, DATA_PAGES = 2\ :sup:`24` gives N = 2\ :sup:`24`, 2\ :sup:`21`,
2\ :sup:`18`, 2\ :sup:`15`, 2\ :sup:`12`, 512 and 64, so T = 6, and a line's
path holds seven nodes in DRAM. DATA_PAGES = 100 gives N = 100 and 13, so
T = 1 and TREE_BYTES = 832.

Formats
~~~~~~~

Every 512-bit block is given as it appears on the AXI4 data bus. Byte n of a
64-byte block is bits 8n + 7 to 8n.

.. list-table::
   :header-rows: 1

   * - Block
     - Bits
     - Field
   * - Leaf block
     - 63:0
     - Major counter of the page
   * - 
     - 64 + 6m + 5 : 64 + 6m
     - Minor counter of line m (m = 0 to 63)
   * - 
     - 511:448
     - Tag of the leaf block
   * - Internal node
     - 56c + 55 : 56c
     - Counter of child c (c = 0 to 7)
   * - 
     - 511:448
     - Tag of the node
   * - Tag block j
     - 64t + 63 : 64t
     - Tag of region line 8j + t (t = 0 to 7)

The body of a leaf block or node is its bits 447:0. Line m of page p has the
counter (major, minor) = (major of leaf p, minor m of leaf p). A line whose
counter is (0, 0) has never been written since INIT. It reads as 64 zero bytes
with OKAY, and a partial write merges into zeros. Its data line and tag in
DRAM are never checked and can hold anything. A read whose leaf block is
cached sends no data read for such a line, while a read whose leaf block
misses sends its data read alongside the leaf's fetch and drops the data.

Cryptography
~~~~~~~~~~~~

The engine's key K is 256 bits. AES-256 is the cipher of FIPS 197 (Advanced
Encryption Standard, section 5), used for encryption only. A 128-bit value X
is the AES input block whose first byte (in0 of FIPS 197) is X[127:120], and
the output Y = E(K, X) is read the same way, so Y[127:120] is the first output
byte. Written in hexadecimal, X and Y read exactly as FIPS 197 prints its
blocks. The key's first byte is K[255:248].

Every AES input has a domain code in bits 127:120.

.. list-table:: AES inputs
   :header-rows: 1

   * - Use
     - 127:120
     - 119:112
     - 111:72
     - 71:0
   * - Keystream block b of a line
     - 0x01
     - b (0 to 3)
     - DRAM line address a, zero-extended
     - {2'b0, major, minor}
   * - Data tag mask
     - 0x02
     - 0
     - DRAM line address a, zero-extended
     - {2'b0, major, minor}
   * - Node tag mask
     - 0x03
     - level k
     - node index i, zero-extended
     - {16'b0, parent counter}
   * - Hash key
     - 0x04
     - 0
     - 0
     - 0

A line is encrypted by XOR with four keystream blocks. Byte 16b + j of the
line (j = 0 to 15) is XORed with output byte j of keystream block b, which is
Y_b[127 − 8j : 120 − 8j].

PolyHash works in GF(2\ :sup:`64`) with the reduction polynomial
x\ :sup:`64` + x\ :sup:`4` + x\ :sup:`3` + x + 1. Bit j of a 64-bit value is
the coefficient of x\ :sup:`j`. The hash key H is bits 63:0 of the AES output
for the hash key input, computed at KEY_LOAD. Word w of a 512-bit block is its
bits 64w + 63 : 64w. PolyHash over the first n words of a block is

   P_n = w_0 · H\ :sup:`n` + w_1 · H\ :sup:`n−1` + … + w_(n−1) · H

where + is XOR and · is the product in the field. A data line uses n = 8 over
its ciphertext. A leaf block or node uses n = 7 over its body.

.. list-table:: Tags
   :header-rows: 1

   * - Tag of
     - Value
   * - Data line with counter (major, minor)
     - P_8(ciphertext) XOR bits 63:0 of the data tag mask output
   * - Leaf block or node i of level k
     - P_7(body) XOR bits 63:0 of the node tag mask output, under the
       counter that its parent (or the root) holds for it

A node's tag is in its own bits 511:448. A data line's tag is in its tag
block.

Tree invariant
~~~~~~~~~~~~~~

The engine keeps one rule: every node's tag in DRAM verifies under the counter
that its parent in DRAM holds for it, except where the parent or the node is
newer in the counter cache. After FLUSH with no traffic in flight, every node
in DRAM verifies under its parent in DRAM, and every node of level T under the
root. A replayed node carries a tag under an older counter and fails. The
root can be read through the registers.

Line operations
---------------

Reads
~~~~~

A read line operation takes the line's counter and tag and reads the line. If
the counter is (0, 0) the read answers zeros with OKAY. Otherwise the engine
checks the ciphertext's tag under the counter, and only a matching line is
decrypted and returned with OKAY. A line that fails gets SLVERR with R data of
zero, is reported as a data tag mismatch, and the engine locks down when
FAIL_LOCK is set. A counter whose leaf block or any node above it fails to
verify fails the read in the same way, reported as a node tag mismatch.

Writes
~~~~~~

A write with every strobe of the line set increments the line's minor
counter, encrypts the line under the new counter, writes it and stores its
tag. A write with some strobes clear first reads and verifies the line as a
read does (or merges into zeros when the counter is (0, 0), or into the
plaintext of an older write of the same line that is still in flight), merges
the strobed bytes, and continues as a full write. A partial write whose old
line fails writes nothing, changes no counter, and gets SLVERR. A write
completes upstream when its downstream B has returned, with SLVERR if that B
was an error.

A write to a line whose minor counter is 63 first re-encrypts the line's page:
the page's major counter goes up by one, every minor counter of the page
becomes 0, and every line of the page, written or not, is written again under
(major + 1, 0). The write then completes as usual, taking the line to
(major + 1, 1). A (line address, counter) pair therefore never encrypts two
different plaintexts under one key.

Same-line ordering
~~~~~~~~~~~~~~~~~~

Line operations to one line take effect in the order the engine accepted them,
reads in AR order and writes in AW order, with reads and writes of one line
ordered by acceptance (an AR and an AW accepted in one cycle count the AW
first). A read always returns the plaintext of the newest write accepted
before it, or an error. A write that gets SLVERR or DECERR as it is split off
its burst is not a write of its line for this ordering or for forwarding. A
read or partial write behind a write to the same line that is still in
flight takes that write's merged plaintext without reading DRAM, once that
write's counter increment has succeeded. If that
write fails, the operations behind it read the line themselves. Counters of
one line only grow, in acceptance order. A write whose line must first be
re-encrypted keeps its place: younger writes of the same line take their
counters after it, and reads behind it return its data or, when it fails,
the data before it.

Operations to different lines are unordered, except through AXI4's per-ID
response order.

Bypass
~~~~~~

With BYPASS_EN set, an access outside every region reads and writes DRAM in
plaintext: each line operation is one downstream beat at the line's address,
and a write carries the upstream strobes. The engine keeps same-line order for
bypassed lines as for protected ones.

Re-encryption
-------------

A write that finds minor 63 waits, and one of two re-encryption slots takes
its page. A page is held by at most one slot, and every write of the page
that finds minor 63 while it is held waits for that slot. The slot locks the
page: new operations to the page wait, while other pages run. The slot waits
until every operation of the page that has sent its counter request has its
data, its tag answer and its downstream B, and every write of the page has
sent its tag update. The writes that wait for the slot do not count. It then reads and
verifies all 64 lines into a page buffer, and writes nothing until every line
has verified. Only then does it set the leaf to major + 1 with every minor 0,
and once the counter cache has made that change it writes each line and its
tag under (major + 1, 0). If the change cannot be made (a read error or a
failed check on the leaf's path), the re-encryption is abandoned with
nothing written. It unlocks once every
one of its writes has its B, and the waiting write continues.

A line that fails verification, or a downstream read error, abandons the
re-encryption. Nothing is written and no counter changes, so the page reads
as before. The failure makes two reports, one for its cause (a data tag
mismatch or a read error) and one for REKEY, so ERR_COUNT grows by two. The
waiting write gets SLVERR.

Registers
---------

The APB port takes 32-bit accesses at word addresses. PSTRB must be all ones
on a write, and PPROT is ignored. Every access completes in one wait state.
PRDATA is zero in every cycle except the one in which a read completes.
An access to an address that is not listed reads as zero, ignores a write and
gets PSLVERR. Writes to read-only fields are ignored. Reset values are zero
unless given.

.. list-table:: Register map
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x000
     - ID
     - RO
     - 0x4D454501
   * - 0x004
     - CTRL
     - RW
     - 0 ENABLE, 1 BYPASS_EN, 2 FAIL_LOCK (reset 1)
   * - 0x008
     - STATUS
     - RO
     - 0 ENABLED, 1 KEY_VALID, 2 KEY_FRESH, 3 INIT_DONE, 4 LOCKDOWN,
       5 IDLE
   * - 0x00C
     - CMD
     - WO
     - 0 KEY_LOAD, 1 INIT, 2 FLUSH
   * - 0x010
     - CMD_STATUS
     - RO, W1C
     - 0 KEY_BUSY, 1 KEY_DONE, 2 KEY_ERROR, 4 INIT_BUSY, 5 INIT_DONE,
       6 INIT_ERROR, 8 FLUSH_BUSY, 9 FLUSH_DONE, 10 FLUSH_ERROR,
       12 ENABLE_ERROR
   * - 0x020 to 0x03C
     - KEY0 to KEY7
     - WO (read 0)
     - KEYn holds key bytes 4n to 4n + 3, byte 4n in bits 31:24
   * - 0x040
     - DATA_BASE_LO
     - RW
     - 31:12 address bits 31:12
   * - 0x044
     - DATA_BASE_HI
     - RW
     - 7:0 address bits 39:32
   * - 0x048
     - DATA_PAGES
     - RW
     - 24:0 page count (reset 1)
   * - 0x04C
     - CTR_BASE_LO
     - RW
     - 31:6 address bits 31:6
   * - 0x050
     - CTR_BASE_HI
     - RW
     - 7:0 address bits 39:32
   * - 0x054
     - TAG_BASE_LO
     - RW
     - 31:6 address bits 31:6
   * - 0x058
     - TAG_BASE_HI
     - RW
     - 7:0 address bits 39:32
   * - 0x05C
     - TREE_BASE_LO
     - RW
     - 31:6 address bits 31:6
   * - 0x060
     - TREE_BASE_HI
     - RW
     - 7:0 address bits 39:32
   * - 0x064
     - TREE_LEVELS
     - RO
     - 2:0 internal levels T
   * - 0x068
     - TREE_BYTES_LO
     - RO
     - 31:0 bytes of the tree region
   * - 0x06C
     - TREE_BYTES_HI
     - RO
     - 7:0 bits 39:32
   * - 0x070
     - REKEY_SHARE
     - RW
     - 2:0 grants of every eight for re-encryption (reset 2)
   * - 0x080
     - ERR_STATUS
     - RO, W1C
     - 0 DATA_TAG, 1 NODE_TAG, 2 READ, 3 WRITE, 4 REKEY
   * - 0x084
     - ERR_ADDR_LO
     - RO
     - 31:0 address of the first error
   * - 0x088
     - ERR_ADDR_HI
     - RO
     - 7:0 bits 39:32
   * - 0x08C
     - ERR_COUNT
     - RO, write clears
     - 31:0 reports since reset, saturating
   * - 0x090
     - IRQ_EN
     - RW
     - 0 to 4 ERR_STATUS bits, 8 command done or error
   * - 0x0A0
     - CNT_READS
     - RO, write clears
     - Protected read line operations completed
   * - 0x0A4
     - CNT_WRITES
     - RO, write clears
     - Protected write line operations completed
   * - 0x0A8
     - CNT_BYPASS
     - RO, write clears
     - Bypassed line operations completed
   * - 0x0AC
     - CNT_CTR_MISS
     - RO, write clears
     - Counter cache lookups that missed
   * - 0x0B0
     - CNT_TAG_MISS
     - RO, write clears
     - Tag cache lookups that missed
   * - 0x0B4
     - CNT_REKEY
     - RO, write clears
     - Page re-encryptions completed
   * - 0x800 + 8i
     - ROOT_LO i
     - RO
     - Bits 31:0 of root counter i (i = 0 to 63)
   * - 0x804 + 8i
     - ROOT_HI i
     - RO
     - 23:0 bits 55:32 of root counter i

The event counters wrap at 2\ :sup:`32`. STATUS.IDLE is set when no line
operation, fill, write-back or command is in flight. A line operation that gets
SLVERR or DECERR as it is split off its burst, as every one does while the
engine is disabled, never reaches the caches or DRAM and does not count. Nor
does an answer that waits only for RREADY or BREADY, nor a write that a
lockdown has ended and that waits only for its W beats. A protected read whose
data is not yet checked still counts, and its check can wait behind an R beat
that waits for RREADY, so you must let the fabric take the R beats of protected
reads before you wait for STATUS.IDLE. While ENABLE is clear, STATUS.IDLE once
set stays set until a command is taken or the engine is enabled, whatever the
upstream port does.

Configuration rules
~~~~~~~~~~~~~~~~~~~

The key, the region registers, DATA_PAGES, BYPASS_EN and FAIL_LOCK can be
written only while CTRL.ENABLE is clear, and a write to them while enabled is
ignored. The region registers and DATA_PAGES also need STATUS.IDLE set in the
cycle before the write completes, because write-backs, fills and commands
still in flight take their addresses from them. A write to them at any other
time is ignored, changes nothing and gets no PSLVERR. After you clear
ENABLE and after each command, you must wait for STATUS.IDLE before you write
them, and you should read them back before KEY_LOAD. A write to DATA_BASE,
DATA_PAGES or one of the CTR, TAG and TREE bases that is taken clears
INIT_DONE, because the tree in DRAM and the root no longer describe the
regions. ENABLE then needs a new KEY_LOAD and INIT. TREE_LEVELS and TREE_BYTES
follow, within two cycles, a DATA_PAGES write that is taken, so an APB read
that follows the write sees the new values. A write to ERR_COUNT clears it, and
reports in the cycle of that write count from zero.

Writing CTRL with ENABLE set while it is clear enables the engine only when
every check below passes. Otherwise ENABLE stays clear and
CMD_STATUS.ENABLE_ERROR is set. Clearing ENABLE is always taken. ENABLE is
checked as each line operation is split off its burst. Line operations split
before ENABLE is cleared finish under the state they were split in, and later
ones get SLVERR, so the later beats of a burst accepted before the write can
get SLVERR.

* INIT has completed since the last KEY_LOAD (STATUS.INIT_DONE).
* No command is busy.
* DATA_PAGES is between 1 and 2\ :sup:`24`.
* No two of the data, counter, tag and tree regions overlap, and none runs
  past the top of the 40-bit address space.

Commands
~~~~~~~~

A command is started by writing its bit in CMD. When several bits are
written at once, the lowest is considered and the others are refused. A
command that is refused does nothing and sets its error bit at once. A
command that is taken sets its busy bit, and when it ends clears busy and sets its done bit, and its error bit
as well when it failed. Done and error bits stay set until firmware writes
them with one.

.. list-table::
   :header-rows: 1

   * - Command
     - Refused when
     - What it does
   * - KEY_LOAD
     - enabled, any command busy, or STATUS.IDLE clear
     - Clears KEY_VALID, KEY_FRESH and INIT_DONE, drops every entry of both
       caches without a write-back, clears the root, expands KEY0 to KEY7
       into the round keys, computes H and its powers, and then sets
       KEY_VALID and KEY_FRESH. It takes under 100 cycles. Nothing of the
       old key's tree is written under the new key.
   * - INIT
     - enabled, any command busy, or KEY_FRESH clear
     - Clears KEY_FRESH when it is taken, writes every leaf block and
       internal node with zero counters and its tag under a zero parent
       counter, and clears the root and both caches. The data and tag
       regions are not written. It ends with an error when a write got an
       error B or was held back by a lockdown, and otherwise sets INIT_DONE.
       A failed INIT therefore needs a new KEY_LOAD.
   * - FLUSH
     - any command busy, or INIT_DONE clear
     - Writes back every entry of both caches that is dirty when FLUSH
       starts, and ends when each of those writes, and each write-back
       already queued at the start, has its B. An entry written back by
       FLUSH is left clean, so its next change moves its parent's counter
       again. It ends with an
       error when one of them got an error B or was held back by a lockdown.
       It runs under traffic.

Firmware must write a fresh random key before every KEY_LOAD. The hardware
cannot check this, and INIT restarts every counter at zero, so reusing a key
after INIT repeats counters and gives away the hash key. The engine refuses
INIT without a KEY_LOAD since the last INIT, and ENABLE without an INIT since
the last KEY_LOAD.

INIT writes the nodes of every level, from the leaf blocks up, each node
once. It needs about one cycle per node and ends within
1.25 × (DATA_PAGES + TREE_BYTES / 64) + 1,000 cycles when the DRAM controller
takes one write per cycle. You must not start INIT with a region that runs
past the top of the 40-bit address space. ENABLE refuses such regions, but
INIT writes at the wrapped addresses.

Errors
------

.. list-table::
   :header-rows: 1

   * - Event
     - Answer
     - ERR_STATUS bit
     - ERR_ADDR
   * - Data tag mismatch
     - SLVERR, R data zero
     - DATA_TAG
     - Line's DRAM address
   * - Leaf block or node tag mismatch on a fill
     - SLVERR for every operation that waited on the node or below it
     - NODE_TAG
     - Node's DRAM address
   * - Downstream error on a data read or a fill
     - SLVERR for the operations that needed it. A tag written into a tag
       block whose fill fails is lost, so its line fails its next read.
     - READ
     - Address read
   * - Downstream error on a data write
     - B SLVERR. The line fails its next read.
     - WRITE
     - Line's DRAM address
   * - Downstream error on a write-back or an INIT write
     - The node or tag block fails its next fill. INIT or FLUSH ends with
       its error bit.
     - WRITE
     - Address written
   * - Re-encryption abandoned
     - B SLVERR for the waiting write. The page is unchanged.
     - REKEY, with the cause's bit
     - Address of the line or leaf that failed
   * - Access to a metadata region, or while disabled or locked down
     - SLVERR
     - none
     - 
   * - Access outside every region without BYPASS_EN
     - DECERR
     - none
     - 
   * - Command refused
     - Command's error bit
     - none
     - 

ERR_ADDR holds the address of the first report after ERR_STATUS was all
clear. ERR_COUNT counts every report, including several in one cycle. o_irq is
high while any ERR_STATUS bit is set whose IRQ_EN bit is set, or while IRQ_EN
bit 8 is set and a done or error bit of CMD_STATUS is set.

Lockdown
~~~~~~~~

With FAIL_LOCK set, the first data or node tag mismatch locks the engine down
(STATUS.LOCKDOWN). From the next cycle every line operation that has not yet
answered ends with SLVERR and zero data, every new upstream access gets SLVERR,
and no new AW leaves the engine. An AW that was already presented stays valid
until it is taken, as AXI4 requires, and the W of every AW that has left is
still sent, so the DRAM controller is never left with an AW and no W. Reads
already sent downstream are still taken. Only reset clears the lockdown. With
FAIL_LOCK clear, a failure answers only the operations it concerns. The
lockdown follows FAIL_LOCK as it is when the mismatch is reported, not as it
was when the operation was accepted.

A write that the lockdown holds back is not a downstream error and is never
reported. Its line operation ends with SLVERR, a re-encryption that loses one
of its writes does not complete (its waiting write gets SLVERR and CNT_REKEY
does not count it), and a FLUSH or INIT that loses one ends with its error
bit.

Performance
-----------

The figures below are the engine's targets. They are measured at the top
level with the DRAM model at a latency of L cycles from AR or W to the first R
beat or B.

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
   * - Throughput, random 2:1 reads to full-line writes over 64 pages whose
       counters and tags are resident, L = 80, random backpressure
     - at least 0.9 lines per cycle
   * - Throughput, random partial-strobe writes over 64 resident pages,
       L = 80, no backpressure
     - at least 0.45 lines per cycle
   * - Added read latency on a hit in both caches (AR handshake to first R
       beat, less L), L of 32 or more
     - at most 6 cycles
   * - Read whose leaf block and every internal level miss, any T up to 6
     - at most 2L + 100 cycles
   * - Page re-encryption alone, L = 80
     - at most 600 cycles
   * - Traffic to other resident pages while one line is written
       continuously
     - at least 0.6 lines per cycle
   * - INIT
     - at most 1.25 × nodes + 1,000 cycles
