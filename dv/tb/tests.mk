TESTS += top_smoke
top_smoke_FILES := dv/tb/top_smoke.f
top_smoke_TOP := tb_top_smoke
top_smoke_BUILDS := survey lite
top_smoke_SEEDS := amber

TESTS += top_track
top_track_FILES := dv/tb/top_track.f
top_track_TOP := tb_top_track
top_track_BUILDS := survey lite
top_track_SEEDS := amber

TESTS += top_raw
top_raw_FILES := dv/tb/top_raw.f
top_raw_TOP := tb_top_raw
top_raw_BUILDS := survey lite
top_raw_SEEDS := amber

TESTS += top_reset
top_reset_FILES := dv/tb/top_reset.f
top_reset_TOP := tb_top_reset
top_reset_BUILDS := survey lite
top_reset_SEEDS := amber

TESTS += top_random_init
top_random_init_FILES := dv/tb/top_random_init.f
top_random_init_TOP := tb_top_random_init
top_random_init_BUILDS := survey lite
top_random_init_SEEDS := amber
top_random_init_RANDOM_INIT := kg_tb_dut

TESTS += top_lock
top_lock_FILES := dv/tb/top_lock.f
top_lock_TOP := tb_top_lock
top_lock_BUILDS := survey lite
top_lock_SEEDS := amber
top_lock_LONG := 1

TESTS += top_sustained
top_sustained_FILES := dv/tb/top_sustained.f
top_sustained_TOP := tb_top_sustained
top_sustained_BUILDS := survey lite
top_sustained_SEEDS := amber
top_sustained_LONG := 1

# Floating-point model of correlation peaks and jitter bounds
.PHONY: py-model
py-model:
	@mkdir -p $(OUT)/py
	$(PYTHON) dv/py/kg_b1c_model.py --out $(OUT)/py/kg_b1c_model.json

# Known issues under Verilator: a register read after a commit or a reset is never accepted
top_track_KNOWN_verilator := 1
top_reset_KNOWN_verilator := 1
top_random_init_KNOWN_verilator := 1

# Known issue: one of the two channels does not reach the locked state
top_lock_KNOWN := 1
