Top-level verification models
=============================

The top-level testbench drives either top through a wrapper (``kg_tb_dut``) that gives both builds the same ports,
and builds everything it checks from the specification and from its own signal model. The environment
(``kg_tb_env``) holds the clocks, the antenna sources, an AXI4 memory slave, an AXI4-Lite host, a time-mark source,
a ring monitor and the reference models. A test calls its tasks and reads its counters. Every expected value comes
from these models, never from the design.

Signal generator
----------------

``kg_b1c_generator`` sums any number of ``kg_b1c_satellite`` signals and adds noise. Each satellite follows the
signal equation of "Analysis on BDS B1C Signal Interface" (section on the B1C signal characteristics), with power
1/4 for the data BOC(1,1), 29/44 for the pilot BOC(1,1) in quadrature and 1/11 for the pilot BOC(6,1) in phase:

.. code-block:: text

   s = 1/2 D Cd sc11 + sqrt(1/11) Cp Cs sc61 + j sqrt(29/44) Cp Cs sc11

The baseband is rotated by the carrier phase, so a positive Doppler advances the phase. The ranging codes are built
by the model's own Legendre computation, C(n; w, p) = W((n + p - 1) mod N; w) with W(k) = L(k) xor L(k + w), for
host-chosen (w, p) of the data, pilot and secondary codes. Chip 0 maps to +1 and chip 1 to -1. The code phase is
carrier-aided: the chip rate is 1.023 MHz plus the Doppler divided by 1,540. Each 10 ms primary period carries one
secondary chip and one data symbol, drawn from a hash of the satellite's seed and the period number, so any symbol
can be looked up later.

Noise is complex Gaussian with one-sided density 1, so a satellite of C/N0 = x dB-Hz has amplitude
sqrt(10^(x/10)) and the noise has RMS sqrt(fs/2) per rail. The lite build's real IF is sqrt(2) Re{s exp(j pi k/2)}
plus real noise of the same RMS, which the front end's mix by n mod 4 returns to baseband. Antenna 1 can be given a
delay and an offset of its sampling instant.

Pulsed interference can be added to both rails: a pulse of ``pulse_width`` samples starts every ``pulse_period``
samples of each antenna, with a level in units of the noise RMS taken in turn from ``pulse_levels``. With the noise
switched off, a level of 11/6 gives survey code 5 (level 11) and 16/6 gives the clipped level 15, and 1.5 gives the
lite magnitude 3, so the blanked samples follow exactly from the samples sent.

``truth(satellite, antenna, k)`` returns, for sample k of an antenna, the code phase (chip, fraction, millisecond,
secondary index and chip), the data symbol, the carrier phase in cycles, the Doppler and the code rate.

When you compare a tracking record's secondary index, secondary chip, prompt sign or soft symbol with the generator,
read the truth in the middle of the code period that the record closes, not at its last sample. The record carries
the labels of the last sample of its interval (lane specification, section on dumps), and that sample lies within
one sample of the next code epoch. A replica that trails the signal by more than the rest of that sample already
puts the generator in the next secondary chip and symbol there, and a sample is only 0.025 chip in survey and
0.0625 chip in lite. A secondary chip lasts one primary period and starts with it, and a symbol at 100 sps lasts as long
("Analysis on BDS B1C Signal Interface", sections II.2 and II.3), so the middle of the period
gives the labels of the whole interval while the code phase is within a few milliseconds. The code phase itself is
checked against the truth at the last sample, to a quarter chip.

Front-end model
---------------

``kg_antenna_source`` makes each antenna's sample clock and quantized samples, and keeps the last 2^20 samples with
their index so a test can compare what the design delivered with what was sent. A test can stop a clock after a
given number of rising edges (``stop_after``) and start it again (``restart``). The stopped edges keep their place on
the grid, so a restarted clock is still frequency-locked.

The core clock runs at a period of 3,056 ps in the testbench. Each antenna clock has exactly 8 (survey) or 20 (lite)
core periods, with a random phase drawn from the seed and a random jitter of up to 150 ps on every rising edge that
never accumulates, so the clocks stay frequency-locked.

==================  ===============================================================================
Item                Model
==================  ===============================================================================
survey quantizer    4-bit two's-complement code c for the odd level 2c + 1, c = clamp(floor(x/2),
                    -8, 7), with the noise at 6 levels RMS per rail at the nominal gain
