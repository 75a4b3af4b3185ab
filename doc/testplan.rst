Test plan
=========

Onehunga-IMC is verified at two levels. Unit testbenches in SystemVerilog
check the hardest units on their own (``dv/unit/``), and cocotb tests check
the whole block at its ports against the reference model (``dv/tests/``).
Every test is self-checking: expected data and DRAM images come from the
reference model, never from the design. ``make test`` runs them in the
simulator, and ``make coverage`` runs a chosen part of them again under
Verilator to measure what they reach.

Coverage measures three things:

* line coverage of every file under ``rtl/``, counted on source lines,
* branch coverage of every ``if`` and ``?:`` arm under ``rtl/``,
* the cover points listed below, which name the cases the requirements and
  the design review ask for.

The target is 90% of the lines and 90% of the branches of ``rtl/``, and every
cover point hit at least once.

Running coverage
----------------

Run it with:

.. code-block:: sh

   make -j8 coverage

The target builds the top with Verilator and coverage, runs the top-level
tests of the default build on seed 1, runs every
unit testbench under Verilator on seed 1, merges all runs with
``verilator_coverage`` and reports the result. It fails when a run fails,
when a run leaves no coverage file, when a line in the merged file cannot be
parsed, when either total is below 90%, or when a cover point of this plan is
missing or was never hit.

.. list-table:: Outputs in ``build/coverage/``
   :header-rows: 1

   * - File
     - Contents
   * - ``summary.txt``
     - Line and branch figures of each file and the totals, the hits of every
       cover point and the reasons for a failure
   * - ``merged.dat``
     - Merged coverage of every run, for ``verilator_coverage --annotate``
   * - ``top/``, ``unit/``
     - Logs and coverage files of each run

To see which lines a run missed, annotate the sources:

.. code-block:: sh

   verilator_coverage --annotate build/coverage/annotated build/coverage/merged.dat

Lines with ``%000000`` were never reached.

Runs under coverage
~~~~~~~~~~~~~~~~~~~

The coverage run must finish in about ten minutes on eight cores, so it
leaves out what adds time but little coverage.

.. list-table::
   :header-rows: 1

   * - Run
     - Under coverage
     - Reason
   * - Top-level tests of the default build
     - every module except ``test_perf``, seed 1 only
     - ``test_perf`` measures throughput over long random traffic that the
       other modules already reach. The second seed of ``test_random`` adds
       little and costs as much as the first.
   * - Top-level tests of the small and large builds
     - no
     - Each build costs a second Verilator compile of the top. The builds
       change sizes and RAM shapes, not control paths.
   * - Unit testbenches
     - every unit, seed 1
     - They reach error and stall paths that the ports cannot force.

You can choose other runs with ``COV_TESTS`` (only these modules),
``COV_SKIP`` (modules left out) and ``COV_UNITS``.

Counting
~~~~~~~~

Verilator places a line point on each block of statements and a branch point
on each arm of an ``if`` or a conditional operator. A ``case`` item counts as
a block. The report merges the points of every parameter set and instance of
a module, so a source line counts as reached when any instance reached it.
Lines are counted on the source lines of each block.

Under coverage the top-level tests start every register at zero, while
``make test`` starts them from random values. From a random start Verilator
samples the RAM wrappers' address-range assertions at the clock edge of time
0, before reset has cleared the write enables, and stops on them. The unit
testbenches start from random values in both runs.

Every run under Verilator uses a time scale of 1ns/1ps, as the simulator
does. The unit testbenches sample their outputs a fraction of a nanosecond
into a cycle, and Verilator's own default of 1ps/1ps rounds those delays to
zero, so a sampling loop would never advance.

.. list-table:: Exclusions
   :header-rows: 1

   * - Code
     - Reason
   * - ``rtl/macros/``
     - Simulation models of the ASAP7 SRAM and register file macros. The
       layout replaces them with the macros.
   * - ``best_shape`` in ``imc_ram_1p`` and ``imc_ram_1r1w``
     - Constant function that picks the macro shape during elaboration, so
       no simulation cycle runs it

The exclusions are listed in ``dv/coverage/exclusions.txt``, and the report
prints each excluded file.

Cover points
------------

The cover points are concurrent cover properties in ``dv/coverage/imc_cover.sv``,
bound into ``imc_top`` for the coverage build only. Each watches the ports or
the interfaces between units, so it does not change when a unit is rebuilt
inside. A few need state of their own (outstanding transfers on each port,
the page of each tracker tag, the page each operation slot holds locked),
which the checker keeps. Traffic means at least one upstream burst without
its response.

Encodings
~~~~~~~~~

