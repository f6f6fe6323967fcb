BENCHES += meas
meas_FILES := dv/unit/meas/meas.f
meas_TOP := tb_meas
meas_BUILDS := survey lite
meas_RANDOM_INIT := kg_meas_latch
# Verilator runs the survey build in make test-long only, because its testbench takes 40 s of processor
# time to build for a run of under a second
meas_CI_BUILDS_verilator := lite

TESTS += meas_latch
meas_latch_BENCH := meas
meas_latch_SEEDS := amber birch

TESTS += meas_realign
meas_realign_BENCH := meas
meas_realign_SEEDS := amber birch

TESTS += meas_wrap
meas_wrap_BENCH := meas
meas_wrap_SEEDS := amber birch
