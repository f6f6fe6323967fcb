Verification plan
=================

Every unit has a self-checking testbench, the loop engine has a closed-loop testbench fed with
modeled dumps, and the two tops have a testbench built from models of the outside world. Expected
values come from models written from the specification, never from the design. The top-level models
and the loop engine's testbench were written without reading the RTL bodies.

Every test is registered in a ``tests.mk`` file beside it and runs in both builds under the simulator
and under Verilator, with the bound checkers on. Seeds have readable names (``amber``). A run passes
only when the simulator exits with status 0, the log holds no failed assertion or error message of
either simulator, and the test's closing line reports at least one check and no failure. The result line
of a failed run gives the number of such messages. The log is read because a run with a raised error
limit, such as the Verilator run of ``top_sustained``, goes on past a failed assertion and exits with
status 0. Every testbench has a cycle watchdog. The design starts every run from random state. The tests
of the acquisition engine and of its search array also run in the reduced layout build (``pnr``, 128
hypotheses).

Models
------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Model
     - Use
   * - Multi-satellite B1C generator (``dv/models``)
     - Signal equation of "Analysis on BDS B1C Signal Interface", section 1, with its power ratios,
       Weil codes from its own Legendre computation, Doppler and carrier-aided code Doppler, noise at a
       set C/N0, random symbols, the secondary code and a delay per antenna
   * - Front-end model
     - Quantizer with a gain response to the block's gain output, sample clocks with phase offset and
       jitter
   * - AXI4 memory slave
     - Random AW, W and B stalls, a 50 % write-backpressure mode and error injection
   * - AXI4-Lite host
     - Register offsets from the C header ``sw/include/kg_b1c_regs.h`` through DPI-C, so a wrong offset
       fails a test
   * - Time-mark source
     - Rising edges at random phase for the lite build
   * - Transaction-level reference model
     - NCO phase as the sum of programmed rates, dump and record sequencing, measurement records, ring
       sequencing and raw capture contents
   * - Dump-level signal model (loop engine testbench)
     - Expected complex correlation of every tap for given code, subcarrier and carrier errors, with
       correlated noise at a set C/N0
   * - NumPy models (``dv/py``)
     - Correlation shapes, the PLL jitter bound from linearized theory and a floating-point DLL model
   * - Acquisition model (``dv/py/acq_model.py``)
     - Decimated B1C samples, the jobs of each test and the expected peaks from a floating-point
       search of the same snapshots, written before the run. It also gives the peak errors and
       ratios of searches on windows that the signal covers only partly
   * - Unit reference models of the acquisition array and back end
     - The array's partials from its own Legendre table, code NCO and wipe table, and the back end's
       FFT, bin powers, tracker and ratio tests written from the specification
   * - Synchronizer and timing reference models
     - Every secondary-code score as a correlation of signs with chips from the model's own Legendre
       sequence, and the 1PPS schedule and time-mark stamps stepped once per cycle

Tests
-----

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Test
     - What it checks
   * - ``fe_fifo_order``
     - Sample order and count through the FIFOs with random clock phase and jitter, the whole front-end
       chain against its model
   * - ``fe_reset_domains``
     - Each domain's reset alone in mid-traffic, a one-cycle core reset, no stale sample, a sample in the
       first cycle after each reset
   * - ``fe_reset_tail``
     - One-cycle resets of the core and of each antenna swept over the last four sample cycles of a FIFO
       flush handshake started by the same or the other side, no stale sample and the first sample
       within 12 sample cycles of each reset
   * - ``afifo_reset_skew``
     - The sample FIFO alone, with a synchronizer model that takes chosen bits of a word one edge
       late: write resets of one and more cycles at every pointer value, in mid-traffic and while full,
       read resets and flushes, and random lateness on both words. No sample taken in or before a
       reset is delivered, the level never exceeds the depth, and order holds
   * - ``afifo_stopped_clock``
     - The sample FIFO alone, with the write clock stopped for at least 200 core cycles across a read
       reset, on an idle FIFO and in a write reset released during or after the stop, also with random
       lateness on both words. The read side stays busy until the clock runs again, no sample from
       before the reset is delivered, order holds, and the first sample delivered is taken within 12
       sample cycles of the restart
   * - ``afifo_reset_held_stop``
     - The sample FIFO alone, with the write reset held while the write clock rises one to three times
       after the read reset is released and then stops, also from power-up with both clocks running.
       The write reset is released during the stop or after the restart, also with random lateness on
       both words. The read side stays busy through the stop, no sample from before the reset is
       delivered, order holds, and the first sample delivered is taken within 12 sample cycles of
       the restart or of the write reset's release, whichever is later
   * - ``afifo_restart_settling``
     - The sample FIFO alone, with a read reset while the write clock is stopped on an idle FIFO or in
       a write reset, and the clock restarting so that one to three write edges fall before the read
       side's settling time ends, also with stops that begin just before the read reset and with
       random lateness on both words. The write reset is released before the restart or one or two
       edges after it. The read side stays busy until the write side answers, no sample from before
       the reset is delivered, order holds, and samples flow again within 12 sample cycles
   * - ``fe_realign``
     - Antenna 0 reset re-pairing antenna 1, realignment events and counts
   * - ``fe_rate_offset``
     - Overflow and underrun counts under a frequency offset
   * - ``fe_dc_blank``
     - DC removal and blanking against the model
   * - ``fe_agc_settle``
     - AGC settling on a front-end gain model, override and loop off
   * - ``fe_agc_blanking``
     - A level step that blanks most samples must lower the gain (case R2-2)
   * - ``fe_decimator``
     - Decimator output bit-exact against a direct-form model, group delay
   * - ``fe_blank_runtime``
     - Blanking lowered, raised and switched off on a random cycle of a slot under pulsed interference,
       every slot sample and blank count against the model's ``slot_start`` rule
   * - ``fe_notch_modes``
     - Each notch mode and setting changed on a random cycle of a slot under a CW: forced, auto behind
       a notching unit, ``a`` and step shift outside their range, fixed zeros inside, on and outside
       the unit circle, fixed to forced and auto, gain override and level, and a mode change at every
       slot start. Every slot sample, decimated sample, status field, flag and event against the
       notch model
   * - ``fe_notch_engage``
     - Both units in auto engage on a CW and disengage after it goes, with the default lite
       off-threshold. Unit 1 engages only while unit 0 notches and stops in the same sample as unit 0.
       The flag falls ``settle`` samples after the last notched one, and a stalled event bus keeps
       one entry per unit and antenna, in order, and counts every other change as a drop
   * - ``fe_notch_blank``
     - Blanked bursts and absent antenna 1 samples through the notch, zero output and frozen zero
       while every sample is held
   * - ``fe_notch_bound``
     - Zero pushed against ``|z0| <= 1`` by a full-scale CW at step shift 0, refused updates, fixed
       zeros on and outside the bound and the start of adaptation from them
   * - ``fe_notch_clip``
     - Clipped full-scale CW at ``a`` = 8 without an ``xf`` limit, ``y`` saturation counts after a
       change of ``a`` to 3, and requantizer clipping under a gain override
   * - ``fe_notch_random``
     - Random settings of every field, interferers, pulses, DC removal and blanking in 16 phases,
       against the notch model
   * - ``fe_notch_reset``
     - Core and antenna resets with a unit engaged and new settings in the first cycle after each.
       Every unit in the state of mode off with its zero at the rest value, and no event
   * - ``fe_notch_bypass``
     - Noise alone with both units in auto and the defaults, every sample equal to the blanker's
       and no event
   * - ``fe_notch_settings``
     - A CW that drives a unit in auto to engage while its step shift, hold and thresholds are
       rewritten at every slot start, so that the engage lands in a sample whose settings changed
   * - ``codegen_store``
     - Both Legendre stores against a direct residue set, fill time, arbitration, reset in mid-fill
   * - ``codegen_fetch_points``
     - Chips at both pointer wraps, at the epoch and for p = 10243 with w = 5121 over a full period
   * - ``codegen_fetch_sweep_w``, ``codegen_fetch_sweep_p``
     - Every w and every p of the primary and secondary codes against the Weil definition
   * - ``codegen_fetch_stress``, ``codegen_fetch_jump``
     - Six fetch units at full lookup rate, every buffer at a short-refill seam at once, chip and
       secondary jumps
   * - ``codegen_fetch_period``
     - Continuous lookups over a whole code period, the corner code included
   * - ``lane_taps``
     - Every tap against the model on random samples and a B1C-like signal, dump labels
   * - ``lane_nco_sum``
     - Phase equals the sum of programmed rates across rate changes and late updates
   * - ``lane_dump_order``
     - Every channel dumping on one sample, order under backpressure
   * - ``lane_updates``
     - Stale generations, command and loop update on one sample, move ahead of loop updates, reset
   * - ``lane_capture_epoch``
     - Capture on a sample that is also a code epoch
   * - ``lane_stop_move``
     - A STOP on the sample that ends an interval and one a sample earlier, dumps and late count, two late
       MOVEs (by 2 and 300 samples) applied and counted with no phase correction
   * - ``lane_full_scale`` (long)
     - A worst-case 10 ms dump with no overflow
   * - ``loop_cordic``, ``loop_divider``, ``loop_log2``
     - Loop engine arithmetic against integer models
   * - ``loop_burst``
     - Simultaneous dumps of every channel plus commands, worst dump-to-update latency
   * - ``loop_restart``
     - Stop and restart of a channel while its dump is in the pipeline
   * - ``loop_costas``
     - A channel settling at pi and one at 0, polarity and soft-symbol signs
   * - ``loop_pullin``, ``loop_loss``, ``loop_reset``, ``loop_edges``, ``loop_sidepeak``
     - Pull-in and lock, loss of lock, reset, edge cases and side-peak recovery
   * - ``loop_jitter``
     - PLL and DLL jitter at 45 dB-Hz against the NumPy bounds
   * - ``loop_sync``
     - Three channels on a random secondary index synchronize, then secondary labels, polarity,
       four-quadrant carrier and soft-symbol signs against the signal
   * - ``loop_sync_gen``
     - Restarts while a request waits in the engine and in the synchronizer (old results dropped as
       stale), and a failed result followed by a retry
   * - ``loop_coherent``
     - 20 ms and 100 ms coherent sums across the secondary wrap from 1799 to 0, every closing
       ``coherent_disc`` against the testbench's sum, lock held
   * - ``loop_stream``
     - A streaming channel driven by host rate writes inside, before and after the next dump's window,
       a dump record and an update per dump, a closed-loop channel alongside
   * - ``loop_jitter_coherent`` (long)
     - PLL jitter with 20 ms and 100 ms coherent integration against linearized theory
   * - ``sync_random``
     - Sixty requests with random codes, offsets, polarities, counts and flip rates, every result field
       against a correlation model, while every other client reads the stores
   * - ``sync_corners``
     - Windows across chip 1,799, store-end pointers, corner codes, counts of 0, 1, 2, 128 and 200,
       thresholds at and above N, and the search time
   * - ``sync_queue``
     - Ten requests with results held back, so the request port stalls, then results in order
   * - ``sync_reset``
     - Reset in mid-search with a request queued, no result from before it, a request in the first
       cycle after it
   * - ``acq_ctl_capture``, ``acq_ctl_freeze``
     - Capture following the hint, count restarts, waiting and freezing jobs, reuse of the frozen bank,
       capture held while the array reads, and the frozen fields of the bank report, against the
       testbench's own capture model
   * - ``acq_ctl_order``
     - Pass order and fields for wrapping block ranges, clamped counts and an even bin count
   * - ``acq_ctl_counters``
     - Counters, ``busy`` and ``job_active`` with a clear in mid-job, one ``done_event`` per result
   * - ``acq_array_pass``, ``acq_array_last_block``, ``acq_array_doppler``
     - Every partial of every hypothesis against the model, on a random block, on the last block with
       its surplus cells, and with code Doppler of both signs
   * - ``acq_array_back_to_back``, ``acq_array_buffer_wait``, ``acq_array_reset``
     - Pass-to-pass gap, a pass waiting for a busy buffer, reset in mid-pass and a pass in the first
       cycle after it
   * - ``acq_backend_plain``, ``acq_backend_offset``, ``acq_backend_flip``
     - Bin powers, final sums and results exactly against the model, for a peak on a fine bin, 30 Hz off
       a bin and with a sign flip at the code epoch
   * - ``acq_backend_edge``, ``acq_backend_tie``
     - Peaks on coarse-bin edges seen in two tiles, and equal tiles merged with the higher tile
       labelling the peak
   * - ``acq_backend_wrap``, ``acq_backend_surplus``
     - Code-phase wrap from 40,919 to 0 and loud surplus cells in the last block
   * - ``acq_backend_four``, ``acq_backend_absent``
     - Four peaks in order with a fifth merged, and noise alone failing the ratio tests
   * - ``acq_backend_buffers``, ``acq_backend_reset``
     - Two passes queued, buffer reuse and a stalled result, reset while the FFT runs
   * - ``acq_present_absent``
     - A present satellite passes and an absent code on the same frozen snapshot fails, the peak and
       n0 against the floating-point model and the signal
   * - ``acq_sign_flip``, ``acq_fine_30hz``
     - A secondary sign change inside the snapshot, and a Doppler 30 Hz off a fine bin
   * - ``acq_epoch_early``, ``acq_backend_flip_early``
     - A secondary sign change 61 samples into a partial with the signal between two fine bins,
       searched with a runner-up threshold of 4
   * - ``acq_coarse_edge``, ``acq_coarse_alias``, ``acq_bin_480hz``
     - Doppler on a coarse-bin edge, a weaker alias in the tile searched first, and 480 Hz above a
       coarse centre (case R2-1)
   * - ``acq_wipe_image``
     - A tile wiped at a multiple of 125 Hz, where an image of a coarse wipe table would fold onto the
       peak's fine bin
   * - ``acq_short_follow``
     - A new-snapshot job right behind a one-snapshot job, before its capture is complete, waits for it
   * - ``acq_four_after_long`` (long)
     - A four-snapshot job after a capture longer than the ring (case R2-4)
   * - ``acq_phase_edges``
     - Peaks at code phase 20 and at the end of the code, with a block range that wraps
   * - ``acq_code_doppler``
     - Code phase with a carrier Doppler of 4 kHz of either sign
   * - ``acq_busy_counters``, ``acq_reset_mid_job``
     - Counters against the testbench's counts with random result backpressure, reset in mid-job and
       the next job answered
   * - ``acq_busy_target`` (long)
     - Array busy over two eleven-bin, four-block jobs against the 90 % target
   * - ``mgr_job_refuse``
     - A push to a full queue refused and counted, queue order, the hint following the head
   * - ``mgr_commands``
     - Rate write, settings, a move at its sample, a refused START, RELEASE
   * - ``mgr_move_window``
     - MOVE leads at the edges of the 64 to 255 sample window, with and without a borrow from the low
       byte of n, a MOVE before the booked port, and a STOP right after a refused far MOVE
   * - ``mgr_handoff``
     - Host starts bit for bit against the exact integer model, wrap corners, offset limits
   * - ``mgr_result_handoff``
     - Search results at every n0 fraction corner and at Doppler and code-phase edges, the start within
       0.01 chip and one rate step, lowest free channel, named channel, no free channel, events
   * - ``mgr_handoff_burst``
     - Eight results for the channels of one lane, none late, 49 samples apart in survey and 21 in lite
   * - ``mgr_reacq_all``
     - Every channel loses lock at once and is searched once, then restarted or released, the prediction
       inside the searched blocks, every search narrow, at most one window frozen for the first
       search and one for each antenna, events queued or dropped
   * - ``mgr_reacq_stop``
     - Stop and release while the request waits and while the search runs, stale results dropped
   * - ``mgr_reacq_capture``
     - A reacquisition of two snapshots after a host job that waited for its capture waits in the
       manager for the next complete capture and searches it narrowly
   * - ``mgr_reacq_share``
     - Channels lost before the frozen window get reuse jobs with three blocks around the bench's own
       prediction for its n0, and every block at an age of 2^24 samples and more. A channel lost after
       the window (in the middle of a capture) waits for the capture. A window replaced before the take
       turns the reuse job into a full new-snapshot search
   * - ``mgr_reacq_retry``
     - Two retries on windows that start after the failed ones, shared by two channels, release after
       the last fail, a stop while a reuse job waits for the engine, a generation change between the
       freeze and the result
   * - ``mgr_reset``
     - Reset with commands, jobs and a reacquisition in flight, ports low in reset and in the first
       cycle after it
   * - ``mgr_credit_full``
     - Eight host STARTs to one lane hold four commands in flight and the host port low, then reach the
       lane unchanged and in order, one code-fetch interval apart
   * - ``mgr_event_window``
     - The event head after a reset from random storage and after the last pop of rounds of results
       and notch events, zero in every cycle without an event, every event against the specification
   * - ``mgr_wrap_cmd``
     - STARTs, STOPs and MOVEs booked across the wrap of the sample counter, with a booking from before
       the wrap and a MOVE whose sample wraps, against the model of the start scheduling
   * - ``mgr_wrap_reacq``
     - Windows and losses on both sides of the wrap of the sample counter, with window reuse, new
       snapshots and retries against the specification
   * - ``mgr_reset_short``
     - A one-cycle core reset that clears the sample counter in mid-traffic, then a START, a STOP and a
       MOVE in the first cycles after it, each apply sample against the model of the start scheduling
   * - ``timing_pps``
     - Random periods, widths and first times in both polarities, a single pulse, a zero width, a
       disable in mid-pulse
   * - ``timing_steer``
     - Steer writes during a pulse, in the cycle of its end, one cycle after it and between pulses, and
       a written time in the past, every edge time and width against the model
   * - ``timing_mark``
     - Forty marks at random times, stamps, counts, events, overrun and acknowledge
   * - ``timing_reset``
     - Reset in mid-pulse with a mark pending, then the output enabled and a mark stamped in the first
       cycle after it
   * - ``timing_wrap``
     - Pulse trains that step across the wrap of the sample counter, a steer written before the wrap
       for a time after it and one written after it for a time before it, and written times 2\ :sup:`47` and
       2\ :sup:`47` − 1 samples after the pulse end
   * - ``regfile_map``
     - Reset value, write mask and source of every register
   * - ``regfile_race``
     - Read and write in one cycle, clear racing an event, commit while busy, access after reset
   * - ``regfile_strobes``
     - Every write-only strobe, the job window and push, the event window and the new interrupt bits at
       the offsets of the C header
   * - ``regfile_bank_race``
     - A bank read from two cycles before to six cycles after a partial bank write, to the same word,
       another word and another bank, the merged word after it
   * - ``regfile_pop_event``
     - Event pops with a new event in the cycle before, the cycle of and the cycle after the pop pulse,
       every event read in order and ``MGR_EVENT`` set by each new one
   * - ``meas_latch``
     - Epoch scheduling, record contents and missed epochs
   * - ``meas_realign``
     - A schedule cleared and set again with a far first epoch, between epochs and while an epoch is
       armed, with new starts ahead, close and in the past. No epoch is armed more than 16 samples
       ahead, the new grid is exact and no epoch is missed
   * - ``meas_wrap``
     - Schedules across the wrap of the sample count with epochs on the last sample and on sample
       zero, a start after the wrap taken up before it, a start 2\ :sup:`47` + 1000 samples ahead and
       a past start before the wrap, every epoch on the grid and none missed. Starts 2\ :sup:`47` − 1,
       2\ :sup:`47` and 2\ :sup:`47` + 1 samples after the reference, of which only the first waits,
       and the count stepped back under that epoch to 2\ :sup:`47` + 16 samples (waits) and
       2\ :sup:`47` + 17 (missed)
   * - ``dma_rings``
     - Entry layout, 4 KB boundaries, write index only after every earlier response, error halt, drops
       and sequence gaps, arbitration
   * - ``dma_raw``
     - Raw capture contents and sample numbers for both sources
       and a capture of zero blocks after a one-block capture, which clears the block count and
       writes nothing
   * - ``dma_raw_wrap``
     - Captures armed before the wrap of the sample counter for a start after it, blocks that run
       across the wrap with every sample in order, a start just before the wrap armed after it, and
       starts exactly 2\ :sup:`47` samples ahead of the next sample (taken at once) and
       2\ :sup:`47` − 1 ahead (waits), for both sources
   * - ``dma_reset``
     - Core reset in mid-burst with the memory reset with it, a write in the first cycle after reset
   * - ``dma_ring_full``
     - The tracking and raw rings filled to their read index, the entries dropped and counted with no
       stall of the producer or of the other rings, the sequence gap the host sees
   * - ``dma_burst``
     - Every channel dumping in one burst beside an epoch of every channel, with write-backs, raw
       capture at full rate and 50 % W ready, no entry dropped and the peak FIFO levels reported
   * - ``top_smoke``
     - Identity registers, code-generator ready, sample time, an access in the first cycle after reset
   * - ``top_track``
     - Host-started channels on generated satellites, start phase, records in per-channel order,
       measurements against the reference model
   * - ``top_raw``
     - Raw capture against the samples sent
   * - ``top_meas_realign``
     - A running measurement schedule re-aligned, and a schedule whose first epoch lies a million
       samples ahead cleared and set again with a near start: every epoch record, ``MEAS_EPOCH_COUNT``,
       ``MEAS_LAST`` and ``MEAS_MISSED``
   * - ``top_raw_zero``
     - A raw capture of zero blocks after a one-block capture, ``RAW_BLOCKS`` 0 and nothing written
   * - ``top_event_empty``
     - The event window from a random start, after each last pop and in the first access after a core
       reset with events queued, every word zero while ``EVENT_HEAD.VALID`` is clear
   * - ``top_notch_cw``, ``_cw_20``, ``_cw_30``
     - Channels at 45 dB-Hz on an antenna with one CW inside the BOC(1,1) main lobe at J/N 10 dB (20
       and 30 dB in survey), every unit in auto with the defaults: the unit engages within 1 ms of the
       CW, its zero's frequency lies within the bound of the notch's Performance section, every
       channel keeps lock, and every record's notch flag follows the events. The long versions
       (``_long``) also hold each channel's C/N0 loss to within 1 dB of ``make notch-model``, and
       ``top_notch_cw_off`` (long) shows that the channels lose lock or more than 10 dB with the notch
       off
   * - ``top_notch_two``
     - Two interferers at different offsets, each unit on its own, in lite two real CWs and an ADC
       offset with no pair on an image
   * - ``top_notch_pulses`` (survey)
     - A CW with pulses that the blanker removes, under the same checks
   * - ``top_notch_switch``
     - A CW switched on and off: the engage and disengage events with their samples, the
       ``NOTCH`` interrupt, the record flag clearing exactly at the settle time after the last notched
       sample, and the output level and requantizer clip count across each change of the notching set
   * - ``top_notch_sweep``
     - A CW swept at 400 kHz/ms at J/N 30 dB, the rate that the specification gives: the output power
       rises by less than 3 dB over the static case
   * - ``top_notch_noise``
     - Noise alone with every unit in auto and the defaults: no unit engages, every dump's taps match
       the samples sent and the decimated captures match a decimator model bit for bit. The long
       version runs 100 ms
   * - ``top_notch_antenna`` (survey)
     - Interference on one antenna while the other antenna's channels track, a move between them, and a
       search through the interference
   * - ``top_reset``
     - Each clock domain's reset alone in mid-traffic, with an access in the first cycle after each
   * - ``top_ant1_unused`` (survey)
     - Antenna 1 left unused from power-up, its reset held and its clock stopped after one to three
       rises following the release of the core reset, then a core reset in mid-run with an access in
       the first cycle after it. Antenna 0 keeps time at the rated rate, antenna 1 never pairs and
       delivers no sample, no error is counted and no assertion fails
   * - ``top_random_init``
     - The tops started from a random state
   * - ``top_lock`` (long)
     - Lock on generated satellites (known issue)
   * - ``top_sustained`` (long)
     - The 30 ms sustained-correlation target. Every channel tracks with search jobs of several
       satellites queued throughout, a continuous raw capture, measurement epochs every 0.1 ms and
       write backpressure, and every dump's taps are checked against the reference model
   * - ``top_search_lock`` (long)
     - A host search job of one code block and three coarse bins on a 45 dB-Hz satellite, its peak
       against the generator, the handoff to the lowest free channel bit for bit against the handoff
       rules, the start within a quarter chip and 62.5 Hz of the generator, and pull-in to lock
   * - ``top_search_absent``
     - A job for a code that no satellite uses fails the ratio tests and starts no channel, and a
       present code on the same frozen snapshot passes with its peak on the generator's phase
   * - ``top_job_queue``
     - Eight jobs fill the queue while the engine is disabled, a ninth push is refused with the count,
       the status bit and the interrupt, and the eight are answered in order once it is enabled
   * - ``top_reacq`` (long)
     - Four locked channels lose lock within one code period with reacquisition set, no retries, 1
       coarse bin and 1 snapshot. Every channel must be searched once and restarted, so a failed
       search, a release or a channel left pending fails the test, and each restart must start
       within a quarter chip and 62.5 Hz of the generator at its start sample, which the
       measurements give, and lock again within 300 ms. Each search's window is checked against the
       choice rules of the channel manager's specification, with the previous search's window as the
       frozen one and E taken from the record that declared the loss, whose sample must be a code
       epoch of the generator within a quarter chip. A channel lost before the frozen window's n0
       must search exactly that window. Any other search must use a new window that starts after the
       frozen one ends, whose newest sample lies between the two polls of ``ACQ_STATUS.BANK_FROZEN``
       that saw its freeze, and that is frozen no later than 80 N + 2 passes after the previous
       freeze or one pass after the loss, whichever is later, plus the other channels' searches.
       Every peak of every result must lie in the three blocks around the block of the generator's
       code phase at the result's n0 (or around a neighbour when that phase is within two chips of a
       block edge), and in the searched coarse bin around the generator's Doppler at the loss.
       ``ACQ_PASSES`` must count 3 passes per search, one freeze must be seen per new window, and
       every channel lost before a searched window must be searched on it. The results' tag, antenna
       and generation and the generation of each ``STARTED`` event are checked too
   * - ``top_reacq_stop`` (long)
     - Two locked channels lose lock while a host search holds the engine. A STOP clears the waiting
       request and that channel is never searched, a RELEASE during the other channel's search
       leaves its result stale, and neither channel restarts or gets a ``RELEASED`` event
   * - ``top_reacq_outage`` (long)
     - Three locked channels with reacquisition set and ``lock_count`` = 2 lose lock in a 120 ms
       outage of every signal, with ``REACQ_SEARCH.RETRIES`` set to cover every window that starts
       before the return (1 coarse bin, 1 snapshot). The retry count comes from the recovery
       section's rule with R - E taken as the outage, 120 / 10 + 2 = 14, and the test fails if it
       exceeds the field's 15. Every channel must lose lock inside the outage. Every search in the outage must fail, no channel
       may be released, and every channel must be restarted by a narrow search (3 blocks, counted in
       ``ACQ_PASSES``) within a quarter chip of the generator. The Doppler must be within 62.5 Hz
       when the window starts at or after the return, and within the partial-window bound of the
       channel manager's specification (Accuracy of the start) when the window straddles it, with m
       taken from the window's n0 and the return sample. The restarted channels take
       ``lock_count`` = 10 from ``HANDOFF_LOCK_CFG``, and each must reach ``TRACK_LOCKED`` with PLL
       lock within 300 ms of its restart. After the last relock the signals stay on for 120 ms, the
       twelve 10 ms dumps in which a loss would be declared, and no relocked channel may leave
       ``TRACK_LOCKED`` or lose lock again. The last restart must come
       within the recovery bound of the channel manager's specification after the return, 180
       passes plus 10 us (22.5 ms) for k = 3, and no channel may be searched on more windows that
       start before the return than that section allows. Each retry must search a later window than
       the failed one, and every channel lost before a searched window (loss epoch below its n0) and
       not restarted from an earlier one must be searched on it as well. To shorten the pull-in, the
       generator turns each satellite's carrier onto its channel's replica after the channel's second
       dump
   * - ``top_reacq_retries`` (long)
     - Three locked channels with reacquisition set and ``REACQ_SEARCH.RETRIES`` = 2 lose lock in an
       outage that lasts to the end. Channel 0 fails exactly three narrow searches, each on a window
       at least one capture after the last, and then gets one ``RELEASED`` event. A STOP on channel 1
       and a RELEASE on channel 2, each after its first failed search, end their retries, and neither
       is searched again in the next 50 ms. Every channel lost before a searched window is searched
       on it, with 3 passes per search in ``ACQ_PASSES``
   * - ``top_sec_sync`` (long)
     - A channel started on a wrong secondary index with its carrier half a cycle off synchronizes on
       16 signs (``LOOP_SYNC_CTRL`` with N, threshold 16 and margin 1). The result's offset and
       polarity match the generator, then every record's secondary index and chip, polarity and
       soft-symbol sign match it in the middle of the code period the record closes, every record's
       code phase at its last sample is within a quarter chip of the generator's, and every
       measurement's transmit time is within a quarter chip of the generator's over the whole
       secondary period, while the same record one secondary chip either way is not
   * - ``top_coherent`` (long)
     - Two channels on one satellite synchronize, then one is set to 20 ms at 4 Hz and the other to
       20 ms and then 100 ms at 0.5 Hz by LOOP commits, timed so that one interval of each spans the
       wrap of the secondary code from chip 1799 to 0. Every closing record's ``coherent_disc`` must
       be within 4 LSB of the angle of the sum of the interval's wiped PLL prompts (from the records,
       whose taps are checked against the samples sent) plus the polarity, and every other record
       must have ``coherent_disc`` 0 and the previous carrier rate. The wrap is placed at 320 ms in
       lite and 400 ms in survey (``+wrap_ms=N``), and the test fails at once when a channel
       synchronizes less than eight code periods before it
   * - ``top_sync_gen`` (long)
     - Of eight channels whose code epochs lie 0.6 chip apart, the first four to lock send their
       requests together, and the others are stopped. One is stopped while its search runs, and one is
       stopped and restarted while its request waits.
       Both results must be counted stale, the restarted channel keeps the secondary index of its
       restart, and the other two take their results as the generator's secondary code predicts.
       Every record after a sync must have the generator's secondary index and chip in the middle of
       the code period it closes, and its code phase at its last sample must be within a quarter chip
   * - ``top_side_peak`` (long)
     - Two channels start half a chip early and late, on the BOC(1,1) side peaks, with the SLL
       closed. Each must make exactly one side-peak step after the lock-count limit of dumps beyond a
       quarter period and toggle its polarity. Every measurement must stay on the sum of the rates
       with the offset of the update in force. From 30 ms after the step the subcarrier estimate must
       be within 0.1 chip of the generator and the code estimate within a quarter period, and 100 ms
       after it the code estimate within 0.1 chip
   * - ``top_sync_retry`` (long)
     - Every search fails on a threshold above N. Each failed result in the registers must answer a
       request of the sign rules, followed on the channel's records, and no result may follow a STOP
       or a loss of lock. After a restart with the same secondary shift, N new signs are collected
   * - ``top_move``
     - A tracking channel moved to antenna 1 in the middle of an interval keeps its phase bit for bit,
       with taps that mix both antennas across the move (survey), and a move refused in lite
   * - ``top_pps``, ``top_time_mark``
     - 1PPS edges over nine shortened seconds with a steered pulse, corrections at second boundaries and
       a steer with a past time, and time-mark stamps, overrun and acknowledge (lite)
   * - ``top_blanking``
     - Blanking threshold set, lowered and raised under pulsed interference, counts against the samples
       sent, per antenna
   * - ``top_stream``
     - A streaming channel tracked by a testbench loop through rate writes, the phase at every epoch
       against the sum of the written rates, one dump record per dump in order, and narrowed taps

