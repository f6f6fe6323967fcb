BENCHES += timing
timing_FILES := dv/unit/timing/timing.f
timing_TOP := tb_timing
timing_BUILDS := survey lite
timing_RANDOM_INIT := kg_timing
# Verilator runs the survey build in make test-long only, because its testbench takes a minute of
# processor time to build
timing_CI_BUILDS_verilator := lite

TESTS += timing_pps
timing_pps_BENCH := timing
timing_pps_SEEDS := amber birch

TESTS += timing_steer
timing_steer_BENCH := timing
timing_steer_SEEDS := amber birch

TESTS += timing_mark
timing_mark_BENCH := timing
timing_mark_SEEDS := amber birch

TESTS += timing_reset
timing_reset_BENCH := timing
timing_reset_SEEDS := amber birch

TESTS += timing_wrap
timing_wrap_BENCH := timing
timing_wrap_SEEDS := amber birch
