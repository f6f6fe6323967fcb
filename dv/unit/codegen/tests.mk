TESTS += codegen_store
codegen_store_FILES := dv/unit/codegen/codegen_store.f
codegen_store_TOP := tb_codegen_store
codegen_store_BUILDS := survey lite
codegen_store_SEEDS := amber

TESTS += codegen_fetch_points
codegen_fetch_points_FILES := dv/unit/codegen/codegen_fetch_points.f
codegen_fetch_points_TOP := tb_codegen_fetch_points
codegen_fetch_points_BUILDS := survey lite
codegen_fetch_points_SEEDS := amber

TESTS += codegen_fetch_sweep_w
codegen_fetch_sweep_w_FILES := dv/unit/codegen/codegen_fetch_sweep_w.f
codegen_fetch_sweep_w_TOP := tb_codegen_fetch_sweep_w
codegen_fetch_sweep_w_BUILDS := survey lite
codegen_fetch_sweep_w_SEEDS := amber

TESTS += codegen_fetch_sweep_p
codegen_fetch_sweep_p_FILES := dv/unit/codegen/codegen_fetch_sweep_p.f
codegen_fetch_sweep_p_TOP := tb_codegen_fetch_sweep_p
codegen_fetch_sweep_p_BUILDS := survey lite
codegen_fetch_sweep_p_SEEDS := amber

TESTS += codegen_fetch_stress
codegen_fetch_stress_FILES := dv/unit/codegen/codegen_fetch_stress.f
codegen_fetch_stress_TOP := tb_codegen_fetch_stress
codegen_fetch_stress_BUILDS := survey lite
codegen_fetch_stress_SEEDS := amber

TESTS += codegen_fetch_jump
codegen_fetch_jump_FILES := dv/unit/codegen/codegen_fetch_jump.f
codegen_fetch_jump_TOP := tb_codegen_fetch_jump
codegen_fetch_jump_BUILDS := survey lite
codegen_fetch_jump_SEEDS := amber

TESTS += codegen_fetch_period
codegen_fetch_period_FILES := dv/unit/codegen/codegen_fetch_period.f
codegen_fetch_period_TOP := tb_codegen_fetch_period
codegen_fetch_period_BUILDS := survey lite
codegen_fetch_period_SEEDS := amber