Invariants and corner cases
---------------------------

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Requirement
     - Test
   * - Carrier and code phase at every epoch equal the sum of the programmed rates, bit for bit
     - ``lane_nco_sum``, ``top_track``
   * - Each dump yields exactly one loop update and one record, in per-channel order
     - ``loop_burst``, ``loop_restart`` and the loop engine's bound checker, ``top_track``
   * - The code generator matches the Weil definition for every w and p
     - ``codegen_fetch_sweep_w``, ``codegen_fetch_sweep_p``
   * - p = 10243 wrap with w = 5121
     - ``codegen_fetch_points``
   * - Secondary code wrapping from chip 1799 during a coherent sum
     - ``loop_coherent``
   * - A symbol or secondary-code sign change inside a snapshot
     - ``acq_sign_flip``, ``acq_backend_flip``, ``acq_epoch_early``, ``acq_backend_flip_early``
   * - Doppler on a coarse-bin edge
     - ``acq_coarse_edge``, ``acq_bin_480hz``, ``acq_backend_edge``
   * - Loss of lock on every channel at once with reacquisition set
     - ``mgr_reacq_all``, ``top_reacq``
   * - Loss of lock in the middle of a capture, and a frozen window replaced before a reuse job's take
     - ``mgr_reacq_share``
   * - A stop while a reuse job waits for the engine, and a generation change between a freeze and its
       result
     - ``mgr_reacq_retry``
   * - Loss of lock on several channels in an outage of every signal that outlasts several captures
     - ``top_reacq_outage``
   * - A stop or release while a reacquisition waits or its search runs
     - ``mgr_reacq_stop``, ``top_reacq_stop``
   * - A stop or release between the failed searches of a channel with retries left, and the last
       retry's failure
     - ``mgr_reacq_retry``, ``top_reacq_retries``
   * - A sync result for a channel restarted while its request is out
     - ``loop_sync_gen``, ``top_sync_gen``
   * - A 1PPS steer write in the cycle of a pulse end
     - ``timing_steer``
   * - A time mark while one is pending
     - ``timing_mark``, ``top_time_mark``
   * - A blanking threshold written inside a sample
     - ``fe_blank_runtime``
   * - A one-cycle reset of either side of a sample FIFO in the last cycles of a flush handshake
     - ``fe_reset_tail``, ``kg_async_fifo_flush``
   * - An antenna reset whose request bit reaches the core one edge after the pointer bits
     - ``afifo_reset_skew``, ``kg_async_fifo_flush``
   * - A core reset while a sample clock is stopped, on an idle FIFO or in an antenna reset
     - ``afifo_stopped_clock``, ``kg_async_fifo_flush``
   * - A sample clock that rises one or more times after a core reset with its antenna reset held,
       then stops, also at power-up and with antenna 1 unused
     - ``afifo_reset_held_stop``, ``top_ant1_unused``, ``kg_async_fifo_flush``
   * - A sample clock that restarts inside the core side's settling time after a core reset in a stop
     - ``afifo_restart_settling``, ``kg_async_fifo_flush``
   * - A measurement schedule cleared with an epoch armed or far ahead, and set again
     - ``meas_realign``, ``top_meas_realign``
   * - A measurement schedule across the wrap of the sample count
     - ``meas_wrap``
   * - A push into a full job queue
     - ``mgr_job_refuse``, ``top_job_queue``
   * - A code epoch on the measurement sample
     - ``lane_capture_epoch``, ``top_track``
   * - A double-estimator started on a BOC side peak
     - ``loop_sidepeak``, ``top_side_peak``

Targets
-------

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Target
     - Make target
     - How it is measured
   * - Sustained correlation for 30 ms with all channels, DMA active and 50 % AXI backpressure
     - ``make test-long`` (``top_sustained``)
     - Each update timed by the testbench from its dump, every dump's taps, and the counters read back
       at the end, as given in "Sustained correlation" below
   * - Search array busy at least 90 %
     - ``make test-long`` (``acq_busy_target``)
     - ``accum_cycles`` over ``active_cycles`` over two eleven-bin, four-block jobs
   * - PLL phase jitter within 1.3 times linearized theory at 45 dB-Hz
     - ``make test-loop_jitter``
     - Standard deviation of the true phase error over the locked part of the run against
       Bn/(C/N0) x (1 + 1/(2 T C/N0))
   * - DLL code jitter within 1.3 times the floating-point model
     - ``make test-loop_jitter``
     - Standard deviation of the true code error against the NumPy DLL model with the same loop. The
       test sets the DLL to 2 Hz, because at 0.5 Hz the code has not settled within the 3 s window

Running the tests
-----------------

Each unit folder has one testbench, and the tops share one (``tb_top``). A testbench is built once per
build and simulator, and each run picks its test with ``+test=NAME``. The tests of a testbench sit in
their own named blocks, so their names do not clash, and a test's processes start only when the
testbench runs that test. The code generator's fetch tests keep one harness each, because the harness
takes the number of fetch units as a parameter. Each harness runs its clock only for its own test.

You register a testbench and its tests in the unit's ``tests.mk``:

.. code-block:: make

   BENCHES += lane
   lane_FILES := dv/unit/lane/lane.f
   lane_TOP := tb_lane
   lane_BUILDS := survey lite
   lane_RANDOM_INIT := kg_lane_array kg_codegen

   TESTS += lane_taps
   lane_taps_BENCH := lane
   lane_taps_SEEDS := amber birch

The modules in ``<bench>_RANDOM_INIT`` start from random values in the simulator. Verilator starts the
whole testbench from random values. A test can also set these variables:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Variable
     - Effect
   * - ``<test>_LONG := 1``
     - The test runs in ``make test-long`` only
   * - ``<test>_LONG_SEEDS``
     - Further seeds, run in ``make test-long`` only
   * - ``<test>_KNOWN := 1``, ``<test>_KNOWN_<simulator> := 1``
     - A failure of any run of the test, or of its runs under that simulator, is counted as a known
       issue and does not fail the target
   * - ``<test>_KNOWN_BUILDS``, ``<test>_KNOWN_BUILDS_<simulator>``
     - The same for the runs in the builds named (``survey``), under both simulators or under that
       one. A failure in any other build fails the target
   * - ``<test>_NEEDS``, ``<test>_FLAGS``
     - Files made before the run and plusargs of the run, with ``%`` standing for the build
   * - ``<test>_BUILDS``
     - Builds of the test, if fewer than those of its testbench
   * - ``<test>_CI_BUILDS_<simulator>``, ``<bench>_CI_BUILDS_<simulator>``
     - Builds that ``make test`` runs under that simulator, or ``none``. The test's other builds
       under that simulator run in ``make test-long``. A test's setting takes precedence over its
       testbench's
   * - ``<test>_CI_SEEDS_<simulator>``
     - Seeds that ``make test`` runs under that simulator. The test's other seeds under that
       simulator run in ``make test-long``
   * - ``<test>_FOUR_STATE := 1``
     - The simulator starts the design from unknown values instead of random two-state ones.
       Verilator runs stay two-state

The make targets are these:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Target
     - Runs
   * - ``make test``
     - Every test that is not long, on each of its seeds, in each of its CI builds under both
       simulators
   * - ``make test-long``
     - The long tests, the runs left out of ``make test`` by the ``CI_BUILDS`` and ``CI_SEEDS``
       variables, and the top-level tests on their third seed (``cedar``)
   * - ``make test-NAME``
     - One test on its seeds
   * - ``make benches``
     - Builds every testbench without running it
   * - ``make list-tests``
     - Lists the tests with their testbench, builds and seeds, and the runs that a known-issue mark
       covers (``known-issue=survey``, or ``all``)

Tests with random stimulus run on a second seed (``birch``) in ``make test``, except for the
Verilator runs that "Continuous integration" lists. The tests that run for
millions of cycles (``lane_full_scale``, ``top_lock`` and ``top_sustained``) stay on ``amber`` in
``make test-long``.

Continuous integration
----------------------

``.ci/run`` installs the packages it uses, checks that every tool is on ``PATH`` and runs ``make ci``
(lint, test, coverage, elab, mutants and formal) with one job per core. It fails on a missing tool, a
testbench that does not build, a run that crashes, prints a failed assertion or ends without its closing
line, a coverage shortfall that is not registered, a mutant that survives and is not listed in
``dv/mutants/open.tsv``, and a proof that does not pass. It runs with an empty ``HOME``.

``make test`` runs every test that is not long in both builds in the simulator. Under Verilator it
runs the unit tests in lite (the front end's and the sample FIFO's in survey too), the acquisition
engine's in the reduced build and the top-level tests in lite, in survey ``top_ant1_unused`` on
``amber`` (antenna 1 unused, which only the survey build has), and in survey the three notch tests of
cases that only the survey build has: ``top_notch_cw_20``, ``top_notch_pulses`` (pulses above the gain loop's level) and
``top_notch_antenna`` (a second antenna), the last with ``+overlap_capture``, which counts its 10 ms
capture from antenna 0's last notch event so that it overlaps the antenna move (4.6 M cycles against
6.5 M, with every kind of check, 168 checks against 222). The Verilator runs below are left to ``make test-long``, because
continuous integration must stay within 180 minutes of processor time:

