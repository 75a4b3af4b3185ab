# Chunk ownership of the allocator: every chunk of the pool in exactly one
# place, and a covered claim granted within four cycles, bounded at depth 14.
# The reach task shows that a chunk comes back from the ring within that depth.
[tasks]
chunks
reach

[options]
chunks: mode bmc
chunks: depth 14
reach: mode cover
reach: depth 14

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS --top tb_alloc_chunks imc_pkg.sv imc_fifo.sv imc_alloc_step.sv imc_alloc_count.sv imc_alloc_prefetch.sv imc_alloc_grace.sv imc_alloc_reader.sv imc_alloc_gather.sv imc_alloc_ring.sv imc_alloc.sv tb_alloc_chunks.sv
prep -top tb_alloc_chunks
# Map the small memories to flops, which the solver takes far faster than arrays
flatten
memory_map
opt -fast

[files]
../../rtl/imc_pkg.sv
../../rtl/common/imc_fifo.sv
../../rtl/alloc/imc_alloc_step.sv
../../rtl/alloc/imc_alloc_count.sv
../../rtl/alloc/imc_alloc_prefetch.sv
../../rtl/alloc/imc_alloc_grace.sv
../../rtl/alloc/imc_alloc_reader.sv
../../rtl/alloc/imc_alloc_gather.sv
../../rtl/alloc/imc_alloc_ring.sv
../../rtl/alloc/imc_alloc.sv
tb_alloc_chunks.sv
