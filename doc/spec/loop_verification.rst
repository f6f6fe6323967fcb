Loop engine verification
========================

The loop engine has its own testbench in ``dv/unit/loop``. It stands in for the
lanes, the channel manager and the secondary-code synchronizer at dump level,
so a test runs seconds of signal time in a few seconds of simulation. The
testbench (``tb_loop``) is built once per build and simulator, and
``+test=<name>`` picks the test at run time. You run every test with ``make
test-<test>``, which runs it in both builds under the simulator and Verilator.

Testbench
---------

The environment (``kg_loop_tb_env``) drives every engine port from one clocked
process and keeps a model of each channel (``kg_loop_channel``). A channel holds
the true signal (code phase, carrier phase with Doppler, Doppler rate and jerk,
C/N0, data symbols and the secondary code) and the replica as the lane
specification defines it. Replica phases are integers in 2^-32 cycle or chip,
advanced by the rates in force at each sample, and an update takes effect from
the advance of its apply sample. An interval ends on the code epoch, or on a
millisecond boundary while ``sub_dump`` is set, and the dump event carries the
labels of the last sample of the interval.

For each dump the environment forms every tap of the build from the mean code
error and the mean carrier phasor of the interval. The correlation of each tap
with the B1C components (data BOC(1,1), pilot BOC(1,1) with its j factor and
pilot BOC(6,1)) is computed exactly for a random code with rectangular chips,
including the chip-window effect of the early and late chips and the
subcarrier offset. The noise of the taps is complex Gaussian with the
covariance of the replicas, so the early, late, prompt and QMBOC taps are
correlated as their spacings make them. Taps are scaled to the lane's
amplitude (6-bit samples with a noise sigma of 4 LSB, carrier table gain 12.8)
and rounded to integers. The same model is written in NumPy in
``dv/py/loop_corr.py``.

The behavioural synchronizer takes each request, waits 2,000 cycles, and scores
every cyclic offset and both polarities against the channel's own secondary
code by counting agreeing signs. It returns the best offset with its polarity,
the best and runner-up scores, and ``found`` when the best reaches
``sync_threshold`` and beats the runner-up by ``sync_margin``. It checks that
the request names the secondary code of the channel's INIT. A test can hold
its results or the request stream to keep a request queued or searched.

Between dumps, when nothing is in flight, the slot bus jumps ahead to a few
samples before the next dump or apply sample. The engine sees a running slot
bus around every dump, and you can turn the jump off with ``+no_warp``.

Every test checks the following on every dump, with the reference model
(``kg_loop_ref_channel``) written from the loop specification:

* each dump gives exactly one record and, if live, one update, in per-channel
  order, and a stale dump gives a discarded record and no update;
* ``pll_disc`` is within 4 LSB of the floating-point angle, and ``dll_disc``
  and ``sll_disc`` within 2 LSB of the floating-point ratio, where the
  specification bounds them;
* ``cn0`` is within 0.3 dB of the reference's own estimator;
* the rates, subcarrier offset, lock flags, state, mode, soft symbol, loss
  events with all their fields, sync requests, sync state, ``sec_adjust``,
  ``apply_sample`` and every record field are bit exact, computed from the
  record's discriminators, ``coherent_disc`` and ``cn0``;
* ``coherent_disc`` is 0 outside a closing dump and otherwise within 4 LSB of
  the floating-point angle of the testbench's own sum of the wiped prompts
  (with the polarity applied), where that sum is at least 2^14;
* a streamed dump gives a dump record equal to the one the testbench forms
  from the taps, with the smallest fitting shift, and an update with the host
  rates and apply sample that the reference predicts;
* ``apply_sample`` is the dump sample plus D, and no update reaches the lane
  after cycle k of its apply slot;
* ``item_count``, ``loss_count``, ``discard_count`` and the loss pulse agree
  with what the testbench saw, and so do the sync counters, ``sync_last`` and
  the number of ``sync_event`` pulses.

