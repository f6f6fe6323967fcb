[tasks]
depth4
flush

[options]
mode prove
depth4: multiclock on

[engines]
abc pdr

[script]
depth4: read_slang -G DEPTH=4 -G WIDTH=1 kg_sync_2ff.sv kg_async_fifo.sv kg_async_fifo_formal.sv --top kg_async_fifo_formal
depth4: prep -top kg_async_fifo_formal
# Read kg_sync_2ff_skew.sv in place of the synchronizer, whose module of the same name may take
# each bit one edge late
flush: read_slang -G DEPTH=4 -G RD_EDGES_MIN=6 -G RD_EDGES_MAX=10 -G READ_EDGES=2 kg_sync_2ff_skew.sv kg_async_fifo.sv kg_async_fifo_flush_formal.sv --top kg_async_fifo_flush_formal
# Choose the late bits of both synchronizer words freely on every edge
flush: cutpoint kg_async_fifo_flush_formal/w:u_fifo.u_sync_to_read.late kg_async_fifo_flush_formal/w:u_fifo.u_sync_to_write.late
flush: select -assert-count 2 t:$anyseq
flush: prep -top kg_async_fifo_flush_formal
# Make each gated clock of the flush harness an enable of the global clock, and leave each settling
# flag to the harness, which allows it only after enough write edges since the side's reset
flush: flatten
flush: formalff -declockgate
flush: opt_expr -mux_undef
flush: opt_clean
flush: select -assert-none t:$dlatch
flush: cutpoint kg_async_fifo_flush_formal/w:u_fifo.rd_settled kg_async_fifo_flush_formal/w:u_fifo.wr_settled

[files]
../rtl/common/kg_sync_2ff.sv
../rtl/common/kg_async_fifo.sv
kg_sync_2ff_skew.sv
kg_async_fifo_formal.sv
kg_async_fifo_flush_formal.sv
