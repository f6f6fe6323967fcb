# Ketchum-GNSS B1C baseband

include tools/kg_tools.mk

BUILDS := survey lite
SIMULATORS := $(PRIMARY_SIMULATOR) verilator

# VERILATOR_THREADS=N builds the Verilator testbenches on N threads without coverage counters, for the long
# runs. They keep a folder of their own, so that make coverage never reads a run without counts
VERILATOR_THREADS ?=
OUT_ROOT ?= build/make
OUT ?= $(OUT_ROOT)$(if $(VERILATOR_THREADS),-threads$(VERILATOR_THREADS))
BENCHES :=
TESTS :=

include $(sort $(wildcard dv/unit/*/tests.mk))
-include dv/tb/tests.mk
include dv/cov/coverage.mk

# Runs are named test.build.seed.simulator and testbenches bench.build.simulator
field = $(word $(1),$(subst ., ,$(2)))
test_builds = $(or $($(1)_BUILDS),$($($(1)_BENCH)_BUILDS))
# Name the runs of test $(1) on seeds $(2) in the builds that function $(3) gives each simulator
runs_in = $(foreach m,$(SIMULATORS),$(foreach b,$(call $(3),$(1),$(m)),$(foreach s,$(2),$(1).$(b).$(s).$(m))))

# A test or its testbench may limit the builds that a simulator runs in CI (<test>_CI_BUILDS_<simulator>,
# <bench>_CI_BUILDS_<simulator>, none for no build), and a test its seeds (<test>_CI_SEEDS_<simulator>);
# the other runs go to test-long
ci_builds = $(filter $(call test_builds,$(1)),$(or $($(1)_CI_BUILDS_$(2)),$($($(1)_BENCH)_CI_BUILDS_$(2)),$(call test_builds,$(1))))
ci_seeds = $(filter $(2),$(or $($(1)_CI_SEEDS_$(3)),$(2)))
run_names = $(call runs_in,$(1),$(2),test_builds)
ci_run_names = $(foreach m,$(SIMULATORS),$(foreach b,$(call ci_builds,$(1),$(m)),\
  $(foreach s,$(call ci_seeds,$(1),$(2),$(m)),$(1).$(b).$(s).$(m))))
rest_run_names = $(filter-out $(call ci_run_names,$(1),$(2)),$(call run_names,$(1),$(2)))
bench_names = $(foreach b,$($(1)_BUILDS),$(foreach m,$(SIMULATORS),$(1).$(b).$(m)))
run_bench = $($(call field,1,$(1))_BENCH).$(call field,2,$(1)).$(call field,4,$(1))

reverse = $(if $(1),$(call reverse,$(wordlist 2,$(words $(1)),$(1))) $(firstword $(1)))

# Known-issue marks of test $(1), the lines of known.txt: test, test.simulator, test.build and test.build.simulator
known_marks = $(if $($(1)_KNOWN),$(1)) $(foreach m,$(SIMULATORS),$(if $($(1)_KNOWN_$(m)),$(1).$(m))) \
  $(addprefix $(1).,$($(1)_KNOWN_BUILDS)) \
  $(foreach m,$(SIMULATORS),$(addsuffix .$(m),$(addprefix $(1).,$($(1)_KNOWN_BUILDS_$(m)))))

# Show the marks in list-tests, all for a mark without build or simulator
comma := ,
empty :=
space := $(empty) $(empty)
known_scope = $(subst $(space),$(comma),$(strip $(patsubst $(1),all,$(patsubst $(1).%,%,$(call known_marks,$(1))))))

CI_TESTS := $(foreach t,$(TESTS),$(if $($(t)_LONG),,$(t)))
LONG_TESTS := $(foreach t,$(TESTS),$(if $($(t)_LONG),$(t)))
CI_RUNS := $(foreach t,$(CI_TESTS),$(call ci_run_names,$(t),$($(t)_SEEDS)))
LONG_RUNS := $(foreach t,$(LONG_TESTS),$(call run_names,$(t),$($(t)_SEEDS))) \
  $(foreach t,$(CI_TESTS),$(call rest_run_names,$(t),$($(t)_SEEDS))) \
  $(foreach t,$(TESTS),$(call run_names,$(t),$($(t)_LONG_SEEDS)))
ALL_RUNS := $(sort $(CI_RUNS) $(LONG_RUNS))
ALL_BENCHES := $(foreach b,$(BENCHES),$(call bench_names,$(b)))

# A testbench is rebuilt when any source or the build script changes
BENCH_SOURCES := $(shell find rtl dv -type f \( -name '*.sv' -o -name '*.svh' -o -name '*.v' -o -name '*.f' -o -name '*.c' \)) \
  $(BUILD_BENCH) $(COVERAGE_EXCLUDE)

.PHONY: all ci lint benches test test-long sustained-survey coverage elab mutants formal synth pnr clean list-tests
PYTHON ?= /usr/bin/python3
export PYTHON

# The tests.mk files above hold rules of their own, so name the default goal
.DEFAULT_GOAL := all
all: ci

# Checks run by continuous integration, each with its wall and processor seconds
timed_step = /usr/bin/time -f "$(1) took %e s wall, %U s user and %S s system cpu" $(MAKE) --no-print-directory $(1)

ci:
	@+$(call timed_step,lint)
	@+$(call timed_step,test)
	@+$(call timed_step,coverage)
	@+$(call timed_step,elab)
	@+$(call timed_step,mutants)
	@+$(call timed_step,formal)

list-tests:
	@$(foreach t,$(TESTS),echo "$(t) bench=$($(t)_BENCH) builds=$(call test_builds,$(t)) seeds=$($(t)_SEEDS)$(if $($(t)_LONG_SEEDS), long-seeds=$($(t)_LONG_SEEDS))$(foreach m,$(SIMULATORS),$(if $(or $($(t)_CI_BUILDS_$(m)),$($($(t)_BENCH)_CI_BUILDS_$(m))), ci-builds-$(m)=$(or $(call ci_builds,$(t),$(m)),none)))$(foreach m,$(SIMULATORS),$(if $($(t)_CI_SEEDS_$(m)), ci-seeds-$(m)=$(call ci_seeds,$(t),$($(t)_SEEDS),$(m))))$(if $($(t)_LONG), long)$(if $(strip $(call known_marks,$(t))), known-issue=$(call known_scope,$(t)))";)

# Build each testbench once per build and simulator
benches: $(addprefix $(OUT)/bench/,$(addsuffix /status,$(ALL_BENCHES)))

$(OUT)/bench/%/status: $(BENCH_SOURCES)
	@VERILATOR_THREADS="$(VERILATOR_THREADS)" $(BUILD_BENCH) $(call field,1,$*) $(call field,2,$*) $(call field,3,$*) $($(call field,1,$*)_TOP) \
	  $($(call field,1,$*)_FILES) $(@D) "$($(call field,1,$*)_RANDOM_INIT)"

# Runs reuse the testbench. A test's NEEDS files are made first, and % in NEEDS and FLAGS stands for the build
# A test with <test>_FOUR_STATE := 1 starts from unknown values in the simulator that has them (Verilator runs two-state)
$(foreach r,$(ALL_RUNS),$(eval $(OUT)/runs/$(r).result: $(OUT)/bench/$(call run_bench,$(r))/status \
  $(subst %,$(call field,2,$(r)),$($(call field,1,$(r))_NEEDS))))

$(OUT)/runs/%.result:
	@mkdir -p $(@D)
	@FOUR_STATE="$($(call field,1,$*)_FOUR_STATE)" $(RUN_TEST) $(call field,1,$*) $(call field,2,$*) $(call field,3,$*) $(call field,4,$*) \
	  $($($(call field,1,$*)_BENCH)_TOP) $(OUT)/bench/$(call run_bench,$*) $(OUT)/runs \
	  "$($($(call field,1,$*)_BENCH)_RANDOM_INIT)" \
	  "$(subst %,$(call field,2,$*),$($(call field,1,$*)_FLAGS)) $($(call field,1,$*)_FLAGS_$(call field,4,$*))" | tee $@.tmp; \
	  tail -n 1 $@.tmp > $@; rm -f $@.tmp

# Summarize runs. A failed run that a known-issue mark covers is reported without failing the target
define summarize
	@pass=0; fail=0; known=0; \
	for r in $(1); do \
	  line=$$(cat $(OUT)/runs/$$r.result 2>/dev/null); \
	  test_name=$${r%%.*}; \
	  case "$$line" in \
	    PASS*) pass=$$((pass+1)) ;; \
	    *) simulator=$${r##*.}; build=$${r#*.}; build=$${build%%.*}; \
	       if grep -qxF -e "$$test_name" -e "$$test_name.$$simulator" -e "$$test_name.$$build" \
	         -e "$$test_name.$$build.$$simulator" $(OUT)/known.txt 2>/dev/null; then \
	         known=$$((known+1)); echo "KNOWN ISSUE $$r"; \
	       else fail=$$((fail+1)); echo "FAILED $$r"; fi ;; \
	  esac; \
	done; \
	echo "known issues failing: $$known"; \
	echo "$$pass passed, $$fail failed"; \
	$(call add_times,runs,$(addprefix $(OUT)/runs/,$(addsuffix /time.txt,$(1)))); \
	$(call add_times,testbenches,$(addprefix $(OUT)/bench/,$(addsuffix /time.txt,$(sort $(foreach r,$(1),$(call run_bench,$(r))))))); \
	test $$fail -eq 0
endef

# Add up the wall and processor seconds in the time files $(2)
add_times = cat /dev/null $(2) 2> /dev/null | \
  awk '{ wall += $$1; cpu += $$2 } END { printf "$(1): %d s wall, %d s cpu (%.1f cpu-min)\n", wall, cpu, cpu / 60 }'

$(OUT)/known.txt: FORCE
	@mkdir -p $(@D)
	@printf '%s\n' $(foreach t,$(TESTS),$(call known_marks,$(t))) > $@
FORCE:

# Runs are asked for in reverse, so the top level, registered last and slowest to build, starts first
test: $(OUT)/known.txt
	@rm -f $(addprefix $(OUT)/runs/,$(addsuffix .result,$(CI_RUNS)))
	@$(MAKE) --no-print-directory $(addprefix $(OUT)/runs/,$(addsuffix .result,$(call reverse,$(CI_RUNS))))
	$(call summarize,$(CI_RUNS))

test-long: $(OUT)/known.txt
	@rm -f $(addprefix $(OUT)/runs/,$(addsuffix .result,$(LONG_RUNS)))
	@$(MAKE) --no-print-directory $(addprefix $(OUT)/runs/,$(addsuffix .result,$(LONG_RUNS)))
	$(call summarize,$(LONG_RUNS))

# Run one test in every build and simulator: make test-NAME
test-%: $(OUT)/known.txt
	@rm -f $(addprefix $(OUT)/runs/,$(addsuffix .result,$(call run_names,$*,$($*_SEEDS))))
	@$(MAKE) --no-print-directory $(addprefix $(OUT)/runs/,$(addsuffix .result,$(call run_names,$*,$($*_SEEDS))))
	$(call summarize,$(call run_names,$*,$($*_SEEDS)))

# top_sustained in survey under Verilator, the release run of the sustained load, on the bench without counters.
# It stays on one thread, because two and three threads ran no faster in lite and took two and three times the cores
SUSTAINED_THREADS ?= 1
SUSTAINED_OUT = $(OUT_ROOT)-threads$(SUSTAINED_THREADS)
SUSTAINED_RUN := top_sustained.survey.amber.verilator

sustained-survey:
	@rm -f $(SUSTAINED_OUT)/runs/$(SUSTAINED_RUN).result
	@+$(MAKE) --no-print-directory VERILATOR_THREADS=$(SUSTAINED_THREADS) OUT=$(SUSTAINED_OUT) \
	  $(SUSTAINED_OUT)/runs/$(SUSTAINED_RUN).result
	@grep -q '^PASS' $(SUSTAINED_OUT)/runs/$(SUSTAINED_RUN).result

# Name the runs of one test: make runs-NAME
runs-%:
	@echo $(call run_names,$*,$($*_SEEDS))

# Lint each shipped build
lint:
	@mkdir -p $(OUT)/lint
	@for b in $(BUILDS); do \
	  echo "lint $$b: Verilator -Wall"; \
	  verilator --lint-only -Wall rtl/lint.vlt -f rtl/kg_b1c_$$b.f -f rtl/kg_macros.f --top-module kg_b1c_$$b || exit 1; \
	  echo "lint $$b: slang"; \
	  slang -q -f rtl/kg_b1c_$$b.f -f rtl/kg_macros.f --top kg_b1c_$$b || exit 1; \
	done
	@echo "lint: register map against its generator"
	@rm -rf $(OUT)/lint/regmap && mkdir -p $(OUT)/lint/regmap/sw/include $(OUT)/lint/regmap/doc/spec $(OUT)/lint/regmap/dv/unit/regfile
	@cp doc/spec/registers.rst $(OUT)/lint/regmap/doc/spec/
	@python3 sw/include/kg_b1c_regs_gen.py $(OUT)/lint/regmap
	@for f in sw/include/kg_b1c_regs.h doc/spec/registers.rst dv/unit/regfile/kg_regmap_tb.svh; do \
	  cmp -s $$f $(OUT)/lint/regmap/$$f || { echo "lint: FAIL $$f differs from its generator's output"; exit 1; }; \
	done
	@echo "lint: passed"

# Planted faults of the units whose own tests pass
MUTANT_UNITS := meas dma frontend codegen mgr regfile lane loop acq sync timing
mutants:
	@bash dv/mutants/run.sh $(MUTANT_UNITS)

# Formal proofs at small sizes
formal:
	@bash formal/run.sh $(OUT)/formal

# Structural checks by synthesis
elab:
	@mkdir -p $(OUT)/elab
	@for b in $(BUILDS); do \
	  echo "elab $$b"; \
	  $(ELAB_CMD) --top kg_b1c_$$b -f rtl/kg_b1c_$$b.f > $(OUT)/elab/$$b.log 2>&1 || { cat $(OUT)/elab/$$b.log; exit 1; }; \
	  grep -q "$(ELAB_REPORT_MARK)" $(OUT)/elab/$$b.log || { echo "elab $$b: no report"; exit 1; }; \
	done
	@echo "elab: passed"

# Synthesis of the full builds at the slow corner, each in its own folder (SYNTH_BUILDS=lite for one)
ASAP7_LIB_DIR ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_BUILDS ?= survey lite
SYNTH_THREADS ?= 2
SYNTH_CELL_LIBS := $(addprefix $(ASAP7_LIB_DIR)/asap7sc7p5t_,AO_RVT_SS_nldm_211120.lib.gz \
  INVBUF_RVT_SS_nldm_220122.lib.gz OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib \
  SIMPLE_RVT_SS_nldm_211120.lib.gz)
SYNTH_MACRO_LIBS = $(patsubst rtl/macros/%.sv,$(ASAP7_LIB_DIR)/%.lib,$(shell cat rtl/kg_macros.f))

synth:
	@failed=""; \
	for build in $(SYNTH_BUILDS); do \
	  top=kg_b1c_$$build; dir=$(OUT)/synth/$$build; mkdir -p $$dir; \
	  echo "synth: $$top with syn/$$top.sdc, log in $$dir/synth.log"; \
	  if SYNTH_LIBS="$(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS)" /usr/bin/time -f "%e s wall, %U s user, %M KB peak" \
	      -o $$dir/time.txt $(SYNTH_RUN) $$top rtl/$$top.f syn/$$top.sdc $$dir $(SYNTH_THREADS) > $$dir/synth.log 2>&1; then \
	    echo "synth: $$build took $$(cat $$dir/time.txt)"; \
	    $(PYTHON) $(SYNTH_REPORT) $$dir/synth.log > $$dir/report.txt || failed="$$failed $$build"; \
	    cat $$dir/report.txt; \
	  else \
	    tail -n 30 $$dir/synth.log; \
	    failed="$$failed $$build"; \
	  fi; \
	done; \
	if [ -n "$$failed" ]; then echo "synth: FAIL$$failed"; exit 1; fi

# Synthesis of one unit through its wrapper in syn/, which registers every port (make synth-unit-kg_chan_mgr)
synth-unit-%:
	@mkdir -p $(OUT)/synth-$*
	@echo "synth: $*_unit with syn/$*_unit.sdc, log in $(OUT)/synth-$*/synth.log"
	@SYNTH_LIBS="$(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS)" $(SYNTH_RUN) $*_unit syn/$*_unit.f \
	  syn/$*_unit.sdc $(OUT)/synth-$* $(SYNTH_THREADS) > $(OUT)/synth-$*/synth.log 2>&1 || \
	  { tail -n 30 $(OUT)/synth-$*/synth.log; exit 1; }
	@$(PYTHON) $(SYNTH_REPORT) --paths 20 $(OUT)/synth-$*/synth.log

# Layout of the reduced survey build, outside CI
PNR_CORES ?= 2

pnr:
	@SYNTH_LIBS="$(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS)" PNR_CORES=$(PNR_CORES) $(PNR_RUN)

clean:
	rm -rf build
