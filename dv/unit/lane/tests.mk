BENCHES += lane
lane_FILES := dv/unit/lane/lane.f
lane_TOP := tb_lane
lane_BUILDS := survey lite
lane_RANDOM_INIT := kg_lane_array kg_codegen
# Verilator runs the survey build in make test-long only, because its testbench takes three minutes of
# processor time to build and its runs four more
lane_CI_BUILDS_verilator := lite

TESTS += lane_taps
lane_taps_BENCH := lane
lane_taps_SEEDS := amber birch

TESTS += lane_nco_sum
lane_nco_sum_BENCH := lane
lane_nco_sum_SEEDS := amber birch

TESTS += lane_full_scale
lane_full_scale_BENCH := lane
lane_full_scale_SEEDS := amber
lane_full_scale_LONG := 1

TESTS += lane_dump_order
lane_dump_order_BENCH := lane
lane_dump_order_SEEDS := amber birch

TESTS += lane_updates
lane_updates_BENCH := lane
lane_updates_SEEDS := amber birch

TESTS += lane_capture_epoch
lane_capture_epoch_BENCH := lane
lane_capture_epoch_SEEDS := amber birch

TESTS += lane_stop_move
lane_stop_move_BENCH := lane
lane_stop_move_SEEDS := amber birch
