# Team tool commands

SIMULATOR_CMD := poppy
SYNTHESIS_CMD := gatesyn
ROUTER_CMD := laypnr
EQUIVALENCE_CMD := eqcheck

# Structural checks of one build, $(1) = build name
define elab_build
	$(SYNTHESIS_CMD) lint --top kg_b1c_$(if $(filter pnr,$(1)),survey,$(1)) --rules chip --no-latches \
	  -f rtl/kg_b1c_$(1).f $(foreach m,$(shell cat rtl/kg_macros.f),--ours $(m)) \
	  > $(OUT)/elab/$(1).log 2>&1 || { cat $(OUT)/elab/$(1).log; exit 1; }
	@grep -q "generated-by: gatesyn" $(OUT)/elab/$(1).log || { echo "elab $(1): no report"; exit 1; }
	@echo "elab $(1): passed"
endef

RUN_TEST := tools/run_test.sh