.. list-table::
   :header-rows: 1
   :widths: 35 20 45

   * - Tests
     - Verilator runs in ``make test-long``
     - Reason
   * - Acquisition engine (``acq_*``)
     - survey, lite
     - About 6,000 cycles per second while the 1,024-cell array runs. ``make test`` runs them in the
       reduced build
   * - Acquisition back end (``acq_backend_*``)
     - survey, lite
     - The testbench takes nine minutes of processor time to build, and each run takes a second. The
       engine's tests in the reduced build run the back end under Verilator
   * - Every other unit test but the front end's
     - survey
     - The survey testbenches take 25 minutes of processor time to build (the code generator's 8.5)
       and their runs 11. The lite build keeps every unit under Verilator and the simulator runs
       survey. The front end keeps its survey runs, because its two-antenna complex input exists in
       survey only
   * - ``mgr_reacq_all``, ``mgr_reacq_share``, ``mgr_reacq_retry``
     - lite on ``birch``
     - 45 to 80 s a run. ``amber`` stays, and the simulator runs both seeds in both builds
   * - ``codegen_fetch_sweep_w``, ``codegen_fetch_sweep_p``, ``codegen_fetch_period``
     - lite on ``birch``
     - 20 to 45 s a run. ``amber`` stays, and the simulator runs both seeds in both builds
   * - ``top_search_absent``, ``top_job_queue``
     - survey, lite
     - 300 to 510 s a run, most of it spent on a 10 ms snapshot capture
   * - ``top_stream``, ``top_move``
     - survey, lite
     - 120 to 350 s a run
   * - ``top_raw``
     - survey, lite
     - 50 to 90 s a run, on two seeds
   * - ``top_track``, ``top_reset``, ``top_random_init``, ``top_pps``, ``top_blanking``
     - lite on ``birch``
     - 70 to 125 s a run. ``amber`` stays, and the unit tests of the loop and lane, every unit's
       reset test, the timing tests and the front end's blanking tests run under Verilator on both
       seeds
   * - Every other top-level test
     - survey
     - The survey top takes 17 to 21 minutes of processor time to build. The three notch runs that
       ``make test`` keeps take 5, 13 and 5 minutes (``top_notch_pulses``, ``top_notch_antenna`` with
       ``+overlap_capture``, ``top_notch_cw_20``), and the full ``top_notch_antenna`` 18 minutes

Every unit and every top-level test that ran under both simulators in ``make test`` before these cuts
still does. The times of the rows for the survey unit tests and for the runs on ``birch`` are
processor time from the run of ``.ci/run`` on commit 8310113 (see "Measured time"). Those of the
acquisition engine's and the top-level tests in ``make test-long`` are wall seconds from an earlier
full run on the loaded machine.

The Verilator runs that ``make test`` keeps were checked for coverage the way ``make coverage`` does
it. Their 192 coverage files from the run on commit 8310113 were merged with ``verilator_coverage``
and read with ``dv/cov/report.py``:

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Verilator runs of ``make test``
     - Lines
     - Branches
     - Cover points hit
   * - Before the cuts, 322 runs
     - 5,059 of 5,144 (98.3 %)
     - 1,760 of 1,800 (97.8 %)
     - 57 of 57
   * - After the cuts, 192 runs
     - 5,047 of 5,144 (98.1 %)
     - 1,753 of 1,800 (97.4 %)
     - 57 of 57

The 12 lines that only the survey unit runs reached are the second antenna of the raw capture, the
QMBOC taps of the lane replica, a wrap of the secondary index in the lane's NCO and the register
file's tie-offs for a build without timing ports. The simulator still runs them in ``make test``, and
Verilator in ``make test-long``.

Every testbench build and every run writes its wall and processor seconds to ``time.txt`` beside its
log and prints them on its closing line. The test targets add them up, and ``make ci`` prints the
wall and processor time of each step.

Verilator at the top level
--------------------------

The top-level tests take up to eight times longer under Verilator than in the simulator. A
profile of ``top_track`` in survey under Verilator (``perf record``, 110 s of processor time) puts
84 % of the time in the design's clocked processes and less than 5 % in the testbench's classes,
source models and the scheduler of ``--timing``. Verilator evaluates every clocked process of the
design on every core clock, the 1,024 cells of the search array and all 48 channels included, even
while they are idle. The testbench was therefore left as it was.

Stronger optimization gains little against its build time. The survey top was built with each
variant below, and the two ``top_track`` runs (survey, ``amber``) ran side by side on the same loaded
machine. Both passed with 204 checks.

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Verilator and C++ optimization
     - Build, processor time
     - ``top_track`` run, processor time
   * - ``-O1`` and ``-O1`` (in use)
     - 15.2 min
     - 114 s
   * - ``-O3`` and ``-O2``
     - 30.8 min
     - 106 s

The build keeps ``-O1``. ``--x-assign unique`` costs nothing at run time, because the generated
code draws no random values after the start, and ``--x-initial unique`` gives the random start.

Long runs
~~~~~~~~~

Continuous integration runs one job per core on testbenches with coverage counters. For the long
runs you can build the Verilator testbenches without the counters by setting
``VERILATOR_THREADS=N``, which builds them with ``--threads N`` into a folder of their own
(``build/make-threadsN``), so that ``make coverage`` never reads these runs. For example::

   make VERILATOR_THREADS=1 build/make-threads1/runs/top_lock.lite.amber.verilator.result

``make sustained-survey`` runs ``top_sustained`` in survey under Verilator on ``amber`` on this
bench, and is run for every release. ``make test-long`` still runs the same test on the coverage
bench.

The thread count is fixed when the bench is built. Four lite benches were built from the same sources
(commit e5f6812), and ``top_track`` (838,268 cycles) ran on each of them one run at a time, with
``make VERILATOR_THREADS=N build/make-threadsN/runs/top_track.lite.amber.verilator.result`` and, for
the coverage bench, ``make build/make/runs/top_track.lite.amber.verilator.result``. The shared
machine's load was 5 to 9. ``top_smoke`` (48,782 cycles) was also run on the threaded benches, but at
2 to 4 s a run its time is mostly the start, and it showed the same pattern.

.. list-table::
   :header-rows: 1
   :widths: 34 22 22 22

   * - Lite testbench
     - ``top_track``, wall time
     - Processor time
     - Cycles per wall second
   * - Coverage counters, one thread (as in CI)
     - 77, 79 s
     - 77, 79 s
     - 10,800
   * - No counters, one thread
     - 48 to 56 s (four runs)
     - the same
     - 16,300
   * - No counters, two threads
     - 56, 64 s
     - 113, 128 s
     - 13,900
   * - No counters, three threads
     - 50, 61 s
     - 151, 172 s
     - 15,100

Leaving the counters out makes a run 1.6 times faster. Threads make it no faster and take two or
three times the processor time, so the long runs use one thread and run side by side instead. A
threaded survey bench was not built. The lite benches without counters took 1,117 s (one thread),
664 s (two) and 1,196 s (three) of wall time and 1,030 to 1,180 s of processor time to build.

Verilator joins the generated C++ into as many files as the build has jobs (``--output-groups``
follows ``-j``), so each testbench compiles as two large files. The lite code-generator testbench,
whose 65 MB of C++ make it the slowest unit build, was built twice side by side without ccache and
with one compile job each, joined into two files (as in use) and into 16. The builds took 484 s and
463 s of processor time on the loaded machine (load 17 to 29). A difference of 4 % is within the
noise of such a machine, so the build keeps the default.

Measured time
-------------

``make ci`` keeps every core busy until its last few runs, so on a machine of its own its wall time
is about its processor time divided by the number of cores. Every build and run prints its wall and
processor seconds, and ``make test`` adds them up.

The last run of ``.ci/run`` on a clean clone with an empty ``HOME`` was made on commit ebffacf, whose
design RTL is that of commit 72c664b, with four jobs on the 8-core machine, which two other Verilator
builds of the survey testbench and their runs shared at its start. It passed in 3,054 s
of wall time and took about 215 minutes of processor time, which is over the 180-minute target. Its
steps took: lint 15 s, ``make test`` 2,576 s wall and 12,074 processor seconds for 795 runs (no
known failure), of which 4,609 processor seconds went to building the testbenches and 7,372 to the
runs, coverage 2 s over 275 Verilator runs (lines 98.1 %, branches 97.8 %, 81 of 81 cover points),
elab 1 s, mutants 50 s wall and 357 processor seconds for 56 rows (49 killed, 7 listed in
``open.tsv``), and formal 405 s wall and 429 processor seconds for 27 proofs, of which
``kg_async_fifo_flush`` took 141 s. The 19 runs it adds to the run before account for about 6
processor minutes. The rest of the difference was not traced to a step and was not measured again
on an unloaded machine, so whether a 2-core machine stays within 120 minutes is not known.

The run before, on commit 72c664b, the
final design RTL, was made with four jobs on the 8-core machine, which a layout run shared for its first
19 minutes. It passed in 2,409 s of wall time and took about 160 minutes of processor time (154.0
minutes user and 5.8 system). Its steps took: lint 12 s, ``make test`` 1,930 s wall and 8,864
processor seconds for 776 runs (no known failure), coverage 2 s over 266 Verilator runs (lines
98.1 %, branches 97.8 %, 79 of 79 cover points), elab 1 s, mutants 50 s wall and 276 processor
seconds for 56 rows (49 killed, 7 listed in ``open.tsv``), and formal 411 s wall and 431 processor
seconds for 27 proofs, of which ``kg_async_fifo_flush`` took 190 s.

The run before that, on commit 663ce6f, the tree with the notch filters, was made with eight jobs on the 8-core machine, which a
layout run and three long simulations shared (load 12 to 18). It passed in 3,074 s of wall time and
took about 149 minutes of processor time (144.4 minutes user and 4.6 system). Its steps took: lint
14 s, ``make test`` 2,651 s wall and 8,310 processor seconds for 703 runs (no known failure), coverage
2 s over 239 Verilator runs (lines 98.1 %, branches 97.8 %, 75 of 75 cover points), elab 1 s, mutants
59 s wall and 253 processor seconds for 50 rows (44 killed, 6 listed in ``open.tsv``), and formal 345
s wall and 363 processor seconds for 26 proofs. The survey top's Verilator build and its three notch
runs, which ``make test`` now holds, came last and set the wall time. Mutant M48 was killed in that
run because its row pointed, after the section's loops moved, at another loop of the same text. Its
row now names the line it was drawn on again, and on commit df9f861 ``dv/mutants/run.sh frontend``
listed it as surviving and ``equiv.sh`` proved it equal, as before.

A run before, on commit 3453cf2 with the notch's first RTL, passed in 1,384 s of wall time and about
97 minutes of processor time, with 700 runs of which two registered known failures failed.

The run before, of the release, was made on commit a944a40,
whose design RTL is that of ``final-rtl``, with eight jobs on the shared 8-core machine and layout,
long simulations and proofs beside it (load 5 to 22). It passed in 2,581 s of wall time and took
109 minutes of processor time, within the 180 minutes that keep a 2-core machine within its limit.
The processor times below are the user and system seconds of each step as ``make ci`` prints them.

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Step
     - Processor time
     - Wall time, and what ran
   * - ``make lint``
     - 0.3 min
     - 20 s, with the register map's generator check
   * - ``make test``
     - 96.9 min
     - 2,051 s. 600 runs, all passed, none known to fail, and the testbench builds. The runs took
       59.7 minutes of processor time and the builds the rest
   * - ``make coverage``
     - 0.03 min
     - 2 s, over 192 Verilator runs. Lines 98.1 %, branches 97.4 %, 57 of 57 cover points
   * - ``make elab``
     - 0.03 min
     - 2 s
   * - ``make mutants``
     - 5.0 min
     - 90 s, 37 rows passed, three listed in ``dv/mutants/open.tsv``
   * - ``make formal``
     - 7.1 min
     - 405 s, 22 proofs, one at a time

The run before it, on commit ebf417c, passed in 3,729 s and took 105 minutes of processor time.
That run's 105 minutes was well below the 165 computed below from the earlier run's time files.
Its testbench builds took 34.1 minutes of processor time by their own time files, against 45.2
computed, and its runs about 56 minutes against 90.3. The difference was not looked into, and the
figure was not measured on a machine of its own.

The run before, on commit 8310113, with eight jobs on the shared machine while long simulations, a
synthesis and other builds ran beside it (load 9 to 25), passed in 3,607 s of wall time. The table
gives its steps.

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Step
     - Processor time
     - Wall time, and what ran
   * - ``make lint``
     - 0.3 min
     - 32 s
   * - ``make test``
     - 203 min
     - 40 min. 737 runs, all passed (130.6 min of processor time), and the testbench builds (70.6 min)
   * - ``make coverage``
     - 0.07 min
     - 4 s, over 329 Verilator runs
   * - ``make elab``
     - 0.05 min
     - 3 s
   * - ``make mutants``
     - 8.5 min
     - 86 s, 37 rows passed, three listed in ``dv/mutants/open.tsv``
   * - ``make formal``
     - 18.4 min
     - 1078 s, 21 proofs, one at a time

``make ci`` therefore took about 230 minutes of processor time, more than the 180 minutes that
keep a 2-core machine within the 120 minutes of its limit. Processor time grows when the machine is
oversubscribed, so part of this is load, but the figure was not measured on a machine of its own.

Since that run, the Verilator runs in the table of "Continuous integration" have moved to ``make
test-long``. The table below gives the processor minutes of each step in that run, and the same
run's figures for the run lists before and after the move. The last two columns are computed from
the run's ``time.txt`` files for the builds and runs that each list holds, not measured. The 1.8
minutes of ``make test`` outside the time files (make itself and the model scripts that write the
acquisition plans and loop bounds, which keep no time file) and the steps other than ``make test`` are taken as they were
measured.

.. list-table::
   :header-rows: 1
   :widths: 31 23 23 23

   * - Step
     - Measured, commit 8310113
     - Before the move, from that run's files
     - After the move, from that run's files
   * - ``make test``, testbench builds
     - 70.6 (63 builds)
     - 70.6 (63 builds)
     - 45.2 (51 builds)
   * - ``make test``, runs
     - 130.6 (737 runs)
     - 114.7 (730 runs)
     - 90.3 (600 runs)
   * - ``make test``, outside the time files
     - 1.8
     - 1.8
     - 1.8
   * - ``make lint``, ``make coverage``, ``make elab``
     - 0.4
     - 0.4
     - 0.4
   * - ``make mutants``
     - 8.5
     - 8.5
     - 8.5
   * - ``make formal``
     - 18.4
     - 18.4
     - 18.4
   * - ``make ci``
     - 230
     - 214
     - 165

The "before" list is that of commit 9b65d54, whose survey Verilator runs of ``mgr_reacq_all``,
``mgr_reacq_capture``, ``mgr_reacq_share`` and ``mgr_reacq_retry`` (958 s) had already moved. The
move saves 25.4 minutes of Verilator builds, 11.3 minutes of survey unit runs under Verilator,
8.4 minutes of top-level runs on ``birch`` and 4.6 minutes of unit runs on ``birch``. The 165
minutes leave 15 minutes, about a tenth, for a more heavily loaded machine. A full ``.ci/run`` with the
new lists has not been run here.

The Verilator runs that ``make test`` now keeps of the manager and code-generator tests, 28 runs in
lite, were made with ``make -j2`` in a tree with these changes on the loaded machine (load 20 to 32).
All passed, in 404 s of processor time against 426 s for the same runs in the run on commit 8310113.
Their testbenches took 102 s (manager) and 471 s (code generator) to build, against 77 s and 513 s.

Mutants
-------

Every row of ``dv/mutants/mutants.tsv`` is a deliberate test bug, planted in a copy of the sources and
never in the product. ``make mutants`` runs each row's test under the simulator in its builds and on
its seeds, one run at a time, and stops at the first run that kills the mutant. A mutant is killed only by a failed check or the cycle watchdog, never by a build error or
the wall-clock limit. If edits above a row's line moved it, the runner takes the line with the row's
text nearest to its line number, and it counts the row as gone when no line has that text.

The rows that needed new checks, and the rows that are not killed, are these:

.. list-table::
   :header-rows: 1
   :widths: 10 20 70

   * - Row
     - Test
     - What catches it, or why it stands
   * - M18
     - ``regfile_race``
     - Back-to-back write data, each address following its data by zero to four cycles while
       responses are held off, so that new write data is offered while the previous write still
       holds its data
   * - M15
     - ``mgr_reacq_all``
     - A loss event of a current channel must set its reacquisition bit and lead to a search
   * - M32
     - ``acq_ctl_capture``
     - The samples of every pass must come from the bank's antenna
   * - M12, M33
     - waived
     - Equivalent, as ``dv/mutants/open.tsv`` explains
   * - M41
     - proved
     - Equivalent, proved by ``kg_code_fetch_m41_small`` (see "Formal proofs")
   * - M38
     - ``timing_steer``
     - A 1PPS time whose first cycle and per-second correction add up to exactly one sample, for every
       first cycle of the sample, where the carry into the sample count must be taken
   * - M39
     - ``loop_stream``
     - The extra pass reads a tap that does not exist, which a two-state run reads as zero. The test
       runs four-state in the simulator (``loop_stream_FOUR_STATE``) and fails any record with an
       unknown bit. It catches the row in lite only, because in survey the extra write falls outside
       the record
   * - M43
     - ``fe_reset_tail``
     - Added by hand with the FIFO's reset-clean handshake rather than drawn, in place of M42. A
       read-side flush raises its request without waiting for the last acknowledgment to be seen
       low. An antenna 0 reset in the tail of a core reset's handshake, or of an earlier antenna 0
       flush, flushes antenna 1's core side in the tail of its handshake, and ``a_rd_request_fresh``
       fires in survey. No stale sample reaches the slot bus in that test,
       because the write side stays busy while it sees the read side's flush

Row M16 left the table because the reworked channel manager no longer has its line, row M42
because the reset-clean FIFO handshake no longer has its line, row M01 because the measurement
latch's arming was rewritten, and row M05 because the raw capture's start test became a compare
modulo the sample counter. Rows M54 to M60 were drawn with seed ``rowan`` over the mended latch, raw
capture, event queue, timing unit and sample FIFO. Rows M31 to M36
were drawn for the acquisition engine and the secondary-code synchronizer, and rows M37 to M40 for the
timing unit, the dump records and the run-time blanking threshold. Row M02 left the table when the
measurement latch's late test became a modular compare, and rows M61 and M62 were drawn over the latch
in its place. The runner counts a mutant as
killed when a run prints an error line or a closing count with a failure, or when the watchdog fires.

Formal proofs
-------------

``make formal`` proves, at small sizes, the properties that simulation is least likely to catch:
order, loss and duplication in the queues, the wait bounds of the round-robin picks, progress in the
secondary-code synchronizer, and the ownership of a snapshot bank from both of its sides. Each proof
is a harness in ``formal/`` that instantiates one block, drives its inputs freely within the
assumptions listed below, and states each property as an immediate assertion. A ``.sby`` file beside
it names the sources, the parameters and the engine, and each of its tasks is one proof. Most proofs
run PDR in ABC, which finds its own inductive invariant. The job queue and dump queue proofs, like
the mutant proof described below, are k-inductions of depth 1 with Bitwuzla instead, because their harnesses state enough invariants that
each step follows from the one before, and this reaches larger sizes than PDR did. Yosys reads
the SystemVerilog through its slang front end, which takes immediate assertions but no implication
or sequence, so the harness restates each property in that form. The same property is a concurrent
assertion in the block's bound checker, where every unit test of the block checks it under the
simulator and under Verilator.

``formal/run.sh`` runs the proofs one at a time and prints each with its kind, result and time. It
writes the table to ``build/formal/summary.txt`` and keeps each prover log in ``build/formal``. Any
result other than a pass fails the target, and so do a missing tool, an error and a run over
``FORMAL_TIME_LIMIT`` seconds (600 unless you set it). The script sets ``TMPDIR=/tmp``, because ABC
hangs when the temporary path is long.

Five proofs (``kg_chan_mgr_wait``, ``kg_code_fetch_pick_small``, ``_gap_survey``, ``_gap_lite`` and
``kg_code_fetch_m41_small``) shrink the lanes to one lane of four channels with ``formal/kg_build_small_pkg.sv``. That package is
generated by ``formal/kg_build_small_pkg_gen.py`` from the lite build package
(``rtl/build/lite/kg_build_pkg.sv``). The generator copies every line and sets only the reductions
it lists:

.. list-table::
   :header-rows: 1

   * - Parameter
     - Lite
     - Small
   * - ``BUILD_NAME``
     - ``"lite"``
     - ``"small"``
   * - ``NUM_LANES``
     - 2
     - 1
   * - ``CHANNELS_PER_LANE``
     - 8
     - 4

It stops when a ``localparam`` line of the lite package cannot be read or when a reduced parameter
is not set there exactly once. Before any proof, ``formal/run.sh`` generates the package into its
output folder and stops when the committed copy differs, so a changed lite build fails
``make formal`` until you run the generator and commit its output. To run only some proofs, give
``formal/run.sh`` the output folder and a prefix of the proof names (for example
``bash formal/run.sh build/formal kg_dump_queue``).

The queue proofs follow entries that the solver picks. The harness has a free input (``watch``) and
follows the first entry pushed while it is high, with data that the solver also picks. For the
synchronous FIFO the harness counts the entries ahead of the followed one as it is pushed and
decrements the count on every pop. The entry must stay in the FIFO while the count is above zero,
and it must be at the head with its own data when the count reaches zero. Because the followed entry
can be any entry, every entry leaves once, unchanged and in order. The asynchronous FIFO harness
numbers the writes taken and the reads made, and the read numbered like the followed write must
return that write's data. The dump queue harness tags two events (1 and 2) so that the first must
leave ahead of the second by the queue's order, which is by sample, then by lane, then by arrival.
The second must never leave before the first, and neither may leave twice or without being pushed.
One data bit is enough, because the FIFOs treat every bit alike and the solver can give any entry
other than the followed one the other value.

The dump queue's order proofs are unbounded. The harness rotates every lane queue and the batch
queue so that their heads come first, and gives each tagged event a rank made of its segment, its
lane and its place in the lane queue. The segment is 0 for the draining batch, 1 to BATCH_DEPTH for
the queued batches and BATCH_DEPTH + 1 for the open sample, found from the counts of the batches.
The invariants that make the order inductive are that every FIFO's write pointer is its read pointer
plus its level, modulo its depth (``a_lane_pointers``, ``a_batch_pointers``), that every count of
the open sample, a queued batch or the draining batch is at most CHANNELS_PER_LANE and every queued
batch holds an event (``a_sample_count``, ``a_batch_count``, ``a_remaining_count``,
``a_batch_nonzero``), that each lane queue holds exactly the events that its batches and the open
sample count (``a_lane_owed``, ``a_draining_total``), that each tagged
event is held in exactly one place (a lane queue or the output register) from its push until it is
taken (``a_first_count``, ``a_second_count``), that the first is in the lane it was pushed on and in
the open sample exactly while its sample is open (``a_first_lane``, ``a_first_open``), that its rank
is below the second's while both are queued (``a_queue_order``), that each is taken only after its
push (``a_first_out_pushed``, ``a_second_out_pushed``), that the second is pushed and taken only
after the first (``a_second_after_first``, ``a_second_out_after``), and that it reaches the
output register only after the first was taken (``a_second_held``). They are assertions of the same
proof, so the induction proves them together with ``a_dump_order``.

.. list-table::
   :header-rows: 1
   :widths: 22 22 32 12 12

   * - Proof
     - Block and size
     - Properties
     - Kind
     - Result and time
   * - ``kg_sync_fifo_depth3``, ``_depth4``
     - ``kg_sync_fifo``, 2 bits wide, depth 3 and 4
     - Level within the depth, followed entry held (``a_watch_held``), popped in its place with its
       data (``a_watch_order``) and popped within DEPTH cycles of open output (``a_watch_drain``)
     - unbounded (PDR)
     - pass, 1.0 s and 1.4 s
   * - ``kg_async_fifo_depth4``
     - ``kg_async_fifo``, 1 bit wide, depth 4, two free clocks
     - Level within the depth, never more reads than writes (``a_read_after_write``), followed write
       read in its place with its data (``a_watch_order``), with pointer and storage invariants that
       help the prover
     - unbounded (PDR)
     - pass, 46.1 s
   * - ``kg_async_fifo_flush``
     - ``kg_async_fifo``, 1 bit wide, depth 4, two clocks with at least two read edges in every write
       period that starts after the first read edge, resets of both sides and read flushes started in
       any cycle, any bit of either synchronizer word taken from before the latest edge of the sending
       clock in any step, settling flags free once the other clock has ticked four times (read side)
       or three times (write side) since the side's reset, and the read side's also after four read
       edges while the write side is in reset at its last edge, or when it was in reset at its last
       edge or idle as the read reset ended
     - A followed write is read only in its place (``a_watch_place``), once (``a_watch_once``), never
       after a flush that follows it on both sides (``a_watch_not_old``), and is there when its place
       is read before such a flush (``a_watch_present``). A sample offered in a reset cycle is never
       stored or read (``a_marked_slot``, ``a_watch_taken``). The read side is never ahead of the write
       side (``a_read_behind``) and its level never exceeds the depth (``a_level_bound``)
     - unbounded (PDR)
     - pass, 124.3 s
   * - ``kg_async_fifo_flush_reach``
     - The flush proof's harness
     - The read side settles early with no write edge since its reset and the write side idle
       (``c_settle_stopped_idle``) or in reset (``c_settle_stopped_reset``), after one or more write
       edges since its reset, all in reset (``c_settle_reset_edges``), or after write edges out of
       reset that follow a read reset with the write side idle or in reset (``c_settle_restart``).
       The followed write is read after each kind of early settling (``c_stopped_read``,
       ``c_reset_edges_read``, ``c_restart_read``)
     - cover, 40 steps
     - pass, 5.1 s, steps 19, 6, 5, 5, 27, 27 and 23
   * - ``kg_rr_pick_width3``, ``_width5``, ``_width8``
     - ``kg_codegen_rr_pick`` with the code generator's pointer rule, 3, 5 and 8 requesters
     - A held request waits fewer than WIDTH cycles of an open port (``a_wait_bound``), and only a
       requester is granted
     - unbounded (PDR)
     - pass, 1.0, 0.9 and 1.3 s
   * - ``kg_loop_merge_lite``
     - ``kg_loop_merge``
     - A waiting command is taken ahead of a sync result and a dump, a sync result ahead of a dump
       (``a_cmd_first``, ``a_result_before_dump``), one item per take, passed unchanged
     - unbounded (PDR)
     - pass, 0.8 s
   * - ``kg_dump_queue_order``
     - ``kg_dump_queue``, lite lanes (2), 16 events per lane queue, 4 batches
     - Two tagged events leave in queue order, once each (``a_dump_order``), with the placement
       invariants of both events (``a_first_count`` to ``a_second_held``). Each lane queue holds
       exactly the events its batches and the open sample count, and a draining batch finds its
       events (``a_counted_present``), with the pointer and count invariants above
     - unbounded (k-induction)
     - pass, 25.0 s
   * - ``kg_dump_queue_order_survey``
     - ``kg_dump_queue``, survey lanes (6), 16 events per lane queue, 4 batches
     - as above
     - unbounded (k-induction)
     - pass, 174 s
   * - ``kg_dump_queue_reach``
     - ``kg_dump_queue``, lite lanes, 2 events per lane queue, 2 batches
     - The second tagged event is taken after the first (``c_second_taken``), and a batch drains
       with both batches queued and every lane queue full (``c_both_full``)
     - cover, 8 steps
     - pass (both reached at step 5), 1.7 s
   * - ``kg_acq_snapshot_lite``
     - ``kg_acq_snapshot``, 9 samples per snapshot
     - Capture never writes the bank being read (``a_read_merge``)
     - unbounded (PDR)
     - pass, 1.2 s
   * - ``kg_acq_ctrl_lite``
     - ``kg_acq_ctrl`` driving ``kg_acq_snapshot``, 9 samples per snapshot
     - A pass is offered only on the frozen bank (``a_pass_frozen``), once it holds the job's
       snapshots of the job's antenna (``a_pass_complete``). A bank is held from the offer of a pass
       until the array finishes it (``a_hold_searched``), and no sample is written to it meanwhile
       (``a_no_write_searched``)
     - unbounded (PDR)
     - pass, 9.2 s
   * - ``kg_sec_sync_queue2``
     - ``kg_sec_sync``, queue of 2
     - The queue head is taken in the first idle cycle once the store is ready (``a_pop_idle``), a
       search feeds a chip within every 6 cycles (``a_feed_gap``) and its drain lasts at most 7
       cycles (``a_drain_bound``)
     - unbounded (PDR)
     - pass, 4.7 s
   * - ``kg_code_fetch_pick_small``
     - ``kg_code_fetch``, 1 lane of 4 channels (24 requesters), requests and stalls cut free
     - A starved request waits fewer than 24 picks (``a_starved_wait``), a filling one fewer than 24
       fill picks after the last starved pick (``a_fill_wait``), and a normal one fewer than 24
       normal picks (``a_normal_wait``)
     - unbounded (PDR)
     - pass, 46.6 s
   * - ``kg_code_fetch_pick_gap_survey``, ``_gap_lite``
     - ``kg_code_fetch``, 1 lane of 4 channels, requests cut free, every held read request granted
       within K cycles (K = 7 and 3, the survey and lite arbiters)
     - While any stream asks, a pick comes within K cycles (``a_pick_gap``)
     - unbounded (PDR)
     - pass, 12.3 and 10.2 s
   * - ``kg_mgr_jobs_depth8``
     - ``kg_mgr_jobs``, queue of 8 (the product's depth)
     - A followed host job leaves once, in its place among host jobs (``a_host_place``,
       ``a_host_present``, ``a_host_behind``). A taken reacquisition job is offered next and leaves
       once (``a_reacq_next``, ``a_reacq_once``), as taken or, for a reuse job, as a full
       new-snapshot search with every other field kept (``a_reacq_job``). A reuse job is offered as
       taken while its window stands (``a_reuse_kept``) and starts an offer only on that window
       (``a_reuse_window``). An offer is held until taken (``a_offer_held``), only a loaded job is
       offered, and no job is loaded over one not yet taken (``a_offer_loaded``, ``a_load_free``).
       No host job is loaded while a reacquisition is valid or waits, nor without a ready engine
       (``a_host_after_reacq``), and a reacquisition starts only on a ready engine with no job held
       (``a_reacq_slot``). The followed host job leaves unchanged (``a_host_data``)
     - unbounded (k-induction)
     - pass, 5.3 s
   * - ``kg_chan_mgr_owner``
     - ``kg_chan_mgr``, lite (16 channels)
     - A channel waits for a reacquisition search, is searched or waits for release, never two at
       once (``a_pending_disjoint``, ``a_search_disjoint``, ``a_search_release``). It waits for or is
       in a search only while it is active (``a_pending_active``, ``a_search_active``), an active
       channel is allocated (``a_active_allocated``), and its wait for a new capture is set only
       while it is pending (``a_wait_pending``)
     - unbounded (PDR)
     - pass, 26.2 s
   * - ``kg_chan_mgr_wait``
     - ``kg_chan_mgr``, 1 lane of 4 channels
     - As above, and an eligible reacquisition is picked before other channels are picked 4 times
       (``a_reacq_wait``)
     - unbounded (PDR)
     - pass, 18.4 s
   * - ``kg_chan_mgr_release``
     - ``kg_chan_mgr``, lite
     - A release request waits only on an active channel (``a_release_active``, which the checker
       holds in ``a_pending_active``)
     - unbounded (PDR)
     - pass, 26.7 s, after the fixes described below (failed at step 10 before each)
   * - ``kg_code_fetch_m41_small``
     - ``kg_code_fetch_stream`` and its copy with mutant M41, 4 slots of 96 bits
     - Both copies give the same outputs (``a_same_outputs``), with equal storage and no buffer bit
       set at or above the held count as invariants
     - unbounded (k-induction, depth 1)
     - pass, 54.2 s

The times in the table come from one run of ``formal/run.sh`` with all 22 proofs, the command of
``make formal``, on the shared 8-core machine loaded 12 to 15 deep. Every proof passed, in 437 s of
wall time and 358 s of processor time as ``time`` counts it. The time of a proof depends on the load,
and for PDR on the order in which it happens to find its clauses. The asynchronous FIFO's flush proof
took 118 s here and 362 s of wall time (132 s of processor time) in a run of that proof alone at the
same load, the dump queue's order proof 25 s here and 56 s in another run, the depth-4 proof of the
asynchronous FIFO 43 to 99 s in earlier runs, and the wait proof of the channel manager 138 s in a
run under heavier load. ``kg_dump_queue_order_survey`` had 4 events per lane queue in that run (19.7
s), and its row comes from a later run of the dump queue's proofs alone, at 16 events, in which the
lite order proof took 27.1 s. A last run of all 22 proofs with it, at the same load, passed in 491 s
of wall time and 478 s of processor time (8.0 minutes), with 104.5 s for the flush proof and 147.0 s
for ``kg_dump_queue_order_survey``. These runs had an earlier flush harness, and the rows of
``kg_async_fifo_flush`` and ``kg_async_fifo_flush_reach`` come from a later run of those two tasks
alone on the present one.

The channel manager's rows come from a run of ``formal/run.sh`` after the shared reacquisition window
was added. With that change, the owner, wait and release proofs first failed at step 10. A channel
that was sent back to wait for a capture in the cycle in which a failed result of the same channel
and generation came in was both pending and released. The engine never returns a result for a
channel between its service and its job, but the proofs take any result, and the result now takes
precedence. Before the change the three proofs took 70 s in all, and the wait proof 138 s in
a run under heavier load.

PDR alone had not finished the dump queue's order proof after five minutes, so it was bounded at 12
cycles until the placement invariants described above were added. PDR then proved it at the lite
lane count with lane queues of 2 events and 2 batches, but took 633 s with 3 lanes and had not
finished after 15 minutes with 6 lanes or with 3 events and 3 batches. With the pointer and count
invariants added, every assertion of the harness follows from itself one step earlier, so a
k-induction of depth 1 proves the order, and every reachable state of the proved sizes is covered,
the full ones included. In one-off runs on the loaded machine the induction took 5 s with 6 lanes and
2 events and 2 batches, 20 to 28 s with 6 lanes and 4 and 4, 9 s with 2 lanes and 4 and 4, 53 s
with 4 events and 16 batches and 114 s with 8 and 8. With 2 lanes, 16 events and 16 batches it had
not finished after 10 minutes, nor had the induction of the counts alone at the design's 16 events
and 64 batches after 400 s. The tasks take the design's 16 events per lane queue and 4 batches, with
the lite and with the survey build's lanes, within the time of ``make formal``. The cover task
``kg_dump_queue_reach`` shows that the harness's assumptions still let the second tagged event be
taken after the first (``c_second_taken``) and let a batch drain while both batches are queued,
every lane queue is full and both tagged events are held (``c_both_full``). Both are reached at step
5. Planted faults in a copy of the queue failed the earlier PDR proof at step 4: a pick of the
highest lane with events left (``a_dump_order`` and ``a_second_held``), and an output register always
loaded from lane 0 (``a_dump_order``, ``a_first_count``, ``a_second_count`` and ``a_second_held``).
The first also failed ``a_second_held`` at step 4 of a BMC run of the present harness at the sizes
of ``kg_dump_queue_order``, and the induction reports it as an undecided step, which fails ``make
formal``. In simulation the bound checker ``kg_lane_queue_chk`` checks the same order as the
concurrent assertion ``a_dump_order``, described below, and the count invariants as
``a_open_count``, ``a_batch_count``, ``a_remaining_count``, ``a_batch_nonzero`` and
``a_draining_total``, and ``kg_sync_fifo_chk`` checks the pointer invariant of every synchronous FIFO
as ``a_pointer_level``. The placement invariants have no twin there, because they concern the
harness's two tagged events, while the checker follows its events by its own count of the events
ahead.

The flush proof of the asynchronous FIFO, ``kg_async_fifo_flush``, is unbounded. Its harness gates
one global clock into the two FIFO clocks with a latch and an AND gate, and the script turns each
gate into a clock enable (``formalff -declockgate``), so that a step of the proof is one clock
event: a write edge, a read edge or both at once. Every order of edges that two clocks can produce is
a sequence of such events, and the model has none of the clock waveforms and sampled copies of each
register that the two-clock mode of the prover adds. The harness counts the read edges since the last
write edge and assumes at least two of them in every write period, without a maximum, so the proof
holds for both builds' clocks (6 to 10 read edges in survey, 15 to 25 in lite). A read edge in the
step of a write edge is not counted, which only narrows the clocks allowed. A write period that
starts before the first read edge is free, so the write clock may start first, and both resets are
held until each side has seen an edge. After that, a reset of either side or a read flush can start in any
cycle, also inside a handshake or in its tail, and last for any time, so the proof covers any number
of handshakes from either side in any order.

Each synchronizer is replaced by a model (``formal/kg_sync_2ff_skew.sv``) whose first stage takes
any bit at an earlier value when a free word chooses it, which stands for bits of one word that
reach the synchronizer up to one edge apart, as the crossing constraints allow. The script cuts the
model's copy of that earlier word, and the harness sets it to the word before the latest read edge
for the synchronizer to the write side and to the word at the previous read edge for the one to the
read side, so a late bit takes its real earlier value also after a stopped clock or a reset. The
script cuts the settling flags of both sides free (``cutpoint``), and the harness lets the read
side's flag rise only after four write edges since the read reset ended and the write side's only
after three write edges since the write reset ended. The FIFO instance is then the same for both
builds, whose FIFOs differ only in their settling counts, and the checker assertion
``a_rd_settle_writes`` shows in every simulation that the read side's real count gives its four
write edges. The harness also lets the read side's flag rise after four read edges while the write
side is in reset at its last edge, or when it was in reset at its last edge or idle as the read
reset ended, whatever write edges follow. These are the stopped and restarted sample clocks of the
specification, on an idle FIFO or with the write side held in reset, and they take in more than the
checker lets through. The
proof depends on the minimum clock ratio. With the
flags cut and one read edge allowed in a write period, a BMC run of the same harness failed
``a_read_behind`` at step 20, and with free clocks ``a_watch_not_old`` failed at step 13. The harness follows one write, marked
as the only one in the stream, and counts writes and reads since each side last left a handshake. The
write is old once the write side has been in a handshake after it and the read side has then seen a
flush of either side, and an old write must never be read. A read side that has not yet seen the new
flush may still read the stream. The pointer and storage checks (``a_write_pointer``,
``a_read_pointer``, ``a_marked_slot``) are invariants of the same proof.

The earlier proofs drove the two clocks in the prover's two-clock mode with 1 or 2 read edges in a
write period and were bounded at 32 steps, which reached only the power-up handshake. An unbounded
PDR run of that model had not finished after 25 minutes. On the event model, PDR proved the harness
with the settling flags in place at the survey ratio (6 to 10 read edges) in 373 s of processor time,
and with them cut and 6 to 10 read edges in 290 s, in one-off runs on the loaded machine. The
committed task is the fastest of these and the widest in the clocks it allows. Planted faults in
copies of the FIFO failed BMC runs of the committed harness: a write side that ignores a read flush
failed ``a_read_behind`` at step 19, and a read side that ignores the write side's request failed
``a_watch_place``, ``a_watch_once`` and ``a_watch_not_old`` at step 27. The flaw described next, a
read flush raised without waiting for the write request to drop, does not fail this proof. PDR proved
the copy with it in 400 s, so with at least two read edges in a write period the flaw loses no word
and reads none twice or late. The trace below came from the earlier harness, which allowed a write
period with one read edge.

A probe run of the earlier free task to 70 steps failed ``a_read_behind`` at step 36 on the first version of
the reset-clean design. In its trace a one-cycle write reset cleared the write side's synchronizer,
so the read side, in the tail of its own handshake, saw its acknowledgment drop for a few cycles
while the write side still echoed the old request afterwards. The read side took that low as the end
of its handshake, raised a new flush, took the old echo as its answer and read a word from before the
flush. A read flush now also waits until no write request is seen, which is up for the whole gap.
The same probe on the fixed design passed every step up to 37, in 203 s, and was then stopped.

The design before this one held the request and acknowledgment through a reset so that no
one-sided reset dropped them out of turn, and a four-state start therefore never resolved them
(four-state ``top_smoke`` failed on it in lite on ``amber``, with the sample counter never
advancing). Each side now resets its request high, its synchronizers low and its settling count to
zero. A side takes an acknowledgment only once it
has settled, because until then the other side may still echo a request from before the reset, and
a read flush raises its request only with the last acknowledgment seen low, as before.
``top_smoke`` passes four-state in both builds (``top_smoke_FOUR_STATE=1``, seed ``amber``). In a
second pair of these runs, with ``kg_top_outputs_chk`` added to the bench and bound to each top,
every control output was known on every cycle out of reset (48,740 cycles in survey and 14,655 in
lite). ``fe_reset_tail`` passes in
both builds under both simulators on ``amber`` and ``birch``, with the first sample after a reset in
the tail of a handshake at most 6 sample cycles late for antenna 0 and 7 for antenna 1, against the
bound of 12. ``a_fresh_read`` checks in simulation that no word older than the last flush seen by
the read side is read, ``a_wr_request_fresh`` and ``a_rd_request_fresh`` that a request is raised
only from reset or with the last acknowledgment seen low outside a write flush, and
``a_wr_request_held`` and ``a_rd_request_held`` that a request drops only on an acknowledgment seen
after settling.

With bits of a word allowed one edge apart, the settling times are needed. After a core reset the
write side can go on echoing the old request, or a hole that a write reset cut into that echo, for
up to three write clock periods, so the read side settles for 4 * ``RD_EDGES_MAX`` read edges (40 in
survey, 100 in lite). With a settling rule of two write edges the proof fails. A write reset also
drops the acknowledgment on the edge that raises the write request, and the read side may see the
drop one edge before the request, so the read side stays busy for one cycle after the
acknowledgment falls and never reads the old write pointer in that cycle. The proof fails on the
RTL without that cycle at step 31 (``a_watch_not_old``) and on the RTL before the reset-cycle write
was gated at step 1 (``a_marked_slot``). No simulation test shows the acknowledgment's one-cycle
hole, because ``afifo_reset_skew`` passed on the RTL without the extra busy cycle. The settling also
makes each acknowledgment answer the request it is taken for, which the architecture asks of the
handshake.

A sample clock may stop while its FIFO is idle or its write side is held in reset, a core reset can
come during the stop, and the clock may run again at any time. A write side in reset at its last edge
has cleared its synchronizer to the write side, so it echoes no request from before the read reset,
and its own request keeps the read side busy until it leaves reset and completes its handshake. A
write side that was idle or in reset as the read reset ended, with its clock stopped, has no old echo
on its way, and the first acknowledgment that the read side can see answers its present request.
``a_rd_settle_writes`` therefore checks its four write edges except while the write side is in
reset at its last edge, or when the write clock was stopped as the read reset ended, with the write
side idle or in reset. A stop is a write period longer than ``RD_EDGES_MAX`` read edges, so a core
reset with the clock running is always checked. ``c_rd_settle_writes`` counts the settlings after
four write edges, and ``c_rd_settle_stopped``, ``c_rd_settle_reset_edges`` and
``c_rd_settle_restart`` the early ones with no write edge since the reset, after write edges with the
write side in reset at the last one, and after a restart out of reset.

The condition on the write side is needed. On the present harness, a copy in which the read side may
settle after four read edges whatever the write side does fails ``a_read_behind`` at step 27, and a
copy in which it may settle while the write side is in reset or idle at its last edge, whatever
write edges came since the read reset, fails ``a_read_behind`` at step 33 (PDR, in
6 and 12 s). An idle write side is therefore taken as it stands when the read reset ends, not at its
last edge. An earlier harness whose exception asked only for no write edge since the read reset
failed ``a_level_bound`` at step 32.

Before the present exception, ``afifo_reset_held_stop`` failed ``a_rd_settle_writes`` in each of its
73 rounds and ``afifo_restart_settling`` in each of its 66, in all eight runs of each, while the
tests' own checks passed, and ``top_ant1_unused`` failed it in its first start under Verilator. With
the present exception all three pass in every build and simulator that they run in. In copies of the
FIFO whose read side settles after 2 * ``RD_EDGES_MAX`` or ``RD_EDGES_MAX`` read edges,
``afifo_reset_skew`` fails ``a_rd_settle_writes`` 124 to 132 times in each of its eight runs (131 to
143 with the earlier exception), and ``afifo_stopped_clock`` and ``afifo_restart_settling`` fail it
once in each run, at the start-up settling. ``afifo_reset_held_stop`` cannot catch these copies,
because all of its settlings fall inside the exception. A copy whose write reset does not clear the
synchronizer to the write side passes every test and the flush proof, so the exception for a write
side in reset rests on the write side's own request, which keeps the read side busy, and no check
shows that a write reset clears that synchronizer.

The acquisition control proof drives ``kg_acq_ctrl`` and ``kg_acq_snapshot`` together, with jobs,
samples, hints, the array's handshakes and the engine's enable free, so the freeze and the capture
are the real ones. Its own count of the passes taken and not finished stands in for the array.
It shows the control's half of the bank ownership that the snapshot proof assumes: the bank a pass
reads is held from the offer until the array finishes the pass. Planted faults in a copy each
failed it: a hold that drops once a pass is taken (``a_hold_searched``, step 26), passes sent to
the capturing bank (``a_pass_frozen``, ``a_pass_complete`` and ``a_no_write_searched``, step 26),
and a reuse of the frozen bank without the count check (``a_pass_complete``, step 35). In
simulation ``kg_acq_chk`` keeps its own count of running passes and checks ``a_pass_frozen``,
``a_pass_complete`` and ``a_hold_searched``, with ``a_done_taken`` and ``a_running_bound`` for the
array. ``a_no_write_searched`` has no twin of its own, because the checker is bound to the control
and the capture gate on a held bank is in the snapshot store.

The synchronizer proof takes every request, result handshake and store word free. Its bounds are
the smallest proved: a gap of 5 cycles between chips fails at step 10, and a drain bound of 6
cycles did not finish in 120 s. With results taken at once, a request at the head of the queue
therefore starts within 1 cycle of the store being ready and the unit idle, and its search ends
within 3 + 6 (1,800 + N - 1) + 7 cycles, N being its sign count. This bound is far above the
1,800 + N + 24 cycles of the specification, which ``a_search_bound`` checks in simulation only. A
proof of that bound would have to follow the buffers of both pointer streams through a whole search
of about 2,000 cycles, with its short reads at the word, store and period ends, and it was not
attempted. A request at place k in the queue waits for the k searches ahead of it.

The pick proof instantiates the whole ``kg_code_fetch``, and its script cuts the three request
vectors and the refill stage's free flag loose (``cutpoint``), so the picks and both pointers are
the real RTL while the requests take every nested pattern. A starved request shares the fill
pointer with the filling ones and is served first, so a filling request waits without bound while
starved requests keep coming. Its count restarts at each starved pick for that reason. The counts
are of picks, not cycles, because a pick waits for the refill stage. A planted fault that leaves
the normal pointer in place failed the proof at step 25. Its trace was not written, because the
replay of the trace had not finished after 5 minutes.

The gap proofs turn the picks into cycles. They keep the refill stage's free flag real and cut only
the request vectors, and they assume that the code store grants a held read request within K
cycles, which its round robin over K clients guarantees (K = 7 in survey, 3 in lite). Under that
assumption no K cycles in a row pass without a pick while a stream asks (``a_pick_gap``), and with a
bound of K - 1 cycles the proof fails at step 10 (K = 7). One-off runs proved the same for every K from 1
to 7. A starved request is therefore picked within 24 K cycles at the small size, and each request
ahead of a normal one in the wait of the specification's refill bound costs at most K cycles, as
that bound counts them. In simulation ``a_pick_gap`` in ``kg_codegen_fetch_chk`` takes the longest
grant wait of the run so far as K.

The job queue proof covers the reuse jobs that carry their window. Host jobs, reacquisition jobs,
the engine's ready and the bank report are free, so the reported window can change in any cycle,
also while a job is offered. The proof therefore checks ``a_reuse_window`` only in the first cycle
of an offer and relies on ``a_offer_held`` for the rest. The harness follows one host job and one
reacquisition job, each marked by the low bit of its generation, and keeps a copy of each. The
proof is a k-induction of depth 1 at the product's depth of 8, with the content of the followed host
job included. Its invariants place every job that the queue holds: the queue's write pointer is its
read pointer plus its level (``a_queue_pointers``), the host jobs pushed and not taken are those in
the queue and the output register (``a_host_tally``), the output register holds at most one job,
exactly while it is valid, and of the kind it came from (``a_held_one``, ``a_held_valid``,
``a_host_kind``, ``a_reacq_kind``), and a marked job in a queue slot or the output register is the
followed one, in its place and equal to its copy (``a_slot_marked``, ``a_slot_followed``,
``a_host_out``, ``a_reacq_out``). PDR had not proved the data check after 5 minutes at a queue of 3,
which is why it was bounded at 15 cycles before. Planted faults in a copy of the earlier queue failed
the unbounded proof: a host job loaded while a reacquisition waits (step 3), and a reacquisition job
accepted but never offered (step 4). On copies of the present queue, a host job stored with one bit
flipped failed ``a_slot_marked`` at step 3 of a BMC run of the same harness, and a rebuild applied to
host jobs as well failed ``a_offer_held`` and ``a_reacq_job`` at step 3. The induction itself reports
such a fault as an undecided step, which ``make formal`` counts as a failure. In BMC runs of the
earlier harness on copies of the present queue, a reuse job offered without its window check failed ``a_reuse_window`` at step 2, and a
rebuild that also cleared the channel failed ``a_reacq_job`` at step 3. In simulation
``kg_mgr_jobs_chk``, bound to the job queue, keeps a copy of every host job taken into the queue and
of the last reacquisition job taken, and checks the same properties. ``a_host_order`` and
``a_host_count`` stand for ``a_host_place``, ``a_host_present``, ``a_host_behind`` and
``a_host_data``. ``a_reuse_window`` holds in every cycle of an offer there, because the engine
freezes a window only after a take, and ``a_reuse_new`` checks the harness's assumption that a reuse
job asks for no new snapshot. The invariants on the output register are ``a_held_one``,
``a_held_valid``, ``a_held_kind``, ``a_offered_valid`` and ``a_reuse_held`` there, and the queue's
pointer invariant is ``a_pointer_level`` in ``kg_sync_fifo_chk``. The synchronizer's bounds are
``a_pop_idle``, ``a_feed_gap`` and ``a_drain_bound`` in ``kg_sync_chk``, and the pick bounds are
``a_pick_wait`` for every requester and ``a_pick_gap`` in ``kg_codegen_fetch_chk``. The FIFO
pointers of the flush proof are ``a_wr_pointer_count`` and ``a_rd_pointer_count`` in
``kg_async_fifo_chk``.

The mutant proof is a miter. The proof writes the mutated copy of ``kg_code_fetch_stream`` into its
own build folder with ``sed`` and stops if the mutated line is missing, so no mutated RTL is
committed. Both copies take the same inputs from reset and start from the same unreset storage
(buffers and pointers). The copies can differ only when a refill lands on a held count of exactly
zero, so the proof rests on the buffer bits at and above the held count staying zero. A deficit of
exactly 128 is the one exception, because the 7-bit drop is then zero and the landing word is kept
whole, and the invariant allows for it. PDR had not finished after 70 s without the invariants.
K-induction with them took 59 to 70 s with Bitwuzla (70 s in a run of ``make formal`` held to one
core) and 174 s with Boolector, and Yices had not finished after two minutes. The assumptions
matter. With unmasked refill bits allowed, a bounded run fails at step 4 (a 1-bit refill of
``0x01000042`` after a restart, then a step and a refill in one cycle, after which the original
holds ``0x00800021`` and the copy holds zero).

Each harness assumes what the block's users guarantee, and the bound checkers check those
guarantees in simulation:

.. list-table::
   :header-rows: 1
   :widths: 25 50 25

   * - Block
     - Assumption
     - Checked in simulation by
   * - ``kg_async_fifo`` (``_depth4``)
     - Both resets are released together once, and the read side never flushes
     - ``fe_reset_domains`` only
   * - ``kg_async_fifo`` (``_flush``)
     - Both resets are held until each side has seen a clock edge. Every write clock period that
       starts after the first read edge holds at least two read clock edges. The read side settles
       after four write edges since its reset, or earlier while the write side is in reset at its
       last edge, or when it was in reset at its last edge or idle as the read reset ended
     - ``a_clock_ratio`` for the clock relation at the front end's counts, which are within the
       proof's, in every write period in which the write side is busy out of reset, and
       ``a_rd_settle_writes`` for the settling, whose exceptions lie within the proof's. The
       power-up rule is the integrator's and is not checked
   * - ``kg_acq_ctrl``
     - A sample comes at most every other cycle. The array finishes only passes it has taken and
       holds at most three passes of a bank
     - ``a_decim_spacing``, ``a_done_taken``, ``a_running_bound``
   * - ``kg_sec_sync``
     - The store stays ready once filled, and every request carries a secondary code with p at most
       3,607 and w below it
     - not checked by an assertion. The code generator's fill and the loop engine's code table
       provide them
   * - ``kg_code_fetch`` (picks)
     - The request vectors are nested (starved within filling within needy). In the gap proofs, a
       held read request is granted within K cycles
     - ``a_pick_nested``, and ``a_wait_bound`` in ``kg_codegen_chk`` for the grants while the store
       is ready
   * - ``kg_mgr_jobs``
     - A reacquisition job is offered only while the manager reports a reacquisition waiting, and
       stays offered until taken. A reuse job asks for no new snapshot
     - ``a_reuse_new``. The first two are not checked by an assertion, because the channel
       manager's ``predict_busy`` holds the waiting flag from the pick until the job is taken
   * - ``kg_codegen_rr_pick``
     - A request is held until it is granted
     - ``a_request_held``
   * - ``kg_dump_queue``
     - An event comes only with room in its lane queue and fewer than CHANNELS_PER_LANE events of
       its lane in the open sample, and a sample closes only with room for its batch
     - ``a_lane_room``, ``a_batch_room``
   * - ``kg_acq_snapshot``
     - A sample comes at most every other cycle, a read starts only when the store is idle and on a
       held bank, and the bank stays held until the read ends
     - ``a_decim_spacing``, ``a_start_idle``, ``a_start_held``, ``a_read_held``
   * - ``kg_chan_mgr``
     - The loop engine reports loss of lock once per channel generation, since a channel leaves the
       pull-in or locked state once
     - ``a_loss_once``
   * - ``kg_code_fetch_stream``
     - A refill lands in one slot at a time and only after a restart of that slot since reset. Its
       bits are zero at and above its count, and the held count before it plus its count is at most
       the buffer size (96)
     - ``a_append_one_slot`` and ``a_append_fits`` only. The restart and the mask come from the
       fetch unit's landing register and are not checked by an assertion

In simulation the FIFO checkers keep a copy of every entry, placed by their own counts of pushes and
pops, and check each pop against the copy (``a_copy_order``), which covers every entry where the
proof covers any one. The asynchronous FIFO's counts restart at a flush, as its pointers do. The
dump queue's checker follows one event at a time, the next one pushed after the last followed event
has left (``a_dump_order``). It places the event when its sample closes, after every event of
earlier samples, the events of lower lanes in its sample and those ahead of it in its own lane. A
planted fault in each FIFO (a write pointer that stalls once, a read pointer that stalls once)
failed ``a_copy_order`` in ``mgr_job_refuse`` and ``fe_fifo_order`` under the simulator, and one
that drains the higher lane first failed ``a_dump_order`` in ``lane_dump_order``, each in lite on
``amber``.

The channel manager proofs take every input of the manager free, host commands, jobs, search
results and loss events included, so a result can arrive for any channel and generation at any
time. The channel states are the ownership record of a channel. A host start and a search job's
start are accepted only on an inactive channel, so a channel that waits for or is in a reacquisition
search cannot be taken by either. The wait proof uses a build package of its own in ``formal/`` with
one lane of four channels, because PDR had not finished the bound at 16 channels after 200 s. Its
bound counts picks, not cycles, since a pick waits for the acquisition engine. In simulation the
same properties are concurrent assertions in ``kg_mgr_chk``. Planted faults in a copy of the manager
failed the proofs: a pick that leaves the channel pending failed ``a_search_disjoint`` at step 8,
and a finished search that stays set failed ``a_search_release`` at step 10. Under the simulator the
same two faults failed ``a_search_disjoint`` and ``a_search_release`` in ``mgr_reacq_all``, lite on
``amber``. A fault that always picks the lowest channel was not shown to fail the wait proof, which
was stopped after 400 s, nor ``a_reacq_wait`` in simulation, where no test loses lock on a channel
again while another waits.

The drain bound of the synchronous FIFO counts the cycles with ``pop_ready`` high after the followed
entry is pushed, and their sum with the entries still ahead must stay below the depth. In simulation
it is checked in its per-cycle form, a pop on every cycle of open output while the FIFO holds an
entry (``a_drain_step``). A planted fault that withholds ``pop_valid`` when a push meets a single
entry failed ``a_watch_order`` at step 2, and ``a_watch_drain`` at step 7 once the order check was
relaxed to allow a missing head. A fault that withholds ``pop_valid`` only on a second open cycle
with a push did not fail ``a_drain_step`` in ``mgr_job_refuse``, ``mgr_handoff_burst`` or
``sync_queue`` under the simulator, since none of these runs met that pattern, so the check was not
shown to fail in simulation.

A proof that fails on a known design fault is listed in ``formal/known.txt``, and
``formal/run.sh`` then reports it as a known failure without failing the target. The list is empty.
``kg_chan_mgr_release`` failed until the fault it found was fixed. In its trace the host releases
channel 4 while a reacquisition search of that channel is running, and the release is decided in the
same cycle in which the result unit checks the returned failed search (``RESULT_DECIDE``) against
the channel's searching bit and generation. The check saw the old state, so the search finished one
cycle later and marked the channel for release, although it was already inactive and free, and the
manager would have released it a second time. The manager now marks a channel for release on a
failed search only while the channel's searching bit is still set, which the host's command clears.
The proof passes on the fixed manager. No simulation test reaches this race.

These were not proved: the asynchronous FIFO at the front end's depth of 8 (4 in the proof),
progress within a bound for the asynchronous FIFO and the dump queue, the dump queue's order at the
release's queue sizes (16 events per lane queue and 64 batches, against 16 and 4 in the proofs), the synchronizer's search bound of the specification,
and a bound in cycles on the code fetch's wait for a filling or normal request. The last rests on the
load rules of the specification (at most 30 filling requests per load and 3 loads in a wait), which
the pick proofs do not model, because they cut the request vectors free. The proved parts give the
wait of a starved request at the small size: fewer than 24 picks, a pick within K cycles, so fewer
than 24 K cycles once it is starved. The round-robin proof copies the code generator's pointer rule
into its harness, so a change to that rule is caught there only by ``a_wait_bound`` in simulation,
while ``kg_code_fetch_pick_small`` proves the rule in the fetch unit itself.

To add a proof, you put a harness and a ``.sby`` file in ``formal/``. Set ``mode prove`` for an
unbounded proof, ``mode bmc`` with ``depth`` for a bounded one, or ``mode cover`` with ``depth``
to show that the assumptions leave a state reachable, since ``formal/run.sh`` reads the mode and
the depth to report the kind. Start the harness in reset from a register with an initial value, because
the front end does not honour an initial assumption, and give each assertion a label so that a
failure names it.

Sustained correlation
~~~~~~~~~~~~~~~~~~~~~

``top_sustained`` first lets the acquisition engine fill a 10 ms snapshot with no channel running. It
then queues search jobs, starts every channel, arms the measurements and the raw capture, clears the
acquisition counters and runs for 30 ms of sample time (9.82 M core cycles in either build). Every
millisecond it checks the records that have arrived, takes the search results, tops up the job queue
and reads ``ACQ_STATUS``. The load during the window is the following.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Source
     - Setting
   * - Channels
     - Every channel (48 in survey, 16 in lite), on eight generated satellites of 40 to 50 dB-Hz, on
       both antennas in survey. The satellites' code phases lie within 0.1 chip of each other, so
       every channel dumps within two samples of the others and each dump of a channel meets all the
       others at the loop engine
   * - Search
     - Jobs of 11 coarse bins and two code blocks, one generated satellite after another on the
       frozen snapshot. Two jobs are kept waiting in the queue, so the array never runs dry
   * - Raw capture
     - Continuous, raw FIFO samples of antenna 0 (one block every 48 samples in survey and every
       192 in lite)
   * - Measurements
     - An epoch every 0.1 ms
   * - Tracking records
     - One per dump, every millisecond during pull-in
   * - AXI writes
     - ``WREADY`` high with probability 0.5, ``AWREADY`` with 0.7, and each write response delayed by
       0 to 24 cycles

The test checks the following. The update monitor of "Reference model" in
``doc/spec/verification_models.rst`` gives the latency figures.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Check
     - Pass condition
   * - Update latency
     - Every update accepted by its lane no more than 2,000 cycles after the slot start of its dump's
       last sample, no dump left without an update, and no dump waiting longer at the end
   * - ``LOOP_LATENCY``
     - Equal to the worst latency from acceptance that the monitor saw, and at most 384 cycles
   * - Taps
     - The prompt taps of every tracking record equal to the reference model. The first record of a
       channel whose start sample is not yet known is held and checked once the measurements give it
   * - Records
     - Every tracking record at its predicted dump with its labels, every measurement record equal to
       the model, and every channel's next dump not overdue at the end
   * - Raw capture
     - Blocks without a gap, every sample equal to the one sent, and at least one block per 48 (192)
       samples of the window
   * - Search array
     - ``JOB_ACTIVE`` set at every millisecond read, ``ACQ_ACTIVE_CYCLES`` at least 99 % of the
       window's cycles, and ``ACQ_ACCUM_CYCLES`` at least 90 % of ``ACQ_ACTIVE_CYCLES``
   * - Counters
     - ``LANE_COUNTS``, ``RING_STATUS``, ``FE_OVERFLOW`` and ``MEAS_MISSED`` zero, and ``FE_UNDERRUN``
       and ``FE_REALIGN`` unchanged over the window

Results
-------

Every run of ``make test`` passed in the last run of ``.ci/run`` (see "Measured time"), with no
registered known issue failing. After it, ``make test`` was run again on the same testbenches with
the survey top left out under Verilator. It passed all 661 runs with none failing, in 81.2 minutes of processor time for the runs and
52.9 minutes for the testbench builds that it used, which the run before had made.

The long tests were run one at a time under the simulator on ``amber``, in both builds unless the
table says otherwise. The wall times were taken on the shared machine under load.

.. list-table::
   :header-rows: 1
   :widths: 28 12 40 20

   * - Test
     - Builds
     - Result
     - Wall time
   * - ``top_sustained``
     - survey, lite
     - pass (17,436 and 5,843 checks). See the table below for the figures
     - 7 min, 5 min
   * - ``acq_busy_target``
     - survey, lite, reduced
     - pass, 96.6 % array busy (99.5 % in the reduced build)
     - several minutes
   * - ``loop_jitter_coherent``
     - survey, lite
     - pass, 20 ms at 1.18 and 1.23 times theory, 100 ms at 1.19 and 1.19 times
     - 13 min
   * - ``top_lock``
     - survey, lite
     - pass. The channels locked 44 and 79 ms after their start in survey, and 49 and 104 ms in
       lite, where the run now allows 200 ms for the channels' soft symbols
     - 
   * - ``top_search_lock``
     - survey, lite
     - pass, the handed-off survey channel locks 93 ms after the handoff
     - 
   * - ``top_reacq``
     - survey, lite
     - pass, in 92 M and 159 M cycles (597 checks in survey). Every channel lost lock on the tenth
       dump after the commit, and the restarted channels locked again 33 to 100 ms after their
       restarts in survey and 33 to 251 ms in lite
     - 95 min (survey)
   * - ``top_reacq_stop``
     - survey, lite
     - pass, in 72 M and 70 M cycles (302 checks in survey). The lite run was made on the tree before
       the pull-in FLL change
     - 86 min (survey)
   * - ``top_sec_sync``
     - survey, lite
     - pass on ``amber`` (315 and 255 ms of sample time, 184 and 118 checks). The channel locked
       94 ms after its start in survey, and from the lock on its code phase at every record's last
       sample was within 0.002 chip of the generator (0.004 chip in lite). Before the labels were read
       in the middle of the code period, the survey run failed on its fifth record after the sync
       (dump sample 12,852,946). That record is labelled with secondary index 100, as its prompt sign
       confirms, but the generator crosses into index 101 0.0005 chip before the record's last sample,
       and the replica was 0.0011 chip behind it
     - 55 min, 27 min
   * - ``top_coherent``
     - lite
     - pass (370 ms of sample time), on the tree before the pull-in FLL change. The 20 ms interval
       ended at secondary chip 0 and the 100 ms one at chip 4, both as the model gives
     - 42 min
   * - ``top_sync_gen``
     - survey, lite
     - pass on ``amber`` (240 ms of sample time, 535 and 526 checks), with the labels read in the
       middle of the code period. The four results came 1,824 to 1,840 cycles apart, so each request
       waited for the one before it, and both STOPs were taken within 126 cycles of the first result.
       The two runs were made side by side
     - 26 min, 17 min
   * - ``top_side_peak``
     - survey, lite
     - pass (270 ms). Each channel made one step 120 to 160 ms after its start. The survey run was
       made on the tree before the pull-in FLL change
     - 43 min, 19 min
   * - ``top_reacq_outage``
     - survey, lite
     - pass with the 120 ms outage (1,321 checks in survey and 1,535 in lite on ``amber``). In
       survey the channels lost lock 24.1, 29.2 and 28.1 ms into the outage, and in lite 64.0,
       29.2 and 28.0 ms in. In survey, channel 0 restarted from the window with 4.04 ms of signal
       (two fine bins allowed) and channels 1 and 2 from a window after the return, the last
       14.92 ms after the return against 22.51 ms. In lite every channel restarted from the window
       with 8.07 ms of signal, the last 9.33 ms after the return. The channels locked again 89.1,
       74.3 and 73.5 ms after their restarts in survey and 94.8, 80.7 and 19.1 ms in lite (bound
       300 ms). With the 60 ms outage before, lite failed because its channel 0 lost lock 4 ms
       after the signals' return. On the release design lite passed again and survey failed,
       because a restarted channel lost lock after its relock (see "Long runs of the last
       changes"). The cause was the test's lock count for the restarted channels, given after the
       loss-time table below
     - 17 min, 30 min

With the check of each restart's start against the generator added, ``top_reacq`` passed in lite on
``amber`` with the channel manager before the shared frozen window (2,849 checks, 159 M cycles,
39 min) and with the manager that shares it (1,992 checks, 105 M cycles, 17 min).
``top_reacq_stop`` also passed in lite on the latter (368 checks, 70 M cycles, 18 min). Both tests
have since passed in survey on the same design (see "Long runs of the last changes").

The outage of ``top_reacq_outage`` is 120 ms, because the loop engine's specification gives the
loss detector's rules but no bound on the time to a loss. While the signal is absent the PLL and FLL
averages are noise, so the loss falls on a random dump, and the code lock detector clears only when
the C/N0 estimate has decayed below ``cn0_lock_min``. ``make loss-time`` models the detector rules
for a channel locked at 45 dB-Hz with ``lock_count`` = 2 and ``cn0_lock_min`` = 30 dB-Hz on 10 ms
dumps (100,000 trials, the outage starting anywhere in a dump).

=================  ==========  =============  ===========  ===================  ===================
loss decided by    median      99 %           longest      still locked at      still locked at
                                                           60 ms                120 ms
=================  ==========  =============  ===========  ===================  ===================
all detectors      34 ms       86 ms          160 ms       7.1 %                0.08 %
code lock alone    373 ms      493 ms         647 ms       100 %                100 %
=================  ==========  =============  ===========  ===================  ===================

The 60 ms outage therefore left about one channel in 14 locked at the return, which is what lite's
channel 0 did. A longer outage cannot be tested with one snapshot per window, because the retries
that the recovery section asks for, (R - E) / (80 x N passes) + 2, pass the field's maximum of 15
once R - E exceeds 130 ms. The recovery section of the channel manager's specification does not
cover two cases that follow from this. A channel that loses lock after the return adds its own
detection delay to T, and an outage with R - E above 13 x 80 x N passes can release channels
before the return. The test's bound on the last restart therefore holds only for channels that
lost lock inside the outage, which the test checks.

The survey failure of ``top_reacq_outage`` on the release design came from the test's lock count
for the restarted channels, not from state that a channel kept from its previous generation. INIT
rebuilds the loop row, and a run that printed every record of the three channels beside the
generator's truth showed the new generations starting clean. A channel started by a handoff
begins with the search's Doppler error, 1 to 28 Hz in that run. The FLL took it out with an
overshoot, and the frequency integrator (the record's rate less the PLL's proportional term) was
still 3 to 5 Hz off the generator 60 to 100 ms later, while the proportional term held the phase.
With ``lock_count`` = 2 in ``HANDOFF_LOCK_CFG``, two good 1 ms detector dumps declared lock in that
state. Survey channel 0 switched to 10 ms dumps with its integrator 4.4 Hz below the generator,
its phase error grew from 0.02 to 0.14 cycle over the next four dumps, and its PLL and FLL lock
flags were both clear on the fourth, which declared the loss 40 ms after the relock. The code
error stayed at 0.08 chip and the C/N0 estimate at 39 to 41 dB-Hz throughout. Lite's channel 0
relocked with its rate 4.5 Hz below the generator as well, but the test ended on that relock,
because it was the last one, and the earlier survey pass ended on channel 0's relock for the same
reason. The loop engine's lock rules allow this behavior, so the design was not changed. The test
now starts the restarted channels with ``lock_count`` = 10, the setting of the loop's pull-in
figures and of ``top_reacq``, and holds the relocked channels for 120 ms, so that a second loss
fails the test whichever channel relocks last.

The corrected test was run with ``make build/make/runs/top_reacq_outage.<build>.amber.<simulator>.result`` on
the design RTL of this tree, which is that of commit f10fd2e, and ``top_reacq`` in survey beside it.

.. list-table::
   :header-rows: 1
   :widths: 22 10 52 16

   * - Test
     - Build
     - Result
     - Wall, processor
   * - ``top_reacq_outage``
     - survey
     - pass, 2,460 checks. The channels lost lock 24.1, 29.2 and 28.1 ms into the outage and were
       restarted as in the failed run, the last 14.92 ms after the return against 22.51 ms.
       Channel 0 locked again on the same dump as in that run, 89.1 ms after its restart, and held
       its lock through the 120 ms hold. Channels 2 and 1 locked again 73.5 and 254.3 ms after
       their restarts (bound 300 ms)
     - 3,600 s, 2,731 s
   * - ``top_reacq_outage``
     - lite
     - pass, 2,137 checks. The channels lost lock 29.0, 24.2 and 23.0 ms into the outage, were
       restarted from the window with 13.07 ms of signal, the last 14.33 ms after the return, and
       locked again 94.8, 100.7 and 39.1 ms after their restarts
     - 1,541 s, 1,045 s
   * - ``top_reacq``
     - survey
     - pass, 1,768 checks
     - 1,529 s, 1,243 s

As a control, the corrected test was run once in lite with ``lock_count`` = 2 for the restarted
channels and the 120 ms hold kept, from an uncommitted copy in another build folder. It failed as
expected. Channels 0 and 1 relocked 84.8 and 90.7 ms after their restarts, as in the earlier lite
pass on the release design, and lost lock again 40.0 and 30.0 ms later with the signals present.
The run was stopped there.

Survey channel 1 pulls in slowly. In the traced run it was still in pull-in 150 ms after its
restart, with a PLL phase error of 0.05 to 0.14 cycle and its rate 1 to 3 Hz from the generator on
average, and in the corrected run it locked after 254 ms, which leaves 46 ms of the 300 ms bound.
The cause of that slow pull-in was not found.

The ``top_sustained`` runs of the table above were made under the simulator on ``amber`` with the
load of "Sustained correlation", on commit 0e2e1a4, after the tracking ring's FIFO was made deep
enough for a record of every channel. The window is 30 ms of sample time after the 10 ms snapshot,
and the latency is counted from the slot start of each dump's last sample.

.. list-table::
   :header-rows: 1
   :widths: 28 36 36

   * - Figure
     - survey
     - lite
   * - Result
     - pass, 17,436 checks
     - pass, 5,843 checks
   * - Cycles (window)
     - 9,822,210
     - 9,822,208
   * - Wall and processor time
     - 428 s, 414 s
     - 277 s, 246 s
   * - Updates timed by the testbench
     - 1,404 of 1,404 dumps
     - 474 of 474 dumps
   * - Update latency from the dump, mean and worst
     - 404 and 740 cycles
     - 188 and 288 cycles
   * - Worst latency from acceptance (equal to ``LOOP_LATENCY``)
     - 64 cycles
     - 64 cycles
   * - Search array over the window
     - 97.5 % busy (9,579,410 of 9,822,208 active cycles), 14 jobs pushed, 10 results
     - 97.5 % busy (9,579,420 of 9,822,208 active cycles), 14 jobs pushed, 10 results
   * - Raw blocks checked
     - 25,574 during the window, none missing or different
     - 2,556 during the window, none missing or different
   * - Tracking and measurement rings
     - no drop, ring status clear
     - no drop, ring status clear

Before that change the survey run failed. The tracking ring's FIFO then held 8 entries, and in
every millisecond a measurement epoch fell 5 samples after the lined-up dumps of all 48 channels,
so the FIFO dropped 71 of 1,404 tracking records (about 2.4 in each burst), and every later check of
the dropped channels failed. The DMA unit test ``dma_burst`` now gives the same burst with the FIFO
depth put back to 8 as a failure. The update latency, the search array, the raw capture and the
front-end counters met their limits in both builds in that run too.

``top_side_peak`` runs the DLL at 3 Hz and the SLL at 25 Hz to reach the step within 300 ms, much
wider than the loop settings of ``loop_sidepeak``. ``top_sync_retry`` has run once, in lite on ``amber``, and was ended at 460 ms of sample time after an
internal fault made the simulator start the run again (3,081 s wall). Up to then no check had failed. The
channel locked at 94 ms, its three failed results came 40 ms apart, no result followed the STOP, the
restarted channel locked at 334 ms and failed twice more, lock was lost at 424 ms, and the five failed
results matched the five requests counted from the records. The final match of each result with its request
and the counter checks were not reached, and the test has not run in survey. ``top_coherent`` ran in
survey on ``amber`` with the wrap at 400 ms and was stopped at 290 ms of sample time (51 min wall). Both
channels locked 30 ms after their start and synchronized at 200 ms, 21 code periods before the wrap, and
five 20 ms intervals of each had closed with no failed check. The intervals across the wrap were not
reached. ``top_sec_sync`` also passed in lite on ``birch`` (249 ms of sample time, 111 checks, 21 min).
The last timing changes to the lanes' accumulators and products, the loop filter, the C/N0 estimator, the
channel manager's move check and the acquisition power stage went in after every long run above
except ``top_sustained``, ``top_sec_sync``, ``top_sync_gen`` and the survey runs of ``top_reacq`` and ``top_reacq_stop``. They keep
every result bit for bit by design, and their own unit tests and ``top_track`` passed on them, but
the other long runs were not repeated on them. The two survey runs of ``top_reacq`` and
``top_reacq_stop`` ran side by side, each with about a third of a core of the loaded machine.

Under Verilator, ``top_sustained``, ``top_lock`` and ``top_search_lock`` were run on ``amber`` on the
one-thread bench without counters of "Long runs" above, with ``make VERILATOR_THREADS=1
build/make-threads1/runs/<test>.<build>.amber.verilator.result`` (``make sustained-survey`` makes the
same survey run of ``top_sustained``). Commit d31505d has the design RTL of commit fa5ee5c and of the
tag ``final-rtl``. On it the survey runs of ``top_lock`` and ``top_search_lock`` ran side by side,
and ``top_sustained`` followed ``top_search_lock``, at a load of 11 to 22 on the shared machine's
eight cores, so each run had about three quarters of a core. The lite runs followed two at a time at
a lower load, with nearly a whole core each. The survey bench took 968 s of wall time and 1,171 s of
processor time to build, and the lite bench 901 s and 876 s. The rows on aa13537 were run on tree
d8378ff, whose testbench differs from the release only in flushing the tests' progress lines, three
runs at a time at a load of 12 to 24. The design RTL of d31505d differs from aa13537 in the
two places given in "Long runs on the last RTL". The cycles are those of the run's close, and the
rate is simulated core cycles per second of wall time and of processor time.

.. list-table::
   :header-rows: 1
   :widths: 16 8 9 33 9 12 13

   * - Test
     - Build
     - Commit
     - Result
     - Cycles
     - Wall, processor
     - Rate, wall and processor
   * - ``top_lock``
     - survey
     - d31505d
     - pass, 455 checks, as in the simulator's run. The channels locked at 44 and 79 ms (samples
       1,804,542 and 3,243,633), and all 15 symbols after lock agreed with the generator
     - 42.6 M
     - 7,290 s, 5,834 s
     - 5,840 and 7,300
   * - ``top_search_lock``
     - survey
     - d31505d
     - pass, 153 checks, as in the simulator's run. The channel locked 63 ms after the handoff, at
       41.4 dB-Hz
     - 24.5 M
     - 4,564 s, 3,435 s
     - 5,370 and 7,130
   * - ``top_sustained``
     - survey
     - d31505d
     - pass, 17,436 checks, with every figure of the simulator's run in "Sustained correlation"
       (1,404 of 1,404 updates, mean 404 and worst 740 cycles from the dump and 64 from acceptance,
       97.5 % busy, 25,574 raw blocks)
     - 13.15 M
     - 2,183 s, 1,922 s
     - 6,020 and 6,840
   * - ``top_sustained``
     - lite
     - d31505d
     - pass, 5,855 checks, as on aa13537 (480 of 480 updates, mean 188 and worst 288 cycles from the
       dump and 64 from acceptance, 97.5 % busy, 2,556 raw blocks). The simulator's run on commit
       0e2e1a4 had 5,843 checks and 474 updates
     - 13.17 M
     - 917 s, 910 s
     - 14,400 and 14,500
   * - ``top_search_lock``
     - lite
     - d31505d
     - pass, 169 checks, as in the simulator's run. The channel locked 73 ms after the handoff, at
       42.1 dB-Hz
     - 27.7 M
     - 1,452 s, 1,444 s
     - 19,100 and 19,200
   * - ``top_lock``
     - lite
     - 200e48c
     - pass, 531 checks, to its end at 155 ms on one thread. The channels locked at 104 and 49 ms
       (samples 1,703,891 and 806,406), as on aa13537, and 170 tracking and 310 measurement records
       and 17 symbols were checked. The tree has the design RTL of d31505d and the later bound
       checkers. An earlier run on d31505d was stopped at 105 ms with no failed check
     - 50.8 M
     - 2,716 s, 2,641 s
     - 18,700 and 19,200
   * - ``top_lock``
     - lite
     - aa13537
     - pass, 531 checks. The channels locked at 49 and 104 ms, and all 17 symbols after lock agreed
       with the generator
     - 50.8 M
     - 4,349 s, 2,888 s
     - 11,700 and 17,600

``top_sustained`` in survey had also passed on aa13537 with the same figures. The survey runs of
``top_lock`` and ``top_search_lock`` on aa13537 were stopped unfinished for lack of time, ``top_lock``
at 65 ms and ``top_search_lock`` 40 ms after its handoff, with no failed check, at 8,400 and 8,200
cycles per processor second. The stopped run counts only the cycles of its last progress line, and
the lite row of ``top_lock`` on aa13537 stays as the last run of that test in lite to its end.

At about 7,200 cycles per processor second in survey and 17,600 to 20,900 in lite, the rates of
``top_lock`` and ``top_search_lock``, 100 ms of sample time (32.7 M cycles) takes about 76 minutes of
processor time in survey and 26 to 31 in lite. The runs of 210 to 490 ms of the other long tests
would therefore take 1.0 to 2.5 hours each in lite and 2.7 to 6.2 hours in survey. ``top_reacq``, ``top_reacq_stop``, ``top_sync_gen``,
``top_side_peak``, ``top_coherent``, ``top_sec_sync``, ``top_sync_retry`` and ``top_reacq_outage``
have not been run under Verilator.

Long runs of the last changes
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The long tests below were run under the simulator on ``amber`` after the last changes to the design
(the channel manager's split and shared reacquisition window, the defined out-of-range reads, the
shortened carry chains, the DMA's tracking FIFO depth and the sample FIFO's flush handshake). Commit
078be8a has the design RTL of this tree, and commit e8083a1 differs from it only in the sample
FIFO's flush handshake. The runs were made side by side on the shared machine, whose load stayed
between 12 and 25 on its eight cores.

.. list-table::
   :header-rows: 1
   :widths: 22 10 12 40 16

   * - Test
     - Build
     - Commit
     - Result
     - Wall, processor
   * - ``top_lock``
     - lite
     - 078be8a
     - pass
     - 723 s, 375 s
   * - ``top_lock``
     - survey
     - e8083a1
     - pass
     - 814 s, 549 s
   * - ``top_search_lock``
     - survey
     - 078be8a
     - pass
     - 809 s, 413 s
   * - ``top_search_lock``
     - lite
     - e8083a1
     - pass
     - 475 s, 279 s
   * - ``top_sec_sync``
     - lite
     - e8083a1
     - pass
     - 872 s, 565 s
   * - ``top_coherent``
     - lite
     - e8083a1
     - pass
     - 1,274 s, 788 s
   * - ``top_side_peak``
     - lite
     - 078be8a
     - pass
     - 1,742 s, 1,190 s
   * - ``top_sync_gen``
     - lite
     - 078be8a
     - pass
     - 1,804 s, 767 s
   * - ``top_sustained``
     - survey, lite
     - 0e2e1a4
     - pass, see "Sustained correlation" above
     - 428 s, 277 s
   * - ``top_sec_sync``
     - survey
     - 078be8a
     - stopped unfinished at 160 ms of sample time with no failed check, for lack of time
     - 
   * - ``top_coherent``
     - survey
     - 078be8a
     - stopped unfinished at 150 ms of sample time with no failed check, before the wrap at 400 ms
     - 
   * - ``top_reacq``, ``top_reacq_stop``
     - survey
     - 078be8a
     - stopped unfinished after 13 M and 15 M cycles with no failed check
     - 
   * - ``top_reacq``
     - survey
     - 9b65d54
     - pass, 1,804 checks in 91.7 M cycles
     - 2,271 s, 1,367 s
   * - ``top_reacq_outage``
     - lite
     - f1a6732
     - pass with the 120 ms outage, 1,535 checks in 102.8 M cycles
     - 1,786 s, 937 s
   * - ``top_reacq_outage``
     - survey
     - ded5a02
     - pass with the 120 ms outage, 1,321 checks in 79.9 M cycles
     - 1,036 s, 1,035 s
   * - ``top_reacq_stop``
     - survey
     - ded5a02
     - pass, 302 checks in 68.7 M cycles
     - 1,171 s, 1,220 s
   * - ``top_reacq``
     - lite
     - 106c547
     - fail, stopped after 112.7 M cycles. The testbench checked channel 1's first record on its
       new generation before it took the channel's ``STARTED`` event, so it failed that record and
       every later measurement of the channel (189 errors). The test now takes the events ahead of
       the records of each millisecond
     - 724 s, 745 s
   * - ``top_reacq``
     - lite
     - f50796e
     - pass with the events taken first, 2,694 checks in 147.3 M cycles. The restarted channels
       locked again 75 to 255 ms after their restarts
     - 1,310 s, 1,173 s
   * - ``top_reacq``
     - survey
     - f50796e
     - pass with the events taken first, 1,804 checks in 91.7 M cycles, as in the run above
     - 1,247 s, 1,196 s
   * - ``top_reacq_outage``
     - lite
     - 5b8845f
     - pass with the 120 ms outage on the release design, 1,678 checks in 111.1 M cycles. The
       channels lost lock 29.0, 24.2 and 23.0 ms into the outage and were restarted from a window
       after the return, the last 14.33 ms after it (bound 22.51 ms). They locked again 84.8, 90.7
       and 29.1 ms after their restarts
     - 978 s, 1,062 s
   * - ``top_reacq_outage``
     - survey
     - 5b8845f
     - fail, 6 of 2,103 checks, in 134.3 M cycles. Up to channel 0's relock the run matched the
       earlier survey run, which ended there. Channel 0, restarted 4.92 ms after the return from the
       window with 4.04 ms of signal and locked again 89.1 ms later, lost lock again about 40 ms
       after that relock with the signals present. Its reacquisition passed and restarted it, and it
       lost lock once more about 120 ms after that restart. The cause was the test's lock count for
       the restarted channels, given in "Results" after the loss-time table with the runs of the
       corrected test
     - 1,569 s, 1,567 s
   * - ``top_sync_retry``
     - lite
     - 078be8a
     - stopped unfinished at 80 ms of sample time with no failed check
     - 

Commits 9b65d54, f1a6732, ded5a02, 106c547 and f50796e have the design RTL of 078be8a and differ from it only
in the channel manager's job checkers and in the tests. The reacquisition runs on them were made two at a time,
with a load of 6 to 20 on the eight cores. Commit 5b8845f has the design RTL of commit aa13537. On it the testbench found antenna 0's sample n to be generator sample n + 8 in lite,
where the earlier tree gave n + 7, so the noise and the lock times differ from the earlier lite run.

Not run on these changes:
``top_sync_gen`` and ``top_side_peak`` in survey, ``top_sync_retry`` in survey, ``acq_busy_target``
and ``loop_jitter_coherent`` in either build, and every long test under Verilator except
``top_sustained``, ``top_lock`` and ``top_search_lock``, whose runs on the release RTL are given
above.

Long runs on the last RTL
~~~~~~~~~~~~~~~~~~~~~~~~~

Every simulator run that ``make test-long`` held on commit d31505d, whose RTL the ``final-rtl`` tag
names, was made again on that commit, except those of ``top_reacq``, ``top_reacq_stop`` and
``top_reacq_outage``. That is 38 runs, and every one passed. The runs are on ``amber``, except the
long runs of five short top-level tests, which use ``cedar``. Each run is
``make build/make/runs/<test>.<build>.<seed>.<simulator>.result``, started from a build folder with no
earlier run. The runs were made two at a time, longest first: the five long survey runs, the lite
runs of the same tests, then the rest. They took 132 minutes of wall time in all, on a machine
shared with other simulations and other work at a load of 10 to 26 on its eight cores, so the
wall times are not a measure of the simulator's speed. The wall and processor seconds come from the
run's ``time.txt``. The simulator ran at 110 to 140 % of a core although it is asked for one thread,
so the processor time of a short run can exceed its wall time. The length is the sample time or the
cycles that the log's closing lines give, otherwise the cycle of the last line of the log that
carries one. Sample times follow from the sample counts in the log at 40.92 MHz in survey and
16.368 MHz in lite. The reacquisition tests, ``top_reacq_retries`` among them, have a section of
their own below.

.. list-table::
   :header-rows: 1
   :widths: 20 10 12 34 10 14

   * - Test
     - Build
     - Commit, seed
     - Result
     - Length
     - Wall, processor
   * - ``top_coherent``
     - survey
     - d31505d, ``amber``
     - pass, 319 checks. Both channels locked at 30 ms and synchronized at 200 ms, 21 code periods
       before the wrap at 400 ms. The 20 ms sum of channel 3 closed at secondary chip 0 and the
       100 ms sum of channel 7 at chip 4, each with the angle of the model (785 and 38)
     - 450 ms
     - 2,365 s, 1,700 s
   * - ``top_sync_retry``
     - survey
     - d31505d, ``amber``
     - pass, 124 checks. The channel locked at 34 ms and its three failed results came 40 ms apart
       (75 to 155 ms). None came in the 60 ms after the STOP. The restarted channel locked at 274
       ms and failed twice more (315 and 355 ms), lock was lost at 364 ms, and the five failed
       results matched the five requests from the records
     - 430 ms
     - 2,196 s, 1,628 s
   * - ``top_sec_sync``
     - survey
     - d31505d, ``amber``
     - pass, 184 checks. The channel locked at 94 ms and the sync was applied by the dump at 264 ms
     - 315 ms
     - 1,717 s, 1,145 s
   * - ``top_sync_gen``
     - survey
     - d31505d, ``amber``
     - pass, 535 checks. The four results came 1,826, 1,840 and 1,824 cycles apart, and the STOPs
       of channels 3 and 7 were taken 63 and 126 cycles after the first result
     - 240 ms
     - 1,481 s, 1,050 s
   * - ``top_side_peak``
     - survey
     - d31505d, ``amber``
     - pass, 879 checks. Channels 3 and 6 stepped once, 154 and 159 ms after their start, and their
       worst code errors after settling were 0.1325 and 0.1431 chip
     - 270 ms
     - 1,294 s, 977 s
   * - ``top_sync_retry``
     - lite
     - d31505d, ``amber``
     - pass, 184 checks. The channel locked at 94 ms and its three failed results came 40 ms apart
       (135 to 215 ms). None came in the 60 ms after the STOP. The restarted channel locked at 334
       ms and failed twice more (375 and 415 ms), lock was lost at 424 ms, and the five failed
       results matched the five requests
     - 490 ms
     - 1,154 s, 876 s
   * - ``top_coherent``
     - lite
     - d31505d, ``amber``
     - pass, 271 checks. Both channels locked at 30 ms and synchronized at 200 ms, 13 code periods
       before the wrap at 320 ms. The 20 ms sum closed at secondary chip 0 and the 100 ms sum at
       chip 4, each with the angle of the model (64783 and 64842)
     - 370 ms
     - 735 s, 729 s
   * - ``top_side_peak``
     - lite
     - d31505d, ``amber``
     - pass, 878 checks. Channels 3 and 6 stepped once, 154 and 159 ms after their start, and their
       worst code errors after settling were 0.1469 and 0.1306 chip
     - 270 ms
     - 588 s, 531 s
   * - ``top_sec_sync``
     - lite
     - d31505d, ``amber``
     - pass, 118 checks. The channel locked at 34 ms and the sync was applied by the dump at 204 ms
     - 255 ms
     - 508 s, 445 s
   * - ``top_sync_gen``
     - lite
     - d31505d, ``amber``
     - pass, 526 checks. The four results came 1,826, 1,840 and 1,824 cycles apart, and the STOPs
       of channels 5 and 7 were taken 63 and 126 cycles after the first result
     - 240 ms
     - 656 s, 562 s
   * - ``top_lock``
     - survey
     - d31505d, ``amber``
     - pass, 455 checks. Channels 0 and 9 locked 44 and 79 ms after their start, at 43.9 and 43.0
       dB-Hz
     - 130 ms
     - 651 s, 523 s
   * - ``top_sustained``
     - survey
     - d31505d, ``amber``
     - pass, 17,436 checks. Every one of 1,404 dumps updated, 404 cycles after the dump on average
       and 740 at worst, with the search array 97.5 % busy
     - 9.82 M cycles
     - 473 s, 407 s
   * - ``top_search_lock``
     - survey
     - d31505d, ``amber``
     - pass, 153 checks. The handed-off channel locked 63 ms after its start, at 41.4 dB-Hz
     - 24.5 M cycles
     - 325 s, 286 s
   * - ``top_lock``
     - lite
     - d31505d, ``amber``
     - pass, 531 checks. Channels 9 and 0 locked 49 and 104 ms after their start, at 44.3 and 39.4
       dB-Hz
     - 155 ms
     - 324 s, 290 s
   * - ``top_sustained``
     - lite
     - d31505d, ``amber``
     - pass, 5,855 checks. Every one of 480 dumps updated, 188 cycles after the dump on average and
       288 at worst, with the search array 97.5 % busy
     - 9.82 M cycles
     - 194 s, 175 s
   * - ``top_search_lock``
     - lite
     - d31505d, ``amber``
     - pass, 169 checks. The handed-off channel locked 73 ms after its start, at 42.1 dB-Hz
     - 27.7 M cycles
     - 159 s, 159 s
   * - ``top_stream_rates``
     - survey, lite
     - d31505d, ``amber``
     - pass, 91 and 92 checks
     - 14 ms
     - 80 s, 88 s and 39 s, 41 s
   * - ``acq_busy_target``
     - survey, lite
     - d31505d, ``amber``
     - pass, 36 checks each. Array busy 96.64 % over 88 passes, both jobs found at the model's peak
     - 7.02 M cycles
     - 26 s, 32 s and 28 s, 33 s
   * - ``acq_busy_target``
     - reduced
     - d31505d, ``amber``
     - pass, 36 checks. Array busy 99.53 % over 88 passes, both jobs found at the model's peak
     - 6.91 M cycles
     - 6 s, 7 s
   * - ``loop_jitter_coherent``
     - survey, lite
     - d31505d, ``amber``
     - pass, 360,861 and 355,398 checks. PLL jitter 1.182 and 1.229 times theory at 20 ms, 1.185
       and 1.193 times at 100 ms (limit 1.3)
     - 4.44 M and 7.38 M cycles
     - 8 s, 9 s and 15 s, 16 s
   * - ``top_track``
     - survey, lite
     - d31505d, ``cedar``
     - pass, 204 and 105 checks
     - 0.83 M and 0.84 M cycles
     - 33 s, 40 s and 18 s, 23 s
   * - ``top_raw``
     - survey, lite
     - d31505d, ``cedar``
     - pass, 49 and 30 checks
     - 0.73 M and 0.74 M cycles
     - 18 s, 25 s and 11 s, 16 s
   * - ``top_smoke``
     - survey, lite
     - d31505d, ``cedar``
     - pass, 12 and 24 checks
     - 14,700 and 48,803 cycles
     - 5 s, 9 s and 4 s, 7 s
   * - ``top_reset``
     - survey, lite
     - d31505d, ``cedar``
     - pass, 1,302 and 427 checks
     - 1.04 M and 0.89 M cycles
     - 31 s, 45 s and 18 s, 28 s
   * - ``top_random_init``
     - survey, lite
     - d31505d, ``cedar``
     - pass, 77 and 41 checks
     - 0.50 M and 0.51 M cycles
     - 23 s, 39 s and 12 s, 21 s
   * - ``lane_full_scale``
     - survey, lite
     - d31505d, ``amber``
     - pass, 37 and 27 checks
     - not printed
     - 32 s, 38 s and 12 s, 14 s
   * - ``acq_four_after_long``
     - survey, lite, reduced
     - d31505d, ``amber``
     - pass, 21 checks each
     - 14.92 M, 14.92 M and 14.88 M cycles
     - 12 s, 17 s, 12 s, 18 s and 5 s, 6 s

After these runs the tree moved on to commit a944a40. Its design RTL is that of d31505d, but its
bound checkers also check the FIFO pointers, the dump queue's counts and the job queue's output
register, and its testbench adds ``top_reacq_retries``. The 31 runs below were repeated on a944a40
in the same way, two at a time at a load of 7 to 20, beginning with ``top_sync_gen`` in survey and
the shorter runs, so that as many runs as possible would meet the new checkers, and then the lite
runs of ``top_coherent`` and ``top_sync_gen``. Every one passed with the same number of checks as on
d31505d, and its log matched the log of d31505d line for line, apart from the line numbers in two
warnings about the testbench's source.

.. list-table::
   :header-rows: 1
   :widths: 26 26 48

   * - Test
     - Build, seed
     - Wall, processor
   * - ``top_sync_gen``
     - survey, ``amber``
     - 1,394 s, 1,853 s
   * - ``top_lock``
     - survey, lite, ``amber``
     - 570 s, 548 s and 239 s, 257 s
   * - ``top_sustained``
     - survey, lite, ``amber``
     - 505 s, 494 s and 127 s, 164 s
   * - ``top_search_lock``
     - survey, lite, ``amber``
     - 378 s, 317 s and 156 s, 183 s
   * - ``top_stream_rates``
     - survey, lite, ``amber``
     - 54 s, 83 s and 28 s, 51 s
   * - ``acq_busy_target``
     - survey, lite, reduced, ``amber``
     - 15 s, 28 s, 19 s, 39 s and 4 s, 7 s
   * - ``loop_jitter_coherent``
     - survey, lite, ``amber``
     - 9 s, 11 s and 13 s, 15 s
   * - ``top_track``
     - survey, lite, ``cedar``
     - 15 s, 41 s and 9 s, 30 s
   * - ``top_raw``
     - survey, lite, ``cedar``
     - 14 s, 37 s and 9 s, 24 s
   * - ``top_smoke``
     - survey, lite, ``cedar``
     - 3 s, 11 s and 2 s, 9 s
   * - ``top_reset``
     - survey, lite, ``cedar``
     - 20 s, 49 s and 10 s, 30 s
   * - ``top_random_init``
     - survey, lite, ``cedar``
     - 14 s, 41 s and 7 s, 24 s
   * - ``lane_full_scale``
     - survey, lite, ``amber``
     - 22 s, 36 s and 7 s, 13 s
   * - ``acq_four_after_long``
     - survey, lite, reduced, ``amber``
     - 6 s, 15 s, 5 s, 14 s and 3 s, 5 s
   * - ``top_coherent``
     - lite, ``amber``
     - 424 s, 465 s
   * - ``top_sync_gen``
     - lite, ``amber``
     - 392 s, 442 s

The runs of ``top_coherent``, ``top_sync_retry``, ``top_sec_sync`` and ``top_side_peak`` in survey
and of ``top_side_peak``, ``top_sec_sync`` and ``top_sync_retry`` in lite were not repeated on
a944a40 for lack of time, so the checkers added after d31505d have not watched them. Their results
above are on d31505d. The Verilator runs of ``make test-long`` were not made here.

Reacquisition runs on the last RTL
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The reacquisition tests were run under the simulator on ``amber`` on the RTL of commit d31505d,
which the ``final-rtl`` tag names. ``top_reacq`` ran on that commit as it is. The other runs were
made with ``top_reacq_retries`` added to the testbench, which changes no RTL and no other test.
Each run is ``make build/make/runs/<test>.<build>.amber.<simulator>.result``, and the runs were made two
at a time on a machine shared with other simulations at a load of 12 to 22 on its eight cores. The
wall and processor seconds come from the run's ``time.txt``, and the length is the last cycle that
the run's log gives. ``top_reacq_outage`` was not run here.

``top_reacq_retries`` starts three channels with reacquisition set and ``REACQ_SEARCH.RETRIES`` =
2, locks them and then removes every signal until the end of the test. Channel 0 must fail exactly
three narrow searches, each on a window a capture or more after the one before, and then be released
with one ``RELEASED`` event. Channels 1 and 2 get a STOP and a RELEASE after their first failed
search, and must clear their request at once and never be searched again in the 50 ms that follow.

.. list-table::
   :header-rows: 1
   :widths: 22 10 44 10 14

   * - Test
     - Build
     - Result
     - Length
     - Wall, processor
   * - ``top_reacq``
     - lite
     - pass, 1,992 checks. Every channel lost lock on the tenth dump after the commit. Channels 3
       and 0 were searched on one window and channels 2 and 1 each on a window of its own. Every
       search passed, and the channels locked again 30 to 111 ms after their restarts
     - 104.8 M cycles
     - 1,405 s, 755 s
   * - ``top_reacq``
     - survey
     - pass, 1,768 checks. Every channel lost lock on the tenth dump after the commit. Channels 2
       and 3 shared a window, every search passed, and the channels locked again 38 to 100 ms after
       their restarts
     - 91.7 M cycles
     - 2,016 s, 1,799 s
   * - ``top_reacq_stop``
     - survey
     - pass, 302 checks. The stopped channel was never searched, and the released channel's result
       was stale and started nothing
     - 68.7 M cycles
     - 1,743 s, 1,353 s
   * - ``top_reacq_stop``
     - lite
     - pass, 368 checks, with the same sequence as in survey
     - 70.4 M cycles
     - 1,162 s, 775 s
   * - ``top_reacq_retries``
     - lite
     - pass, 698 checks. The channels lost lock 23.0 to 29.0 ms into the outage. Channel 0 failed
       three searches on windows exactly one capture apart and was released
     - 75.0 M cycles
     - 747 s, 508 s
   * - ``top_reacq_retries``
     - survey
     - pass, 362 checks. The channels lost lock 24.1 to 29.2 ms into the outage. Channel 0 failed
       three searches, the second on a window it shared with channel 1, and was released. It was not
       searched on channel 2's window, which started 12 samples before the end of its loss dump
     - 44.2 M cycles
     - 859 s, 676 s

The six top-level runs above were made again on commit fcdedb5 of ``main``, with
``top_reacq_retries`` added. Its RTL differs from the tag only in the bound checkers under
``rtl/chk/``. Every run passed with the same checks and the same log as on the tag. The wall and processor seconds were 814 s and 797 s for
``top_reacq`` in lite, 1,190 s and 1,191 s in survey, 848 s and 697 s for ``top_reacq_stop`` in
lite, 1,241 s and 1,123 s in survey, 680 s and 560 s for ``top_reacq_retries`` in lite and 709 s
and 626 s in survey.

The manager's reacquisition unit tests passed on the same tree under the simulator on ``amber``,
in survey and lite, each in under 25 s of wall time: ``mgr_reacq_all`` (59 and 27 checks),
``mgr_reacq_stop`` (6 and 6), ``mgr_reacq_capture`` (5 and 5), ``mgr_reacq_share`` (17 and 17) and
``mgr_reacq_retry`` (26 and 26).

The table gives each point of the reacquisition requirement with the tests and checks that cover
it. The unit tests run against the manager testbench's two-bank model of the engine, and the
top-level tests against the real engine and the signal generator.

.. list-table::
   :header-rows: 1
   :widths: 34 22 44

   * - Requirement
     - Tests
     - Checks, and what is not covered
   * - Every channel lost before a freeze is searched narrowly on the window frozen after its loss
     - ``mgr_reacq_share``, ``mgr_reacq_all``, ``top_reacq_outage``, ``top_reacq_retries``
     - Reuse jobs on the frozen window's n0 with three blocks around the predicted phase, every
       search narrow, and at the top level every channel lost before a searched window searched on
       it and ``ACQ_PASSES`` equal to three passes a search. ``top_reacq`` checks neither the window
       nor the width of its searches
   * - A failed search retries on a later capture up to ``REACQ_SEARCH.RETRIES``, then the channel is
       released
     - ``mgr_reacq_retry``, ``top_reacq_retries``, ``top_reacq_outage``
     - Each retry on a window that starts a capture or more after the failed one, exactly
       ``RETRIES`` + 1 searches and then one ``RELEASED`` event. ``top_reacq_outage`` checks the
       retries of the outage but never reaches a release
   * - STOP, RELEASE and a generation change end the retries
     - ``mgr_reacq_stop``, ``mgr_reacq_retry``, ``top_reacq_stop``, ``top_reacq_retries``
     - No search, restart or ``RELEASED`` event after the command, and the request bit clear at
       once. Only ``top_reacq_retries`` ends retries that were left after a failed search with a STOP
       and a RELEASE. ``mgr_reacq_stop`` and ``top_reacq_stop`` run with no retries
   * - A bound on the time from the signals' return to the last restart after a common loss of lock
       on k channels of one antenna
     - The channel manager's specification, "Recovery time after a common outage"
     - T = 160 N + (2k - 1) s + 5 passes plus the handoff. The bound is derived and is measured only
       by ``top_reacq_outage``, with k = 3
   * - A top-level test in both builds in which every channel tracks, the signals go away for longer
       than one capture and every channel is restarted by a narrow search, its start checked against
       the generator and the last restart against the bound
     - ``top_reacq_outage``
     - 120 ms outage, every channel restarted, each start within a quarter chip and one or two fine
       bins (see below), and the last restart within T. Only 3 channels of the build track, so the
       bound is measured for k = 3 and not for a full load
   * - ``top_reacq`` checks its restarted channels' starts against the generator
     - ``top_reacq``
     - Each restart within a quarter chip and 62.5 Hz at its start sample. A run in which every
       search fails would pass with no start checked, because a release is accepted in place of a
       restart
   * - Loss of lock in the middle of a capture
     - ``mgr_reacq_share``
     - A channel lost after the frozen window's n0 waits for the next capture and is searched narrowly
       on it. There is no directed top-level case, because the loss falls on a dump that the test
       cannot place in a capture
   * - A stop of a channel whose reuse job is queued
     - ``mgr_reacq_retry``
     - The queued job still goes to the engine with the old generation and its result starts nothing.
       The stale result is a pass, so this case does not show that a stale fail is not retried.
       There is no top-level case, because the host cannot place a command between the service of
       a channel and the take of its job
   * - A generation change between the freeze and the result
     - ``mgr_reacq_retry``, ``top_reacq_stop``
     - A STOP and START after the freeze make a failed result stale, with no retry and the new
       channel left running. At the top level a RELEASE during the search leaves its result stale
   * - The manager unit tests check the choice of window
     - ``mgr_reacq_share``, ``mgr_reacq_capture``, ``mgr_reacq_retry``, ``mgr_reacq_all``
     - Reuse or new snapshot, the frozen window's n0, a window replaced before the take, a capture
       complete before a new-snapshot job, and the two-step widening at ages on both sides of 2^24

``top_reacq_outage`` holds a restart from a window that straddles the signals' return to two fine
bins when the window holds less than 9 ms of signal, and to one fine bin otherwise. The channel
manager's specification supports this. Its section "Accuracy of the start" gives one fine bin for
m = 9 or 10 and two fine bins below 9, with m the whole milliseconds of signal rounded down, and
the test counts the signal from the return to the window's end in the same way. The acquisition
model's table behind the bound was made with the test's own settings (45 dB-Hz, three blocks, one
coarse bin, T1 = 20 and T2 = 2). The reacquisition requirement, however, asks for one fine bin, as
``top_search_lock`` checks, so the two-bin bound is a departure from the requirement that only the
specification records. The code bound stays a quarter chip in every case.

Long runs on the tree with the notch filters
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The long simulator runs of release 1.0 were made again on commit 7fc4aaa, which adds the adaptive
notch filters (off by default) and the loop engine's pull-in schedule. The runs were made from a
snapshot of the committed tree (``git archive``) in a build folder with no earlier run, each as
``make build/make/runs/<test>.<build>.<seed>.poppy.result``. They ran two at a time, longest first: the
five long survey runs, then the reacquisition runs and the lite runs of the same tests, then the rest.
The 42 runs took 84 minutes of wall time (21:47 to 23:12 UTC) on the shared eight-core machine at a
load of 5 to 13. The wall and processor seconds come from each run's ``time.txt``. The length is the
sample time or the cycles that the log's closing lines give, otherwise the cycle of the last line of
the log that carries one. Sample times follow from the sample counts in the log at 40.92 MHz in
survey and 16.368 MHz in lite.

Forty-one runs passed and one failed: ``top_sync_gen`` in lite. The check counts of most tests are
higher than in release 1.0, because the testbench now checks more, so they cannot be compared with the
release table. The lock times are shorter in several tests, which the pull-in schedule accounts for,
and ``top_side_peak`` now steps within 22 ms of the start and ends at 125 ms. The update latency of
``top_sustained`` rose by about 8 cycles on average and 10 to 12 at worst in both builds (404 to 412
and 740 to 752 cycles in survey, 188 to 196.6 and 288 to 298 in lite). It stays within the test's
bound.

.. list-table::
   :header-rows: 1
   :widths: 20 10 12 34 10 14

   * - Test
     - Build
     - Commit and seed
     - Result
     - Length
     - Wall and processor
   * - ``top_coherent``
     - survey
     - 7fc4aaa, ``amber``
     - Pass with 463 checks. Both channels locked at 30.0 ms and were synchronized at 200.0 ms, 21
       code periods before the wrap. The 20 ms sum of channel 3 closed at secondary chip 0 and the
       100 ms sum of channel 7 at chip 4, each with the angle of the model (1008 against 1007, and 35)
     - 450 ms
     - 1,025 s, 1,139 s
   * - ``top_sync_retry``
     - survey
     - 7fc4aaa, ``amber``
     - Pass with 177 checks. The channel locked at 24.1 ms and its three failed results came 40 ms
       apart (65.0 to 145.0 ms). None came in the 60 ms after the STOP. The restarted channel locked
       at 254.1 ms and failed twice more (295.0 and 335.0 ms), lock was lost at 344.1 ms, and the
       five failed results matched the five requests from the records
     - 410 ms
     - 987 s, 1,113 s
   * - ``top_sec_sync``
     - survey
     - 7fc4aaa, ``amber``
     - Pass with 217 checks. The channel locked at 54.1 ms and the sync was applied by the dump at
       224.1 ms
     - 275 ms
     - 629 s, 665 s
   * - ``top_sync_gen``
     - survey
     - 7fc4aaa, ``amber``
     - Pass with 860 checks. The four results came 1,826, 1,840 and 1,824 cycles apart, and the
       STOPs of channels 3 and 7 were taken 63 and 126 cycles after the first result
     - 230 ms
     - 667 s, 641 s
   * - ``top_side_peak``
     - survey
     - 7fc4aaa, ``amber``
     - Pass with 611 checks. Channels 6 and 3 stepped once, on the dumps at 16.3 and 21.1 ms, and
       their worst code errors after settling were 0.0624 and 0.0392 chip (subcarrier 0.0910 and
       0.0562 chip)
     - 125 ms
     - 309 s, 314 s
   * - ``top_reacq``
     - survey
     - 7fc4aaa, ``amber``
     - Pass with 7,031 checks. Every channel lost lock on the tenth dump after the commit. Channels 2
       and 3 shared a window, every search passed, and the channels locked again 38 to 99 ms after
       their restarts
     - 91.4 M cycles
     - 810 s, 866 s
   * - ``top_reacq_stop``
     - survey
     - 7fc4aaa, ``amber``
     - Pass with 575 checks. The stopped channel (2) was never searched, and the released channel's
       result (channel 0) was stale and started nothing
     - 68.7 M cycles
     - 807 s, 739 s
   * - ``top_reacq``
     - lite
     - 7fc4aaa, ``amber``
     - Pass with 7,823 checks. Every channel lost lock on the tenth dump after the commit. Channels 3
       and 0 were searched on one window and channels 2 and 1 each on a window of its own. Every
       search passed, and the channels locked again 29 to 111 ms after their restarts
     - 104.8 M cycles
     - 430 s, 434 s
   * - ``top_sync_retry``
     - lite
     - 7fc4aaa, ``amber``
     - Pass with 309 checks. The channel locked at 64.1 ms. Its three failed results came at 105.1,
       145.1 and 245.1 ms, so the third came 100 ms after the second and not 40 ms. None came in the
       60 ms after the STOP. The restarted channel locked at 374.1 ms and failed twice more (415.1
       and 455.1 ms), lock was lost at 464.1 ms, and the five failed results matched the five
       requests. The late third request is explained under the failure below
     - 530 ms
     - 630 s, 602 s
   * - ``top_reacq_stop``
     - lite
     - 7fc4aaa, ``amber``
     - Pass with 707 checks. Channel 2 was stopped and never searched, and channel 1 was released
       and its result was stale and started nothing
     - 70.4 M cycles
     - 444 s, 454 s
   * - ``top_reacq_retries``
     - survey
     - 7fc4aaa, ``amber``
     - Pass with 450 checks. The channels lost lock 24.1 to 29.2 ms into the outage. Channel 0
       failed three searches, the second on a window it shared with channel 1, and was released. It
       was not searched on channel 2's window, which started 12 samples before the end of its loss
       dump
     - 44.2 M cycles
     - 319 s, 358 s
   * - ``top_reacq_retries``
     - lite
     - 7fc4aaa, ``amber``
     - Pass with 882 checks. The channels lost lock 23.0 to 29.0 ms into the outage. Channel 0
       failed three searches on windows exactly one capture apart and was released
     - 75.0 M cycles
     - 282 s, 315 s
   * - ``top_coherent``
     - lite
     - 7fc4aaa, ``amber``
     - Pass with 399 checks. Both channels locked at 30.0 ms and were synchronized at 200.0 ms, 13
       code periods before the wrap. The 20 ms sum closed at secondary chip 0 and the 100 ms sum at
       chip 4, each with the angle of the model (65132 and 65054)
     - 370 ms
     - 382 s, 401 s
   * - ``top_sync_gen``
     - lite
     - 7fc4aaa and 5184133, ``amber``
     - Fail on 7fc4aaa with 950 checks passed and 92 failed: channel 2, which should have given the
       first result, cleared its PLL lock flag on the 11 dumps from 144.1 to 244.1 ms while it stayed
       locked, and gave its result 200 ms late. Pass on 5184133, where the test clears
       ``LOOP_PULLIN`` before its host starts, with 966 checks
     - 430 ms, 240 ms
     - 546 s, 559 s and 401 s, 363 s
   * - ``top_lock``
     - survey
     - 7fc4aaa, ``amber``
     - Pass with 449 checks. Channels 0 and 9 locked 34 and 49 ms after their start, at 43.9 and
       42.1 dB-Hz
     - 100 ms
     - 224 s, 237 s
   * - ``top_side_peak``
     - lite
     - 7fc4aaa, ``amber``
     - Pass with 649 checks. Channels 6 and 3 stepped once, on the dumps at 16.3 and 18.1 ms, and
       their worst code errors after settling were -0.0267 and 0.0721 chip (subcarrier -0.0796 and
       0.0687 chip)
     - 125 ms
     - 138 s, 144 s
   * - ``top_sec_sync``
     - lite
     - 7fc4aaa, ``amber``
     - Pass with 175 checks. The channel locked at 34.1 ms and the sync was applied by the dump at
       204.1 ms
     - 255 ms
     - 273 s, 280 s
   * - ``top_sustained``
     - survey
     - 7fc4aaa, ``amber``
     - Pass with 18,858 checks. Every one of 1,410 dumps updated, 412.0 cycles after the dump on
       average and 752 at worst, with the search array 97.5 % busy
     - 9.82 M cycles
     - 208 s, 230 s
   * - ``top_lock``
     - lite
     - 7fc4aaa, ``amber``
     - Pass with 473 checks. Channels 9 and 0 locked 39 and 54 ms after their start, at 44.4 and
       43.2 dB-Hz
     - 105 ms
     - 125 s, 130 s
   * - ``top_sustained``
     - lite
     - 7fc4aaa, ``amber``
     - Pass with 6,335 checks. Every one of 480 dumps updated, 196.6 cycles after the dump on average
       and 298 at worst, with the search array 97.5 % busy
     - 9.82 M cycles
     - 100 s, 116 s
   * - ``top_stream_rates``
     - survey, lite
     - 7fc4aaa, ``amber``
     - Pass with 91 and 92 checks
     - 14 ms
     - 40 s, 63 s and 21 s, 35 s
   * - ``top_track``
     - survey, lite
     - 7fc4aaa, ``cedar``
     - Pass with 211 and 112 checks
     - 0.83 M and 0.84 M cycles
     - 15 s, 26 s and 11 s, 23 s
   * - ``top_reset``
     - survey, lite
     - 7fc4aaa, ``cedar``
     - Pass with 1,305 and 429 checks
     - 1.04 M and 0.89 M cycles
     - 16 s, 38 s and 9 s, 19 s
   * - ``top_random_init``
     - survey, lite
     - 7fc4aaa, ``cedar``
     - Pass with 78 and 42 checks
     - 0.50 M and 0.51 M cycles
     - 11 s, 25 s and 5 s, 12 s
   * - ``top_raw``
     - survey, lite
     - 7fc4aaa, ``cedar``
     - Pass with 49 and 30 checks
     - 0.73 M and 0.74 M cycles
     - 11 s, 23 s and 6 s, 11 s
   * - ``top_smoke``
     - survey, lite
     - 7fc4aaa, ``cedar``
     - Pass with 12 and 24 checks
     - 14,700 and 48,803 cycles
     - 3 s, 6 s and 3 s, 6 s
   * - ``acq_busy_target``
     - survey, lite
     - 7fc4aaa, ``amber``
     - Pass with 36 checks each. The array was 96.64 % busy over 88 passes
     - 7.02 M cycles
     - 12 s, 26 s and 11 s, 22 s
   * - ``acq_busy_target``
     - reduced
     - 7fc4aaa, ``amber``
     - Pass with 36 checks. The array was 99.53 % busy over 88 passes
     - 6.91 M cycles
     - 3 s, 5 s
   * - ``loop_jitter_coherent``
     - survey, lite
     - 7fc4aaa, ``amber``
     - Pass with 360,861 and 355,398 checks. The PLL jitter was 1.182 and 1.229 times theory at 20 ms
       and 1.185 and 1.193 times at 100 ms (limit 1.3)
     - 4.44 M and 7.38 M cycles
     - 6 s, 8 s and 7 s, 9 s
   * - ``lane_full_scale``
     - survey, lite
     - 7fc4aaa, ``amber``
     - Pass with 37 and 27 checks
     - not printed
     - 13 s, 22 s and 6 s, 8 s
   * - ``acq_four_after_long``
     - survey, lite, reduced
     - 7fc4aaa, ``amber``
     - Pass with 21 checks each
     - 14.92 M, 14.92 M and 14.88 M cycles
     - 6 s, 10 s, 6 s, 10 s and 3 s, 3 s

The failure of ``top_sync_gen`` in lite, and the third failed result of ``top_sync_retry`` in lite that
came 100 ms after the second instead of 40 ms, have one cause. Both tests start channels from the host
with the testbench's own gains (PLL 10 Hz, second-order FLL 10 Hz, DLL 0.5 Hz, SLL off) and left
``LOOP_PULLIN`` at its reset value, so the pull-in schedule ran on gains that it was not tuned for, and
a locked channel cleared PLL lock for 50 to 100 ms, 100 ms after its switch to 10 ms dumps. The loop
engine's specification (Pull-in schedule) asks for ``LOOP_PULLIN`` = 0 in that case, and both tests
now write it before each start. On commit 5184133 ``top_sync_gen`` passed in lite with 966 checks and
``top_sync_retry`` in lite with 337 checks, with the release's spacing of its failed results. Every
dump came on the sample that the model predicts, so nothing points to the notch's latency.

Long notch runs
~~~~~~~~~~~~~~~

The long notch runs compare each tracked channel's C/N0 loss with the floating-point model's figure
(``dv/tests/cases/notch_cn0.txt``). The on-chip C/N0 estimate settles too slowly for a 1 dB check in
runs of an affordable length, so the tests measure the post-correlation SNR of the PLL tap
themselves, as the model defines it. Every free channel (46 in survey, 14 in lite) is started as a
noise probe on a code that no satellite sends, with a lock threshold of 60 dB-Hz so that it stays on 1
ms dumps, and the probes' pooled prompt power gives the noise. Each tracked channel's signal is its
squared in-phase mean over the window, with the secondary chip taken off and the noise's share
subtracted. The loss is the change of signal over probe noise between a baseline and the window with
the interference. A second baseline after the interference is switched off takes out slow drift, and
each run prints the predicted spread of its figure and the difference of its two baselines. Over 8
survey comparisons the two baselines differed by 0.34 dB RMS against 0.37 dB predicted.

The runs below were made under the simulator on commit 5184133 (the final design RTL of this tree)
with the test files of this change, on seed ``amber``, from an empty build folder each, on the loaded
machine. Every tracked channel locked 34 and 49 ms after its start in survey (39 and 54 ms in lite)
and kept its lock, except as noted.

.. list-table::
   :header-rows: 1
   :widths: 22 10 40 16 12

   * - Test
     - Build
     - Loss of channels 0 and 1 against the model, spread
     - Engage, zero
     - Length, wall
   * - ``top_notch_cw_long``
     - survey
     - pass, 1.60 and 1.28 dB against 0.89 dB, 0.29 dB RMS
     - 0.069 ms, 499.91 kHz
     - 252 ms, 12.4 min
   * - ``top_notch_cw_long``
     - lite
     - pass, 2.53 and 2.50 dB against 2.86 dB, 0.22 dB RMS
     - 0.159 ms, 499.64 kHz
     - 565 ms, 13.2 min
   * - ``top_notch_cw_30_long``
     - survey
     - fail (known issue), 14.77 and 14.58 dB against 8.09 dB, 0.76 dB RMS
     - 0.068 ms, 499.62 kHz
     - 363 ms, 17.8 min
   * - ``top_notch_cw_off``
     - survey
     - pass, 27.94 and 18.10 dB with the notch off, more than 10 dB (model 21.50 dB)
     - none
     - 236 ms, 11.8 min
   * - ``top_notch_cw_off``
     - lite
     - pass, 13.88 and 13.30 dB with the notch off (model 14.41 dB), channel 1 lost its lock 184 ms
       after the onset
     - none
     - 481 ms, 10.4 min
   * - ``top_notch_two_long``
     - survey
     - fail (known issue), 10.50 and 10.82 dB against 8.24 dB, 0.37 dB RMS
     - 0.069 ms, -1,197.77 and 299.94 kHz
     - 363 ms, 18.9 min
   * - ``top_notch_two_long``
     - lite
     - pass, 12.15 and 12.21 dB against 11.23 dB, 0.35 dB RMS
     - 0.170 ms, -1,099.73 and 400.00 kHz
     - 888 ms, 19.4 min
   * - ``top_notch_pulses_long``
     - survey
     - pass, 9.65 and 9.53 dB against 9.23 dB, 0.42 dB RMS
     - 0.162 ms, 699.97 kHz
     - 362 ms, 18.6 min

``top_notch_cw_20_long`` was not run. ``top_notch_noise_long`` (both builds) and
``top_notch_sweep_long`` (lite) passed on commit 7fc4aaa, before the section's rounding, and were not
run on the final RTL. ``top_notch_sweep_long`` in survey failed there at the old rate of 500 kHz/ms
and was not run at 400 kHz/ms.

The loss exceeds the model's in survey by about 0.5 dB with one CW at J/N 10 dB, 2 dB with two CWs
and 6.6 dB with one CW at J/N 30 dB. In a diagnostic run at J/N 30 dB the hardware gain loop stepped
between three codes 1 dB apart in every window of 256 samples, where the model holds one settled,
continuous gain, and the model's own loss at J/N 30 dB is steep in the gain (7.5 dB at the best gain,
9.4 dB 0.5 dB off it and 11.7 dB 1 dB below it). The gain's steps probably also let bursts of the CW
past the notch that the model does not have. Whether the model should follow the gain loop's codes
or the test should hold the gain once it settles has not been decided, so the survey runs of
``top_notch_cw_30_long`` and ``top_notch_two_long`` are registered as known issues.

On commit 6d28822, whose front end differs from the run above only in its reset crossing, the lite run
of ``top_notch_two_long`` failed with 12.20 and 12.44 dB against 11.23 dB (0.30 dB RMS), the second
0.21 dB beyond the test's bound, where the run above passed 0.02 dB inside it. The zeros settled at
-1,099.84 and 400.09 kHz and the units engaged 0.170 and 0.386 ms after the onset. The cause has not
been traced, so ``top_notch_two_long`` is registered as a known issue in both builds.

Long runs on the tree with the reset-crossing mends
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The long top-level tests were run again under the simulator on ``amber`` on commit 6d28822, which has
the mends of the sample FIFO's reset crossing, the measurement latch's arming, the raw capture of
zero blocks and the event window, and the lite retiming. The order of sample numbers across the
counter's wrap and the manager's booking load after a reset came later, and these runs were not
repeated on them. Each run was the test's result target under the simulator (``make
build/make/runs/<test>.<build>.amber.<simulator>.result``), two at a time per build, on the shared machine at a load of 8 to 21. No log held an assertion or error line.
The simulator restarted ``top_sync_retry`` and ``top_reacq`` in survey once each after an internal
fault of its own, and both then ran to their end. Every run passed except the lite run of
``top_notch_two_long`` (Long notch runs).

