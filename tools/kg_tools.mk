# Team tool commands

PRIMARY_SIMULATOR := poppy
SYNTHESIS_CMD := gatesyn
ROUTER_CMD := laypnr
EQUIVALENCE_CMD := eqcheck

# Structural checks: no latch, loop, undriven or multiply driven net
ELAB_CMD = $(SYNTHESIS_CMD) lint --rules chip --no-latches $(foreach m,$(shell cat rtl/kg_macros.f),--ours $(m))
ELAB_REPORT_MARK := generated-by: gatesyn

BUILD_BENCH := tools/build_bench.sh
RUN_TEST := tools/run_test.sh

# Synthesis of one build at the slow corner, and its report reader
SYNTH_RUN = $(SYNTHESIS_CMD) tools/synth.tcl
SYNTH_REPORT := tools/synth_report.py

# Layout: the router runs the stock flow in place of OpenROAD. The hook keeps the ports of kept
# modules (set_opt_config -keep_module_ports) in every stage, so that each unit can be proved alone,
# because the router's own PNR_KEEP_MODULES left global placement free to add ports.
PNR_HOOK := $(abspath tools/pnr_keep_modules.tcl)
PNR_HOOK_STEPS := FLOORPLAN MACRO_PLACE TAPCELL PDN GLOBAL_PLACE_SKIP_IO IO_PLACEMENT GLOBAL_PLACE RESIZE \
  DETAIL_PLACE REPAIR_TIMING_POST_PLACE CTS GLOBAL_ROUTE DETAIL_ROUTE FILLCELL DENSITY_FILL FINAL_REPORT
PNR_HOOKS = $(foreach step,$(PNR_HOOK_STEPS),PRE_$(step)_TCL=$(PNR_HOOK))
ROUTER_EXE = $(shell command -v $(ROUTER_CMD))
EQUIVALENCE_RUN := tools/pnr_eqcheck.sh
GATE_SIM_FLAGS := -nospecify
PNR_RUN = $(PNR_HOOKS) PNR_KEEP_MODULES=1 SYNTH_RUN="$(SYNTH_RUN)" SYNTH_REPORT=$(SYNTH_REPORT) ROUTER_EXE=$(ROUTER_EXE) EQUIVALENCE_RUN=$(EQUIVALENCE_RUN) \
  RUN_TEST=$(RUN_TEST) PRIMARY_SIMULATOR=$(PRIMARY_SIMULATOR) GATE_SIM_FLAGS=$(GATE_SIM_FLAGS) pnr/run.sh