lite quantizer      {sign, magnitude}, sign set for negative input, magnitude set for abs(x) >= 2
                    (level 3), with the noise at 2 levels RMS at the nominal gain
gain response       gain in dB is 0.5 x (code - 32), so code 32 is nominal. The applied gain moves
                    toward the target by 1/64 of the difference per sample (a one-pole response)
==================  ===============================================================================

Bus models
----------

``kg_axi_mem_slave`` accepts write bursts into a sparse memory. It can stall AW and W at random with set
probabilities (a W probability of 0.5 is the 50% backpressure mode), delay B responses, and answer a chosen burst or
a random fraction with an error. It checks the master's rules with assertions: AW and W held until ready, INCR
bursts of 16-byte beats, at most 16 beats, no 4 KB crossing, ``wlast`` on the last beat, ``awcache`` 0011 and
``awprot`` 000, and no valid during reset. It is reset by the core reset.

``kg_axil_host`` reads and writes registers by name. The names and field positions come from
``sw/include/kg_b1c_regs.h`` through a small DPI-C file (``dv/models/kg_regs_dpi.c``), so the header is exercised.
An access can be offered in the same cycle as the release of the core reset, and an access cut by a core reset is
abandoned, because no response is owed across it.

``kg_time_mark_source`` raises the lite time-mark input at a chosen time and keeps the rise times.

Reference model
---------------

``kg_channel_model`` keeps, for each channel, the host's START (reference sample, code phase, carrier rate, codes
and spacings) and the list of loop updates read from the channel's tracking records, each applied at the record's
sample plus the apply delay. From these it gives, bit for bit:

* the code phase at any sample, as the reference phase plus the sum of the code rates in force, split into chip,
  fraction, millisecond and secondary index;
* the carrier phase {cycles, phase} as the sum of the carrier rates from the start sample. The start sample is
  solved once from the first measurement record and must lie in the window that the commit allows;
* the rates and the status in force at any sample;
* the sample of the next dump, which is the first sample after a millisecond boundary (pull-in) or a code epoch
  (10 ms mode).

A MOVE is recorded as a sample from which the channel reads the other antenna, with the NCO untouched, so the taps
of an interval that spans the move mix both antennas. A synchronizer result is recorded as an offset added to the
secondary index after the apply sample of the update that carries it. A channel started by a handoff takes its
START from the search result through the handoff rules of the channel manager, and a streaming channel takes its
rate steps from the rates that the test writes, each at its apply sample.

``kg_tap_model`` repeats the lane's arithmetic (carrier table, chips, subcarriers and the seven taps) on the samples
that were sent, so the prompt taps of every tracking record are checked exactly.

The ring monitor takes every burst from the memory slave, checks the ring index and sequence number of each entry,
and hands the entries to the checks. Each tracking record must be the next predicted dump of its channel, with the
labels of the closed interval and the taps of the interval, in (sample, channel) order across the ring. Each
measurement record must equal the model at its epoch. The raw capture is checked sample for sample against the
samples sent, and the decimated source against the decimator's taps and thresholds.

The update monitor (``kg_update_watch``, bound to the loop engine) notes the cycle of every slot start and takes each
dump the engine accepts at the slot start of the dump's last sample, the sample before ``dump_event_t.sample``.
It pairs every update the lanes accept with the oldest waiting dump of the same channel and generation, in
acceptance order, and keeps the count of updates, the worst and mean latency from the dump, the worst latency from
the engine's acceptance (the quantity of ``LOOP_LATENCY``), the updates over the limit and the dumps left without an
update. The tests read these from ``kg_update_watch_pkg``.

Floating-point model
--------------------

``dv/py/kg_b1c_model.py`` (run with ``make py-model``) correlates 1 ms dumps of the same signal model with the lane's
integer replica in NumPy and reports the mean and deviation of the PLL prompt and the effective C/N0 for each build.
It also gives the jitter bounds used by the targets: the linearized Costas PLL jitter
sigma^2 = Bn/(C/N0) (1 + 1/(2 T C/N0)) and the jitter of a floating-point first-order DLL with the normalized
early-minus-late envelope discriminator on the BOC(1,1) correlation, each times 1.3.

Tests
-----

===================== ====================================================================================================
Test                  What it checks
===================== ====================================================================================================
``top_smoke``         a read in the first cycle after reset, identity registers, an unmapped address, the code
                      generator's ready flag and interrupt, the sample counter rate, and in lite the time mark
                      and the 1PPS period and width
