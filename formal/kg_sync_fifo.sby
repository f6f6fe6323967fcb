[tasks]
depth3
depth4

[options]
mode prove

[engines]
abc pdr

[script]
depth3: read_slang -G DEPTH=3 kg_sync_fifo.sv kg_sync_fifo_formal.sv --top kg_sync_fifo_formal
depth4: read_slang -G DEPTH=4 kg_sync_fifo.sv kg_sync_fifo_formal.sv --top kg_sync_fifo_formal
prep -top kg_sync_fifo_formal

[files]
../rtl/common/kg_sync_fifo.sv
kg_sync_fifo_formal.sv
