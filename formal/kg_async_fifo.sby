[tasks]
depth4
flush events
flush_reach events

[options]
depth4: mode prove
flush: mode prove
flush_reach: mode cover
flush_reach: depth 40
depth4: multiclock on

[engines]
depth4: abc pdr
flush: abc pdr
flush_reach: smtbmc yices

[script]
depth4: read_slang -G DEPTH=4 -G WIDTH=1 kg_sync_2ff.sv kg_async_fifo.sv kg_async_fifo_formal.sv --top kg_async_fifo_formal
depth4: prep -top kg_async_fifo_formal
# Read kg_sync_2ff_skew.sv in place of the synchronizer, whose module of the same name may take
# each bit one edge late
flush: read_slang -G DEPTH=4 -G RD_EDGES_MIN=6 -G RD_EDGES_MAX=10 -G READ_EDGES=2 kg_sync_2ff_skew.sv kg_async_fifo.sv kg_async_fifo_flush_formal.sv --top kg_async_fifo_flush_formal
flush_reach: read_slang -G DEPTH=4 -G RD_EDGES_MIN=6 -G RD_EDGES_MAX=10 -G READ_EDGES=2 -G CHECK_REACH=1 kg_sync_2ff_skew.sv kg_async_fifo.sv kg_async_fifo_flush_formal.sv --top kg_async_fifo_flush_formal
# Choose the late bits of both synchronizer words freely on every edge
events: cutpoint kg_async_fifo_flush_formal/w:u_fifo.u_sync_to_read.late kg_async_fifo_flush_formal/w:u_fifo.u_sync_to_write.late
events: select -assert-count 2 t:$anyseq
events: prep -top kg_async_fifo_flush_formal
# Make each gated clock of the flush harness an enable of the global clock, and leave each settling
# flag and each synchronizer's word of the previous edge to the harness
events: flatten
events: formalff -declockgate
events: opt_expr -mux_undef
events: opt_clean
events: select -assert-none t:$dlatch
events: cutpoint kg_async_fifo_flush_formal/w:u_fifo.rd_settled kg_async_fifo_flush_formal/w:u_fifo.wr_settled
events: cutpoint kg_async_fifo_flush_formal/w:u_fifo.u_sync_to_write.d_before kg_async_fifo_flush_formal/w:u_fifo.u_sync_to_read.d_before

[files]
../rtl/common/kg_sync_2ff.sv
../rtl/common/kg_async_fifo.sv
kg_sync_2ff_skew.sv
kg_async_fifo_formal.sv
kg_async_fifo_flush_formal.sv
