BENCHES += codegen
codegen_FILES := dv/unit/codegen/codegen.f
codegen_TOP := tb_codegen
codegen_BUILDS := survey lite
codegen_RANDOM_INIT := kg_codegen
# Verilator runs the survey build in make test-long only, because its testbench takes eight and a half
# minutes of processor time to build
codegen_CI_BUILDS_verilator := lite

TESTS += codegen_store
codegen_store_BENCH := codegen
codegen_store_SEEDS := amber birch

TESTS += codegen_fetch_points
codegen_fetch_points_BENCH := codegen
codegen_fetch_points_SEEDS := amber birch

# The sweeps and the period test take 20 to 45 s a run under Verilator, which runs them on birch in
# make test-long
TESTS += codegen_fetch_sweep_w
codegen_fetch_sweep_w_BENCH := codegen
codegen_fetch_sweep_w_SEEDS := amber birch
codegen_fetch_sweep_w_CI_SEEDS_verilator := amber

TESTS += codegen_fetch_sweep_p
codegen_fetch_sweep_p_BENCH := codegen
codegen_fetch_sweep_p_SEEDS := amber birch
codegen_fetch_sweep_p_CI_SEEDS_verilator := amber

TESTS += codegen_fetch_stress
codegen_fetch_stress_BENCH := codegen
codegen_fetch_stress_SEEDS := amber birch

TESTS += codegen_fetch_jump
codegen_fetch_jump_BENCH := codegen
codegen_fetch_jump_SEEDS := amber birch

TESTS += codegen_fetch_period
codegen_fetch_period_BENCH := codegen
codegen_fetch_period_SEEDS := amber birch
codegen_fetch_period_CI_SEEDS_verilator := amber
