BENCHES += top
top_FILES := dv/tb/top.f
top_TOP := tb_top
top_BUILDS := survey lite
top_RANDOM_INIT := kg_tb_dut
# Verilator runs the top level in lite in make test. In survey it runs there only the tests of features that lite
# lacks (pulses above the gain loop's level, a second antenna, a CW at 20 dB, an unused antenna 1), each through its
# own <test>_CI_BUILDS_verilator. These cost the survey build (17 minutes of processor time) and 27 minutes of runs,
# and the other survey runs go to make test-long to keep make test within its processor-time budget
top_CI_BUILDS_verilator := lite

TESTS += top_smoke
top_smoke_BENCH := top
top_smoke_SEEDS := amber birch
top_smoke_LONG_SEEDS := cedar

TESTS += top_track
top_track_BENCH := top
top_track_SEEDS := amber birch
top_track_LONG_SEEDS := cedar
# Verilator runs birch in make test-long. The loop and lane unit tests track under Verilator on both seeds
top_track_CI_SEEDS_verilator := amber

# Verilator runs this in make test-long only, at one to two minutes a run
TESTS += top_raw
top_raw_BENCH := top
top_raw_SEEDS := amber birch
top_raw_CI_BUILDS_verilator := none
top_raw_LONG_SEEDS := cedar

TESTS += top_reset
top_reset_BENCH := top
top_reset_SEEDS := amber birch
top_reset_LONG_SEEDS := cedar
# Verilator runs birch in make test-long. Each unit's reset test runs under Verilator on both seeds
top_reset_CI_SEEDS_verilator := amber

TESTS += top_random_init
top_random_init_BENCH := top
top_random_init_SEEDS := amber birch
top_random_init_LONG_SEEDS := cedar
# Verilator runs birch in make test-long. Every Verilator run starts from random values
top_random_init_CI_SEEDS_verilator := amber

TESTS += top_lock
top_lock_BENCH := top
top_lock_SEEDS := amber
top_lock_LONG := 1

TESTS += top_sustained
top_sustained_BENCH := top
top_sustained_SEEDS := amber
top_sustained_LONG := 1
# Verilator stops at the first failed check by default, which would hide the run's closing figures. A failed
# assertion still fails the run, because the runner counts the error lines of the log
top_sustained_FLAGS_verilator := +verilator+error+limit+1000000

# Floating-point model of correlation peaks and jitter bounds
.PHONY: py-model
py-model:
	@mkdir -p $(OUT)/py
	$(PYTHON) dv/py/kg_b1c_model.py --out $(OUT)/py/kg_b1c_model.json

# Model of the time from a signal's removal to the loss of lock of a locked channel
.PHONY: loss-time
loss-time:
	@mkdir -p $(OUT)/py
	$(PYTHON) dv/py/loss_time.py --out $(OUT)/py/loss_time.txt

# Float model of the notch filters, also writing the C/N0 table of the top-level notch tests
.PHONY: notch-model
notch-model:
	@mkdir -p $(OUT)/py
	$(PYTHON) dv/py/notch_model.py --out $(OUT)/py/notch_model.txt

# A 10 ms snapshot capture, then pull-in to lock on the handed-off channel
TESTS += top_search_lock
top_search_lock_BENCH := top
top_search_lock_SEEDS := amber
top_search_lock_LONG := 1

# Each of these waits for one 10 ms snapshot capture (3.3 M cycles) before its first search, so
# Verilator, at five to ten minutes a run, runs them in make test-long only
TESTS += top_search_absent
top_search_absent_BENCH := top
top_search_absent_SEEDS := amber
top_search_absent_CI_BUILDS_verilator := none

TESTS += top_job_queue
top_job_queue_BENCH := top
top_job_queue_SEEDS := amber
top_job_queue_CI_BUILDS_verilator := none

TESTS += top_pps
top_pps_BENCH := top
top_pps_SEEDS := amber birch
# Verilator runs birch in make test-long. The timing unit tests run under Verilator on both seeds
top_pps_CI_SEEDS_verilator := amber

TESTS += top_time_mark
top_time_mark_BENCH := top
top_time_mark_SEEDS := amber birch

TESTS += top_blanking
top_blanking_BENCH := top
top_blanking_SEEDS := amber birch
# Verilator runs birch in make test-long. The front end's blanking tests run under Verilator on both seeds
top_blanking_CI_SEEDS_verilator := amber

