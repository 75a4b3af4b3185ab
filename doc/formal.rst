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
other index. The chunk can be in these places:

* the range of a POOL_ADD that has not reached it yet,
* the valid entries of the prefetch buffer, the grace list, the staged ring
  line and the gather line,
* the strobed entries of a ring write that has not been accepted,
* the ring entries from the head, less those of that write,
* the requester, after a foreground take or a claimed take.

Beside the search of every place, the harness keeps the place of the tracked
chunk (``place_r`` and ``index_r``) and moves it with the allocator's own
selects: a pop at the read pointer, a push at the write pointer, a staged
entry at the staged position, a gather entry at the newest slot, a ring read
over the head line. The induction then checks one slot for the chunk and every
other slot for its absence, and need not search for it.

The proof is unbounded, by k-induction (``smtbmc`` with bitwuzla), and it is
split into tasks that meet at a contract. The ``structure`` task proves the
invariants of the first table below. The ``chunks`` and ``claims`` tasks take
the same invariants as assumptions in every cycle and prove the properties of
the second table. The invariants hold in every reachable state of the harness,
so assuming them only removes states that cannot be reached, and the results
of both tasks hold for the allocator. The ``reach`` task runs under the same
assumptions. It covers a chunk that goes from a POOL_ADD through the prefetch
buffer, a FLUSH, the gather line, a ring write and a ring read back into the
prefetch buffer at step 13, and a covered claim that waits a cycle and is then
granted, which shows that the assumptions leave both paths open.

.. list-table:: Invariants proved by the ``structure`` task
   :header-rows: 1

   * - Invariant
     - Concurrent assertion
   * - The prefetch buffer holds at most its depth, and its write pointer is
       its read pointer plus its count.
     - ``a_count_in_depth``, ``a_write_behind_read`` in
       ``imc_alloc_prefetch``
   * - The grace list holds at most its depth, and its pointers differ by its
       count.
     - ``a_list_in_depth``, ``a_list_pointers`` in ``imc_alloc_grace``
   * - The gather line ends within the tail line, whose room is the rest of
       that line.
     - ``a_gather_in_room``, ``a_gather_room`` in ``imc_alloc_gather``
   * - Every queued ring write has one to 16 entries within one line, the
       queue pointers differ by its count, and the W beat carries the newest
       queued write with its strobes and line.
     - ``a_write_queue_pointers``, ``a_write_queue_lines``, ``a_w_newest`` in
       ``imc_alloc_gather``
   * - The queued writes follow each other and end at the tail, their entries
       are the unacknowledged count, and they are among the ring entries.
     - ``a_writes_end_at_tail`` in ``imc_alloc``
   * - Head and tail lie in the ring, and the ring entries from the head,
       with the late count step added, end at the tail.
     - ``a_positions_in_ring``, ``a_live_ends_at_tail`` in
       ``imc_alloc_ring``
   * - The late ring count is never high while no drop is on its way, so a
       read sees at most the entries that are acknowledged.
     - ``a_step_late_low``, ``a_unacked_in_ring``, ``a_ring_copies`` in
       ``imc_alloc_ring``
   * - Without a failed ring write there is no lost span and no loss owed.
     - ``a_no_loss_without_failure`` in ``imc_alloc_ring``
   * - A ring read in flight covers one to 16 acknowledged entries from the
       head, within the head line, with no staged entry left and its request
       still open or sent.
     - ``a_ar_while_busy``, ``a_read_in_head_line`` in ``imc_alloc_reader``,
       ``a_read_acknowledged`` in ``imc_alloc``
   * - The staged entries end within their line.
     - ``a_stage_in_line`` in ``imc_alloc_reader``
   * - The pool, with a running POOL_ADD, fits the ring, and the running
       addition has chunks left inside the chunk index space.
     - ``a_pool_in_ring``, ``a_add_left`` in ``imc_alloc``
   * - The prefetch buffer, staged line, gather line, ring, grace list and the
       chunks handed out together hold the pool.
     - ``a_buffered_count``, ``a_free_plus_allocated`` in ``imc_alloc``

The ``structure`` task also proves invariants that belong to the harness
rather than to the RTL, so they have no assertion there. The DRAM model
answers the read in flight, at the head line, and acknowledges only the queued
writes. The configuration copies hold the harness's ring size and base. The
late ring count step lies within one line either way, which holds only because
no ring access fails. The chunks handed out and not freed cover the tracked
chunk while the requester holds it.

