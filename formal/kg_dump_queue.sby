[tasks]
order
order_survey
reach

[options]
order: mode prove
order: depth 1
order_survey: mode prove
order_survey: depth 1
reach: mode cover
reach: depth 8

[engines]
order: smtbmc bitwuzla
order_survey: smtbmc bitwuzla
reach: smtbmc yices

[script]
order: read_slang -G LANE_DEPTH=16 -G BATCH_DEPTH=4 -G CHECK_ORDER=1 kg_build_pkg.sv kg_pkg.sv kg_sync_fifo.sv kg_dump_queue.sv kg_dump_queue_formal.sv --top kg_dump_queue_formal
order_survey: read_slang -G LANE_DEPTH=16 -G BATCH_DEPTH=4 -G CHECK_ORDER=1 kg_build_survey_pkg.sv kg_pkg.sv kg_sync_fifo.sv kg_dump_queue.sv kg_dump_queue_formal.sv --top kg_dump_queue_formal
reach: read_slang -G LANE_DEPTH=2 -G BATCH_DEPTH=2 -G CHECK_ORDER=1 -G CHECK_REACH=1 kg_build_pkg.sv kg_pkg.sv kg_sync_fifo.sv kg_dump_queue.sv kg_dump_queue_formal.sv --top kg_dump_queue_formal
prep -top kg_dump_queue_formal

[files]
../rtl/build/lite/kg_build_pkg.sv
kg_build_survey_pkg.sv ../rtl/build/survey/kg_build_pkg.sv
../rtl/pkg/kg_pkg.sv
../rtl/common/kg_sync_fifo.sv
../rtl/lane/kg_dump_queue.sv
kg_dump_queue_formal.sv