# Verilator runs this and top_move in make test-long only, at two to six minutes a run
TESTS += top_stream
top_stream_BENCH := top
top_stream_SEEDS := amber
top_stream_CI_BUILDS_verilator := none

TESTS += top_move
top_move_BENCH := top
top_move_SEEDS := amber
top_move_CI_BUILDS_verilator := none

# Lock, then 16 signs of 10 ms each before the sync (about 255 ms of sample time in lite)
TESTS += top_sec_sync
top_sec_sync_BENCH := top
top_sec_sync_SEEDS := amber
top_sec_sync_LONG := 1

# Sync, then 20 ms and 100 ms pilot sums across the wrap of the secondary code
TESTS += top_coherent
top_coherent_BENCH := top
top_coherent_SEEDS := amber
top_coherent_LONG := 1

# Lock of four channels before the loss, then a search per channel
TESTS += top_reacq
top_reacq_BENCH := top
top_reacq_SEEDS := amber
top_reacq_LONG := 1

# Host stop of a channel whose request waits and release of a channel whose search runs
TESTS += top_reacq_stop
top_reacq_stop_BENCH := top
top_reacq_stop_SEEDS := amber
top_reacq_stop_LONG := 1

# Lock of three channels, a 120 ms outage of every signal, then a narrow search per channel after the return
TESTS += top_reacq_outage
top_reacq_outage_BENCH := top
top_reacq_outage_SEEDS := amber
top_reacq_outage_LONG := 1

# Three channels lose lock in an outage that lasts to the end. One fails every retry and is released, and a STOP and
# a RELEASE after the first fail end the other two channels' retries
TESTS += top_reacq_retries
top_reacq_retries_BENCH := top
top_reacq_retries_SEEDS := amber
top_reacq_retries_LONG := 1

TESTS += top_mark_stamp
top_mark_stamp_BENCH := top
top_mark_stamp_SEEDS := amber

TESTS += top_pps_modes
top_pps_modes_BENCH := top
top_pps_modes_SEEDS := amber

TESTS += top_blank_boundary
top_blank_boundary_BENCH := top
top_blank_boundary_SEEDS := amber

# Two streaming channels over several hundred milliseconds take up to 15 minutes under Verilator
TESTS += top_stream_rates
top_stream_rates_BENCH := top
top_stream_rates_SEEDS := amber
top_stream_rates_LONG := 1

# Lock of four channels, then sixteen 10 ms signs before the requests queue
TESTS += top_sync_gen
top_sync_gen_BENCH := top
top_sync_gen_SEEDS := amber
top_sync_gen_LONG := 1

# Pull-in from half a chip off until the side-peak step and some 10 ms dumps after it
TESTS += top_side_peak
top_side_peak_BENCH := top
top_side_peak_SEEDS := amber
top_side_peak_LONG := 1

# Three failed searches, a STOP, a restart and a loss of lock, each a few tens of milliseconds apart
TESTS += top_sync_retry
top_sync_retry_BENCH := top
top_sync_retry_SEEDS := amber
top_sync_retry_LONG := 1

# Adaptive notch. Each short test runs a few milliseconds of signal around the interference. The long ones lock the
# channels, take the noise from probe channels on unused codes, and compare each channel's C/N0 loss against
# baselines before and after the interference with the floating-point model's figure
TESTS += top_notch_cw
top_notch_cw_BENCH := top
top_notch_cw_SEEDS := amber
top_notch_cw_FLAGS := +jn_db=10

TESTS += top_notch_cw_20
top_notch_cw_20_BENCH := top
top_notch_cw_20_BUILDS := survey
top_notch_cw_20_SEEDS := amber
top_notch_cw_20_FLAGS := +jn_db=20
top_notch_cw_20_CI_BUILDS_verilator := survey

TESTS += top_notch_cw_30
top_notch_cw_30_BENCH := top
top_notch_cw_30_BUILDS := survey
top_notch_cw_30_SEEDS := amber
top_notch_cw_30_FLAGS := +jn_db=30

TESTS += top_notch_cw_long
top_notch_cw_long_BENCH := top
top_notch_cw_long_SEEDS := amber
top_notch_cw_long_FLAGS := +jn_db=10 +long
top_notch_cw_long_LONG := 1

