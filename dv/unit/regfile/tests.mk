BENCHES += regfile
regfile_FILES := dv/unit/regfile/regfile.f
regfile_TOP := tb_regfile
regfile_BUILDS := survey lite
regfile_RANDOM_INIT := kg_regfile
# Verilator runs the survey build in make test-long only, because its testbench takes two minutes of
# processor time to build
regfile_CI_BUILDS_verilator := lite

TESTS += regfile_map
regfile_map_BENCH := regfile
regfile_map_SEEDS := amber

TESTS += regfile_race
regfile_race_BENCH := regfile
regfile_race_SEEDS := amber

TESTS += regfile_strobes
regfile_strobes_BENCH := regfile
regfile_strobes_SEEDS := amber

TESTS += regfile_bank_race
regfile_bank_race_BENCH := regfile
regfile_bank_race_SEEDS := amber birch

TESTS += regfile_pop_event
regfile_pop_event_BENCH := regfile
regfile_pop_event_SEEDS := amber birch
