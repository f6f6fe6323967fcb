TESTS += regfile_map
regfile_map_FILES := dv/unit/regfile/regfile_map.f
regfile_map_TOP := tb_regfile_map
regfile_map_BUILDS := survey lite
regfile_map_SEEDS := amber

TESTS += regfile_race
regfile_race_FILES := dv/unit/regfile/regfile_race.f
regfile_race_TOP := tb_regfile_race
regfile_race_BUILDS := survey lite
regfile_race_SEEDS := amber