TESTS += top_notch_cw_20_long
top_notch_cw_20_long_BENCH := top
top_notch_cw_20_long_BUILDS := survey
top_notch_cw_20_long_SEEDS := amber
top_notch_cw_20_long_FLAGS := +jn_db=20 +long
top_notch_cw_20_long_LONG := 1

TESTS += top_notch_cw_30_long
top_notch_cw_30_long_BENCH := top
top_notch_cw_30_long_BUILDS := survey
top_notch_cw_30_long_SEEDS := amber
top_notch_cw_30_long_FLAGS := +jn_db=30 +long
top_notch_cw_30_long_LONG := 1
# Each channel loses 14.6 to 14.8 dB of C/N0 against the model's 8.1 dB (README, known issues)
top_notch_cw_30_long_KNOWN_BUILDS := survey

# The same CW with the notch off must cost every channel its lock or more than 10 dB of C/N0
TESTS += top_notch_cw_off
top_notch_cw_off_BENCH := top
top_notch_cw_off_SEEDS := amber
top_notch_cw_off_FLAGS := +jn_db=10 +long +notch_off
top_notch_cw_off_LONG := 1

TESTS += top_notch_two
top_notch_two_BENCH := top
top_notch_two_SEEDS := amber

TESTS += top_notch_two_long
top_notch_two_long_BENCH := top
top_notch_two_long_SEEDS := amber
top_notch_two_long_LONG := 1
# Each channel loses more C/N0 than the model gives, by 2.3 to 2.6 dB in survey and up to 1.21 dB in lite
# (README, known issues)
top_notch_two_long_KNOWN_BUILDS := survey lite

# Survey only: the lite build's 2-bit input has no level above the gain loop's operating point that would set
# pulses apart for the blanker
TESTS += top_notch_pulses
top_notch_pulses_BENCH := top
top_notch_pulses_BUILDS := survey
top_notch_pulses_SEEDS := amber
top_notch_pulses_CI_BUILDS_verilator := survey

TESTS += top_notch_pulses_long
top_notch_pulses_long_BENCH := top
top_notch_pulses_long_BUILDS := survey
top_notch_pulses_long_SEEDS := amber
top_notch_pulses_long_LONG := 1

TESTS += top_notch_switch
top_notch_switch_BENCH := top
top_notch_switch_SEEDS := amber

TESTS += top_notch_sweep
top_notch_sweep_BENCH := top
top_notch_sweep_SEEDS := amber

TESTS += top_notch_sweep_long
top_notch_sweep_long_BENCH := top
top_notch_sweep_long_SEEDS := amber
top_notch_sweep_long_LONG := 1

TESTS += top_notch_noise
top_notch_noise_BENCH := top
top_notch_noise_SEEDS := amber

TESTS += top_notch_noise_long
top_notch_noise_long_BENCH := top
top_notch_noise_long_SEEDS := amber
top_notch_noise_long_LONG := 1

# A 10 ms snapshot capture under the interference before the search. Under Verilator the capture is counted from
# antenna 0's last notch event and overlaps the move, which takes 4.6 M cycles against 6.5 M. The simulator keeps
# the full wait after the move
TESTS += top_notch_antenna
top_notch_antenna_BENCH := top
top_notch_antenna_BUILDS := survey
top_notch_antenna_SEEDS := amber
top_notch_antenna_CI_BUILDS_verilator := survey
top_notch_antenna_FLAGS_verilator := +overlap_capture

# A schedule re-aligned after a clear of enable, from a running grid and from a first epoch far ahead
TESTS += top_meas_realign
top_meas_realign_BENCH := top
top_meas_realign_SEEDS := amber birch

# A zero-length raw capture after a counted one clears the block count and writes nothing
TESTS += top_raw_zero
top_raw_zero_BENCH := top
top_raw_zero_SEEDS := amber birch

# The event window reads zero while the queue is empty, after reset and after the last pop
TESTS += top_event_empty
top_event_empty_BENCH := top
top_event_empty_SEEDS := amber birch

# Survey start-ups with antenna 1 held in reset and its clock stopped after one to three rises, then 3 ms of
# signal and a core reset during the stop
TESTS += top_ant1_unused
top_ant1_unused_BENCH := top
top_ant1_unused_BUILDS := survey
top_ant1_unused_SEEDS := amber birch
top_ant1_unused_CI_BUILDS_verilator := survey
# Verilator runs birch in make test-long, at four minutes a run
top_ant1_unused_CI_SEEDS_verilator := amber
