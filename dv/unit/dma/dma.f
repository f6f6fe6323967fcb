-f rtl/dma/kg_dma.f
-f rtl/chk/kg_dma_chk.f
+incdir+dv/unit/dma
dv/models/kg_tb_test_pkg.sv
dv/unit/dma/tb_dma_axi_mem.sv
dv/unit/dma/tb_dma_harness.sv
dv/unit/dma/tb_dma.sv