.. list-table::
   :header-rows: 1
   :widths: 22 10 48 20

   * - Test
     - Build
     - Result
     - Wall, processor
   * - ``top_reacq_outage``
     - survey
     - pass, 1,786 checks. Lost lock 24.06, 29.23 and 28.05 ms into the outage, restarted 4.92, 14.92 and 14.53 ms after the return (bound 22.51 ms), locked again 39.1 to 44.3 ms after the restarts
     - 1,387 s, 946 s
   * - ``top_search_lock``
     - survey
     - pass, 188 checks. Locked 53.38 ms after its start
     - 191 s, 175 s
   * - ``top_lock``
     - survey
     - pass, 449 checks. Locked at 34.1 and 49.3 ms
     - 330 s, 261 s
   * - ``top_side_peak``
     - survey
     - pass, 611 checks. One step per channel, worst code error 0.039 and 0.062 chip after it
     - 415 s, 292 s
   * - ``top_sync_gen``
     - survey
     - pass, 984 checks. Results 1,826, 1,840 and 1,824 cycles apart, both STOPs taken within 126 cycles
     - 1,287 s, 736 s
   * - ``top_reacq_retries``
     - survey
     - pass, 450 checks, 5 searches in all
     - 756 s, 403 s
   * - ``top_stream_rates``
     - survey
     - pass, 91 checks
     - 89 s, 64 s
   * - ``top_sec_sync``
     - survey
     - pass, 217 checks. Locked at 54.1 ms, synchronized by the dump at 224.1 ms
     - 1,257 s, 1,538 s
   * - ``top_sync_retry``
     - survey
     - pass, 217 checks. Five failed results matched five requests
     - 2,533 s, 1,842 s
   * - ``top_reacq``
     - survey
     - pass, 7,031 checks. Four channels restarted, three on new windows and one on the frozen window, locked again 38 to 99 ms after their restarts
     - 964 s, 924 s
   * - ``top_reacq_stop``
     - survey
     - pass, 575 checks
     - 728 s, 826 s
   * - ``top_coherent``
     - survey
     - pass, 463 checks. The 20 ms and 100 ms sums matched the model (1,008 against 1,007 and 35 against 35)
     - 929 s, 952 s
   * - ``top_reacq_outage``
     - lite
     - pass, 2,188 checks. Lost lock 64.04, 29.21 and 28.03 ms into the outage, restarted 9.33, 8.56 and 8.94 ms after the return, locked again 39.1 to 64.8 ms after the restarts
     - 795 s, 586 s
   * - ``top_search_lock``
     - lite
     - pass, 124 checks. Locked 33.38 ms after its start
     - 72 s, 77 s
   * - ``top_lock``
     - lite
     - pass, 503 checks. Locked at 44.0 and 59.2 ms
     - 183 s, 143 s
   * - ``top_side_peak``
     - lite
     - pass, 614 checks. One step per channel
     - 196 s, 153 s
   * - ``top_sync_gen``
     - lite
     - pass, 1,178 checks
     - 627 s, 478 s
   * - ``top_reacq_retries``
     - lite
     - pass, 810 checks, 5 searches in all
     - 632 s, 311 s
   * - ``top_stream_rates``
     - lite
     - pass, 92 checks
     - 55 s, 35 s
   * - ``top_sec_sync``
     - lite
     - pass, 175 checks
     - 568 s, 328 s
   * - ``top_sync_retry``
     - lite
     - pass, 199 checks
     - 1,039 s, 582 s
   * - ``top_coherent``
     - lite
     - pass, 399 checks. Both sums matched the model
     - 696 s, 404 s
   * - ``top_reacq``
     - lite
     - pass, 7,589 checks
     - 546 s, 405 s
   * - ``top_reacq_stop``
     - lite
     - pass, 551 checks
     - 530 s, 378 s
   * - ``top_notch_two_long``
     - lite
     - fail (known issue), 12.20 and 12.44 dB against 11.23 dB
     - 1,221 s, 1,178 s

