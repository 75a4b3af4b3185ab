Design review
=============

The architecture was reviewed before design work by reviewers who had only
the requirements and the plan, and again later in a second reading. Each
reviewer worked concrete cases through the plan: operations meeting on the
same state, full queues, errors and resets in mid-operation, and the
budgets. The tables below keep every fault that held, its severity, the fix
and the test or run that covers it. A finding whose feature is not built yet
says so in its last column.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 4 34 10 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A single-port header and pointer row is read by every lookup and
       rewritten by every packed write that changes a slot size. At 0.9 lines
       per cycle the port needs more than one access per cycle, which caps
       throughput and delays RAW reads.
     - missed target
     - Page headers sit in flops beside the tags. Each chunk pointer has its
       own RAM, written only on fill, page operation and chunk addition.
       Field read-modify-writes give way to lookups.
     - ``test_review.test_finding1_raw_latency_under_packed_writes``,
       ``test_perf.test_throughput_target``
   * - 2
     - An UNPACK of a zero page into recycled chunks writes only non-ZERO
       lines but marks every line RAW, so zero lines read the previous
       owner's bytes.
     - data corruption
     - UNPACK writes every line, ZERO lines as zero beats. An assertion
       checks every field of an unpacked entry is RAW or POISON at 4L.
     - ``test_review.test_finding2_unpack_zero_lines_into_used_chunks``,
       ``test_mig_corners.test_finding2_walker_unpack_zero_lines``
   * - 3
     - With the prefetch buffer full and the ring empty, frees gather in a
       line that is written only when full. The free count is above the
       reserve but nothing can be allocated and nothing wakes the waiters.
     - hang
     - The prefetch buffer refills straight from the gather line. Free count,
       RESERVE and POOL_LOW count allocatable chunks only. Every refill wakes
       chunk waiters.
     - ``test_review.test_finding3_drained_ring_then_inflation``,
       ``test_review.test_finding3_frees_gather_with_prefetch_full``. The
       formal no-leak proof is not run yet.
   * - 4
     - Two page operations each claim part of their chunks and wait for the
       rest, which the other holds.
     - hang
     - Claims are atomic and made one operation at a time, before the lock.
     - ``test_review.test_finding4_two_inflations_pool_at_one_need``,
       ``test_mig_corners.test_finding4_inflations_at_one_need``
   * - 5
     - A ninth miss finds every MSHR busy and parks with no wake event. A
       read that parks in the cycle of the broadcast it waits for misses it.
       Either blocks its AXI ID forever.
     - hang
     - Wake events for MSHR freed and victim way freed. A parking operation
       also checks the events of that cycle and the one before.
     - Message model in ``model/``,
       ``test_review.test_finding5_missing_pages_and_unlocks``
   * - 6
     - An UNPACK whose line read fails aborts and frees its new chunks while
       its writes are still queued, and a persistent error makes the parked
       write request the UNPACK forever.
     - data corruption, hang
     - Page operations never abort. A failed line is stored as POISON.
       Unused chunks are freed only after every write has its B.
     - ``test_review.test_finding6_page_operation_errors``,
       ``test_mig_corners.test_finding6_page_operation_errors_under_traffic``
   * - 7
     - A partial write whose internal read fails merges into garbage, stores
       it under a valid code and forwards it with OKAY.
     - data corruption
     - The write ends with SLVERR, writes nothing, changes no metadata and
       does not forward.
     - ``test_review.test_finding7_partial_write_over_failed_read``
   * - 8
     - FLUSH, reset and a restore of the ring pointers lose the base lines
       and reference counts, so packed pages decode against a missing base.
     - data corruption
     - No warm restore. Reset loses the flat space and firmware starts again
       with INIT.
     - ``test_review.test_finding8_reset_then_init``
   * - 9
     - After a reset with a fill outstanding, the first fill reuses the ID
       and takes the stale response as its own.
     - data corruption
     - For DN_QUIET_CYCLES after reset the downstream master issues nothing
       and drops every response.
     - ``test_review.test_finding9_stale_fills_after_reset``
   * - 10
     - A policy PACK queued before a commit to UNCOMPRESSED runs after the
       walk and packs a page of the now uncompressed region.
     - wrong outcome after a completion bit
     - Every operation re-checks its page against the active region under
       the lock. A commit discards queued policy requests for the regions it
       changed.
     - ``test_mig_corners.test_finding10_commit_with_policy_queued``,
       ``test_mig_corners.test_finding10_commit_with_evictions_queued``
   * - 11
     - Growing writes to packed pages of an uncompressed region park until
       the walker unpacks the page, and foreground traffic collapses during a
       switch.
     - missed target
     - Only a full page unpacks. Other growing writes use the bump.
     - ``test_migration.test_switch_target``
   * - 12
     - Random data that changes size on most writes fills the test pages
       quickly, and compaction then saturates the read channel.
     - missed target
     - PACK writes each 64-byte block once. The throughput test states its
       data model and reports grow rate, compactions and unpacks.
     - ``test_perf.test_throughput_target``, which reports its counts
   * - 13
     - An all-zero page packed with a base sits in a region switched to
       uncompressed. The walker skips pages without chunks, so BASE_RETIRE
       never completes.
     - hang
     - A page with no chunks holds no base. The walker repacks any page whose
       base is retiring, in every mode.
     - ``test_mig_corners.test_finding13_base_retire_in_each_mode``,
       ``test_base.test_retire_referenced_base_under_traffic``
   * - 14
     - A commit walks only the new range of a changed region, so shrinking a
       region completes with pages still in the old state.
     - wrong outcome after a completion bit
     - The commit walks the old and the new range of every changed region.
     - ``test_mig_corners.test_finding14_commit_shrinks_and_moves``

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 4 34 10 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 15
     - A PACK selects base b, whose reference count is still 0 because
       counts move only when the entry is written. BASE_RETIRE b completes
       while the PACK's writes are outstanding, BASE_LOAD replaces b, and the
       PACK then writes an entry whose lines decode against the new bytes.
     - data corruption
     - The operation takes the reference in the cycle it selects the base,
       together with the not-retiring check, and releases it if the finished
       page does not use that base.
     - The engine's and the base-line cache's unit testbenches (reference
       taken at selection, retirement held until it is released)
   * - 16
     - The block is reset after the controller accepted a downstream AW but
       before its W beat. The controller pairs the next write's data with the
       old address, and every later write lands one address off.
     - data corruption
     - None in the block. The case is outside the specification, whose reset
       is also the reset of both AXI4 interfaces, so the controller is reset
       with the block (rows 20 to 22).
     - ``test_review.test_second_review2_reset_between_aw_and_w``, kept as a
       known failure that runs the case without resetting the controller
   * - 17
     - Optional unpacks use up the reserve, so a full page that a write waits
       on can never claim its eight chunks.
     - hang
     - An operation other than a full page's unpack is admitted only when the
       free count minus its need plus the page's present chunks stays at or
       above RESERVE. A waiting claim blocks no other claim.
     - The engine's unit testbench (admission above the reserve, and a
       write's unpack taking the claim turn)
   * - 18
     - A foreground write whose downstream B fails still updates the field,
       so the old bytes decode under the new code and read back as good data.
     - data corruption
     - On an error B the field becomes POISON before the pin is released,
       and in a packed page the slot counts as dead.
     - ``test_review.test_second_review4_failed_write_reads_slverr``
   * - 19
     - POOL_ADD checks only the present free count, so the pool can later
       hold more free chunks than the ring, and ordinary frees then overflow
       it.
     - data corruption, hang
     - POOL_ADD is refused when the chunks added since reset plus the new
       count would exceed RING_ENTRIES.
     - ``test_review.test_second_review5_pool_add_past_ring``

