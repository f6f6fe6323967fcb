BENCHES += acq
acq_FILES := dv/unit/acq/acq.f
acq_TOP := tb_acq
acq_BUILDS := survey lite pnr
acq_RANDOM_INIT := kg_acq_engine kg_codegen

ACQ_TESTS := acq_present_absent acq_sign_flip acq_coarse_edge acq_coarse_alias acq_wipe_image acq_bin_480hz \
  acq_fine_30hz acq_short_follow acq_phase_edges acq_code_doppler acq_busy_counters acq_reset_mid_job \
  acq_four_after_long acq_busy_target acq_epoch_early

# Samples, jobs and expected peaks come from the floating-point model
ACQ_MODEL_DIR := $(OUT)/acq

# Verilator runs the full-size builds at a few thousand cycles per second, so CI runs it on the
# reduced build and make test-long runs the full-size builds
$(foreach t,$(ACQ_TESTS),$(eval TESTS += $(t))$(eval $(t)_BENCH := acq)$(eval $(t)_SEEDS := amber) \
  $(eval $(t)_CI_BUILDS_verilator := pnr) \
  $(eval $(t)_NEEDS := $(foreach s,$($(t)_SEEDS),$(ACQ_MODEL_DIR)/%.$(s)/$(t)/plan.txt)) \
  $(foreach m,$(SIMULATORS),$(eval $(t)_FLAGS_$(m) := +acq_model_root=$(ACQ_MODEL_DIR))))

# A ring of four snapshots takes 13 M cycles to capture, and the busy run has 88 passes
acq_four_after_long_LONG := 1
acq_busy_target_LONG := 1

acq_model_build = $(word 1,$(subst ., ,$(notdir $(patsubst %/,%,$(dir $(1))))))
acq_model_seed = $(word 2,$(subst ., ,$(notdir $(patsubst %/,%,$(dir $(1))))))

$(ACQ_MODEL_DIR)/%/plan.txt: dv/py/acq_model.py
	@mkdir -p $(@D)
	$(PYTHON) dv/py/acq_model.py --build $(call acq_model_build,$*) --seed $(call acq_model_seed,$*) \
	  --test $(notdir $*) --out $(@D)

# Errors and ratios of peak 1 on windows that the signal covers partly, for example
# make build/make/acq/partial_window.survey.amber.txt
$(ACQ_MODEL_DIR)/partial_window.%.txt: dv/py/acq_model.py
	@mkdir -p $(@D)
	$(PYTHON) dv/py/acq_model.py --build $(word 1,$(subst ., ,$*)) --seed $(word 2,$(subst ., ,$*)) \
	  --partial-window | tee $@.part
	@mv $@.part $@