Tests
-----

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Test
     - What it checks
   * - ``loop_pullin``
     - Three channels start from an acquisition hand-over (200 Hz and 0.12
       chip, -150 Hz and -0.1 chip, 80 Hz and 0.05 chip) at 45 dB-Hz with a
       Doppler rate of 0.5 Hz/s and a DLL of 1 Hz. Each must reach
       ``TRACK_LOCKED`` on a code epoch dump, and every later dump must be a
       full code period with ``ms_idx`` 9. The last ten dumps must have a
       carrier error under 0.05 cycle and a code error under 0.05 chip.
   * - ``loop_pullin_bound``
     - 24 channels start at 45 dB-Hz with the reset handoff settings and pull-in
       schedule, in two rounds of 12. Their Doppler errors are spread evenly from
       -62.5 to 62.5 Hz and their code errors from -0.25 to 0.25 chip, with a
       random carrier phase. Each must reach ``TRACK_LOCKED`` with PLL lock
       within 100 ms of its start and stay in ``TRACK_LOCKED`` for the 200 ms
       after it. ``+pullin_dumps``, ``+pullin_shift``, ``+pullin_dll_shift`` and
       ``+pullin_sll_shift`` override the schedule.
   * - ``loop_lock_time``
     - Four channels start at 45 dB-Hz on the true code phase and rate with
       carrier phase errors of 0.2, -0.22, 0.24 and -0.17 cycle, and lock
       count 10. Each must set PLL lock no later than the slowest of 400 trials
       of a floating-point pull-in model (``kg_pullin_model``) of the carrier
       filter and PLL lock detector, started from the same phase error and
       first interval, and must then reach ``TRACK_LOCKED``.
   * - ``loop_loss``
     - Two channels lock, then one signal is removed. That channel must go to
       ``TRACK_LOST`` within 800 ms with one loss event of its generation and
       stay lost, while the other keeps lock. A third channel without a signal
       must be lost at its 1,000th pull-in dump.
   * - ``loop_burst``
     - Every channel dumps on one sample, six times, and one burst also carries
       an INIT for a quarter of the channels (12 in survey, 4 in lite) offered
       with the dumps. It measures the worst cycle count from a dump to its
       update at the lane and checks it against 2,000 cycles and against the
       apply delay, checks that no update is late, and expects one discarded
       record per restarted channel.
   * - ``loop_restart``
     - STOP and INIT offered with a dump of the old generation (the dump must
       give a discarded record and no update), STOP and INIT inside the four
       beats of an accepted dump, SETTINGS for the live generation and for a
       stale one, and a STOP of a running channel. Updates and records see
       random backpressure.
   * - ``loop_reset``
     - Engine reset for six cycles while dumps are in flight. Ready and valid
       must stay low during reset and in the cycle it ends. An INIT offered
       from the last reset cycle on must be taken, dumps of channels the reset
       made inactive must give discarded records, and every channel must track
       again after a new INIT.
   * - ``loop_edges``
     - Fifty crafted dumps on one channel held open loop: all-zero taps,
       prompts on each axis, full-scale positive and negative values, early or
       late magnitudes of zero (ratios that saturate at 32,767), data values
       that make the soft-symbol sum wrap, and random values from 2^4 to 2^30.
       The reference checks every record and update bit for bit.
   * - ``loop_sidepeak``
     - Two channels with a 0.5 Hz DLL start 0.45 chip early and late, where
       the BOC(1,1) prompt has its side peak. Each must make at least one side-peak step (a jump of
       half a subcarrier period in ``subc_ofs``), end within 0.1 chip of the
       main peak and be locked after 1.5 s.
   * - ``loop_costas``
     - One channel starts with the replica carrier half a cycle off and one
       near zero, both with a known secondary phase. After lock each must stay
       at its half cycle, the polarity flag must be set exactly on the channel
       at pi, and every soft symbol must have the sign of the data.
   * - ``loop_jitter``
     - Eight channels at 45 dB-Hz track with the settings that
       ``dv/py/loop_bounds.py`` writes (PLL B\ :sub:`n` 10 Hz, FLL 10 Hz, DLL
       0.5 Hz and SLL 2 Hz as the specification maps them, 10 ms dumps). After
       150 dumps of settling, 300 dumps are measured. The PLL phase jitter
       (Costas error folded to a half cycle) must be at most 1.3 times the
       linearized theory sigma^2 = B\ :sub:`n` / (C/N0) (1 + 1 / (2 T C/N0)),
       with B\ :sub:`n` from ``pll_k1`` and the C/N0 share of the tracked
       prompt (0.75 for the QMBOC prompt, 29/44 for the BOC(1,1) prompt). The
       DLL code jitter must be at most 1.3 times the floating-point model of
       the same three loops on the same taps.
   * - ``loop_sync``
     - Three channels start on a random secondary index, one with the replica
       carrier half a cycle off, with 64 signs per request. Each must
       synchronize, and on every later dump the secondary index and chip must
       match the signal, the polarity flag must say where the carrier settled,
       the carrier must stay within 0.1 cycle of that half cycle under the
       four-quadrant PLL, and every soft symbol must have the data sign.
   * - ``loop_sync_gen``
     - One channel is restarted while its request waits in the engine's
       request FIFO, and another while its request is held in the
       synchronizer. Both old results must be dropped as stale, and both new
       generations must synchronize on their own requests. A third channel
       runs with a threshold no result can reach, must see a failed result,
       retries, and synchronizes once the threshold is lowered.
   * - ``loop_coherent``
     - Four synchronized channels integrate over 20 ms at 4 Hz (two) and
       100 ms at 1 Hz (two, by way of 20 ms) while their secondary index wraps
       from 1799 to 0. The coherent intervals are started so that index 1799
       falls inside one. At least one closed interval of each length must hold
       both indices, every closing dump's ``coherent_disc`` is checked against
       the testbench's sum, and the channels must stay locked within 0.1 cycle
       (Costas fold) from 20 dumps after their last setting. A fifth channel
       asks for 20 ms in its INIT, so the sync result itself starts its sums,
       and it must close an interval every second dump from then on.
   * - ``loop_stream``
     - A locked channel is switched to streaming mode and the test acts as the
       host loop, writing the true signal's rates after each record. Most
       writes name a sample inside the next dump's window, every tenth one a
       sample already past and every tenth a sample three dumps ahead. Every
       dump must give a dump record and an update, the code error must stay
       under 0.1 chip, some updates must apply at the host's sample, and a
       closed-loop channel alongside must keep giving tracking records.
   * - ``loop_jitter_coherent``
     - Eight synchronized channels at 45 dB-Hz, four with 20 ms coherent
       integration and a 4 Hz PLL and four with 100 ms and a 0.5 Hz PLL, with
       the coefficients that ``dv/py/loop_bounds.py`` writes. After 300 dumps
       of settling (1,500 at 100 ms) the PLL phase jitter is measured over 300
       dumps (1,500) and must be at most 1.3 times the linearized theory for
       B\ :sub:`n` from ``pll_k1`` and T of 20 and 100 ms. The 100 ms channels
       step through 20 ms first. This is a long test (about 30 s of signal,
       three minutes of CPU in Verilator), so it runs with ``make test-long``
       and not in continuous integration.

