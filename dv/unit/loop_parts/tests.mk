BENCHES += loop_parts
loop_parts_FILES := dv/unit/loop_parts/loop_parts.f
loop_parts_TOP := tb_loop_parts
loop_parts_BUILDS := survey lite
loop_parts_RANDOM_INIT := kg_loop_cordic kg_loop_divider kg_loop_log2
# Verilator runs the survey build in make test-long only, because its testbench takes 35 s of processor
# time to build for runs of under a second
loop_parts_CI_BUILDS_verilator := lite

TESTS += loop_cordic
loop_cordic_BENCH := loop_parts
loop_cordic_SEEDS := amber birch

TESTS += loop_divider
loop_divider_BENCH := loop_parts
loop_divider_SEEDS := amber birch

TESTS += loop_log2
loop_log2_BENCH := loop_parts
loop_log2_SEEDS := amber birch
