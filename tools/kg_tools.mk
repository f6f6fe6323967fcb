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
