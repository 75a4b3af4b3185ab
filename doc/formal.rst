Formal proofs
=============

SymbiYosys proves the properties below at small sizes, where a simulation
misses a fault most easily. ``make formal`` runs every proof under
``formal/``, and a proof that fails or does not finish fails the target. Each
property is also written as a concurrent assertion in its module, so every
simulation checks it too.

Chunk allocator
---------------

The proof in ``formal/alloc`` follows one chunk through the allocator. The
harness ``tb_alloc_chunks`` picks the tracked chunk as any index, held for the
whole run, and models the free ring in DRAM as one bit per entry that says
whether the entry holds the tracked chunk. Every other entry reads back as any
other index. The harness finds the places that hold the tracked chunk:

* the range of a POOL_ADD that has not reached it yet,
* the valid entries of the prefetch buffer, the grace list, the staged ring
  line and the gather line,
* the strobed entries of a ring write that has not been accepted,
* the ring entries from the head, less those of that write,
* the requester, after a foreground take or a claimed take.

.. list-table::
   :header-rows: 1

   * - Assertion
     - Property
   * - ``found == tracked_added_r && !twice``
     - Once a POOL_ADD that covers the chunk is accepted, the chunk is in
       exactly one place, and before that in none. So no chunk is handed out
       twice and none is lost.
   * - ``wait_r <= MAX_WAIT``
     - A claim whose need the free count covers, with FLUSH idle and no
       foreground take in the same cycle, is granted within four cycles.

The proof runs at a ring of 32 entries (two lines), a prefetch buffer of 16
entries (the smallest that takes a whole ring line), a grace list of two
entries and two ring writes in flight. It is bounded at depth 14 (``smtbmc``
with bitwuzla), which lets a chunk go from a POOL_ADD through the prefetch
buffer, a FLUSH, the gather line, a ring write and a ring read into the staged
line. The ``reach`` task covers that chunk entering the prefetch buffer again
at step 13. The bounded run takes about twelve minutes, and each step past 14
took several minutes more. No unbounded proof was reached: ``abc pdr`` on an
earlier form of this harness had not finished after 20 minutes. The property
is therefore proved only up to that depth.

Every input of the harness is free apart from these assumptions:

* The block is in reset in the first cycle and can be reset again at any time.
* The ring never answers with an error, because a failed ring access loses its
  chunks by the specification.
* A POOL_ADD covers at most 32 chunks, stays inside the chunk index space and
  never covers the tracked chunk again once it was added.
* Only a chunk that was handed out is freed, and a release never exceeds the
  claimed chunks that were not taken.
* A claim asks for one to eight chunks and holds its request until it is
  granted. RESERVE is constant and at most 40.

The same two properties are checked in every simulation by
``a_chunk_one_place`` and ``a_claim_progress`` in ``imc_alloc``. There the
followed chunk is picked at random as chunks are added, the ring is followed
through the entries the allocator wrote, and a ring error ends the watch.

Upstream tracker ordering
-------------------------

The proof in ``formal/tracker`` takes the read and write trackers with the
same-line compare between them, wired as in the upstream slave, and checks
them with the order checker ``imc_up_order_check``. The checker records, for
every new line operation, the older operations on its line that have not
finished, and it asserts the following at the tracker ports.

.. list-table::
   :header-rows: 1

   * - Assertion
     - Property
   * - ``a_write_done_in_order``
     - A write finishes only after every older write to its line.
   * - ``a_write_after_older``
     - A write enters the compressor only after every older write to its line
       has finished and every older read of its line has its data.
   * - ``a_old_line_after_writes``
     - A partial write looks up its old line only after every older write to
       the line has finished.
   * - ``a_read_after_writes``
     - A read looks up its line only after every older write to the line has
       finished.
   * - ``a_attach_newest``, ``a_forward_newest``
     - A read that forwards takes the newest older write to its line, a write
       created in the same cycle counting as older.

The proof runs at two read and two write trackers with one page bit, and the
harness limits new operations to two IDs and two lines so that they collide.
It is unbounded (``abc pdr``) and took about three and a half minutes on one core.

Every input of the harness is free apart from these assumptions, which stand
for the neighbours' protocols:

* The block is in reset in the first cycle and can be reset again at any time.
* The lookup port grants at most one of a read lookup, a write lookup and a
  direct read in a cycle, each only to a request on offer.
* The metadata cache answers each lookup and each compressor request once, in
  any order and after any delay, with any status.
* A line or an old line returns on a decompressor port only after an issued
  answer, for one operation per port, and a forward finishes only after it was
  granted.
* Wake events, the R output's state, backpressure and the error bits are free.

The checker is also instantiated in the upstream slave, so every simulation
checks the same assertions.

Page locks
----------

