Encryption engine design review
===============================

The engine's plan was reviewed before design work by a reviewer who had only
the requirements and the plan, and the specification and unit design were
reviewed again once they were written. Each reviewer worked concrete cases
through the documents: operations meeting on one line, leaf or tag block,
full queues, errors and tampering in mid-operation, lockdown, and the
budgets. The tables keep every fault that held, its severity, the fix and
the test that covers it. The tests are top-level tests of ``make mee-top``
unless a unit is named. Tests that still fail are in the README's known
issues.

Review of the plan
------------------

.. list-table::
   :header-rows: 1
   :widths: 4 34 10 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - Writes to one line pipeline without waiting for their B. The 64th
       finds minor 63 and the re-encryption reads the page while the 63rd
       beat is still on its way, so it reads an older ciphertext, which
       fails and locks the engine down.
     - false integrity failure
     - A slot waits until every operation of its page past its counter
       access has its data and its B, and unlocks only after its own last
       B.
     - ``test_mee_reencrypt.test_hot_line``,
       ``test_mee_review.test_hot_line_reencryption``
   * - 2
     - KEY_LOAD, INIT, traffic, then INIT again under the same key. Lines
       are written again under the same counters, so the keystream repeats
       and two tags give away the hash key.
     - security hole
     - INIT is refused without a KEY_LOAD since the last INIT, and ENABLE
       without an INIT since the last KEY_LOAD. Firmware must load a fresh
       random key for every KEY_LOAD.
     - ``test_mee_commands.test_key_init_enable_rules``, registers unit
       testbench
   * - 3
     - A re-encryption that writes each line as it verifies meets a bad
       line in the middle. The lines before it are already under the new
       counter while the leaf still holds the old one.
     - data loss, security hole
     - Every line of the page is verified into a page buffer before any is
       written. A failure abandons with nothing written.
     - ``test_mee_reencrypt.test_abandoned_on_ciphertext``,
       ``test_abandoned_on_tag``, ``test_abandoned_on_read_error``,
       re-encryption unit testbench
   * - 4
     - A read misses its tag block, and a younger write of the same line
       signs and merges its new tag into the tag fill. The read checks the
       old ciphertext against the new tag.
     - false integrity failure
     - A write's tag update waits until every older read of its line holds
       its tag.
     - ``test_mee_review.test_tag_miss_then_write``
   * - 5
     - A cold read that verifies one level at a time, and reads the data
       only after the leaf, takes about 2L + 130 cycles.
     - missed target
     - Masks are requested as each node arrives, from its fetched parent,
       and the data read goes out with the path fetch.
     - ``test_mee_cold_path`` (``make mee-top LONG=1``, about 90 minutes,
       not yet run to its end), and the counter cache unit testbench's cold
       path at T = 6

Review of the specification and unit design
-------------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 4 34 10 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 6
     - ENABLE is cleared with writes still waiting on counter fills, and
       KEY_LOAD runs. The writes then encrypt under the new key with the
       old tree's counters, and FLUSH writes old-tree nodes under the new
       key, so INIT later repeats their counters and nonces.
     - security hole
     - KEY_LOAD is refused unless the engine is idle, and drops both caches
       and the root. FLUSH is refused before the INIT of the loaded key.
     - ``test_mee_review2.test_key_load_refused_while_busy``,
       ``test_flush_refused_before_init``, registers unit testbench
   * - 7
     - DATA_BASE is moved by one page after INIT and ENABLE is set again.
       A new page takes the leaf of another, so an (address, counter) pair
       is used for two plaintexts.
     - security hole
     - A write to any region register or DATA_PAGES clears INIT_DONE, so
       ENABLE needs a new KEY_LOAD and INIT.
     - ``test_mee_review2.test_geometry_write_after_init``, registers
       unit testbench
   * - 8
     - The leaf bump of a re-encryption needs the leaf's parent, whose
       fetch fails, while the slot writes its lines under the new counter
       without waiting for the bump.
     - data loss
     - Every leaf request is answered. The slot writes no line before the
       bump's OK and abandons with nothing written on a failure.
     - ``test_mee_review2.test_bump_parent_read_error``, re-encryption
       unit testbench
   * - 9
     - Two slots pin leaves of one counter cache set until their bumps, and
       each bump's climb through clean ancestors needs two more pins in that
       set.
     - deadlock
     - A leaf request keeps no pin after its answer, and the bump fetches
       the leaf again if it was evicted. The page lock keeps every other
       change off the leaf.
     - ``test_mee_review2.test_two_reencryptions_one_set``
   * - 10
     - Two lines of one page overflow before the lock. Both writes wait,
       neither can get a B, so the page never drains, or two slots take the
       same page.
     - deadlock, data loss
     - A page is held by one slot and every overflowing write of it joins
       that slot. Waiting writes do not count in the drain.
     - ``test_mee_review2.test_two_overflows_in_consecutive_cycles``
   * - 11
     - A younger write of a line sends its counter request after an older
       one overflowed, and overtakes it when both replay.
     - data corruption
     - A younger write sends its counter request only after the older
       write's request answered OK or the older write ended, and waiting
       writes replay in acceptance order.
     - ``test_mee_review2.test_overflow_with_both_slots_busy``
   * - 12
     - A write's beat and B are back while its tag update still waits for a
       read's tag fill, and the page drains. The slot reads the old tag.
     - false integrity failure
     - The drain also waits for every tag answer and every write's tag
       update, and a write tracker is freed only after its tag update.
     - ``test_mee_review2.test_tag_miss_then_writes_to_overflow``
   * - 13
     - FLUSH reads an entry between an increment's read and write in the
       counter cache pipeline and clears its dirty bit, so the increment is
       lost on the next refill.
     - security hole
     - A FLUSH write-back is an access of the update pipeline, and FLUSH
       waits for the write-backs queued at its start.
     - ``test_mee_review2.test_flush_under_hot_increments``, counter cache
       unit testbench
   * - 14
     - The 6-cycle hit latency has no slack once the region decode and the
       same-line compare take a register each.
     - missed target
     - Measured at the top. The data read can go out with the counter
       lookup if the figure is missed.
     - ``test_mee_perf``
   * - 15
     - One line written continuously keeps its page locked most of the
       time, and held writes fill the write trackers that other pages need.
     - missed target
     - Measured at the top with one hot line and traffic to other pages.
     - ``test_mee_reencrypt.test_foreground_throughput``
   * - 16
     - A read behind a write that waits on an abandoned re-encryption
       returns that write's data, and a later read returns the data before
       it.
     - stale data
     - Forwarding takes a write's plaintext only after its counter
       increment succeeded.
     - ``test_mee_review2.test_forward_from_abandoned_write``