Reset rule and base-line store
------------------------------

A third reading checked two changes against the requirements and the
specification: a second reset that would let the block reset alone while
keeping its downstream request state, and the base lines moved from flops
behind the 1R1W RAM wrapper. The second reset was dropped because of rows 20
to 22, and the reset of the block is now also the reset of both AXI4
interfaces.

.. list-table::
   :header-rows: 1
   :widths: 4 34 10 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 20
     - With a reset of the block alone held longer than DN_QUIET_CYCLES, RREADY
       and BREADY stay low, so held responses arrive after the quiet period,
       count as unmatched and can complete new requests that reuse their IDs.
     - data corruption
     - One reset for the block and both AXI4 neighbours. The quiet period
       stays as a guard.
     - ``test_reset.test_reset_with_neighbours``
   * - 21
     - With the fabric not reset, W beats still owed to an accepted upstream
       AW pair with the next AW, and an accepted AR never gets its R.
     - data corruption, hang
     - As row 20. The fabric's port is reset with the block.
     - ``test_reset.test_reset_with_neighbours``
   * - 22
     - One count of owed W beats cannot give back the WLAST pattern of two
       accepted AWs of different lengths.
     - protocol violation
     - As row 20.
     - ``test_reset.test_reset_with_neighbours``
   * - 23
     - A reader of the base-line RAM presents an index in the cycle BASE_LOAD
       writes that entry, or the compressor stalls across its base read. No
       fault was found, because a load takes only an entry that no page or
       operation can select.
     - none
     - Each reader presents its index a cycle early and presents it again
       while stalled.
     - The base-line cache's unit testbench (a read in the cycle of the load
       of that entry, and a compressor stall during a base read)

