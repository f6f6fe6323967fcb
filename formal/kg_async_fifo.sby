[tasks]
depth4
flush
flush_free

[options]
# Bound the flush proofs at 32 steps of the two clocks, since PDR does not finish them
depth4: mode prove
flush: mode bmc
flush: depth 32
flush_free: mode bmc
flush_free: depth 32
multiclock on

[engines]
depth4: abc pdr
flush: abc bmc3
flush_free: abc bmc3

[script]
depth4: read_slang -G DEPTH=4 -G WIDTH=1 kg_sync_2ff.sv kg_async_fifo.sv kg_async_fifo_formal.sv --top kg_async_fifo_formal
depth4: prep -top kg_async_fifo_formal
flush: read_slang -G DEPTH=4 -G FRESH_FLUSH=1 -G RD_EDGES_MIN=1 -G RD_EDGES_MAX=2 kg_sync_2ff.sv kg_async_fifo.sv kg_async_fifo_flush_formal.sv --top kg_async_fifo_flush_formal
flush_free: read_slang -G DEPTH=4 -G FRESH_FLUSH=0 -G RD_EDGES_MIN=1 -G RD_EDGES_MAX=2 kg_sync_2ff.sv kg_async_fifo.sv kg_async_fifo_flush_formal.sv --top kg_async_fifo_flush_formal
flush: prep -top kg_async_fifo_flush_formal
flush_free: prep -top kg_async_fifo_flush_formal

[files]
../rtl/common/kg_sync_2ff.sv
../rtl/common/kg_async_fifo.sv
kg_async_fifo_formal.sv
kg_async_fifo_flush_formal.sv
