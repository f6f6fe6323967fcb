rtl/chk/kg_dma_writer_chk.sv
rtl/chk/kg_dma_ring_chk.sv
rtl/chk/kg_dma_raw_chk.sv
rtl/chk/kg_dma_chk.sv
rtl/chk/kg_dma_bind.sv
