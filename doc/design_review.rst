Design review
=============

The architecture was reviewed before design work by reviewers who had no part in it. They worked
concrete cases through the plan, recomputed its budgets and reported only faults they could show with a
failing case. A second reading of the plan and the requirements later added the cases R2-1 to R2-5.
Each row below gives the failing case, its severity, the fix or the reason for none, and the test or run
that covers it. Tests are named as registered for ``make`` (``make test-NAME``). A row whose unit is not
built yet says so, and its rule stands in the specification for the unit that will carry it.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 28 24

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-01
     - Antenna 1 is reset with write pointer 5 and read pointer 3, the write side returns to 0 and the
       core sees 29 entries. A one-cycle core reset is missed by the sample side. Antenna 0 is reset for
       100 samples while antenna 1 overflows and is then paired 100 samples late without notice.
     - serious
     - Each side of the asynchronous FIFO holds a flush request until the other side has emptied its
       pointer and acknowledged, whatever the pulse length. An antenna 0 reset also flushes and re-pairs
       antenna 1. Every re-pairing is reported as a realignment event.
     - ``fe_reset_domains``, ``fe_realign``, ``top_reset``
   * - DR-02
     - A core reset in mid-burst leaves the host memory waiting for 10 beats, and stale write responses
       are credited to new writes. An accepted register read never answers.
     - serious
     - The core reset is the AXI reset of both ports and must be asserted with the reset of the attached
       interconnect. The specification states this integration rule.
     - ``dma_reset``, ``top_reset``
   * - DR-03
     - A loop-state writeback of generation 5 lands after a stop and restart wrote generation 6. A host
       antenna move scheduled for a future sample holds back the loop updates queued behind it.
     - serious
     - Inits, settings and stops pass through the loop engine's ordered input. A writeback is dropped
       when the generation changed after its read. Lanes keep one pending register for commands and one
       for loop updates, each applied at its own sample and checked against the generation.
     - ``loop_restart`` (stop and restart with a dump in flight), ``lane_updates`` (move ahead of loop
       updates)
   * - DR-04
     - A Doppler on a coarse-bin edge gives equal peaks in two tiles, so the ratio test fails. A secondary
       flip inside a snapshot splits the peak into two bins.
     - serious
     - Alias merge across coarse-bin edges, and a second FFT per hypothesis with the post-epoch partials
       negated, keeping the larger power per bin.
     - Not built. The acquisition engine is not part of this release.
   * - DR-05
     - Thirty channels with reacquisition enabled lose lock together. An eight-entry queue drops 22
       requests and those channels are never searched or freed.
     - serious
     - A per-channel reacquisition bitmap tagged with the generation, served round-robin ahead of the
       host queue.
     - ``mgr_control`` (all 48 channels lose lock at once). Serving the bitmap waits for the acquisition
       engine.
   * - DR-06
     - The handoff propagates by (s1 - n0 - d) although snapshot sample 0 represents n0 - d, so a channel
       starts 1.5 chips late and never locks.
     - serious
     - n0 is the represented sample (write sample minus the decimator group delay). Propagation is by
       (s1 - n0).
     - Host handoff: ``mgr_handoff``, ``top_track``. Acquisition handoff not built.
   * - DR-07
     - The Costas PLL settles at pi while polarity is applied to the soft symbol only, so the
       four-quadrant PLL later slews half a cycle. Two antennas' channels on one satellite can differ by
       half a cycle.
     - serious
     - A polarity bit in loop state, applied to the PLL input and the soft symbol, set by secondary sync,
       toggled by each half-period subcarrier step, and latched in every record.
     - Partly built. The bit is applied to the PLL input and the soft symbol, toggled by side-peak
       steps (``loop_sidepeak``) and latched in every record. The secondary-code synchronizer that
       resolves it is not built, so ``loop_costas`` passes only with the true secondary index given at
       start.
   * - DR-08
     - A dump event copied at the epoch sample carries the next chip's labels, so every transmit time is
       10 ms wrong.
     - serious
     - Dump labels are those of the interval closed, taken from its last sample.
     - ``lane_taps``, ``top_track``
   * - DR-09
     - The lite PLL drives the plain pilot BOC(1,1) prompt onto I, which puts data on Q, so lite soft
       symbols are noise.
     - serious
     - Every pilot tap correlates with the pilot replica including its quadrature factor, so pilot and
       data prompts share the in-phase axis in both builds.
     - ``lane_taps``, ``top_track``
   * - DR-10
     - A loop engine at 32 cycles per item misses the apply sample with 48 dumps on one sample plus one
       init.
     - serious
     - At most 16 cycles per item and 384 cycles of latency, with the whole budget stated in the
       specification.
     - ``loop_burst`` (every channel dumping on one sample with commands queued), ``top_sustained``
       (long run)
   * - DR-11
     - A snapshot capture takes 3.27 M cycles, so the first job of a sequence waits, and a one-PRN search
       reaches only 83 % busy.
     - serious
     - The idle bank captures continuously as a ring of the last four snapshots and is frozen at job
       start. Pre-roll counts as overhead.
     - Not built. The acquisition engine is not part of this release.
   * - DR-12
     - Full-size target runs (9.8 M cycles sustained, about 37 M for a two-PRN search) cannot fit the
       continuous-integration time.
     - serious
     - Each target test states its cycle budget against the measured simulation rate, and runs that do
       not fit have their own make target.
     - ``make test-long`` (``top_sustained``), simulation rate in the verification document
   * - DR-13
     - A late update applied a slot late departs from the programmed phase history by the rate change
       times the lateness.
     - minor
     - The late path corrects the phase by that product and counts the error.
     - ``lane_nco_sum``
   * - DR-14
     - The secondary synchronizer needs two lookups per cycle, so a shared round-robin port starves it.
     - minor
     - The synchronizer gets its own read port on the 3,607-bit store.
     - Not built. The synchronizer is not part of this release.
   * - R2-1
     - A Doppler 480 Hz above a coarse centre is nearest the edge bin of its own tile (labelled -500 Hz)
       and of the next tile (labelled +500 Hz). Its own tile is stronger (0.44 against 0.37), so the
       merge reports a Doppler 980 Hz wrong and the channel cannot pull in.
     - serious
     - For a peak in an edge bin, the tracker compares that bin in the two adjacent tiles and reports
       the edge frequency they share.
     - Not built. The rule is in the specification and the case in the test plan.
   * - R2-2
     - With AGC statistics taken after blanking, a sharp level rise blanks most samples, the AGC raises
       the gain, and the front end settles at maximum gain with every sample zeroed.
     - serious
     - AGC statistics are taken before the blanker.
     - ``fe_agc_blanking``
   * - R2-3
     - Without a sign change, the FFT with the post-epoch partials negated splits the peak into bins two
       away from the plain peak. That lobe is outside the one-bin exclusion zone and caps the peak ratio
       near 1.6, so a single strong satellite fails a ratio threshold of 2.
     - serious
     - The frequency part of the exclusion zone and of the alias rule is two fine bins.
     - Not built. The rule is in the specification and the case in the test plan.
   * - R2-4
     - A four-block job lasts 1.85 M cycles but a snapshot takes 3.27 M to capture, so the next job finds
       the capturing bank incomplete. After a long capture only three of four ring slots are whole.
     - serious
     - Each bank tracks its valid samples and antenna. A job that needs a new snapshot searches the
       frozen bank when its antenna and count match and waits otherwise. Four-snapshot windows start at
       the ring's write pointer.
     - Not built. The rule is in the specification and the case in the test plan.
   * - R2-5
     - Forty tiles of 1,024 phases cover 40,960 phases, but the code has 40,920 quarter-chip phases, so
       the last tile's cells 984 to 1,023 repeat phases 0 to 39 and a peak there competes with itself.
     - serious
     - The tracker and the noise mean ignore the last tile's 40 surplus cells, and code-phase distance
       is taken modulo 40,920.
     - Not built. The rule is in the specification and the case in the test plan.