Refused page locks and error counting
-------------------------------------

A fourth reading checked two changes against the requirements and the
specification: a page lock refused when the fill of the page's entry fails,
so that the operation ends instead of retrying, and error reports that are
never merged or dropped, counted in ERR_COUNT.

.. list-table::
   :header-rows: 1
   :widths: 4 34 10 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 24
     - A write waits for the full-page UNPACK of its page, and the lock of
       that UNPACK is refused. Nothing starts the write's next lookup, so
       its B never returns and later writes of its ID wait behind it.
     - hang
     - A refused lock wakes every write that waits for that UNPACK, and each
       looks its line up again at once.
     - ``test_mig_corners.test_refused_unpack_wakes_write``
   * - 25
     - A WALK visits a page that uses a retiring base, and the page's fill
       fails every time. The reference stays, so the BASE_RETIRE never ends
       and every later BASE_RETIRE is refused.
     - hang
     - Specified as the one exception to the rule that a refused lock holds
       up no later command: the BASE_RETIRE waits until a later WALK or
       REPACK rewrites the page.
     - ``test_base.test_retire_with_unreadable_page``
   * - 26
     - A metadata write-back gets an error B and its way is refilled from the
       stale entry, so lines written since read old data with OKAY. An INIT
       entry write that fails ends with CMD_DONE while the entry still holds
       old chunk pointers.
     - data corruption
     - A dirty entry is written back before its way is replaced. An entry
       whose write-back fails stays cached and dirty, is reported (bit 7)
       at each failed try and written back again until it succeeds, and a
       FLUSH during which one failed ends with CMD_ERROR. A failed INIT
       entry write is reported (bit 6), can leave the entry partly written,
       and the page must be initialised again.
     - ``test_review.test_failed_entry_writes``,
       ``test_writeback_errors``
   * - 27
     - A REGION_COMMIT whose visit is refused ends with CMD_ERROR after it
       copied the table. A second REGION_COMMIT finds no change and sets
       CMD_DONE with the page still off target.
     - wrong outcome after a completion bit
     - The specification says the table was copied, and that a WALK over
       the old and new range brings the skipped pages to target.
     - ``test_mig_corners.test_commit_failed_visit_then_walk``
   * - 28
     - A report arrives in the cycle a write clears the last set bit of
       ERR_STATUS, or in the cycle of a write to ERR_COUNT.
     - unclear specification
     - A report sets its bit even then, ERR_ADDR takes its address, and it
       is counted on top of the written value.
     - The register block's unit testbench
   * - 29
     - The size of one event is not defined (a fill with an error on both
       beats, a failed block write of several lines, a stray two-beat R, a
       refused lock on top of its fill's report).
     - unclear specification
     - One report per downstream request with an error response, per
       unmatched beat or B, and per fill however many operations wait on it.
       A refused lock makes no report of its own.
     - ``test_errors.test_error_count_granularity``
   * - 30
     - A page operation meets an invalid code. What it stores for the line,
       and whether it reports, is not said.
     - unclear specification
     - The line becomes POISON and the event is reported with bit 3.
     - ``test_errors.test_invalid_code_meets``
   * - 31
     - A PAGE_OP ends with CMD_ERROR and firmware reads ERR_STATUS at once,
       before the fill's report has arrived.
     - unclear specification
     - A report reaches the registers no later than the upstream response
       or command bit that its event causes.
     - ``test_errors.test_report_before_completion``
   * - 32
     - ERR_COUNT saturates only after about 4 x 10^9 reports and can only be
       cleared, so no test can reach saturation.
     - unclear specification
     - A write stores the written value, so a test can start near the top.
     - The register block's unit testbench

Review of the write-back retry
------------------------------

Keeping a failing entry cached and retrying its write-back changed the
metadata cache's replacement, so the change was reviewed again by a reviewer
who had only the requirements and the changed specification.

.. list-table::
   :header-rows: 1
   :widths: 4 34 10 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 33
     - Every way of a set fails its metadata write-back persistently,
       so misses, the MSHRs and page operations on that set wait
       forever.
     - hang
     - A miss tries the lowest way's write-back at once. If that fails,
       the next miss in the set ends as a failed fill with no DRAM
       request, with SLVERR and a refused lock.
     - ``test_writeback_errors.test_set_of_failing_ways``
   * - 34
     - A miss asks for a write-back of the one failing way while other
       dirty ways of its set could be written.
     - hang
     - A way whose write-back failed is chosen only when all four have
       failed.
     - ``test_writeback_errors.test_set_of_dirty_ways_with_one_failing``
   * - 35
     - Foreground writes dirty the way chosen for a miss again during
       its write-back round trip, so the miss never gets in.
     - hang
     - The way is reserved from the issue of the write-back that the miss
       asked for. Writes to its page wait and page locks are retried until
       a miss of the set claims a way, or the write-back ends without
       cleaning the entry.
     - ``test_writeback_errors.test_miss_under_rewrites``
   * - 36
     - An automatic retry in flight lands after INIT's zero write of
       its entry, and INIT drops a failing entry.
     - data corruption
     - Retries and a miss's write-backs are held during INIT, INIT
       waits for every write-back response, and the specification says
       INIT throws away unwritten entries.
     - ``test_writeback_errors.test_init_behind_retry``
   * - 37
     - Automatic retries run while ENABLE is clear after firmware moved
       the table, and write outside it.
     - data corruption
     - Automatic retries run only while ENABLE is set.
     - ``test_writeback_errors.test_retry_needs_enable``
   * - 38
     - When FLUSH ends with CMD_ERROR is not clear if a failed entry is
       written by a later try.
     - unclear specification
     - FLUSH ends with CMD_ERROR only if an entry is still dirty once
       every write-back has answered, and it waits for running write-
       backs.
     - ``test_writeback_errors.test_flush_writes_the_rest``
   * - 39
     - The retry rate is not defined, and a persistent failure raises a
       report at every try.
     - unclear specification
     - One block-wide retry every META_ENTRIES cycles, round robin over
       failed entries. An automatic retry that fails again makes no
       report.
     - ``test_writeback_errors.test_retry_interval``
   * - 40
     - A write lands while a write-back of its entry is in flight, and
       the entry is marked clean when that write-back succeeds.
     - data loss
     - A write-back cleans an entry only if it is unchanged since the
       write-back's data was taken.
     - ``test_writeback_errors.test_write_during_retry``

Review of the writes' unpack table
----------------------------------

Giving the unpack requests of writes a table of their own beside the queue
of PAGE_OP and walker requests was reviewed by working the table's cases
through the specification and the migration engine's unit testbench.

.. list-table::
   :header-rows: 1
   :widths: 4 34 10 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 41
     - With FREE_CHUNKS between RESERVE + 1 and RESERVE + 7, a WALK,
       REGION_COMMIT or PAGE_OP operation on a full page waits for chunks
       above the reserve before it locks the page. A write to the page asks
       for an unpack, which waits for that operation, and nothing frees a
       chunk. The write never gets its B and POOL_LOW stays clear.
     - hang
     - An operation on a page that a write's unpack waits for claims as the
       unpack does, using the reserve. An operation on a full page frees at
       least the chunks it takes.
     - ``test_unpack_rules.test_write_unpack_beside_waiting_claim``, the
       migration engine's unit testbench (a write's unpack behind a claim
       above the reserve on its page)
   * - 42
     - A REGION_COMMIT visit repacks a full page and makes room for a write
       that asked for an unpack meanwhile. The unpack still runs after the
       commit's CMD_DONE and the write's B, leaves the page UNPACKED in a
       COMPRESSED region, takes eight chunks from the reserve and can overlap
       a FLUSH.
     - wrong outcome after a completion bit
     - A write's unpack is dropped, in the migration queue and in the
       metadata cache's request register, when an operation writes its
       page's entry. The woken write asks again if the page is still full.
       A write's unpack runs only on a PACKED page with eight chunks.
     - ``test_unpack_rules.test_write_unpack_not_after_repack``, the unit
       testbenches of the migration engine and the metadata cache (an unpack
       dropped by a REPACK or a rewrite of its page)

