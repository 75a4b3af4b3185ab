Protocol models
===============

Two Murphi models check the rules by which line operations, the metadata
cache, the chunk allocator and page operations meet on one line, one page or
one chunk. The first models the messages between these units. The second
models the metadata lookup and slot placement pipeline cycle by cycle. Both
are small: every size is the smallest at which two requests collide, so the
checker explores every interleaving in minutes.

You run them with ``make model``, which is not part of CI. The models, their
configurations and the replays of their counterexamples are in ``model/``.

Running the models
------------------

``make model`` translates each model with rumur, compiles the generated C
with ``-O2 -mcx16`` and runs every configuration under a limit of five
minutes. A configuration passes only when the checker ends with no error
found. A time-out, a compiler error or a missing verdict fails it.

``make -C model counterexamples`` turns off one protocol rule at a time and
checks that the model then finds an error. It shows that every check below
can fail and replays the counterexample that made the rule necessary. Every
run prints its trace to ``build/model/``.

.. list-table:: Configurations
   :header-rows: 1

   * - Run
     - Model
     - Traffic
     - States
     - Time
   * - ``imc_protocol``
     - messages
     - three line operations, one downstream error
     - 5.5 million
     - 1 to 2 minutes
   * - ``imc_protocol_pageop``
     - messages
     - two line operations, one PAGE_OP UNPACK
     - 0.8 million
     - 20 seconds
   * - ``imc_protocol_reset``
     - messages
     - three line operations, one reset in mid-traffic
     - 2.8 million
     - 1 minute
   * - ``imc_pipeline``
     - pipeline
     - one new request in any cycle, any downstream B timing
     - 0.2 million
     - 10 seconds

Times are on eight threads.

Message model
-------------

The message model (``model/imc_protocol.m``) has two pages that share one
metadata cache set of one way, one MSHR and one write-back buffer. Each page
has a single line, whose value is 0 (a ZERO line), 1 (a compressible line)
or 2 and 3 (RAW lines). A packed page may hold two chunks, which stand for
eight, and an unpacked page holds one chunk with its line RAW. The pool has
five chunks: three at bring-up and two that firmware adds with one POOL_ADD
at any time. RESERVE is one chunk.

Line operations are created in any order on either page: reads, full writes
and partial writes that add a value to the line. Each is held in a tracker
slot and moves through same-line ordering, the lookup, parking, the
downstream access and its response. Downstream reads and writes complete in
any order. A write lands in DRAM before its B returns, and any response may
carry an error where the configuration allows one. The unpack engine claims
its chunk, locks the page (filling it first when it is not cached), waits for
the pins to drop, moves the line and writes the new entry in one step, and
frees the old chunk through the grace period.

The model checks the following.

.. list-table:: Properties of the message model
   :header-rows: 1

   * - Property
     - Check
   * - Ownership
     - The free count equals the chunks marked free. Every chunk that a
       page's current entry references is owned by that page and referenced
       once, and every owned chunk is referenced. A cached entry with a pin
       stays cached, and a victim never carries a pin.
   * - Data
     - A read returns the value of the last write created before it, from a
       log of the writes on each line. A read gets SLVERR only for a POISON
       line or for an error on a request it depended on. A line is decoded
       with the code it was written with, from a chunk its own page owns. A
       partial write merges over the current line.
   * - Order
     - Same-line operations take effect in creation order, which the data
       check sees through the write log. A read behind a write returns the
       write's merged line.
   * - Deadlock
     - Every state before the end of a run can make a step.
   * - Messages
     - A response whose ID matches no request in the state that expects it
       is an error, and so is a request that reuses an ID still outstanding.

Pipeline model
--------------

The pipeline model (``model/imc_pipeline.m``) advances one clock cycle per
step. It holds one cached page with two lines that share one row of one
line-field bank, a page of eight granules in blocks of four, codes of zero,
one and three granules, and a second page that can evict and refill the way.

.. list-table:: Stages of the pipeline model
   :header-rows: 1

   * - Stage
     - Work
   * - Lookup
     - Tag compare and field-bank read. A write takes its pin here.
   * - Check
     - A read compares its field with the last placement. A miss chooses
       its victim.
   * - Placement
     - A write reads and writes the header flops, applies the placement
       rule and queues its field update (two entries).
   * - Field update
     - Reads the row, with its data one cycle later, then writes it back.

Lookups, victim write-backs and refills have the bank first. The downstream
B of each write arrives in any cycle after its placement.

The model checks that slot sizes plus dead granules equal the bump, that
every slot lies below the bump, inside one 64-byte block and apart from the
others, that the bank holds every finished placement, that a lookup and a
placement see the latest field, that no write is placed into an evicted entry
and that no field update lands in another page's row. A field update that
waits five cycles is an error.

Findings
--------