.. list-table:: Properties proved by the ``chunks`` and ``claims`` tasks
   :header-rows: 1

   * - Assertion
     - Property
   * - ``found == tracked_added_r && !twice``
     - Once a POOL_ADD that covers the chunk is accepted, the chunk is in
       exactly one place, and before that in none. So no chunk is handed out
       twice and none is lost.
   * - ``at_place``, ``!elsewhere``
     - The place kept by the harness holds the chunk, and no other place
       does.
   * - ``wait_r <= MAX_WAIT`` (``claims`` task)
     - A claim whose need the free count covers, with FLUSH idle and no
       foreground take in the same cycle, is granted within four cycles.

.. list-table:: Run of ``make formal-alloc``
   :header-rows: 1

   * - Task
     - Mode
     - Depth
     - Time
   * - ``structure``
     - prove, k-induction
     - 1
     - 94 s
   * - ``chunks``
     - prove, k-induction
     - 1
     - 114 s
   * - ``claims``
     - prove, k-induction
     - 6
     - 22 s
   * - ``reach``
     - cover
     - 14
     - 107 s

The four tasks run side by side, and ``make formal-alloc`` took 1 min 57 s on
a loaded machine. Its runs took from 52 s to about two and a half minutes with
the load, and ``make formal`` ran all five proofs in 5 min 10 s.

The proof runs at a ring of 32 entries (two lines), a prefetch buffer of 16
entries (the smallest that takes a whole ring line), a grace list of two
entries and two ring writes in flight. Every sum in the invariants is taken in
eight bits once their high bits are shown to be zero, because 32-bit sums made
the same induction run for more than ten minutes without an answer.

Every input of the harness is free apart from these assumptions:

* The block is in reset in the first cycle and can be reset again at any time.
* The ring never answers with an error, because a failed ring access loses its
  chunks by the specification.
* A POOL_ADD stays inside the chunk index space and never covers the tracked
  chunk again once it was added. Its size is free, and a POOL_ADD that would
  overfill the ring is refused by the allocator.
* Only a chunk that was handed out is freed. For the tracked chunk this is
  followed exactly, and for the others by count, so a free of another chunk
  needs a chunk other than the tracked one handed out and not yet freed.
* A release never exceeds the claimed chunks that were not taken.
* A claim asks for one to eight chunks and holds its request until it is
  granted. RESERVE is constant and at most 40.

The chunk and claim properties are checked in every simulation by
``a_chunk_one_place`` and ``a_claim_progress`` in ``imc_alloc``. There the followed chunk is picked at random as chunks are
added, the ring is followed through the entries the allocator wrote, and a
ring error ends the watch. The invariants are checked by the assertions named
in the first table.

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
flag, the write count, the AR register and the read queue in front of it, the
AW register and the write burst owner) agrees with the reference. Note that the progress bound counts grants, not
cycles: fills, free-ring traffic and write-backs go first and are not bounded
by it, and MIG_SHARE 8 gives page operations every contended grant.

Error registers
---------------

The proof in ``formal/regs/`` drives the register block from a free APB
requester, which keeps each transfer stable from its setup phase to its
access phase, and from three error sources that may report in any cycle.
The block registers the reports at its inputs, so the reference takes each
report a cycle after it arrives. A reference model written from the Errors
section computes ERR_STATUS and ERR_COUNT, including writes to either register
in the cycle a report reaches them, writes that take the whole word whatever
their strobes, and saturation.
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

Encryption engine
-----------------

The encryption engine has two proofs, run by ``make formal`` with the
controller's proofs or alone by ``make formal-mee_gf`` and
``make formal-mee_pins``.

GF(2^64) product
~~~~~~~~~~~~~~~~

The proof in ``formal/mee_gf`` checks ``imc_mee_hash_gf_mul`` at its full
width against the shift-and-add definition of the product. For each bit of b,
the reference adds a to the result if the bit is set, and then multiplies a by
x, reducing it by x^64 + x^4 + x^3 + x + 1. The multiplier is combinational,
so the product is compared with the reference of the same inputs. Both inputs
are free.