On the same commit ``top_sustained`` passed in survey under the simulator (1,410 of 1,410 updates,
worst 752 cycles from the dump, 18,858 checks, 488 s), in lite under the simulator (471 of 471,
worst 298 cycles, 6,308 checks, 304 s), in survey under Verilator on the bench without coverage
counters of ``make sustained-survey`` (the same figures, 1,756 s) and on the coverage bench of ``make
test-long`` (the same figures, 2,348 s). The lite run under Verilator on the coverage bench passed
on commit e3861dd, which has the same design RTL (471 of 471, worst 298 cycles, 6,308 checks,
2,220 s). No log held an assertion or error line.

Coverage
--------

The simulator counts no line or branch coverage, so coverage comes from the Verilator runs of
``make test``. Every Verilator testbench is built with line, branch and cover-property counters, and
each run writes ``coverage.dat`` into its own run folder. ``make coverage``, which ``make ci`` runs
after ``make test``, merges the files of the passed Verilator runs with ``verilator_coverage`` and
``dv/cov/report.py`` prints the line and branch coverage of each unit (the folder under ``rtl/``)
and in total, the files with the most uncovered lines and the hit count of every cover point. The
uncovered lines of every file are written to ``build/make/coverage/missed.txt``.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Measure
     - What is counted
   * - Lines
     - Every source line that Verilator places in a coverage point of the RTL. A line is covered when
       every point that holds it has been hit in at least one run, build or instance
   * - Branches
     - Verilator's branch points, which are the two arms of every ``if`` and of every conditional
       operator. Case items are counted as lines
   * - Cover points
     - Every ``cover property`` in a bound checker, named by its scope inside the checker. Verilator
       merges the copies of a cover point in a generate loop into one count, so a cover point that
       must be hit once per ring or antenna is written out once per ring or antenna

