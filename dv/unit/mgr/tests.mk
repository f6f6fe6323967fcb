BENCHES += mgr
mgr_FILES := dv/unit/mgr/mgr.f
mgr_TOP := tb_mgr
mgr_BUILDS := survey lite
mgr_RANDOM_INIT := kg_chan_mgr kg_mgr_cmd
# Verilator runs the survey build in make test-long only, because its testbench takes a minute and a half
# of processor time to build
mgr_CI_BUILDS_verilator := lite

TESTS += mgr_job_refuse
mgr_job_refuse_BENCH := mgr
mgr_job_refuse_SEEDS := amber

TESTS += mgr_commands
mgr_commands_BENCH := mgr
mgr_commands_SEEDS := amber

TESTS += mgr_move_window
mgr_move_window_BENCH := mgr
mgr_move_window_SEEDS := amber

TESTS += mgr_handoff
mgr_handoff_BENCH := mgr
mgr_handoff_SEEDS := amber birch

TESTS += mgr_result_handoff
mgr_result_handoff_BENCH := mgr
mgr_result_handoff_SEEDS := amber birch

TESTS += mgr_handoff_burst
mgr_handoff_burst_BENCH := mgr
mgr_handoff_burst_SEEDS := amber birch

# These reacquisition tests take 45 to 80 s a run in lite under Verilator, which runs them on birch in
# make test-long
TESTS += mgr_reacq_all
mgr_reacq_all_BENCH := mgr
mgr_reacq_all_CI_SEEDS_verilator := amber
mgr_reacq_all_SEEDS := amber birch

TESTS += mgr_reacq_stop
mgr_reacq_stop_BENCH := mgr
mgr_reacq_stop_SEEDS := amber

TESTS += mgr_reacq_capture
mgr_reacq_capture_BENCH := mgr
mgr_reacq_capture_SEEDS := amber

TESTS += mgr_reset
mgr_reset_BENCH := mgr
mgr_reset_SEEDS := amber

TESTS += mgr_reset_short
mgr_reset_short_BENCH := mgr
mgr_reset_short_SEEDS := amber

TESTS += mgr_credit_full
mgr_credit_full_BENCH := mgr
mgr_credit_full_SEEDS := amber birch

TESTS += mgr_reacq_share
mgr_reacq_share_BENCH := mgr
mgr_reacq_share_CI_SEEDS_verilator := amber
mgr_reacq_share_SEEDS := amber birch

TESTS += mgr_reacq_retry
mgr_reacq_retry_BENCH := mgr
mgr_reacq_retry_CI_SEEDS_verilator := amber
mgr_reacq_retry_SEEDS := amber birch

TESTS += mgr_notch_event
mgr_notch_event_BENCH := mgr
mgr_notch_event_SEEDS := amber

TESTS += mgr_event_window
mgr_event_window_BENCH := mgr
mgr_event_window_SEEDS := amber birch

# Sample time starts 2,000 samples before the counter's wrap
TESTS += mgr_wrap_cmd
mgr_wrap_cmd_BENCH := mgr
mgr_wrap_cmd_SEEDS := amber
mgr_wrap_cmd_FLAGS := +start_n=fffffffff830

TESTS += mgr_wrap_reacq
mgr_wrap_reacq_BENCH := mgr
mgr_wrap_reacq_SEEDS := amber