``formal/lock/lock.sby`` proves at the ports of ``imc_meta_cache``, with
META_ENTRIES of 8 and PAGE_BITS of 4, that a page is locked by one owner at a
time. A lock grant without the error flag never goes to a slot that holds a
lock, nor for a page that the other slot holds, until that slot unlocks. A
refused grant (``o_lock_gnt_error``) locks nothing. The proof is unbounded, by
k-induction of depth 4.

The engine is modelled as the specification allows. The block starts in
reset, an unlock names a slot that holds its lock, and a waiting unlock keeps
its slot, page and write flag until it is taken. The outputs of the entry
state, the RAMs, the placement, the field updates and the miss unit are left
free, so they can take any value in any cycle. This only adds behaviours, so
the proof holds for the real units too. It also means that the one-owner rule
rests on the lock unit alone, which never lets a slot take a page that the
other slot owns (from the pin drain to the unlock), whatever the tags say.

The harness keeps the holder of each slot and ties it to the lock slots with
invariants, which the induction needs. In simulation the same rules are the
assertions ``a_one_owner`` in ``imc_meta_lock`` and ``a_grant_held`` and
``a_refusal_not_held`` in ``imc_meta_cache``.

Downstream responses
--------------------

The proof in ``formal/dn/`` wraps the downstream master (``imc_dn_axi``) with a
quiet period of three cycles. It watches one read ID and one write ID, both
free constants, so it covers every ID at once. A reference model beside the
master records, for each watched ID, the requester that was granted it and
the requests that were sent on AR or AW and not yet answered. Addresses,
data and read contexts are held constant, because routing does not depend on
them. Resets may come in any cycle.

A response matches a request from the request's AR or AW handshake on, as
AXI4 defines it. A response that arrives while its request still waits in the
AR or AW register is unmatched, and so is one in the quiet period, which is
dropped without a report.

The requesters and the DRAM controller are constrained as follows:

* each requester presents only the IDs of its own class in the ID map,
* a read ID is not granted again while its read is open,
* a write-back is a burst of two beats with one ID, and every other write has
  one beat,
* at most six writes of one ID are open, and
* an R beat does not arrive in the cycle of its own AR handshake.

Responses are otherwise unconstrained, so a response to an ID with nothing
sent, or a second B for one write, can come in any cycle.

.. list-table::
   :header-rows: 1

   * - Task
     - Property
     - Engine
     - Concurrent assertions
   * - ``routing``
     - Every R beat and B that answers a request is routed to exactly one
       consumer, the one of the requester that was granted the ID, and a
       request's last beat or B is delivered once. Every other response is
       routed nowhere, and in the next cycle it is counted for DN_DROPPED and
       reported with ERR_STATUS bit 4 on the report port of its channel. An
       answered response is never counted as dropped, and the quiet period
       lasts exactly its three cycles.
     - k-induction, depth 12
     - ``a_r_routed``, ``a_r_owner``, ``a_r_stray``, ``a_b_routed``,
       ``a_b_owner`` and ``a_b_stray`` in ``imc_dn_axi``
   * - ``progress``
     - With MIG_SHARE held at any value, and below 8 once it is clamped, a
       foreground request that waits sees at most 2 x MIG_SHARE page-operation
       grants on its channel before its own, on reads and writes alike. This
       is the rest of one window of eight grants and the share of the next.
     - ``abc pdr``
     - ``a_fg_wait_bound`` in ``imc_dn_share``

Both tasks are unbounded proofs. The induction closes because the harness
also asserts that the master's own state for the watched IDs (the read busy
flag, the write count, the AR and AW registers and the write burst owner)
agrees with the reference. Note that the progress bound counts grants, not
cycles: fills, free-ring traffic and write-backs go first and are not bounded
by it, and MIG_SHARE 8 gives page operations every contended grant.

Error registers
---------------

The proof in ``formal/regs/`` drives the register block from a free APB
requester, which keeps each transfer stable from its setup phase to its
access phase, and from three error sources that may report in any cycle.
A reference model written from the Errors section computes ERR_STATUS and
ERR_COUNT, including writes to either register in the cycle of a report,
writes that take the whole word whatever their strobes, and saturation.
ERR_ADDR is checked to hold the address of one of the reports of a cycle that
found ERR_STATUS clear, or cleared to 0 by a write, and to stay unchanged
otherwise.

.. list-table::
   :header-rows: 1

   * - Property
     - Engine
     - Concurrent assertions
   * - ERR_STATUS and ERR_COUNT equal the reference in every cycle, so no
       report is lost, and ERR_ADDR follows the first-report rule
     - k-induction, depth 8
     - ``a_err_counted``, ``a_err_bits``, ``a_err_addr_first`` and
       ``a_err_recorded`` in ``imc_regs``