Review of the write-back reservation
------------------------------------

The reserve flag of the waiting write-back request was reviewed by working
the paths by which a miss ends its wait through the metadata cache, and by a
check at every quiescence of the cache's unit testbench that no way stays
reserved.

.. list-table::
   :header-rows: 1
   :widths: 4 34 10 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 43
     - Two misses of one page each ask for a write-back in a set with no
       clean way. The second claims the first way to come clean, and the
       other write-back request is taken a cycle later, because its check is
       registered. Its way stays reserved with no miss left to claim in the
       set, and a write to that way's page replays forever.
     - hang
     - A claim in the set of a waiting request drops the request's
       reservation, so the way is written back without one.
     - ``test_way_reservation``, the metadata cache's unit testbench (no
       way reserved at any quiescence)
   * - 44
     - The specification said that writes to a reserved way wait until a
       claim or a failed write-back. A write-back that ends with the entry
       changed also ends the wait, and a FLUSH write-back never reserves.
     - specification text
     - The section on failed metadata write-backs states every end of the
       wait.
     - Reading of the metadata cache's unit testbench trace

Review of the held fills
------------------------

The hold of a good fill's way until its waiters have looked the page up again
was reviewed by working the ends of every wait through the metadata cache
(failed fills, INIT, page locks and their refusal, failed write-backs, FLUSH
and every MSHR or way of a set held), and by top-level and unit-level runs of
the cases below.

.. list-table::
   :header-rows: 1
   :widths: 4 34 10 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 45
     - Eight reads at a time go round 19 pages of one set, and a write goes
       to a 20th page. The write finds every way taken and waits for one.
       Each way given back wakes every waiting miss, a woken read looks up
       again within about 3 cycles and a woken write only after about 12
       through the compressor, so the reads take every way and the write is
       answered only after the reads stop.
     - hang while the reads last
     - The misses waiting for a way are served one set at a time, in turn,
       and no other miss takes a way of a set under service (section
       Metadata cache ways of the specification).
     - ``test_meta_review.test_write_among_set_read_misses``, the metadata
       cache's unit testbench (a write among twelve read misses of its set)
   * - 46
     - The specification said that a miss with no way looks up again, but
       not who gets a freed way nor that a waiting miss ever gets one, so
       the case above could not be verified from it.
     - specification text
     - The section states the service of the sets and its bound.
     - ``test_meta_review.test_write_among_set_read_misses``
   * - 47
     - The operations that wait for a fill were given as those whose lookup
       missed while the fill was pending, which leaves out the one whose
       miss started it, and the section stood under Errors.
     - specification text
     - The section names the operation that started the fill and stands on
       its own.
     - ``test_way_reservation.test_set_thrash``
