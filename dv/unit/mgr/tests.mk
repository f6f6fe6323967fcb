TESTS += mgr_handoff
mgr_handoff_FILES := dv/unit/mgr/mgr_handoff.f
mgr_handoff_TOP := tb_mgr_handoff
mgr_handoff_BUILDS := survey lite
mgr_handoff_SEEDS := amber

TESTS += mgr_control
mgr_control_FILES := dv/unit/mgr/mgr_control.f
mgr_control_TOP := tb_mgr_control
mgr_control_BUILDS := survey lite
mgr_control_SEEDS := amber

TESTS += mgr_timing
mgr_timing_FILES := dv/unit/mgr/mgr_timing.f
mgr_timing_TOP := tb_mgr_timing
mgr_timing_BUILDS := survey lite
mgr_timing_SEEDS := amber