``top_track``         three channels started by the host (two on satellites, one placed so that a code epoch
                      falls on a measurement sample), the start against the generator's true code phase, every
                      dump record, its labels and taps, every measurement record, and the status counters
``top_raw``           FIFO and decimated raw capture of every antenna, a continuous capture ended by the host,
                      the gain loop against the quantizer's gain response, and an error response that halts
                      the raw ring and a restart
``top_reset``         antenna 0, antenna 1 and core resets (one cycle and 40 cycles, with bursts in flight) in
                      mid-traffic, an access right after each, no stale sample, realignment counts and events
``top_random_init``   the same checks started from a random initial state
``top_ant1_unused``   (survey) antenna 1 held in reset with its clock stopped after one to three rises that follow
                      the core reset's release, in three starts: antenna 0's time rate and samples, antenna 1
                      unpaired with zero codes only, no count or interrupt of an error, and a core reset in
                      mid-run with an access in the first cycle after it
``top_lock``          (long) pull-in to ``TRACK_LOCKED``, soft-symbol signs against the generator's symbols once
                      polarity is taken from the pilot prompt and the true secondary chip
``top_sustained``     (long) every channel for 30 ms, all dumping within a few samples of each other, with search
                      jobs queued throughout, continuous raw capture and 50% write backpressure: every dump's taps,
                      every update within 2,000 cycles of its dump, no drop, late update, missed epoch or ring error,
                      and the array busy over the window
``top_search_lock``   (long) a host search job, its peak against the generator, the handoff START bit for bit,
                      the start within a quarter chip and 62.5 Hz of the generator, and pull-in to lock
``top_search_absent`` an absent code fails and starts nothing, a present code on the same snapshot passes
``top_job_queue``     a push into a full queue refused with count, status and interrupt, results in order
``top_reacq``         (long) loss of lock on four channels at once, each searched and restarted or released
``top_reacq_stop``    (long) a host STOP while a reacquisition request waits behind a host search and a RELEASE
                      while the search runs, with the stale result reported and no restart
``top_sec_sync``      (long) synchronization from a wrong secondary index, then labels, polarity, symbols and
                      the code phase over the whole secondary period against the generator
``top_move``          a move to antenna 1 in mid-interval with the phase and taps bit for bit (survey), a
                      refused move (lite)
``top_pps``           1PPS edges, widths and count over nine shortened seconds with steering (lite)
``top_time_mark``     time-mark stamps within one core cycle, overrun, acknowledge and interrupt (lite)
``top_blanking``      blank counts under pulsed interference across threshold changes, per antenna
``top_stream``        a testbench loop on streamed dump records, rate writes and measurements bit for bit
===================== ====================================================================================================

Running the tests
-----------------

``dv/tb/tests.mk`` registers the tests. ``make test`` runs every test that is not long in both builds under both
simulators, and ``make test-long`` runs the long ones and the first five on a third seed. Every run of either
simulator starts the design from a random initial state. A test takes ``+seed_name=WORD``, and
``top_lock``, ``top_search_lock``, ``top_sec_sync``, ``top_coherent``, ``top_sync_retry``, ``top_reacq`` and
``top_reacq_stop`` also take ``+max_ms=N``, and ``top_coherent`` takes ``+wrap_ms=N`` for the time of the wrap of
the secondary code.

Simulation rate
---------------

The figures below are core cycles per second for the full survey top with three active channels, from the
``top_track`` run (2.5 ms of sample time, 834,000 core cycles, testbench models and checks included). Each was
measured by running the test's file list with the simulator settings of ``make test-top_track`` under
``/usr/bin/time``, on the 8-core project machine while other jobs were running, so they are lower bounds.

============================  ======================  ==========================================
Simulator                     Cycles per second       Time for 834,000 cycles
============================  ======================  ==========================================
the team simulator            about 28,000            29.7 s of CPU time, compile included
Verilator (``-O1``)           at least 17,500         47.5 s elapsed, compile excluded
============================  ======================  ==========================================

At these rates a CI run of ``top_track`` takes under a minute of simulation in either simulator. The sustained run
with all 48 channels (13.2 million cycles, the 10 ms snapshot and the 30 ms window) took 6 minutes in the team
simulator, so it stays in ``make test-long``.
