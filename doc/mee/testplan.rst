Memory encryption engine test plan
==================================

The engine is checked at its ports by cocotb tests (``dv/mee/tests/``)
against a reference model written from the interface specification
(``dv/mee/model/``). The model computes AES-256 with the Python package
``cryptography``, checked against the FIPS 197 and SP 800-38A vectors in
``dv/mee/tests/fixtures/``, and builds the AES inputs, keystream, PolyHash,
tags, tree shape and INIT image from the specification. Expected data always
comes from the model.

Node counters depend on when entries are evicted, so the model does not
predict them. Instead, after the traffic has stopped and FLUSH has ended, the
test reads the root through the registers and checks the whole DRAM image:

* every leaf block and node verifies under its parent's counter, or under the
  root for level T,
* every line with a counter other than (0, 0) holds exactly the ciphertext
  and tag of the golden plaintext under that counter,
* every line whose counter is (0, 0) is zero in the golden memory,
* no line's counter is lower than at the previous check.

Running the tests
-----------------

.. code-block:: sh

   make mee-top                            # model tests, then every module
   make mee-top ONLY=test_mee_tamper       # one module
   make mee-top VARIANT=small              # the modules of one build
   python3 -m pytest dv/mee/model/tests    # the model alone

``mee-top`` writes one result file per test into ``build/test``, where
``make summary`` counts them, and the logs into ``build/mee-top``. The
runner (``dv/run_tests.py --block mee``) runs each module in the simulator
from a random initial state on its seed. A test that fails, a module that
leaves no results and a run past the time limit all count as failures. Tests
that fail on a known design fault are listed with the fault in
``dv/mee/known_failures.txt``.

.. list-table:: Builds
   :header-rows: 1

   * - Build
     - CTR_ENTRIES
     - TAG_ENTRIES
     - READ_TRACKERS
   * - default
     - 256
     - 512
     - 96
   * - small
     - 64
     - 128
     - 32
   * - large
     - 512
     - 1024
     - 96

The tamper, replay, swap and review modules run in the small build, where
the sweep that replaces every cache entry (below) is shortest. Every other
module runs in the default build, and the smoke, random and capacity modules
also run in the small and large builds.

Testbench
---------

The upstream port is driven by cocotbext-axi's ``AxiMaster`` in the smoke
test and by a pin-level burst master elsewhere, which also drives WRAP and
FIXED bursts, narrow beats, held write data and an AR and AW in one cycle.
Both check every beat against the golden memory. The registers are driven
by cocotbext-apb.

The DRAM model answers every request after L cycles (AR or W handshake to
first R beat or B handshake), keeps the response order of each ID, and can
hold its ready and response signals low at random. cocotbext-axi's
``AxiRam`` serves one burst at a time with no latency setting, so the model
is written on the pins with the same read and write interface. Tests use it
to inject SLVERR on chosen addresses, to add latency to chosen lines, and to
flip bits in, replay and swap lines behind the engine's back. It also checks
the downstream rules: single 64-byte INCR beats, AWID from address bits
13:6, no W ahead of its AW, full strobes outside the bypass path, and zero
AxLOCK, AxCACHE, AxPROT and AxQOS.

A cached node is trusted, so a tamper test that changes a block the engine
may still hold first replaces every cache entry. It writes and then reads one
line in each of four times as many pages as the larger cache has entries, all
outside the victim's top-level subtree, taking each page's eight tag blocks in
turn so that every set is reached. A never-written line needs no tag, which
is why the lines are written first. The test then checks that the tampered
block was read again.

