BENCHES += dma
dma_FILES := dv/unit/dma/dma.f
dma_TOP := tb_dma
dma_BUILDS := survey lite
dma_RANDOM_INIT := kg_dma
# Verilator runs the survey build in make test-long only, because its testbench takes a minute and a half
# of processor time to build
dma_CI_BUILDS_verilator := lite

TESTS += dma_rings
dma_rings_BENCH := dma
dma_rings_SEEDS := amber birch

TESTS += dma_raw
dma_raw_BENCH := dma
dma_raw_SEEDS := amber birch

TESTS += dma_raw_wrap
dma_raw_wrap_BENCH := dma
dma_raw_wrap_SEEDS := amber birch

TESTS += dma_reset
dma_reset_BENCH := dma
dma_reset_SEEDS := amber birch

TESTS += dma_ring_full
dma_ring_full_BENCH := dma
dma_ring_full_SEEDS := amber birch

TESTS += dma_burst
dma_burst_BENCH := dma
dma_burst_SEEDS := amber birch