The tree cache rules were also checked in a Murphi model (see the model
document), which showed that a miss must take fill buffers for its whole
path at once and that FLUSH must leave the entries it writes clean.

Review of the layout write rule
-------------------------------

Refusing region and DATA_PAGES writes while work is in flight, and the
narrower idle that rule then needed, were reviewed in two rounds by working
firmware sequences, held responses and same-cycle cases through the
specification and the RTL, with probes in the engine's testbench.

.. list-table::
   :header-rows: 1
   :widths: 4 34 10 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 17
     - A base or DATA_PAGES is written while a FLUSH, fills, write-backs or
       INIT still run with ENABLE clear. Their DRAM addresses come from the
       live registers, so leaf write-backs land outside every region, a tag
       block lands on protected data, and INIT loops over a shorter tree.
     - data corruption
     - The region registers and DATA_PAGES take a write only while ENABLE is
       clear and the engine is idle, sampled in the wait state of the APB
       access. Other writes are ignored.
     - ``test_mee_layout_write``, the register unit's testbench
   * - 18
     - Firmware reads STATUS.IDLE set and writes the nine layout registers
       while the fabric sends accesses that the disabled engine refuses.
       Each refused access cleared idle for a few cycles, so one write was
       ignored and ENABLE accepted a mixed layout.
     - data corruption
     - The upstream unit's idle counts only trackers with work for the
       caches, the AES engine or DRAM. Lines refused at split and answers
       waiting for RREADY or BREADY do not count.
     - ``test_mee_quiet_reconfig.test_reconfigure_under_stray_traffic``,
       the upstream unit's testbench
   * - 19
     - One refused read with RREADY held low, or an AW whose W never comes,
       kept idle clear for as long as the fabric held it, so KEY_LOAD and
       layout writes were refused.
     - hang
     - As for 18.
     - ``test_mee_quiet_reconfig.test_held_response_does_not_block``
   * - 20
     - The specification did not say that only a layout write that is taken
       clears INIT_DONE, nor which FAIL_LOCK value decides a lockdown for an
       operation accepted before FAIL_LOCK changed.
     - specification text
     - Both are stated (Configuration rules, Lockdown).
     - Reading
   * - 21
     - A write refused with SLVERR or DECERR at split still became the
       newest write of its line. A later read returned its data with OKAY,
       a partial write merged it into DRAM, and after a reconfiguration a
       refused write's data showed in a line never written.
     - data corruption
     - A write refused at split is never a forwarding source or the newest
       write of its line.
     - ``test_mee_refused_write``, the upstream unit's testbench
   * - 22
     - A protected read whose data came before its keystream or tag is
       checked through the read data store, which an R beat held by RREADY
       can hold. STATUS.IDLE then stays clear while RREADY is low.
     - hang
     - The specification states it and asks firmware to let the fabric take
       the R beats of protected reads before it waits for STATUS.IDLE.
     - Not covered by a test; seen in a probe of the review
