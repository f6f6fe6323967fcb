BENCHES += sync
sync_FILES := dv/unit/sync/sync.f
sync_TOP := tb_sync
sync_BUILDS := survey lite
sync_RANDOM_INIT := kg_sec_sync kg_codegen
# Verilator runs the survey build in make test-long only, because its testbench takes two and a half
# minutes of processor time to build
sync_CI_BUILDS_verilator := lite

TESTS += sync_random
sync_random_BENCH := sync
sync_random_SEEDS := amber birch

TESTS += sync_corners
sync_corners_BENCH := sync
sync_corners_SEEDS := amber birch

TESTS += sync_queue
sync_queue_BENCH := sync
sync_queue_SEEDS := amber birch

TESTS += sync_reset
sync_reset_BENCH := sync
sync_reset_SEEDS := amber birch
