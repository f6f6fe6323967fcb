BENCHES += loop
loop_FILES := dv/unit/loop/loop.f
loop_TOP := tb_loop
loop_BUILDS := survey lite
loop_RANDOM_INIT := kg_loop_engine
# Verilator runs the survey build in make test-long only, because its testbench takes three minutes of
# processor time to build and its runs two more
loop_CI_BUILDS_verilator := lite

TESTS += loop_pullin
loop_pullin_BENCH := loop
loop_pullin_SEEDS := amber birch

TESTS += loop_pullin_bound
loop_pullin_bound_BENCH := loop
loop_pullin_bound_SEEDS := amber birch

TESTS += loop_lock_time
loop_lock_time_BENCH := loop
loop_lock_time_SEEDS := amber birch

TESTS += loop_loss
loop_loss_BENCH := loop
loop_loss_SEEDS := amber birch

TESTS += loop_burst
loop_burst_BENCH := loop
loop_burst_SEEDS := amber birch

TESTS += loop_restart
loop_restart_BENCH := loop
loop_restart_SEEDS := amber birch

TESTS += loop_costas
loop_costas_BENCH := loop
loop_costas_SEEDS := amber birch

TESTS += loop_reset
loop_reset_BENCH := loop
loop_reset_SEEDS := amber birch

TESTS += loop_edges
loop_edges_BENCH := loop
loop_edges_SEEDS := amber birch

TESTS += loop_sidepeak
loop_sidepeak_BENCH := loop
loop_sidepeak_SEEDS := amber birch

TESTS += loop_jitter
loop_jitter_BENCH := loop
loop_jitter_SEEDS := amber birch

TESTS += loop_sync
loop_sync_BENCH := loop
loop_sync_SEEDS := amber birch

TESTS += loop_sync_gen
loop_sync_gen_BENCH := loop
loop_sync_gen_SEEDS := amber birch

TESTS += loop_coherent
loop_coherent_BENCH := loop
loop_coherent_SEEDS := amber birch

# The simulator runs the streaming test in four states, so that an unknown bit in a record fails it
TESTS += loop_stream
loop_stream_BENCH := loop
loop_stream_SEEDS := amber birch
loop_stream_FOUR_STATE := 1

# A 0.5 Hz loop at 100 ms needs 30 s of signal to settle and measure, about three minutes in Verilator
TESTS += loop_jitter_coherent
loop_jitter_coherent_BENCH := loop
loop_jitter_coherent_SEEDS := amber
loop_jitter_coherent_LONG := 1

# Bounds of the floating-point models, read by the jitter test
LOOP_BOUNDS_DIR := $(OUT)/loop

$(LOOP_BOUNDS_DIR)/loop_bounds_%.txt: dv/py/loop_bounds.py dv/py/loop_corr.py
	@mkdir -p $(@D)
	$(PYTHON) dv/py/loop_bounds.py --build $* --out $@

loop_jitter_NEEDS := $(LOOP_BOUNDS_DIR)/loop_bounds_%.txt
loop_jitter_FLAGS := +loop_bounds=$(LOOP_BOUNDS_DIR)/loop_bounds_%.txt
loop_jitter_coherent_NEEDS := $(LOOP_BOUNDS_DIR)/loop_bounds_%.txt
loop_jitter_coherent_FLAGS := +loop_bounds=$(LOOP_BOUNDS_DIR)/loop_bounds_%.txt
