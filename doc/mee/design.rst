Memory encryption engine design
===============================

This document describes how the engine is built: its units, the channels
between them and the rules each unit keeps. What can be seen at the ports is
in the interface specification. The types named here are in ``imc_mee_pkg``,
and the wiring is in ``imc_mee_top``.

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Top module
     - Job
   * - Upstream slave and line trackers
     - ``imc_mee_up_axi``
     - Splits bursts into line operations, decodes regions, keeps same-line
       order, forwards merged plaintext, runs read-modify-write, decrypts,
       checks data tags, encrypts, returns R and B in AXI order per ID
   * - Counter cache and tree walker
     - ``imc_mee_ctr_cache``
     - Leaf blocks and internal nodes, 4-way, 16 MSHRs, write-back queue,
       path fetch and top-down acceptance, the root
   * - Tag cache
     - ``imc_mee_tag_cache``
     - Tag blocks, 4-way, 8 MSHRs, write-back queue
   * - AES engine
     - ``imc_mee_aes_engine``
     - Key expansion, H and its powers, one request of five blocks per cycle
   * - Tag units
     - ``imc_mee_hash_verify``, ``imc_mee_hash_sign``
     - PolyHash of every read beat and every written beat, inside the
       downstream master
   * - Re-encryption and INIT engine
     - ``imc_mee_rekey_engine``
     - Page re-encryption in two slots, INIT, FLUSH sequencing
   * - Downstream master
     - ``imc_mee_dn_axi``
     - Arbitration with REKEY_SHARE, AXI IDs, response routing
   * - Registers
     - ``imc_mee_regs``
     - APB, configuration, commands, errors, counters, root window, lockdown

Channels
--------

Every request channel is a valid and ready handshake with a packed struct.
Every response channel is a valid strobe with a struct and no ready: the
receiver always takes it. A broadcast response carries its source, and each
unit takes only its own.

Counter requests
~~~~~~~~~~~~~~~~

The upstream unit sends ``ctr_req_t`` with the operation, CTR_LOOKUP or
CTR_INC, the region page and the line in the page.

* A CTR_LOOKUP that hits answers CTR_OK with the counter. One that misses
  answers CTR_MISS at once, so that the data read can go out, and later
  exactly one final answer: CTR_OK once the leaf block is accepted,
  CTR_FAIL_TAG when a node of its path failed, or CTR_FAIL_READ on a
  downstream error of its fill.
* A CTR_INC answers once: CTR_OK with the new counter after the increment,
  CTR_OVERFLOW when the minor was 63 (nothing changes), or a failure.
* Requests to one leaf take effect in acceptance order. A CTR_LOOKUP accepted
  after a CTR_INC of its line sees the new value.

The re-encryption engine uses its own port (``ctr_leaf_req_t``), and every
request on it is answered once with ``ctr_leaf_rsp_t``. CTR_LEAF_GET fetches
and verifies the page's leaf and answers with its body, or with a failure. It
keeps no pin after its answer, because the page lock already keeps every
other change off the leaf. CTR_LEAF_BUMP fetches the leaf again if it was
evicted, sets it to major + 1 with every minor 0 as a change under rule 2,
and answers CTR_OK, or a failure with the leaf unchanged. The slot writes no
line before the OK, and abandons with nothing written on a failure.
CTR_LEAF_DROP answers CTR_OK and changes nothing.

Tag requests
~~~~~~~~~~~~

TAG_READ answers with the line's tag, at once on a hit and after the fill on a
miss, or TAG_FAIL_READ on a downstream error of the fill. TAG_WRITE has no
answer. A write to a missing block allocates it and merges into its fill.
Requests to one block take effect in acceptance order. The upstream unit sends
a line's TAG_READ no earlier than the acceptance of its CTR_LOOKUP, and its
TAG_WRITE only once every older read of that line holds its tag, took
forwarded data, or has ended. A write tracker is freed only after its
TAG_WRITE has been accepted.

AES requests
~~~~~~~~~~~~

