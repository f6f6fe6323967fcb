Verification plan
=================

Every unit has a self-checking testbench, the loop engine has a closed-loop testbench fed with
modeled dumps, and the two tops have a testbench built from models of the outside world. Expected
values come from models written from the specification, never from the design. The top-level models
and the loop engine's testbench were written without reading the RTL bodies.

Every test is registered in a ``tests.mk`` file beside it and runs in both builds under the simulator
and under Verilator, with the bound checkers on. Seeds have readable names (``amber``). A run passes
only when the simulator exits with status 0 and the test's closing line reports at least one check
and no failure. Every testbench has a cycle watchdog.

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
   * - ``codegen_store``
     - Both Legendre stores against a direct residue set, fill time, arbitration, reset in mid-fill
   * - ``codegen_fetch_points``
     - Chips at both pointer wraps, at the epoch and for p = 10243 with w = 5121 over a full period
   * - ``codegen_fetch_sweep_w``, ``codegen_fetch_sweep_p``
     - Every w and every p of the primary and secondary codes against the Weil definition
   * - ``codegen_fetch_stress``, ``codegen_fetch_jump``
     - Six fetch units at full lookup rate, worst-case loads, chip and secondary jumps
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
   * - ``mgr_handoff``
     - Start phase against an exact integer model and a double-precision model
   * - ``mgr_control``
     - Generations, refusals, moves, loss of lock with and without reacquisition, all channels at once
   * - ``mgr_timing``
     - 1PPS edges and time-mark capture
   * - ``regfile_map``
     - Reset value, write mask and source of every register
   * - ``regfile_race``
     - Read and write in one cycle, clear racing an event, commit while busy, access after reset
   * - ``meas_latch``
     - Epoch scheduling, record contents and missed epochs
   * - ``dma_rings``
     - Entry layout, 4 KB boundaries, write index only after every earlier response, error halt, drops
       and sequence gaps, arbitration
   * - ``dma_raw``
     - Raw capture contents and sample numbers for both sources
   * - ``dma_reset``
     - Core reset in mid-burst with the memory reset with it, a write in the first cycle after reset
   * - ``top_smoke``
     - Identity registers, code-generator ready, sample time, an access in the first cycle after reset
   * - ``top_track``
     - Host-started channels on generated satellites, start phase, records in per-channel order,
       measurements against the reference model
   * - ``top_raw``
     - Raw capture against the samples sent
   * - ``top_reset``
     - Each clock domain's reset alone in mid-traffic, with an access in the first cycle after each
   * - ``top_random_init``
     - The tops started from a random state
   * - ``top_lock`` (long), ``top_sustained`` (long)
     - Lock on generated satellites, and the 30 ms sustained-correlation target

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
     - Not covered. Coherent sums beyond 10 ms are not built
   * - A symbol or secondary-code sign change inside a snapshot
     - Not covered. The acquisition engine is not built
   * - Doppler on a coarse-bin edge
     - Not covered. The acquisition engine is not built
   * - A code epoch on the measurement sample
     - ``lane_capture_epoch``, ``top_track``
   * - A double-estimator started on a BOC side peak
     - ``loop_sidepeak``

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
     - Lane late counts, FIFO overflow counts and the loop engine's worst latency read back at the end
   * - Search array busy at least 90 %
     - none
     - Not built
   * - PLL phase jitter within 1.3 times linearized theory at 45 dB-Hz
     - ``make test-loop_jitter``
     - Standard deviation of the true phase error over the locked part of the run against
       Bn/(C/N0) x (1 + 1/(2 T C/N0))
   * - DLL code jitter within 1.3 times the floating-point model
     - ``make test-loop_jitter``
     - Standard deviation of the true code error against the NumPy DLL model with the same loop. The
       test sets the DLL to 2 Hz, because at 0.5 Hz the code has not settled within the 3 s window

Results
-------

``make test`` passes in both builds under both simulators, with these registered known issues:
``loop_pullin`` (DLL bandwidth mapping, both simulators) and ``top_track``, ``top_reset`` and
``top_random_init`` under Verilator only (a register read is never accepted). ``make test-long``
passed ``top_sustained`` in both builds in the simulator. ``top_lock`` fails and is registered as a
known issue. ``loop_pullin`` hands over with a 0.12 chip code error, the worst residual of the
quarter-chip search grid, because the BOC(1,1) prompt is at a tenth of its peak at 0.3 chip.

Not run yet
-----------

Line and branch coverage, formal proofs, synthesis at full size and layout are not part of this
release's checks. The cover points planned for coverage are these: every reset alone in mid-traffic,
a one-cycle core reset, FIFO overflow and underrun, every update kind on time and late, a command and
a loop update on one sample, a stale generation, every channel dumping on one sample, a code epoch on
a measurement sample, every ring full, an error response, raw capture of each source, every register
race of the interface document, and every loop state (pull-in, locked, lost).
