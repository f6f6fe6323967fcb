BENCHES += acq_backend
acq_backend_FILES := dv/unit/acq_backend/acq_backend.f
acq_backend_TOP := tb_acq_backend
acq_backend_BUILDS := survey lite
acq_backend_RANDOM_INIT := kg_acq_backend

TESTS += acq_backend_plain
acq_backend_plain_BENCH := acq_backend
acq_backend_plain_SEEDS := amber

TESTS += acq_backend_flip
acq_backend_flip_BENCH := acq_backend
acq_backend_flip_SEEDS := amber

TESTS += acq_backend_flip_early
acq_backend_flip_early_BENCH := acq_backend
acq_backend_flip_early_SEEDS := amber

TESTS += acq_backend_offset
acq_backend_offset_BENCH := acq_backend
acq_backend_offset_SEEDS := amber

TESTS += acq_backend_edge
acq_backend_edge_BENCH := acq_backend
acq_backend_edge_SEEDS := amber

TESTS += acq_backend_wrap
acq_backend_wrap_BENCH := acq_backend
acq_backend_wrap_SEEDS := amber

TESTS += acq_backend_surplus
acq_backend_surplus_BENCH := acq_backend
acq_backend_surplus_SEEDS := amber

TESTS += acq_backend_four
acq_backend_four_BENCH := acq_backend
acq_backend_four_SEEDS := amber

TESTS += acq_backend_absent
acq_backend_absent_BENCH := acq_backend
acq_backend_absent_SEEDS := amber

TESTS += acq_backend_buffers
acq_backend_buffers_BENCH := acq_backend
acq_backend_buffers_SEEDS := amber

TESTS += acq_backend_reset
acq_backend_reset_BENCH := acq_backend
acq_backend_reset_SEEDS := amber

TESTS += acq_backend_tie
acq_backend_tie_BENCH := acq_backend
acq_backend_tie_SEEDS := amber

# Verilator takes about nine minutes to build this testbench for one-second runs, so make test-long
# runs it. The engine's tests run the back end under Verilator in make test
$(foreach t,$(filter acq_backend_%,$(TESTS)),$(eval $(t)_CI_BUILDS_verilator := none))