A code is written when the compressor hands a line with that code to the
metadata cache or to a page operation. It is read when downstream read data
of that code enters the decompressor without an error. A ZERO line is read
from the metadata alone, and a POISON line answers with an error.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Event
   * - ``c_code_written_zero``
     - ZERO written
   * - ``c_code_written_repeat``
     - REPEAT written
   * - ``c_code_written_b8d1``
     - B8D1 written
   * - ``c_code_written_b8d2``
     - B8D2 written
   * - ``c_code_written_b8d4``
     - B8D4 written
   * - ``c_code_written_b4d1``
     - B4D1 written
   * - ``c_code_written_b4d2``
     - B4D2 written
   * - ``c_code_written_b2d1``
     - B2D1 written
   * - ``c_code_written_base1``
     - BASE1 written
   * - ``c_code_written_base2``
     - BASE2 written
   * - ``c_code_written_base3``
     - BASE3 written
   * - ``c_code_written_raw``
     - RAW written
   * - ``c_code_read_zero``
     - A read lookup finds a ZERO line
   * - ``c_code_read_repeat``
     - REPEAT read
   * - ``c_code_read_b8d1``
     - B8D1 read
   * - ``c_code_read_b8d2``
     - B8D2 read
   * - ``c_code_read_b8d4``
     - B8D4 read
   * - ``c_code_read_b4d1``
     - B4D1 read
   * - ``c_code_read_b4d2``
     - B4D2 read
   * - ``c_code_read_b2d1``
     - B2D1 read
   * - ``c_code_read_base1``
     - BASE1 read
   * - ``c_code_read_base2``
     - BASE2 read
   * - ``c_code_read_base3``
     - BASE3 read
   * - ``c_code_read_raw``
     - RAW read
   * - ``c_code_read_poison``
     - A read lookup finds a POISON line

Commands
~~~~~~~~

Every command must complete and be refused while traffic runs. FLUSH must be
issued without traffic, so its points do not ask for it. A CMD_ERROR point
is hit both by a command that its unit refuses or fails and by one that the
registers refuse because it was started while busy.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Event
   * - ``c_cmd_done_init``
     - INIT sets CMD_DONE under traffic, which the disabled block answers
       with SLVERR
   * - ``c_cmd_done_pool_add``
     - POOL_ADD sets CMD_DONE under traffic
   * - ``c_cmd_done_flush``
     - FLUSH sets CMD_DONE
   * - ``c_cmd_done_region_commit``
     - REGION_COMMIT sets CMD_DONE under traffic
   * - ``c_cmd_done_walk``
     - WALK sets CMD_DONE under traffic
   * - ``c_cmd_done_page_op``
     - PAGE_OP sets CMD_DONE under traffic
   * - ``c_cmd_done_base_load``
     - BASE_LOAD sets CMD_DONE under traffic
   * - ``c_cmd_done_base_retire``
     - BASE_RETIRE sets CMD_DONE under traffic
   * - ``c_cmd_error_init``
     - INIT sets CMD_ERROR under traffic (ENABLE is 1)
   * - ``c_cmd_error_pool_add``
     - POOL_ADD sets CMD_ERROR under traffic
   * - ``c_cmd_error_flush``
     - FLUSH sets CMD_ERROR (started while busy, or after a failed metadata
       write-back)
   * - ``c_cmd_error_region_commit``
     - REGION_COMMIT sets CMD_ERROR under traffic
   * - ``c_cmd_error_walk``
     - WALK sets CMD_ERROR under traffic
   * - ``c_cmd_error_page_op``
     - PAGE_OP sets CMD_ERROR under traffic
   * - ``c_cmd_error_base_load``
     - BASE_LOAD sets CMD_ERROR under traffic
   * - ``c_cmd_error_base_retire``
     - BASE_RETIRE sets CMD_ERROR under traffic

Corner cases
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Cover point
     - Event
   * - ``c_corner_zero_line_raw_inflates``
     - A partial write finds a ZERO line, the compressor makes it RAW, and
       the page it writes is sent to UNPACK because it is full
   * - ``c_corner_write_during_compaction``
     - A foreground write looks up a page while a page operation holds its
       lock, and the operation then writes the page back packed (PACK or
       REPACK)
   * - ``c_corner_empty_ring_inflation``
     - The claim of a full page's UNPACK waits while the free ring holds no
       chunk
   * - ``c_corner_victim_reads_in_flight``
     - The metadata cache evicts a page with foreground reads of it still
       outstanding downstream
   * - ``c_corner_retire_referenced_base``
     - A page releases its reference to a base while that base retires

Design review
~~~~~~~~~~~~~

