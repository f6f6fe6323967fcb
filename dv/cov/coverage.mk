# Line, branch and cover-point coverage of the RTL

COVERAGE_TARGET := 90
COVERAGE_EXCLUDE := dv/cov/exclude.vlt
export COVERAGE_CONFIG := $(COVERAGE_EXCLUDE)

# The Verilator runs of make test carry the coverage, each in its own file
COVERAGE_RUNS = $(filter %.verilator,$(CI_RUNS))

# Shortfalls registered as known issues, each with its reason: line, branch or cover:<file>:<name>

# Not hit by any lane run of make test in either build
COVERAGE_KNOWN += cover:kg_lane_nco_chk.sv:c_stop_on_time cover:kg_lane_nco_chk.sv:c_move_late

# Not hit by make test, where no test aims at them
COVERAGE_KNOWN += cover:kg_mgr_cmd_chk.sv:c_credit_full
COVERAGE_KNOWN += cover:kg_regfile_banks_chk.sv:c_read_with_write cover:kg_regfile_chk.sv:c_pop_with_event

# The DMA tests fill the measurement ring only, and no top-level test of make test fills a ring
COVERAGE_KNOWN += cover:kg_dma_chk.sv:c_track_ring_full cover:kg_dma_chk.sv:c_raw_ring_full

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
