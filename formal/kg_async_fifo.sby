[tasks]
depth4

[options]
mode prove
multiclock on

[engines]
abc pdr

[script]
depth4: read_slang -G DEPTH=4 -G WIDTH=1 kg_sync_2ff.sv kg_async_fifo.sv kg_async_fifo_formal.sv --top kg_async_fifo_formal
prep -top kg_async_fifo_formal

[files]
../rtl/common/kg_sync_2ff.sv
../rtl/common/kg_async_fifo.sv
kg_async_fifo_formal.sv
