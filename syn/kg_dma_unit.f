rtl/build/survey/kg_build_pkg.sv
-f rtl/kg_base.f
-f rtl/kg_macros.f
-f rtl/dma/kg_dma.f
syn/kg_dma_unit.sv