The target is 90 % of lines and 90 % of branches in total, and at least one hit of every cover
point. The step fails when a passed run left no coverage file, when a line of a coverage file or of
the exclusion file cannot be read, when ``verilator_coverage`` fails, and on a shortfall that is not
registered. A shortfall is registered as a known issue in ``dv/cov/coverage.mk``
(``COVERAGE_KNOWN``, with ``line``, ``branch`` or ``cover:<file>:<name>`` and a reason above it),
and the report then prints it as ``KNOWN ISSUE`` and the requirement as not met without failing the
step.

Every exclusion is a ``coverage_off`` line of ``dv/cov/exclude.vlt`` with its reason in a comment
above it. The build passes the file to Verilator, so excluded files carry no counters, and the report
applies it again.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Excluded
     - Reason
   * - ``dv/``
     - Testbenches and models are not design
   * - ``rtl/chk/``
     - Bound checkers hold assertions and cover properties. Their cover points are counted, their
       lines are not
   * - ``rtl/macros/``
     - Behavioral models of the memory macros, which layout replaces with the macros themselves
   * - Lines 27 to 59 of ``rtl/common/kg_ram_1p.sv``
     - The functions that choose the macro tiling run only at elaboration. The line numbers must be
       kept in step with the file

Coverage cover points
~~~~~~~~~~~~~~~~~~~~~

