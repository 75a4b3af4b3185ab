# Chunk ownership and claim progress of the allocator, unbounded. The structure
# task proves the invariants of the buffers, ring pointers and counts. The
# chunks and claims tasks take them as assumptions and prove that the tracked
# chunk is in exactly one place and that a covered claim is granted within four
# cycles. The reach task shows both paths open under those assumptions.
[tasks]
structure
chunks
claims
reach

[options]
structure: mode prove
structure: depth 1
chunks: mode prove
chunks: depth 1
claims: mode prove
claims: depth 6
reach: mode cover
reach: depth 14

[engines]
smtbmc bitwuzla

[script]
structure: read_slang -D SYNTHESIS -D SKIP_CHUNKS --top tb_alloc_chunks imc_pkg.sv imc_fifo.sv imc_alloc_step.sv imc_alloc_count.sv imc_alloc_prefetch.sv imc_alloc_grace.sv imc_alloc_reader.sv imc_alloc_gather.sv imc_alloc_ring.sv imc_alloc.sv tb_alloc_chunks.sv
chunks: read_slang -D SYNTHESIS -D ASSUME_STRUCTURE --top tb_alloc_chunks imc_pkg.sv imc_fifo.sv imc_alloc_step.sv imc_alloc_count.sv imc_alloc_prefetch.sv imc_alloc_grace.sv imc_alloc_reader.sv imc_alloc_gather.sv imc_alloc_ring.sv imc_alloc.sv tb_alloc_chunks.sv
claims: read_slang -D SYNTHESIS -D SKIP_CHUNKS -D ASSUME_STRUCTURE -D CLAIM_WAIT --top tb_alloc_chunks imc_pkg.sv imc_fifo.sv imc_alloc_step.sv imc_alloc_count.sv imc_alloc_prefetch.sv imc_alloc_grace.sv imc_alloc_reader.sv imc_alloc_gather.sv imc_alloc_ring.sv imc_alloc.sv tb_alloc_chunks.sv
reach: read_slang -D SYNTHESIS -D ASSUME_STRUCTURE --top tb_alloc_chunks imc_pkg.sv imc_fifo.sv imc_alloc_step.sv imc_alloc_count.sv imc_alloc_prefetch.sv imc_alloc_grace.sv imc_alloc_reader.sv imc_alloc_gather.sv imc_alloc_ring.sv imc_alloc.sv tb_alloc_chunks.sv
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
