BENCHES += acq_ctl
acq_ctl_FILES := dv/unit/acq_ctl/acq_ctl.f
acq_ctl_TOP := tb_acq_ctl
acq_ctl_BUILDS := survey lite
acq_ctl_RANDOM_INIT := kg_acq_snapshot kg_acq_ctrl
# Verilator runs the survey build in make test-long only, because its testbench takes 30 s of processor
# time to build for runs of under a second
acq_ctl_CI_BUILDS_verilator := lite

TESTS += acq_ctl_capture
acq_ctl_capture_BENCH := acq_ctl
acq_ctl_capture_SEEDS := amber

TESTS += acq_ctl_freeze
acq_ctl_freeze_BENCH := acq_ctl
acq_ctl_freeze_SEEDS := amber

TESTS += acq_ctl_order
acq_ctl_order_BENCH := acq_ctl
acq_ctl_order_SEEDS := amber

TESTS += acq_ctl_counters
acq_ctl_counters_BENCH := acq_ctl
acq_ctl_counters_SEEDS := amber
