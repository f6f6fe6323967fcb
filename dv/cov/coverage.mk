# Line, branch and cover-point coverage of the RTL

COVERAGE_TARGET := 90
COVERAGE_EXCLUDE := dv/cov/exclude.vlt
export COVERAGE_CONFIG := $(COVERAGE_EXCLUDE)

# The Verilator runs of make test carry the coverage, each in its own file
COVERAGE_RUNS = $(filter %.verilator,$(CI_RUNS))

# Shortfalls registered as known issues, each with its reason: line, branch or cover:<file>:<name>
COVERAGE_KNOWN :=

# Merge the passed runs' files, then compare the totals and every cover point with their targets.
# A run that failed is left out, because make test has reported it, but a passed run without its file fails
coverage: $(addprefix $(OUT)/runs/,$(addsuffix .result,$(COVERAGE_RUNS)))
	@mkdir -p $(OUT)/coverage
	@rm -f $(OUT)/coverage/merged.dat
	@data=; skipped=0; \
	for r in $(COVERAGE_RUNS); do \
	  case "$$(cat $(OUT)/runs/$$r.result)" in \
	    PASS*) test -s $(OUT)/runs/$$r/coverage.dat || { echo "coverage: no coverage file from $$r"; exit 1; }; \
	           data="$$data $(OUT)/runs/$$r/coverage.dat" ;; \
	    *) echo "coverage: leaving out $$r, which did not pass"; skipped=$$((skipped+1)) ;; \
	  esac; \
	done; \
	echo "coverage: merging $$(echo $$data | wc -w) runs, $$skipped left out"; \
	verilator_coverage --write $(OUT)/coverage/merged.dat $$data > $(OUT)/coverage/merge.log 2>&1 || \
	  { cat $(OUT)/coverage/merge.log; exit 1; }
	@$(PYTHON) dv/cov/report.py --exclude $(COVERAGE_EXCLUDE) --target $(COVERAGE_TARGET) \
	  $(addprefix --known ,$(COVERAGE_KNOWN)) --missed $(OUT)/coverage/missed.txt $(OUT)/coverage/merged.dat