Each row of the design review record has a cover point for the case that
made it fail. Row 16 is outside the specification, and
``test_review.test_second_review2_reset_between_aw_and_w`` still runs it.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Row
     - Event
   * - ``c_review01_raw_read_beside_field_update``
     - 1
     - A RAW read hits in the cycle a compressed line enters the metadata
       cache
   * - ``c_review02_zero_line_written_by_operation``
     - 2
     - A page operation writes an all-zero line with every strobe set
   * - ``c_review03_refill_from_gather_line``
     - 3
     - The prefetch buffer refills straight from the gather line, which
       happens only while the ring holds nothing
   * - ``c_review04_claim_waits_beside_operation``
     - 4
     - A claim waits while the other operation holds a lock
   * - ``c_review05_park_mshr_free``
     - 5
     - A lookup parks because every MSHR is busy
   * - ``c_review05_park_way_free``
     - 5
     - A lookup parks because no way of its set can be the victim
   * - ``c_review06_operation_read_error``
     - 6
     - A page operation's read fails
   * - ``c_review07_partial_write_read_error``
     - 7
     - The read of a partial write fails
   * - ``c_review08_init_after_reset_in_traffic``
     - 8
     - INIT completes after a reset that cut into traffic
   * - ``c_review09_response_dropped_when_quiet``
     - 9
     - A downstream response arrives in the quiet period after reset
   * - ``c_review10_commit_with_policy_queued``
     - 10
     - REGION_COMMIT starts with a policy request queued
   * - ``c_review11_packed_write_during_commit``
     - 11
     - A foreground write is placed in a packed page while REGION_COMMIT
       runs
   * - ``c_review12_pack_under_traffic``
     - 12
     - A PACK completes under traffic
   * - ``c_review13_retire_with_uncompressed_region``
     - 13
     - BASE_RETIRE completes while a region is UNCOMPRESSED
   * - ``c_review14_commit_shrinks_region``
     - 14
     - A commit makes a region shorter
   * - ``c_review15_reference_taken_while_retiring``
     - 15
     - An operation takes a base reference while BASE_RETIRE runs
   * - ``c_review16_reset_with_dn_w_owed``
     - 16
     - Reset falls between a downstream AW and its W beat
   * - ``c_review17_full_unpack_claim_waits``
     - 17
     - The claim of a full page's UNPACK waits
   * - ``c_review18_foreground_write_error``
     - 18
     - A foreground write gets an error B
   * - ``c_review19_pool_add_refused``
     - 19
     - POOL_ADD is refused
   * - ``c_review20_reset_with_dn_reads_held``
     - 20
     - Reset falls with downstream reads unanswered
   * - ``c_review21_reset_with_up_w_owed``
     - 21
     - Reset falls with W beats owed to an upstream AW
   * - ``c_review22_reset_with_two_up_w_owed``
     - 22
     - Reset falls with W beats owed to two upstream AWs
   * - ``c_review23_base_load_beside_reader``
     - 23
     - BASE_LOAD completes while the compressor or decompressor presents
       the same index
   * - ``c_review45_miss_kept_off_served_set``
     - 45
     - A miss that has an MSHR and a free way waits, because its set is
       being served to earlier waiters

Error responses
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Cover point
     - Event
   * - ``c_up_read_slverr``
     - An upstream read beat gets SLVERR
   * - ``c_up_read_decerr``
     - An upstream read beat gets DECERR
   * - ``c_up_write_slverr``
     - An upstream B is SLVERR
   * - ``c_up_write_decerr``
     - An upstream B is DECERR
   * - ``c_apb_slverr``
     - An APB transfer gets PSLVERR
   * - ``c_err_fg_read``
     - Error report of kind 0, foreground read
   * - ``c_err_fg_write``
     - Error report of kind 1, foreground write
   * - ``c_err_fill``
     - Error report of kind 2, metadata fill
   * - ``c_err_code``
     - Error report of kind 3, invalid code
   * - ``c_err_unmatched``
     - Error report of kind 4, unmatched response
   * - ``c_err_mig_read``
     - Error report of kind 5, page operation read
   * - ``c_err_mig_write``
     - Error report of kind 6, page operation write
   * - ``c_err_writeback``
     - Error report of kind 7, metadata write-back
   * - ``c_err_ring``
     - Error report of kind 8, free ring

Resets
~~~~~~

The block has one reset. Each point below is a reset that falls in the
middle of the named traffic, or an access in the first cycle after reset
ends.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Event
   * - ``c_reset_up_reads_outstanding``
     - Reset falls with upstream reads unanswered
   * - ``c_reset_up_writes_outstanding``
     - Reset falls with upstream writes unanswered
   * - ``c_reset_dn_writes_outstanding``
     - Reset falls with downstream writes unanswered
   * - ``c_reset_command_busy``
     - Reset falls while a command is busy
   * - ``c_reset_apb_transfer``
     - Reset falls during an APB transfer
   * - ``c_reset_one_edge``
     - A reset of one clock edge falls in mid-traffic
   * - ``c_first_cycle_up_read``
     - An upstream AR is accepted in the first cycle after reset
   * - ``c_first_cycle_up_write``
     - An upstream AW is accepted in the first cycle after reset
   * - ``c_first_cycle_apb``
     - An APB transfer starts in the first cycle after reset
   * - ``c_first_cycle_dn_ready``
     - The downstream port takes responses in the first cycle after reset