Each rule below was turned off in the model and the checker found the
counterexample shown. Each counterexample has a directed test.

.. list-table:: Counterexamples
   :header-rows: 1

   * - Rule turned off
     - Counterexample
     - Directed test
   * - A parking operation compares its reason with the events of the cycles
       between its decision and its registration
     - A write misses and decides to park on its fill. The fill returns with
       an error before the park is registered, so nothing wakes the write and
       its ID blocks forever.
     - ``test_errors.test_fill_error``,
       ``test_review.test_finding5_missing_pages_and_unlocks``
   * - A write waits for every older read of its line
     - A write grows its line into a new chunk while an older read of the
       line has not yet looked up. The read then resolves to the new chunk
       before the write has landed and returns the chunk's old data.
     - ``test_corners.test_same_line_chains``
   * - A fill waits for the write-back of the same page
     - A dirty entry is evicted, and its page misses again before the
       write-back is sent. The fill reads the old entry from DRAM, so the
       chunk the page grew into is referenced by no entry, and a later
       partial write merges over the old line. The checker reports either
       one first, since it runs on several threads.
     - ``test_corners.test_victim_with_reads_in_flight``
   * - Freed chunks wait for the grace period
     - A read resolves its chunk, PAGE_OP UNPACK moves the page and frees the
       chunk, and a growing write to the other page takes it. The read
       returns the other page's line.
     - ``test_corners.test_reads_across_unpack``
   * - A pinned entry is never a victim
     - A miss evicts the entry of a write that has placed its slot and waits
       for its B, so the POISON update of a failed B, or the field update,
       has no entry to go to.
     - ``test_corners.test_victim_with_reads_in_flight``
   * - The downstream port drops responses in the quiet period after reset
     - A fill from before the reset returns after it and is taken as the
       answer to the first new fill.
     - ``test_reset.test_reset_in_traffic``,
       ``test_review.test_finding9_stale_fills_after_reset``
   * - A field update of a row bypasses the row data of the update ahead of
       it
     - Two lines of one row are placed back to back. The second update reads
       the row before the first is written and writes the old field back.
     - ``test_corners.test_row_neighbours``
   * - A victim check counts a write in the lookup stage of the same cycle
     - A miss evicts the way in the cycle in which a write hits it and takes
       its pin, and the write is placed into the evicted entry.
     - ``test_corners.test_victim_with_reads_in_flight``
   * - A write keeps its pin until its field update is written
     - A write that ends at its B while its field update waits in the queue
       drops its pin, the entry is evicted, and the queued update lands in
       the row of the page that took the way.
     - ``test_corners.test_row_neighbours``
   * - A lookup waits one cycle when the oldest field update has waited two
     - Under a lookup every cycle to the same bank, a field update never gets
       the bank, so its write never ends.
     - ``test_corners.test_row_neighbours``

A deliberate fault in the accounting of the granules skipped at a block
boundary is also caught, by the bump invariant.

Decisions
---------

Writing the models needed these rules, which the specification and the
architecture did not state or stated only in part.

* The wake check of a parking operation must cover every event between the
  cycle its reason was sampled and the cycle its park is registered, not
  only the events of that cycle and the one before.
* A field update gives way to lookups only for a bounded time. The model
  stalls the lookup stage for one cycle once the oldest update has waited
  two cycles. The design uses a bound of six cycles, which keeps the lookup
  stage free for the throughput target; the model's smaller bound explores
  the same starvation case in fewer states. The specification states no
  such stall, so the bound and the stall must be added to it.
* A write finishes, and drops its pin, only once its field update is in the
  bank, not when it is queued.
* An operation that is still deciding to park when its fill fails replays
  and fills again instead of getting SLVERR. Either outcome satisfies the
  specification.
* A write that ends with SLVERR because its fill failed may already have
  forwarded its data to younger reads of the line. The specification allows
  this only for reads that overlap the write in time.
* A partial write that merged its line before a page operation poisoned it
  stores the merged line, because it continues as a full write. A read that
  resolved its address before the page operation returns the old line.
* The quiet period after reset stands in the model for DN_QUIET_CYCLES being
  longer than every response time, and it ends once every response from
  before the reset has arrived.

What the models leave out
-------------------------

The models leave out more than one line per page in the message model (the
pipeline model covers lines that share a row), two page operations at once,
PACK and REPACK, base lines, regions, the walker and the policy, errors on
metadata write-backs and free-ring accesses, the prefetch buffer and gather
line of the allocator (free chunks are a set), AXI bursts and the response
order per ID, and livelock, since the checker assumes no fairness. The
message model still writes a dirty victim back at its eviction and frees a
way at its fill, without the write-back retry, the hold of a filled way for
its waiters or the service of misses waiting for a way. The page
operation configuration has two line operations on two tracker slots instead
of three, because three ran past five minutes.