A SAT solver cannot show the 64-bit equivalence directly, because the
multiplier sums partial products by their diagonals and reduces them at the
end, whereas the reference reduces every shift. The harness therefore also
multiplies a by the low bits of b alone (the bits below j, for every j from 0
to 63), with one more copy of the multiplier for each. The proof is split into
two tasks that meet at these steps:

* ``steps`` proves that the product by no bits of b is zero, and that bit j of
  b changes the product exactly as it changes the reference, that is, the
  product and the reference taken over the bits below j + 1 differ by as much
  as over the bits below j. Before the PDR run, a SAT sweep (``&fraig``) merges
  the nodes that the copies share, which leaves each step small. The sweep is
  slow when a step does not hold, so a plain ``abc pdr`` runs beside it and
  finds the counterexample of a faulty multiplier in about a second.
* ``product`` takes the 65 steps as assumptions, cuts the multiplier's own
  logic away (``cutpoint``) and proves that the product equals the reference.
  The steps hold for every input, as ``steps`` shows, so assuming them only
  removes values of the low products that the multipliers never give.

.. list-table:: Run of ``make formal-mee_gf``
   :header-rows: 1

   * - Task
     - Mode
     - Engine
     - Time
   * - ``steps``
     - prove
     - ``abc pdr`` after ``&fraig``, beside ``abc pdr``
     - 53 s
   * - ``product``
     - prove
     - ``abc pdr``
     - 13 s

Most of the time of ``steps`` goes to reading and converting the 65
multipliers, and the solver itself takes about 10 s. Both tasks run side by
side. The product is also checked in every simulation by ``a_reference`` in
``imc_mee_hash_gf_mul``, which has no clock, so it is a deferred assertion
like ``a_identity`` and ``a_zero`` beside it.

With the x^3 tap left out of the multiplier's reduction, ``steps`` fails in
50 s.

Counter cache pins
~~~~~~~~~~~~~~~~~~

The proof in ``formal/mee_pins`` shows that no set of the counter cache ever
has all four of its ways pinned, which is rule 4 of the tree cache in the
design document. It runs at the smallest build, with ENTRIES of 64 (16 sets)
and two MSHRs.

The whole cache was too large for the PDR run, which had not converged after
six minutes, so the proof is composed at the interface between the pipeline
(``imc_mee_ctr_pipe``) and the module that holds the pins
(``imc_mee_ctr_tags``). A pin is counted for a row that a walk has pinned
(``walk_pin_r``). A leaf request of a re-encryption keeps no pin. The pin
grant contract has these parts:

* The decision stage holds the set that the tag read took in the cycle before,
  and is valid exactly when that read was.
* A walk pin names a row of that set, in a valid cycle, and is granted only
  when the row is already pinned or the set's registered pinned ways
  (``o_way_pinned``) number fewer than three.

.. list-table:: Tasks of ``formal/mee_pins``
   :header-rows: 1

   * - Task
     - Property
     - Concurrent assertions
   * - ``tags``
     - With every input of ``imc_mee_ctr_tags`` free apart from the contract,
       no set has all four ways pinned.
     - ``a_pin_limit`` in ``imc_mee_ctr_tags``
   * - ``grant``
     - With every input of ``imc_mee_ctr_pipe`` free, the pin requests that it
       makes of its tags keep the contract.
     - ``a_set_staged``, ``a_pin_grant`` in ``imc_mee_ctr_pipe``

The contract is the only thing that ``tags`` assumes, and ``grant`` proves it
for the pipeline, so together they prove the limit for the cache. The inputs
of the pipeline, which come from the walks, the MSHRs, the write-back queue
and FLUSH, are left free in ``grant``. This covers every request, AES answer,
read answer and B that the cache can receive, in any order, and needs no
assumption on those channels. Both tasks run ``abc pdr`` and are unbounded.

.. list-table:: Run of ``make formal-mee_pins``
   :header-rows: 1

   * - Task
     - Mode
     - Time
   * - ``tags``
     - prove, ``abc pdr``
     - 22 s
   * - ``grant``
     - prove, ``abc pdr``
     - 7 s

``tags`` fails when the tag read stops forwarding a walk pin made in the same
cycle, because two pins to one set on consecutive cycles then both see two
pinned ways. ``grant`` fails when the pipeline grants a pin without its limit
check.

``make formal-mee_gf formal-mee_pins`` took 1 min 19 s on a loaded machine,
and 2 min 30 s in another run under a heavier load.
