TESTS += meas_latch
meas_latch_FILES := dv/unit/meas/meas_latch.f
meas_latch_TOP := tb_meas_latch
meas_latch_BUILDS := survey lite
meas_latch_SEEDS := amber
