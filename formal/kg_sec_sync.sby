[tasks]
queue2

[options]
mode prove

[engines]
abc pdr

[script]
queue2: read_slang -G QUEUE_DEPTH=2 -G FEED_GAP=6 -G DRAIN_BOUND=7 kg_build_pkg.sv kg_pkg.sv kg_csr_pkg.sv kg_stream_if.sv kg_sec_rd_if.sv kg_sync_fifo.sv kg_sec_sync_stream.sv kg_sec_sync_score.sv kg_sec_sync.sv kg_sec_sync_formal.sv --top kg_sec_sync_formal
prep -top kg_sec_sync_formal

[files]
../rtl/build/lite/kg_build_pkg.sv
../rtl/pkg/kg_pkg.sv
../rtl/pkg/kg_csr_pkg.sv
../rtl/if/kg_stream_if.sv
../rtl/if/kg_sec_rd_if.sv
../rtl/common/kg_sync_fifo.sv
../rtl/sync/kg_sec_sync_stream.sv
../rtl/sync/kg_sec_sync_score.sv
../rtl/sync/kg_sec_sync.sv
kg_sec_sync_formal.sv
