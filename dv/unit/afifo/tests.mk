BENCHES += afifo
afifo_FILES := dv/unit/afifo/afifo.f
afifo_TOP := tb_afifo
afifo_BUILDS := survey lite
afifo_RANDOM_INIT := kg_async_fifo

TESTS += afifo_reset_skew
afifo_reset_skew_BENCH := afifo
afifo_reset_skew_SEEDS := amber birch

TESTS += afifo_restart_settling
afifo_restart_settling_BENCH := afifo
afifo_restart_settling_SEEDS := amber birch

TESTS += afifo_stopped_clock
afifo_stopped_clock_BENCH := afifo
afifo_stopped_clock_SEEDS := amber birch

TESTS += afifo_reset_held_stop
afifo_reset_held_stop_BENCH := afifo
afifo_reset_held_stop_SEEDS := amber birch
