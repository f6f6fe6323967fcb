TESTS += dma_rings
dma_rings_FILES := dv/unit/dma/dma_rings.f
dma_rings_TOP := tb_dma_rings
dma_rings_BUILDS := survey lite
dma_rings_SEEDS := amber

TESTS += dma_raw
dma_raw_FILES := dv/unit/dma/dma_raw.f
dma_raw_TOP := tb_dma_raw
dma_raw_BUILDS := survey lite
dma_raw_SEEDS := amber

TESTS += dma_reset
dma_reset_FILES := dv/unit/dma/dma_reset.f
dma_reset_TOP := tb_dma_reset
dma_reset_BUILDS := survey lite
dma_reset_SEEDS := amber
