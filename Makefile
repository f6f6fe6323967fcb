# Ketchum-GNSS B1C baseband

include tools/kg_tools.mk

BUILDS := survey lite
SIMULATORS := $(PRIMARY_SIMULATOR) verilator
OUT ?= build/make
TESTS :=

include $(sort $(wildcard dv/unit/*/tests.mk))
-include dv/tb/tests.mk

# One run per test, build, seed and simulator
run_names = $(foreach b,$($(1)_BUILDS),$(foreach s,$($(1)_SEEDS),$(foreach m,$(SIMULATORS),$(1).$(b).$(s).$(m))))
CI_TESTS := $(foreach t,$(TESTS),$(if $($(t)_LONG),,$(t)))
LONG_TESTS := $(foreach t,$(TESTS),$(if $($(t)_LONG),$(t)))
CI_RUNS := $(foreach t,$(CI_TESTS),$(call run_names,$(t)))
LONG_RUNS := $(foreach t,$(LONG_TESTS),$(call run_names,$(t)))

.PHONY: all ci lint test test-long elab mutants clean list-tests
PYTHON ?= /usr/bin/python3
export PYTHON

all: ci

# Checks run by continuous integration
ci:
	@$(MAKE) --no-print-directory lint
	@$(MAKE) --no-print-directory test
	@$(MAKE) --no-print-directory elab
	@$(MAKE) --no-print-directory mutants

list-tests:
	@$(foreach t,$(TESTS),echo "$(t) builds=$($(t)_BUILDS) seeds=$($(t)_SEEDS)$(if $($(t)_LONG), long)$(if $($(t)_KNOWN), known-issue)";)

$(OUT)/runs/%.result:
	@mkdir -p $(@D)
	@set -- $(subst ., ,$*); \
	  $(RUN_TEST) $$1 $$2 $$3 $$4 $($(firstword $(subst ., ,$*))_FILES) $($(firstword $(subst ., ,$*))_TOP) \
	    $(OUT)/runs "$($(firstword $(subst ., ,$*))_FLAGS_$(word 4,$(subst ., ,$*)))" | tee $@.tmp; \
	  tail -n 1 $@.tmp > $@; rm -f $@.tmp

# Summarize runs; a registered known issue fails without failing the target
define summarize
	@pass=0; fail=0; known=0; \
	for r in $(1); do \
	  line=$$(cat $(OUT)/runs/$$r.result 2>/dev/null); \
	  test_name=$${r%%.*}; \
	  case "$$line" in \
	    PASS*) pass=$$((pass+1)) ;; \
	    *) simulator=$${r##*.}; \
	       if grep -qx -e "$$test_name" -e "$$test_name.$$simulator" $(OUT)/known.txt 2>/dev/null; then \
	         known=$$((known+1)); echo "KNOWN ISSUE $$r"; \
	       else fail=$$((fail+1)); echo "FAILED $$r"; fi ;; \
	  esac; \
	done; \
	echo "known issues failing: $$known"; \
	echo "$$pass passed, $$fail failed"; \
	test $$fail -eq 0
endef

$(OUT)/known.txt: FORCE
	@mkdir -p $(@D)
	@printf '%s\n' $(foreach t,$(TESTS),$(if $($(t)_KNOWN),$(t)) \
	  $(foreach m,$(SIMULATORS),$(if $($(t)_KNOWN_$(m)),$(t).$(m)))) > $@
FORCE:

test: $(OUT)/known.txt
	@rm -f $(addprefix $(OUT)/runs/,$(addsuffix .result,$(CI_RUNS)))
	@$(MAKE) --no-print-directory $(addprefix $(OUT)/runs/,$(addsuffix .result,$(CI_RUNS)))
	$(call summarize,$(CI_RUNS))

test-long: $(OUT)/known.txt
	@rm -f $(addprefix $(OUT)/runs/,$(addsuffix .result,$(LONG_RUNS)))
	@$(MAKE) --no-print-directory $(addprefix $(OUT)/runs/,$(addsuffix .result,$(LONG_RUNS)))
	$(call summarize,$(LONG_RUNS))

# Run one test in every build and simulator: make test-NAME
test-%: $(OUT)/known.txt
	@rm -f $(addprefix $(OUT)/runs/,$(addsuffix .result,$(call run_names,$*)))
	@$(MAKE) --no-print-directory $(addprefix $(OUT)/runs/,$(addsuffix .result,$(call run_names,$*)))
	$(call summarize,$(call run_names,$*))

# Lint each shipped build
lint:
	@mkdir -p $(OUT)/lint
	@for b in $(BUILDS); do \
	  echo "lint $$b: Verilator -Wall"; \
	  verilator --lint-only -Wall rtl/lint.vlt -f rtl/kg_b1c_$$b.f -f rtl/kg_macros.f --top-module kg_b1c_$$b || exit 1; \
	  echo "lint $$b: slang"; \
	  slang -q -f rtl/kg_b1c_$$b.f -f rtl/kg_macros.f --top kg_b1c_$$b || exit 1; \
	done
	@echo "lint: passed"

# Planted faults of the units whose own tests pass
MUTANT_UNITS := meas dma frontend codegen mgr regfile lane loop
mutants:
	@bash dv/mutants/run.sh $(MUTANT_UNITS)

# Structural checks by synthesis
elab:
	@mkdir -p $(OUT)/elab
	@for b in $(BUILDS); do \
	  echo "elab $$b"; \
	  $(ELAB_CMD) --top kg_b1c_$$b -f rtl/kg_b1c_$$b.f > $(OUT)/elab/$$b.log 2>&1 || { cat $(OUT)/elab/$$b.log; exit 1; }; \
	  grep -q "$(ELAB_REPORT_MARK)" $(OUT)/elab/$$b.log || { echo "elab $$b: no report"; exit 1; }; \
	done
	@echo "elab: passed"

clean:
	rm -rf build
