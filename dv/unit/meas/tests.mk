BENCHES += meas
meas_FILES := dv/unit/meas/meas.f
meas_TOP := tb_meas
meas_BUILDS := survey lite
meas_RANDOM_INIT := kg_meas_latch

TESTS += meas_latch
meas_latch_BENCH := meas
meas_latch_SEEDS := amber birch