The cover points of the plan are placed in these checkers:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Cover point
     - Checker and name
   * - Each reset alone in mid-traffic
     - ``kg_sample_front_chk``: ``c_core_reset_alone``, ``c_antenna_0_reset_alone``,
       ``g_second.c_antenna_1_reset_alone``
   * - A one-cycle core reset
     - ``kg_sample_front_chk``: ``c_core_reset_one_cycle``
   * - A sample FIFO's read side settling early after write edges in reset, and after a restart
     - ``kg_async_fifo_chk``: ``c_rd_settle_reset_edges`` (73 hits in each Verilator run of
       ``afifo_reset_held_stop``), ``c_rd_settle_restart`` (hit in each Verilator run of
       ``afifo_restart_settling``)
   * - FIFO overflow and underrun
     - ``kg_sample_front_chk``: ``c_antenna_0_overflow``, ``g_second.c_antenna_1_overflow``,
       ``kg_frontend_chk``: ``g_pairing.c_underrun``
   * - Every update kind on time and late
     - ``kg_lane_nco_chk``: ``c_start_on_time``, ``c_start_late`` and the same for STOP, MOVE and the
       loop update (``c_loop_on_time``, ``c_loop_late``)
   * - A command and a loop update on one sample, a stale generation
     - ``kg_lane_nco_chk``: ``c_command_and_loop``, ``c_stale_generation``
   * - Every channel dumping on one sample
     - ``kg_lane_chk``: ``c_every_channel_one_sample``, all channels of the build taken in a row for
       one sample
   * - A code epoch on a measurement sample
     - ``kg_lane_chk``: ``c_epoch_on_measurement``
   * - Every ring full, an error response
     - ``kg_dma_chk``: ``c_meas_ring_full``, ``c_track_ring_full``, ``c_raw_ring_full`` (the write
       index one short of the read index), ``c_error_response``
   * - Raw capture of each source
     - ``kg_dma_raw_chk``: ``c_fifo_block``, ``c_decimated_block``
   * - Register races of the interface
     - ``kg_regfile_chk``: ``c_read_write_one_register``, ``c_clear_with_event``,
       ``c_pop_with_event`` and ``c_refuse`` (commit while busy), ``kg_regfile_banks_chk``:
       ``c_read_with_write``
   * - Every loop state
     - ``kg_loop_engine_chk``: ``c_state_pull_in``, ``c_state_locked``, ``c_state_lost`` (an update
       in that state) and ``c_loss_event``