The engine takes one request per cycle from its three sources, and answers it
exactly ``AES_LAT`` cycles later with the source and the requester's tag. An
AES_DATA request carries the DRAM line address in ``where`` and
{2'b0, major, minor} in ``nonce``, and gets the line's keystream, already in
bus byte order, and its data tag mask. An AES_NODE request carries the level,
the node index in ``where`` and {16'b0, parent counter} in ``nonce``, and
gets the node tag mask only. Ready is low while a KEY_LOAD runs.

Downstream reads
~~~~~~~~~~~~~~~~

A source sends ``dn_rd_req_t`` with its tag, the kind and a line address. The
downstream master answers each read once with ``dn_rd_rsp_t``: the beat, its
PolyHash (P_8 of the beat for DN_DATA, P_7 of its body for DN_NODE, zero
otherwise) and an error flag for any RRESP but OKAY. ``dn_early_t`` names the
same source and tag exactly ``RD_EARLY`` cycles before the answer, so that a
source can read its RAMs ahead. Answers come in any order.

Downstream writes
~~~~~~~~~~~~~~~~~

A source sends ``dn_wr_req_t`` with its tag, kind, address, beat, strobes
and mask. A DN_NODE beat is written with P_7(body) XOR mask in bits 511:448.
A DN_DATA beat is written as given, and ``dn_sig_t`` returns its data tag,
P_8(beat) XOR mask, before its B and in the order the writes were accepted. Only DN_PLAIN writes use the strobes. Each
write gets exactly one ``dn_b_t``. Writes of one source to one address leave
in acceptance order, with AWID set to bits 13:6 of the address. After
lockdown, a write that has not left is answered with an error B at once.

Re-encryption handshakes
~~~~~~~~~~~~~~~~~~~~~~~~

A write whose CTR_INC answered CTR_OVERFLOW sends ``rekey_req_t`` and waits.
A request for a page that a slot already holds joins that slot. A slot that
takes a page drives ``rekey_lock_t``. From the next cycle the upstream unit
holds every new operation to that page before its counter request, and raises
its drained bit once every operation of the page that sent its counter request
has its data, its tag answer and its B, and every write of the page has sent
its TAG_WRITE. Writes waiting on an overflow do not count. The slot ends with
``rekey_done_t``, which names the page and drops the lock. The writes that
wait on the page then send CTR_INC again in acceptance order when it
succeeded, or end with SLVERR when it failed, and the held operations go on.

A younger write of a line sends its CTR_INC only after the older write's
CTR_INC of that line answered CTR_OK or the older write ended, so an
overflowed write keeps its place. A read or partial write takes forwarded
plaintext only from a write whose CTR_INC answered CTR_OK.

Commands, reports and idle
~~~~~~~~~~~~~~~~~~~~~~~~~~

``i_init_clear`` drops every cache entry and queued write-back without a
write-back and clears the root. It comes at INIT and at KEY_LOAD, only while
the engine is disabled and idle. A FLUSH start pulse is answered by one done
pulse, with the error flag, once every entry dirty at the start, and every
write-back queued at the start, has been written and has its B. A FLUSH
write-back goes through the update pipeline like any other access, so it is
ordered with the increments and bypasses of its entry, takes the body and
clears dirty in one step. Each unit has a read-side and a
write-side ``err_rpt_t`` port and raises at most one report on each per
cycle. The registers set ``cfg.lockdown`` in the cycle after a DATA_TAG or
NODE_TAG report when FAIL_LOCK is set. Each unit's idle output is high when
it holds no request, operation, fill or write-back. The upstream unit counts
only trackers that still have work for the caches, the AES engine or DRAM,
its issue and data stages, and its burst splitters while enabled and not
locked down, so lines answered with an error at split and answers that wait
only for RREADY or BREADY leave it idle. The registers sample the engine's
idle in the wait state of an APB access.

Tag unit ports
~~~~~~~~~~~~~~

The downstream master instantiates one verify unit on the read data and one
sign unit on the write data. Both take one beat per cycle, never stall, and
answer ``HASH_LAT`` cycles later, so the downstream master reserves room for
their output before it feeds them. ``USER_W`` carries the master's own
routing bits through.

.. list-table::
   :header-rows: 1

   * - Module
     - Inputs
     - Outputs
   * - ``imc_mee_hash_verify #(USER_W)``
     - ``i_clk``, ``i_rst_n``, ``i_hash_pow``, ``i_valid``, ``i_kind``
       (``dn_kind_e``), ``i_data``, ``i_user``
     - ``o_valid``, ``o_data``, ``o_hash`` (P_8, P_7 or zero by kind),
       ``o_user``
   * - ``imc_mee_hash_sign #(USER_W)``
     - ``i_clk``, ``i_rst_n``, ``i_hash_pow``, ``i_valid``, ``i_kind``,
       ``i_data``, ``i_mask``, ``i_user``
     - ``o_valid``, ``o_data`` (a node's tag placed in bits 511:448),
       ``o_mac`` (P_8 XOR mask for DN_DATA), ``o_user``

``i_hash_pow[i]`` is H to the power i + 1. Both use ``imc_mee_hash_poly``,
which evaluates P_7 or P_8 from the powers with eight ``imc_mee_hash_gf_mul``
products and a reduction.

Latencies
---------

.. list-table::
   :header-rows: 1

   * - Constant
     - Value
     - Meaning
   * - ``AES_LAT``
     - 16
     - AES request to answer
   * - ``HASH_LAT``
     - 3
     - Tag unit input to output
   * - ``RD_EARLY``
     - 2
     - Early notice to read answer

Tree cache rules
----------------

Cached nodes are trusted, and each holds a nonce, which always equals the
counter that its parent holds for it, in the cache or in DRAM.

1. A fill verifies the node under its parent's counter, and installs it clean
   with that counter as its nonce.
2. The first change to a clean node first increments its parent's counter for
   it, and the node takes the new value as its nonce and becomes dirty. A
   clean parent goes through this step too, up to the first dirty ancestor or
   the root. Missing parents are fetched and verified first.
3. A dirty node is written back with its tag under its own nonce, with no
   parent access. A clean node is dropped.
4. An entry is pinned only while a step of a walk or an update uses it, and at
   most three of a set's four ways are pinned at once, so every fill finds a
   victim. The write-back queue drains without waiting for any fill.
5. A fill of a node or tag block whose write-back is queued or waits for its
   B takes the queued copy or waits for the B.

Two further rules follow from the tree cache model (see the model document).
A miss takes fill buffers for its whole missing path at once, or waits for
them, so buffers never all hold nodes whose parents cannot be fetched. A fill
takes its parent's counter when it starts, from the cache, a queued
write-back or the root, or from its parent as that is accepted, and keeps it,
so the parent need not stay cached until the child arrives. FLUSH leaves each
entry it writes back clean, so the entry's next change goes through rule 2.

A fill buffer and a write-back slot work out the DRAM address of their node
when they take it, and keep it. This holds because the region registers and
DATA_PAGES change only while STATUS.IDLE is set, when the counter cache holds
no fill or write-back.