Tests
-----

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
     - Requirement or finding
   * - ``test_mee_smoke``
     - Identity and reset values, SLVERR while disabled, never-written lines
       read zero without DRAM, full, partial and burst writes, exclusive
       access gets OKAY, DECERR outside, DRAM image
     - Registers, Line operations
   * - ``test_mee_random``
     - Random bursts of every type and size, full and partial, a hot line
       that overflows its minor counter, three rounds each ending in FLUSH
       and the DRAM image check
     - Upstream, Line operations, Re-encryption
   * - ``test_mee_random_incr_fixed``
     - The same traffic without WRAP bursts
     - Upstream, Line operations
   * - ``test_mee_bursts``
     - INCR, WRAP and FIXED at every size, INCR across 4 KiB, bursts that
       cross from one region into another
     - Upstream
   * - ``test_mee_ordering``
     - Forwarding from an in-flight write with no DRAM read, a read behind a
       write with held data, AR and AW in one cycle, a stream of writes to
       one line ending at counter (0, 20)
     - Same-line ordering
   * - ``test_mee_regions``
     - SLVERR on metadata, DECERR outside, plaintext bypass with upstream
       strobes and CNT_BYPASS, SLVERR while disabled with nothing sent
       downstream
     - Regions, Bypass
   * - ``test_mee_downstream_errors``
     - SLVERR on a data read, a leaf and a node fill, a data write (which
       then fails its next read) and a write-back during FLUSH (FLUSH_ERROR,
       then a failed fill), each with ERR_STATUS and ERR_ADDR
     - Errors
   * - ``test_mee_commands``
     - INIT and ENABLE refused without a new KEY_LOAD, commands refused while
       enabled, configuration writes ignored while enabled, a layout change
       clearing INIT_DONE, ENABLE's layout checks, TREE_LEVELS and
       TREE_BYTES, KEY_LOAD time, several command bits at once, register
       access, INIT time and image
     - Configuration rules, Commands, review finding E2
   * - ``test_mee_lockdown``
     - A tag mismatch under traffic locks the engine until reset, with no AW
       or W after it, and nothing locks with FAIL_LOCK clear
     - Lockdown
   * - ``test_mee_flush``
     - FLUSH under traffic, FLUSH refused while FLUSH is busy
     - Commands
   * - ``test_mee_tamper``
     - A flipped bit in a data line, a tag and a leaf block, with FAIL_LOCK
       set and clear
     - Errors, Lockdown, Tree invariant
   * - ``test_mee_tamper_nodes``
     - A flipped bit in a node of each internal level, with FAIL_LOCK set and
       clear
     - Errors, Lockdown, Tree invariant
   * - ``test_mee_replay``
     - A line replayed with its older tag, and with its older leaf block and
       nodes, with FAIL_LOCK set and clear
     - Tree invariant
   * - ``test_mee_swap``
     - Two lines, two tag blocks and two nodes swapped
     - Tree invariant
   * - ``test_mee_review``
     - A read that misses its tag block followed at once by a write of the
       line at five tag-fill latencies, and a hot line re-encrypting its page
       under traffic to the page
     - Review findings E4 and E1
   * - ``test_mee_cold_path``
     - Read latency with the leaf block and all six internal levels missing
       at T = 6 and L = 80, and INIT of 2.4 million nodes
     - Performance, review finding E5
   * - ``test_mee_perf``
     - Added read latency on a hit at L = 32 and 80, throughput of 2:1 reads
       to full writes (traffic seeds 1 to 3) and of partial writes
     - Performance
   * - ``test_mee_capacity``
     - A working set beyond both caches with the DRAM image check, and twice
       READ_TRACKERS reads at once, in the small and large builds
     - Parameters
   * - ``test_mee_reencrypt``
     - Re-encryption of a page with written, never-written and forwarded
       lines, a write to a page under re-encryption, an overflow on a partial
       write, a hot line under reads and writes of its page, tampering and a
       read error in the middle of a re-encryption, the time of a
       re-encryption alone and foreground throughput beside a hot line
     - Re-encryption, review findings E1 and E3, performance
   * - ``test_mee_review2``
     - One test for each finding of the review of the specification: the
       KEY_LOAD, FLUSH and geometry rules, two overflows of one page, write
       order across an overflow, the drain and tag order, FLUSH under hot
       increments, a failed leaf bump, two re-encryptions in one counter
       cache set, and forwarding from an abandoned write
     - Review findings 6 to 16
   * - ``test_mee_layout_write``
     - CTR_BASE, TAG_BASE, TREE_BASE or DATA_PAGES written while FLUSH runs,
       region registers written while reads and writes that miss both caches
       are in flight and while INIT runs: each write is ignored and the
       engine keeps the layout of its INIT
     - Configuration rules, review finding 17
   * - ``test_mee_quiet_reconfig``
     - A new layout, KEY_LOAD and INIT taken while refused single accesses
       keep arriving, STATUS.IDLE kept set by refused accesses whose RREADY,
       W or BREADY is held, and kept clear by reads waiting in DRAM
     - Configuration rules, review findings 18 and 19
   * - ``test_mee_refused_write``
     - Writes refused while disabled or outside every region, with their W
       held across ENABLE and layout changes, beside reads and partial writes
       of the same line: no read or partial write takes their data
     - Same-line ordering, review finding 21
   * - ``test_mee_short_reset``
     - Resets of one clock edge in mid-traffic and during INIT, KEY_LOAD,
       FLUSH and lockdown, after a bring-up away from every reset value, and
       one reset of two edges: the reset state, accesses in the first cycle
       after reset, and checked traffic after a new bring-up
     - Reset

Every test without tampering or injected errors also checks that ERR_STATUS
and ERR_COUNT stay zero, so a false integrity failure fails it.

The cold path at T = 6
----------------------

T = 6 needs more than 2\ :sup:`21` pages, so the test uses 2\ :sup:`21` + 1
pages, and INIT writes 2,396,751 nodes. INIT must run in full, because any
change of DATA_PAGES or a region base clears INIT_DONE. While INIT runs, the
DRAM model takes one write per cycle and answers its B one cycle later,
checks every address and AWID, compares one write in 16 with the INIT image
and stores none. Afterwards it answers a read of any leaf block or node that
nothing has written with its INIT image, so the tree costs no memory. The
test then writes one line, flushes, replaces every cache entry, and checks
that the measured read fetched the leaf block and all six internal nodes. It
also measures INIT at this size.

The engine simulates at 450 to 600 cycles per second during INIT, so the
module runs for about an hour and a half. The runner leaves it out and says so,
unless you ask for it:

.. code-block:: sh

   make mee-top ONLY=test_mee_cold_path
   make mee-top LONG=1                     # every module, this one included

Figures
-------

Each figure is printed by its test as a line beginning with ``figure``, with
the make target that measured it.

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - Test
   * - Added read latency on a hit, AR handshake to first R beat less L
     - at most 6 cycles
     - ``test_mee_perf.test_hit_latency``
   * - Throughput, random 2:1 reads to full writes over 64 resident pages,
       L = 80, ready and response signals low on one cycle in ten at random
     - at least 0.9 lines per cycle
     - ``test_mee_perf.test_mixed_throughput``
   * - Throughput, random partial-strobe writes over 64 resident pages
     - at least 0.45 lines per cycle
     - ``test_mee_perf.test_partial_write_throughput``
   * - Read with the leaf block and every internal level missing, T = 6
     - at most 2L + 100 cycles
     - ``test_mee_cold_path``
   * - INIT
     - at most 1.25 × nodes + 1,000 cycles
     - ``test_mee_commands.test_init_cycles`` (4,687 nodes),
       ``test_mee_cold_path`` (2,396,751 nodes)