The jitter tests read ``build/make/loop/loop_bounds_<build>.txt``, which make
writes from ``dv/py/loop_bounds.py`` before the test runs. You can name another
file with ``+loop_bounds=FILE``. A missing file fails the test.

Measured figures
----------------

The figures below were measured with seed ``amber`` and are the same under
both simulators. Every test of this testbench passed in both builds under the
simulator and Verilator with seeds ``amber`` and ``birch``, except
``loop_jitter_coherent``, which ran with ``amber`` only. The runs used the
testbench build and run scripts directly, not ``make test``.

.. list-table::
   :header-rows: 1

   * - Figure
     - Survey
     - Lite
     - Target
     - Make target
   * - Worst dump-to-update latency
     - 1,009 cycles
     - 353 cycles
     - 2,000 cycles and before the apply sample
     - ``make test-loop_burst``
   * - Late updates
     - 0
     - 0
     - 0
     - ``make test-loop_burst``
   * - PLL phase jitter, 10 ms
     - 0.0239 rad
     - 0.0259 rad
     -
     - ``make test-loop_jitter``
   * - Linearized theory (floating-point loop)
     - 0.0206 rad (0.0231 rad)
     - 0.0219 rad (0.0245 rad)
     -
     - ``make test-loop_jitter``
   * - PLL jitter over theory, 10 ms
     - 1.16
     - 1.18
     - at most 1.3
     - ``make test-loop_jitter``
   * - DLL code jitter (floating-point model)
     - 0.00243 chip (0.00199 chip)
     - 0.00199 chip (0.00200 chip)
     -
     - ``make test-loop_jitter``
   * - DLL jitter over the floating-point model
     - 1.22
     - 1.00
     - at most 1.3
     - ``make test-loop_jitter``
   * - PLL jitter with 20 ms coherent integration (theory)
     - 0.0155 rad (0.0130 rad)
     - 0.0176 rad (0.0139 rad)
     -
     - ``make test-loop_jitter_coherent``
   * - PLL jitter over theory, 20 ms
     - 1.19
     - 1.27
     - at most 1.3
     - ``make test-loop_jitter_coherent``
   * - PLL jitter with 100 ms coherent integration (theory)
     - 0.00479 rad (0.00458 rad)
     - 0.00635 rad (0.00490 rad)
     -
     - ``make test-loop_jitter_coherent``
   * - PLL jitter over theory, 100 ms
     - 1.05
     - 1.30 (1.297)
     - at most 1.3
     - ``make test-loop_jitter_coherent``
   * - Worst lock time of a handoff start, seed amber (birch)
     - 71.4 ms (77.8 ms)
     - 67.8 ms (81.4 ms)
     - 100 ms, held for 200 ms
     - ``make test-loop_pullin_bound``
   * - Worst ``coherent_disc`` error against the testbench sum
     - 1 LSB (319 sums)
     - 1 LSB (368 sums)
     - 4 LSB
     - ``make test-loop_coherent``

Known issues
------------

* The lite figure at 100 ms is only just inside the target. Its ``pll_k3``
  rounds from 2.22 to 2, and the four channels still carry some of the
  transient of the step to 100 ms after 15 s of settling.
* The carrier filter does not rescale ``acc_accel`` when the update interval
  changes. It clears it, which is right for a static channel and leaves a
  transient under acceleration. A loop narrowed from 10 Hz at 10 ms to 0.5 Hz
  at 100 ms in one step rings for tens of seconds, so the jitter test narrows
  in two steps.
* A hand-over with 0.3 chip of code error did not lock in either build,
  because the BOC(1,1) prompt is 10% of its peak there. This was measured
  before the DLL mapping was corrected and has not been run again. The test
  uses 0.12 chip, the largest residual of the acquisition's quarter-chip grid.
* ``loop_sidepeak`` runs a 0.5 Hz DLL. With 2 Hz, which the old mapping turned
  into about 0.5 Hz, the code loop moves before the SLL has aligned the
  subcarrier and the channels do not reach the main peak.
