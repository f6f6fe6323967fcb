Design review
=============

The architecture was reviewed before design work by reviewers who had no part in it. They worked
concrete cases through the plan, recomputed its budgets and reported only faults they could show with a
failing case. A second reading of the plan and the requirements later added the cases R2-1 to R2-5.
Each row below gives the failing case, its severity, the fix or the reason for none, and the test or run
that covers it. Tests are named as registered for ``make`` (``make test-NAME``), and a test marked
known issue is registered with a failure that is not yet fixed. The rows from R3-1 on are limits that
were found while the units were built and that the specification records. The rows DR-N1 to DR-N8
come from a review of the plan's adaptive notch filters made in the same way, and R4-1 to R4-4 were
found while the notch was built.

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
       updates), ``mgr_commands`` (move applied at its sample)
   * - DR-04
     - A Doppler on a coarse-bin edge gives equal peaks in two tiles, so the ratio test fails. A secondary
       flip inside a snapshot splits the peak into two bins.
     - serious
     - Alias merge across coarse-bin edges, and a second FFT per hypothesis with the post-epoch partials
       negated, keeping the larger power per bin.
     - ``acq_coarse_edge``, ``acq_coarse_alias``, ``acq_backend_edge``, ``acq_backend_tie`` (alias
       merge), ``acq_sign_flip``, ``acq_backend_flip`` (sign flip inside a snapshot),
       ``acq_wipe_image`` (an image of an 8-entry coarse wipe table made the alias tile win, fixed with
       a 32-entry table)
   * - DR-05
     - Thirty channels with reacquisition enabled lose lock together. An eight-entry queue drops 22
       requests and those channels are never searched or freed.
     - serious
     - A per-channel reacquisition bitmap tagged with the generation, served round-robin ahead of the
       host queue.
     - ``mgr_reacq_all`` (every channel loses lock at once and is searched, then restarted or released),
       ``mgr_reacq_stop`` (stop and release while a request waits or its search runs), ``top_reacq``
       (long, four channels at the top level)
   * - DR-06
     - The handoff propagates by (s1 - n0 - d) although snapshot sample 0 represents n0 - d, so a channel
       starts 1.5 chips late and never locks.
     - serious
     - n0 is the represented sample (write sample minus the decimator group delay). Propagation is by
       (s1 - n0).
     - ``mgr_result_handoff`` (start phase against a model that takes the result's code phase at n0 plus
       its fraction, in both builds), ``mgr_handoff``, ``top_track``, ``top_search_lock`` (long, a
       search result handed off and pulled in to lock)
   * - DR-07
     - The Costas PLL settles at pi while polarity is applied to the soft symbol only, so the
       four-quadrant PLL later slews half a cycle. Two antennas' channels on one satellite can differ by
       half a cycle.
     - serious
     - A polarity bit in loop state, applied to the PLL input and the soft symbol, set by secondary sync,
       toggled by each half-period subcarrier step, and latched in every record.
     - ``loop_costas`` (a channel settled at pi), ``loop_sidepeak`` (toggle on a side-peak step),
       ``loop_sync`` and ``loop_sync_gen`` (polarity set by the synchronizer), ``sync_random``,
       ``sync_corners``, ``top_sec_sync`` (long, start on a wrong secondary index)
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
     - ``acq_ctl_capture``, ``acq_ctl_freeze``, ``acq_ctl_counters``, ``acq_array_back_to_back``
       (pre-roll), ``acq_busy_counters``, ``acq_busy_target`` (long, the 90 % busy target)
   * - DR-12
     - Full-size target runs (9.8 M cycles sustained, about 37 M for a two-PRN search) cannot fit the
       continuous-integration time.
     - serious
     - Each target test states its cycle budget against the measured simulation rate, and runs that do
       not fit have their own make target.
     - ``make test-long`` (``top_sustained``, ``top_search_lock``, ``top_sec_sync``, ``top_reacq``,
       ``acq_four_after_long``, ``acq_busy_target``, ``loop_jitter_coherent``), simulation rate in the
       verification document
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
     - ``sync_random``, ``sync_queue`` (searches while every lane and the replica read the store),
       ``codegen_fetch_stress`` (the synchronizer port read on every cycle)
   * - R2-1
     - A Doppler 480 Hz above a coarse centre is nearest the edge bin of its own tile (labelled -500 Hz)
       and of the next tile (labelled +500 Hz). Its own tile is stronger (0.44 against 0.37), so the
       merge reports a Doppler 980 Hz wrong and the channel cannot pull in.
     - serious
     - For a peak in an edge bin, the tracker compares that bin in the two adjacent tiles and reports
       the edge frequency they share.
     - ``acq_bin_480hz``, ``acq_backend_edge``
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
     - ``acq_present_absent``, ``acq_coarse_edge``, ``acq_bin_480hz`` (one satellite without a sign
       change against a ratio threshold of 2), ``acq_backend_plain``, ``top_search_absent``
   * - R2-4
     - A four-block job lasts 1.85 M cycles but a snapshot takes 3.27 M to capture, so the next job finds
       the capturing bank incomplete. After a long capture only three of four ring slots are whole.
     - serious
     - Each bank tracks its valid samples and antenna. A job that needs a new snapshot searches the
       frozen bank when its antenna and count match and waits otherwise. Four-snapshot windows start at
       the ring's write pointer.
     - ``acq_ctl_freeze``, ``acq_ctl_capture``, ``acq_four_after_long`` (long), ``acq_short_follow``
       (a new-snapshot job that comes before its capture is complete waits for it)
   * - R2-5
     - Forty tiles of 1,024 phases cover 40,960 phases, but the code has 40,920 quarter-chip phases, so
       the last tile's cells 984 to 1,023 repeat phases 0 to 39 and a peak there competes with itself.
     - serious
     - The tracker and the noise mean ignore the last tile's 40 surplus cells, and code-phase distance
       is taken modulo 40,920.
     - ``acq_backend_surplus``, ``acq_backend_wrap``, ``acq_array_last_block``, ``acq_phase_edges``
   * - R3-1
     - Ten partials zero-padded to 16 points leave sidelobes of a strong peak three or more fine bins
       away, outside the two-bin exclusion zone, and each becomes an entry at the peak's code phase. The
       run with the negated partials makes them stronger, so for one strong signal peak1/peak2 can be as
       low as 8.7 (a sidelobe 9.4 dB below the peak). A sign change inside the snapshot lowers it to 6.1
       when the epoch is in the middle of a partial.
     - minor
     - The second FFT run negates each partial that lies mostly after the code epoch. It had kept the
       sign of the partial that holds the epoch, which let an early epoch bring the ratio down to 1.
       Keep t2 below 6.1 (0x0600 in 8.8 format) when you search for a single signal.
     - ``acq_present_absent``, ``acq_backend_plain`` (t2 of 2), ``acq_epoch_early``,
       ``acq_backend_flip_early``, ``top_search_absent`` (t2 of 4)
   * - R3-2
     - In survey, when every lane loads at once, each loaded code sits at a short-refill seam and the
       replica asks on every cycle, the first refills land within 142 cycles of the load, while the
       first lookup may come as soon as 128 cycles (``LOAD_WAIT``) after it.
     - serious
     - ``LOAD_WAIT`` is 144 cycles, and the channel manager gives every START at least that lead over
       its apply slot.
     - ``codegen_fetch_stress`` (that case, with no lookup missing its chips)
   * - R3-3
     - A new-snapshot job waits until the capturing bank holds its snapshots and freezes it then, so
       the manager knows the window's n0 only when the capture was complete as the job was taken. The
       predicted phase of a narrow three-block search does not hold for a later window.
     - minor
     - The engine reports its frozen window (n0 and antenna) and its capture to the manager. A
       channel lost before the frozen window is searched narrowly on it, and any other channel waits
       in the manager until the engine reports a complete capture, which its job freezes at the take.
       Back-to-back reacquisitions therefore take 3 passes per coarse bin and snapshot.
     - ``mgr_reacq_all``, ``mgr_reacq_capture`` and ``mgr_reacq_share`` (against a two-bank engine
       model), ``top_reacq`` (long)
   * - R3-4
     - The carrier filter clears ``acc_accel`` when the coherent interval changes instead of rescaling
       it, which leaves a transient under acceleration. A loop narrowed from 10 Hz at 10 ms to 0.5 Hz at
       100 ms in one step rings for tens of seconds.
     - minor
     - None in the design. Narrow the loop in steps (10 ms at 10 Hz, then 20 ms at 4 Hz, then 100 ms
       at 0.5 Hz) and let each step settle.
     - ``loop_coherent``, ``loop_jitter_coherent`` (long)
   * - DR-N1
     - Lite: a real CW at IF + 1 MHz becomes two equal tones after the fs/4 mix, at z0 and at its image
       -conj(z0), so it takes both sections, and a second interferer at IF - 2.5 MHz passes untouched.
       The ADC's offset lands at -fs/4, out of the DC removal's reach.
     - serious
     - The lite DC removal comes before the mix. The lite build has four sections in two pairs, the
       second of each pair at -conj(z0) of the first, so a pair removes one real interferer and its
       image.
     - ``top_notch_two`` (lite, two real CWs and an ADC offset), ``fe_dc_blank`` (the offset removed
       as DC),
       ``fe_notch_modes`` (the pair's zeros)
   * - DR-N2
     - Survey, a = 6, J/N 40 dB, 1 us blanks at 3 kHz: fed zeros, the AR state decays to 0.53 of its
       level over a blank, so y carries 0.47 of the CW after each blank and the floor after the notch
       rises 7.8 dB.
     - serious
     - A blanked or absent sample enters as the prediction 2^-a p, so y = 0 exactly and the resonance
       keeps its phase. Adaptation is frozen across it.
     - ``fe_notch_blank`` (y = 0 and the held resonance against the model), ``top_notch_pulses``
       (C/N0 against the floating-point model)
   * - DR-N3
     - A notch at 0.3 MHz with a = 6 biases code by about 6 m and carrier by 3 degrees, and with a
       0.25 Hz DLL the bias lasts about 2.5 s after the notch lets go, so 25 records at 10 Hz carry it
       unflagged when the flag sees only the epoch sample.
     - serious
     - The record flag stays set for a settle time that you set after the last notched sample. Events
       carry the sample of each change. The specification tabulates the bias against a and offset.
     - ``top_notch_switch`` (flag, events and their samples), ``fe_notch_engage`` (flag against the
       model to the sample)
   * - DR-N4
     - a = 8 with a step of 2^-8 gives a mean noise-only \|z0\|\ :sup:`2` of 0.30, above 0.8 for 3.7 %
       of samples, so false engages follow.
     - minor
     - The step shift is bounded below by a. The defaults give a mean of about 2^(a-1-s).
     - ``top_notch_noise`` (no engage, outputs bit for bit), ``fe_notch_bypass``, ``make notch-model``
       (four 100 ms noise runs per build)
   * - DR-N5
     - Sections that engage at different samples: a single level-loop gain settled for one set clips a
       second 25 dB interferer until it settles again.
     - minor
     - The requantizer's gain follows the power of the cascade output with a time constant of 32
       samples, so it is right for each set within 160 samples.
     - ``top_notch_switch`` (output level and clip count across each change of set),
       ``fe_notch_random`` (gain code against the model)
   * - DR-N6
     - \|z0\|\ :sup:`2` and the power estimate make about 12 real products per section, not 8, and a
       same-sample update fits in about 6 of 8 cycles only with operands of 16 bits or fewer.
     - minor
     - Operands of at most 16 bits, a from 3 to 8, and the update lands one sample late, as the
       specification and the model state.
     - ``make synth``
   * - DR-N7
     - A clipped CW's fundamental is 4/pi of full scale per rail, so xf sized at 2^a times full scale
       overflows by up to 1.25, and saturating xf raises the residual from 3.05 to 5.41 RMS.
     - minor
     - One guard bit on xf, and only y saturates.
     - ``fe_notch_clip`` (a clipped full-scale CW at a = 8 with no xf limit)
   * - DR-N8
     - A 10 kHz/ms sweep at J/N 30 dB is suppressed only 8 dB with a = 6 and a step of 2^-8.
     - minor
     - The specification gives the sweep rate that the defaults follow, from the model. Fast chirps
       are out of scope.
     - ``top_notch_sweep``, ``make notch-model``
   * - R4-1
     - Lite: from z0 = 0 the first section of a pair follows the lag-one correlation of a tone and its
       image, which points at +fs/4 between them, and settles there with \|z0\| of 0.1 to 0.4, so the
       pair never engages on a real CW.
     - serious
     - The first section of a lite pair rests at 0.5 and adapts only in the half-plane of real part
       0.5 and above, so it can settle only on the tone at +d, for \|d\| below fs/6 (2.73 MHz).
       The lite off-threshold default is 0.375, above that half-plane's floor of 0.25.
     - ``make notch-model``, ``fe_notch_engage`` and ``fe_notch_bound`` (lite), ``top_notch_cw``
       (lite)
   * - R4-2
     - The second unit adapts only while the first notches. When the first lets go, the second's zero
       is frozen near the unit circle and it stays engaged for good.
     - minor
     - While the first unit does not notch, a second unit in auto acts as in mode off.
     - ``fe_notch_engage``
   * - R4-3
     - With the leak ``p >>> a`` and the update ``D`` both rounded down, a survey zero settles about
       0.55 kHz below a CW (0.86 kHz at J/N 30 dB against a bound of 0.77 kHz), and a notching lite
       pair leaves a DC of a quarter level, on which the second pair engages near the carrier instead
       of on a second CW. Rounding the leak to nearest instead stops it for small ``p``, and the zero
       then wanders in noise alone until it engages.
     - serious
     - ``D`` is rounded to nearest. The leak is rounded down in even samples and up in odd ones (the
       other way in a lite pair's second section), so its error averages to zero at DC and at fs/2.
     - ``top_notch_cw_30`` and ``top_notch_cw`` (zero frequency), ``top_notch_two`` (each pair on its
       own CW), ``fe_notch_bypass`` (no engage on noise), every ``fe_notch_*`` test (the rounding
       against the model)
   * - R4-4
     - With an unbiased update a zero reaches the unit circle, where the bound refuses every later
       update, so it stays put while a swept CW moves away (18.5 dB more output at 500 kHz/ms).
     - serious
     - A refused update pulls each rail of the zero in by ``z0 >>> 12``, and the lite pair's first
       section keeps its zero if the pulled-in real part would fall below 0.5.
     - ``top_notch_sweep``, ``fe_notch_bound`` (pulled-in zeros against the model), the proofs
       ``kg_fe_notch_section_bound`` and ``_half_plane``
