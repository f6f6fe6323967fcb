TESTS += loop_cordic
loop_cordic_FILES := dv/unit/loop_parts/loop_cordic.f
loop_cordic_TOP := tb_loop_cordic
loop_cordic_BUILDS := survey lite
loop_cordic_SEEDS := amber

TESTS += loop_divider
loop_divider_FILES := dv/unit/loop_parts/loop_divider.f
loop_divider_TOP := tb_loop_divider
loop_divider_BUILDS := survey lite
loop_divider_SEEDS := amber

TESTS += loop_log2
loop_log2_FILES := dv/unit/loop_parts/loop_log2.f
loop_log2_TOP := tb_loop_log2
loop_log2_BUILDS := survey lite
loop_log2_SEEDS := amber
