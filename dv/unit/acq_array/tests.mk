BENCHES += acq_array
acq_array_FILES := dv/unit/acq_array/acq_array.f
acq_array_TOP := tb_acq_array
acq_array_BUILDS := survey lite pnr
acq_array_RANDOM_INIT := kg_acq_array kg_acq_replica kg_acq_chip_fetch kg_acq_wipe kg_acq_cells kg_acq_readout kg_codegen
# Verilator runs the survey build in make test-long only. The lite and reduced builds stay in make test
acq_array_CI_BUILDS_verilator := lite pnr

TESTS += acq_array_pass
acq_array_pass_BENCH := acq_array
acq_array_pass_SEEDS := amber

TESTS += acq_array_last_block
acq_array_last_block_BENCH := acq_array
acq_array_last_block_SEEDS := amber

TESTS += acq_array_doppler
acq_array_doppler_BENCH := acq_array
acq_array_doppler_SEEDS := amber elm

TESTS += acq_array_back_to_back
acq_array_back_to_back_BENCH := acq_array
acq_array_back_to_back_SEEDS := amber

TESTS += acq_array_buffer_wait
acq_array_buffer_wait_BENCH := acq_array
acq_array_buffer_wait_SEEDS := amber

TESTS += acq_array_reset
acq_array_reset_BENCH := acq_array
acq_array_reset_SEEDS := amber
