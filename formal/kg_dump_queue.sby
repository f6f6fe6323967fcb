[tasks]
counts
order
reach

[options]
counts: mode prove
order: mode prove
reach: mode cover
reach: depth 8

[engines]
counts: abc pdr
order: abc pdr
reach: smtbmc yices

[script]
counts: read_slang -G LANE_DEPTH=2 -G BATCH_DEPTH=2 -G CHECK_ORDER=0 kg_build_pkg.sv kg_pkg.sv kg_sync_fifo.sv kg_dump_queue.sv kg_dump_queue_formal.sv --top kg_dump_queue_formal
order: read_slang -G LANE_DEPTH=2 -G BATCH_DEPTH=2 -G CHECK_ORDER=1 kg_build_pkg.sv kg_pkg.sv kg_sync_fifo.sv kg_dump_queue.sv kg_dump_queue_formal.sv --top kg_dump_queue_formal
reach: read_slang -G LANE_DEPTH=2 -G BATCH_DEPTH=2 -G CHECK_ORDER=1 -G CHECK_REACH=1 kg_build_pkg.sv kg_pkg.sv kg_sync_fifo.sv kg_dump_queue.sv kg_dump_queue_formal.sv --top kg_dump_queue_formal
prep -top kg_dump_queue_formal

[files]
../rtl/build/lite/kg_build_pkg.sv
../rtl/pkg/kg_pkg.sv
../rtl/common/kg_sync_fifo.sv
../rtl/lane/kg_dump_queue.sv
kg_dump_queue_formal.sv
