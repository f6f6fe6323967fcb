rtl/dma/kg_dma_ring.sv
rtl/dma/kg_dma_writer.sv
rtl/dma/kg_raw_capture.sv
rtl/dma/kg_dma.sv
