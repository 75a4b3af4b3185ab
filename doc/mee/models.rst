Tree cache model
================

A Murphi model checks the tree cache rules of the encryption engine's counter
cache before and beside its RTL. It models the messages between the tree
walks, the cache, its fill buffers, the write-back queue and DRAM, at the
smallest size at which two walks collide. You run it with ``make model``,
which is not part of CI, and ``make -C model counterexamples`` replays the
counterexample of each rule.

Model
-----

The model (``model/imc_mee_tree.m``) has a tree of one or two level-1 nodes,
each over two leaf blocks, whose counters sit in a root on chip. A leaf block
stands for its 64 minor counters with one counter. The cache has one set of
two ways, two fill buffers and a write-back queue of one entry. Counters are
bounded at 2, and a run makes at most three changes and one FLUSH
write-back, so the state space is finite.

Two walks run at once. A read walk needs its leaf block verified in the
cache. A change walk increments its leaf's counter, and applies rule 2 on the
way. A fill reads DRAM at any time after it is issued, and the write-back
queue drains in order, each entry landing in DRAM before its B. A clean
unpinned node can be dropped, and a dirty unpinned one queued for write-back,
at any time.

.. list-table:: Properties
   :header-rows: 1

   * - Property
     - Check
   * - Nonce
     - Every cached node's nonce equals the counter its parent holds for it,
       in the cache, the write-back queue or DRAM, and every node's newest
       image verifies under its parent's newest counter.
   * - Freshness
     - A node is never written to DRAM with two different bodies under one
       nonce, so no older image of a node verifies again.
   * - No false failure
     - A fill of a node that nobody tampered with always verifies.
   * - Fill buffers
     - The counter a waiting fill will verify against stays equal to its
       parent's counter.
   * - Deadlock
     - Every state can make a step.

.. list-table:: Configurations
   :header-rows: 1

   * - Run
     - Tree
     - States
     - Time
   * - ``imc_mee_tree``
     - one level-1 node, two leaf blocks, three changes
     - 0.39 million
     - 3 to 20 seconds
   * - ``imc_mee_tree_two_tops``
     - two level-1 nodes, four leaf blocks, two changes, counters bounded
       at 1, no FLUSH
     - 1.6 million
     - 2 to 3 minutes

The figures are from ``make model`` on a loaded machine. The two-tops run
with counters bounded at 2 did not finish within five minutes, so it is cut
down as the table shows.

What the model decided
----------------------

Each rule below can be turned off, and the checker then finds the error in
the right-hand column. The design keeps every one of them.

.. list-table::
   :header-rows: 1

   * - Rule
     - Without it
   * - Rule 2, parent first
     - A clean leaf changes under its old nonce, and its older image in DRAM
       carries the same nonce, so it replays.
   * - Rule 5, a fill waits for a queued write-back
     - A fill reads the older image from DRAM while the newer one is queued,
       and fails verification without any tampering.
   * - Rule 4, the pin limit
     - Two change walks pin both ways of a set, and neither parent can be
       installed: deadlock.
   * - FLUSH leaves a written-back entry clean
     - A dirty entry written back by FLUSH and changed again is written
       later with a new body under the same nonce, so the FLUSH image
       replays.
   * - A miss takes fill buffers for its whole missing path at once
     - Every fill buffer holds a leaf whose parent is missing, and no buffer
       is left for a parent: deadlock.

Writing the model settled two points that the plan left open, and the design
document states them. A fill takes its parent's counter when it starts, from
the cache, a queued write-back or the root, or, when the parent is fetched on
the same path, from the parent as it is accepted. That counter stays valid
while the fill waits, because a parent's counter for a child changes only
through rule 2, which needs the child in the cache. The parent therefore
need not stay cached until the child arrives.

What the model leaves out
-------------------------

The model has no data lines, tags or re-encryption, a single set, and leaf
blocks with one counter. Tampering is not modelled, because a tampered node
fails verification by construction of the tag. Counters stop at 2, so a walk
that would pass the bound gives up. Read errors, lockdown and INIT are left
to simulation.
