TESTS += loop_pullin
loop_pullin_FILES := dv/unit/loop/loop_pullin.f
loop_pullin_TOP := tb_loop_pullin
loop_pullin_BUILDS := survey lite
loop_pullin_SEEDS := amber
loop_pullin_KNOWN := 1

TESTS += loop_loss
loop_loss_FILES := dv/unit/loop/loop_loss.f
loop_loss_TOP := tb_loop_loss
loop_loss_BUILDS := survey lite
loop_loss_SEEDS := amber

TESTS += loop_burst
loop_burst_FILES := dv/unit/loop/loop_burst.f
loop_burst_TOP := tb_loop_burst
loop_burst_BUILDS := survey lite
loop_burst_SEEDS := amber

TESTS += loop_restart
loop_restart_FILES := dv/unit/loop/loop_restart.f
loop_restart_TOP := tb_loop_restart
loop_restart_BUILDS := survey lite
loop_restart_SEEDS := amber

TESTS += loop_costas
loop_costas_FILES := dv/unit/loop/loop_costas.f
loop_costas_TOP := tb_loop_costas
loop_costas_BUILDS := survey lite
loop_costas_SEEDS := amber

TESTS += loop_reset
loop_reset_FILES := dv/unit/loop/loop_reset.f
loop_reset_TOP := tb_loop_reset
loop_reset_BUILDS := survey lite
loop_reset_SEEDS := amber

TESTS += loop_edges
loop_edges_FILES := dv/unit/loop/loop_edges.f
loop_edges_TOP := tb_loop_edges
loop_edges_BUILDS := survey lite
loop_edges_SEEDS := amber

TESTS += loop_sidepeak
loop_sidepeak_FILES := dv/unit/loop/loop_sidepeak.f
loop_sidepeak_TOP := tb_loop_sidepeak
loop_sidepeak_BUILDS := survey lite
loop_sidepeak_SEEDS := amber

TESTS += loop_jitter
loop_jitter_FILES := dv/unit/loop/loop_jitter.f
loop_jitter_TOP := tb_loop_jitter
loop_jitter_BUILDS := survey lite
loop_jitter_SEEDS := amber

# Known issue: loop_pullin (DLL slope in the coefficient mapping)

# Bounds of the floating-point models, read by the jitter test
LOOP_BOUNDS_DIR := $(OUT)/loop

$(LOOP_BOUNDS_DIR)/loop_bounds_%.txt: dv/py/loop_bounds.py dv/py/loop_corr.py
	@mkdir -p $(@D)
	$(PYTHON) dv/py/loop_bounds.py --build $* --out $@

$(foreach m,$(SIMULATORS),$(OUT)/runs/loop_jitter.survey.amber.$(m).result): $(LOOP_BOUNDS_DIR)/loop_bounds_survey.txt
$(foreach m,$(SIMULATORS),$(OUT)/runs/loop_jitter.lite.amber.$(m).result): $(LOOP_BOUNDS_DIR)/loop_bounds_lite.txt