The races of the interface document that do not involve the register interface (code-store grants,
loop-engine input order, the channel manager's sources) have no cover point of their own. Their
tests are listed under "Tests".

Coverage results
~~~~~~~~~~~~~~~~

These figures come from ``make coverage`` in the last run of ``.ci/run`` (see "Measured time"), over all
275 Verilator runs of ``make test``, none left out. All 81 cover points of the plan were hit.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Unit
     - Lines
     - Branches
   * - acq
     - 987 of 1,024 (96.4 %)
     - 362 of 376 (96.3 %)
   * - codegen
     - 400 of 404 (99.0 %)
     - 160 of 164 (97.6 %)
   * - common
     - 99 of 99 (100 %)
     - 54 of 54 (100 %)
   * - dma
     - 251 of 253 (99.2 %)
     - 109 of 110 (99.1 %)
   * - frontend
     - 745 of 775 (96.1 %)
     - 303 of 314 (96.5 %)
   * - lane
     - 581 of 592 (98.1 %)
     - 173 of 178 (97.2 %)
   * - loop
     - 706 of 714 (98.9 %)
     - 364 of 366 (99.5 %)
   * - meas
     - 153 of 155 (98.7 %)
     - 44 of 44 (100 %)
   * - mgr
     - 949 of 960 (98.9 %)
     - 264 of 268 (98.5 %)
   * - regfile
     - 646 of 650 (99.4 %)
     - 115 of 118 (97.5 %)
   * - sync
     - 174 of 176 (98.9 %)
     - 75 of 76 (98.7 %)
   * - top
     - 24 of 24 (100 %)
     - 2 of 2 (100 %)
   * - Total
     - 5,715 of 5,826 (98.1 %)
     - 2,025 of 2,070 (97.8 %)

Lines and branches meet the target. In an earlier run 39 of the 46 cover points then planned were hit, and the seven
that were not were registered as known issues. Each of them now has a unit test that aims at it and
checks the unit's behaviour there against its section of the specification. A merge of the 20
Verilator runs of these five tests (both builds, seeds ``amber`` and ``birch``) was read with
``dv/cov/report.py``, which gave the hits below, so the seven are no longer registered in
``dv/cov/coverage.mk``. The run above includes these tests.

.. list-table::
   :header-rows: 1
   :widths: 30 22 10 38

   * - Cover point
     - Test
     - Hits
     - Case
   * - ``c_stop_on_time``
     - ``lane_stop_move``
     - 8
     - A STOP on the sample that ends an interval and one a sample earlier
   * - ``c_move_late``
     - ``lane_stop_move``
     - 8
     - MOVEs 2 and 300 samples late
   * - ``c_credit_full``
     - ``mgr_credit_full``
     - 64
     - Eight host STARTs to one lane, which takes one per code-fetch interval
   * - ``c_read_with_write``
     - ``regfile_bank_race``
     - 12
     - A bank read from two cycles before to six cycles after a bank write
   * - ``c_pop_with_event``
     - ``regfile_pop_event``
     - 106
     - A new manager event in the cycle of the ``EVENT_POP`` pulse
   * - ``c_track_ring_full``, ``c_raw_ring_full``
     - ``dma_ring_full``
     - 1,610 and 34,154
     - The tracking ring with its host stopped, and a raw capture of seven blocks into a ring of four

A read of a bank word accepted after the handshake of a write to that word and before its response
may return the old or the new word, because the register file's section does not say which, so
``regfile_bank_race`` accepts either there. In the runs, a read accepted one or two cycles after the
write's handshake returned the old word and a later one the new word.

The files with the most uncovered lines are the acquisition snapshot store (10 of 115), the
acquisition cells (9 of 60), the acquisition control and the FFT twiddle (6 each) and the lane
replica (5 of 91). Their uncovered lines were not examined one by one.

Coverage cost
~~~~~~~~~~~~~

The counters were measured on two testbenches built side by side in lite, with and without them and
without ccache, and on the lite top against a build of another branch without them made at the same
time on the shared machine.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Testbench
     - Without counters, processor time
     - With counters, processor time
   * - ``meas``, lite
     - 51 s
     - 60 s
   * - ``loop``, lite
     - 151 s
     - 166 s
   * - ``top``, lite
     - 1,111 s (another branch)
     - 1,079 s

The counters add about a tenth to the processor time of a unit testbench build and nothing that
could be seen on the top level, whose build is most of the Verilator build time. The runs
``meas_latch`` and ``loop_burst`` took under a second either way, and the cost of the counters at
run time was not measured on a longer run. Merging 145 coverage files took 4.5 s and the report 0.8 s. Counting the builds at a tenth more, coverage adds about 5 minutes of processor time to
``make ci``, about 3 minutes of wall time on a 2-core machine, plus the unmeasured run-time cost.

Adaptive notch filters
----------------------

The notch is verified at three levels. The front end's testbench compares every slot sample,
decimator output, notch status, record flag and event with a bit-exact model written from the
notch's specification (``dv/unit/frontend/tb_fe_notch_pkg.sv``), in the nine ``fe_notch_*`` tests.
The floating-point model (``make notch-model``) gives the engage time, the frequency error, the
sweep rate, the bias tables and the C/N0 loss of each top-level case. The ``top_notch_*`` tests run
the generator's interferers through the quantizer and AGC models into the whole block.

Two proofs of ``make formal`` cover one section, each with a concurrent twin in the bound
checkers (``kg_fe_notch_section_chk`` and ``kg_fe_notch_engage_chk``):

.. list-table::
   :header-rows: 1
   :widths: 26 34 24 16

   * - Proof
     - Property
     - Kind
     - Result and time
   * - ``kg_fe_notch_section_bound``, ``_half_plane``
     - The kept zero and the zero operand stay inside the unit disk in every state, with inputs, modes
       and settings free, and in the lite pair's first section also at a real part of 0.5 or more.
       The squares are a free table that the bound, the fixed-zero check and the assertions share,
       so the proof holds for the true squares. The table is assumed to give a zero pulled in from
       the circle no larger a square than the zero it came from, rail by rail, which true squares do.
       The same proofs show that the leak's inexact flags, kept beside the prediction, always equal
       its low bits for every a
     - unbounded (PDR)
     - pass, 4.1 s and 4.8 s
   * - ``kg_fe_notch_engage_hold5``, ``_hold40``
     - The engaged state changes exactly when a run of max(hold, 1) samples meets its threshold, and
       is cleared outside auto, for hold up to 5 and up to 40
     - unbounded (PDR)
     - pass, 2.8 s and 3.6 s

The section proofs take the bound's result in the cycle of its operands. In the design the sum is
stable from the issue of that product to its result, because of the schedule, but no proof shows it.

The cover points of the notch are in ``kg_fe_notch_chk``: each mode (``c_off``, ``c_auto``,
``c_forced``, ``c_fixed``), ``c_engage``, ``c_disengage``, the bound acting (``c_bound_reject``),
``y`` saturating (``c_y_saturated``), the requantizer clipping (``c_requant_clip``) and a change of
settings meeting an engage (``c_settings_meet_engage``). The mutant rows M44 to M53 are drawn on the
notch's lines (``dv/mutants/README.rst``).

Not run yet
-----------

Synthesis at full size is not part of this release's checks. Layout runs outside them in
``make pnr`` (``doc/layout.rst``).
