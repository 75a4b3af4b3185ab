Formal proofs
=============

SymbiYosys proves the properties below at small sizes, where a simulation
misses a fault most easily. ``make formal`` runs every proof under
``formal/``, and a proof that fails or does not finish fails the target. Each
property is also written as a concurrent assertion in its module, so every
simulation checks it too.

Chunk allocator
---------------

Upstream tracker ordering
-------------------------

Page locks
----------

Downstream responses
--------------------
