Acquisition engine
==================

The acquisition engine (``kg_acq_engine``) searches one satellite per job over a range of code
phases and Doppler bins and returns the four strongest peaks with a pass or fail verdict. It has
four parts. The snapshot store (``kg_acq_snapshot``) keeps two banks of four 10 ms snapshots of
decimated samples. The control (``kg_acq_ctrl``) takes jobs, picks a bank, cuts the job into
search passes and builds the result. The search array (``kg_acq_array``) runs one pass at a time
and writes 1 ms partial sums, and the back end (``kg_acq_backend``) turns them into Doppler bin
powers, adds them over snapshots and tracks the peaks.

A pass is one tile, H consecutive quarter-chip code phases at one coarse Doppler bin, over one
snapshot. H is ``NUM_HYPOTHESES`` (1,024 in survey and lite, 128 in the layout build). The array
reads one sample per cycle, so a pass takes 40,920 accumulation cycles plus the replica pre-roll.
The control offers the next pass while the current one runs, and the back end works on one pass
while the array runs the next.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 15 8 30 47

   * - Port
     - Direction
     - Type
     - Use
   * - ``clk``, ``rst_n``
     - in
     - logic
     - Core clock and synchronous active-low reset
   * - ``decim``
     - in
     - ``kg_decim_if.sink``
     - Decimated 2-bit I/Q of every antenna at 4.092 Msps, with the sample number n
   * - ``code_rd``
     - out
     - ``kg_code_rd_if.client``
     - The replica's read port on the Legendre stores, through the code generator's arbiter
   * - ``jobs``
     - in
     - ``kg_stream_if.sink`` of ``acq_job_t``
     - Search jobs from the channel manager
   * - ``hint``
     - in
     - ``acq_hint_t``
     - Antenna of the next job, given ahead of it
   * - ``results``
     - out
     - ``kg_stream_if.source`` of ``acq_result_t``
     - One result per job, in job order
   * - ``cfg``
     - in
     - ``acq_cfg_t``
     - ``enable``, and ``counter_clear`` (one-cycle pulse)
   * - ``status``
     - out
     - ``acq_status_t``
     - Bank state, busy flags and counters
   * - ``done_event``
     - out
     - logic
     - One-cycle pulse when a result is pushed
   * - ``banks``
     - out
     - ``acq_banks_t``
     - The frozen window and the capture, for the channel manager (see Bank report)

Jobs
----

The engine takes a job when ``cfg.enable`` is high, the control is idle and fewer than two jobs
are in flight. A job is in flight from its acceptance until its result is pushed, so the next
job can be taken as soon as the last pass of the current one is with the array. Jobs are searched
and answered in order.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Field
     - Use
   * - ``tag``
     - Host label, returned in the result
   * - ``antenna``
     - Antenna whose samples are searched
   * - ``pilot_code``
     - Weil index w and phase p of the pilot primary code
   * - ``data_code``, ``sec_code``, ``handoff``, ``auto_assign``, ``channel``, ``reacq``, ``gen``
     - Not used by the engine, returned in the result for the channel manager
   * - ``centre_doppler``
     - Centre of the search in fine bins of 62.5 Hz, signed
   * - ``coarse_bins``
     - Number C of coarse bins, 0 taken as 1 and values over 11 as 11
   * - ``first_block``, ``last_block``
     - Code blocks searched, from first to last, wrapping past the last block. A value at or
       above ``ACQ_BLOCKS`` is taken as ``ACQ_BLOCKS`` − 1
   * - ``noncoh_count``
     - Number N of snapshots summed noncoherently, 0 taken as 1 and values over 4 as 4
   * - ``power_shift``
     - Right shift of every bin power
   * - ``t1``, ``t2``
     - Ratio-test thresholds, unsigned 8.8
   * - ``new_snapshot``
     - Search a snapshot newer than the job rather than the frozen bank

``ACQ_BLOCKS`` is ⌈40,920 / H⌉, which is 40 in survey and lite and 320 in the layout build.

Search order
~~~~~~~~~~~~

The control sends the passes of a job in this order, innermost first:

#. the job's N snapshots, oldest first (window snapshots 4 − N to 3),
#. the coarse bins k = −⌊C/2⌋ to −⌊C/2⌋ + C − 1,
#. the code blocks from ``first_block`` to ``last_block``, wrapping from ``ACQ_BLOCKS`` − 1 to 0.

A job therefore has N · C · B passes for B blocks. The fields of each pass are these.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Field
     - Content
   * - ``bank``, ``snapshot``
     - Bank of the job and window snapshot (0 is the oldest)
   * - ``block``, ``base_phase``
     - Code block b and its first code phase b · H
   * - ``coarse_bin``
     - k, signed
   * - ``carr_rate``
     - Coarse wipe rate (d_k · 65,600) mod 2\ :sup:`32`, with d_k = ``centre_doppler`` + 16k
   * - ``code_rate``
     - 2\ :sup:`30` + ⌊(d_k · 2,791,666 + 2\ :sup:`15`) / 2\ :sup:`16`\ ⌋ (replica code rate)
   * - ``pilot_code``, ``power_shift``, ``t1``, ``t2``
     - From the job
   * - ``first_snapshot``, ``last_snapshot``
     - Oldest and newest snapshot of the tile
   * - ``first_tile``, ``last_tile``
     - First and last tile of the job
   * - ``psum_buffer``
     - 0 from the control, set by the array

After a tile's last snapshot the control takes five cycles to work out the next tile's rates, so
the next pass is always waiting long before the array can take it.

Rates
~~~~~

Rates are given per decimated sample. The carrier wipe rate is in units of 2\ :sup:`-32` cycle,
and a fine bin is 62.5 Hz · 2\ :sup:`32` / 4.092 MHz = 65,600.06 units. The engine uses 65,600
and ignores the residue, which shifts the wipe frequency by 60 µHz per fine bin of Doppler, or
10 mHz at 10 kHz. The sign follows the lanes' carrier NCO, so a signal above the nominal carrier
by f Hz is wiped by a positive rate.

The replica's code rate is in units of 2\ :sup:`-32` chip. The nominal rate is a quarter chip per
sample (2\ :sup:`30`), and code Doppler is the carrier Doppler divided by 1,540. One fine bin of
carrier Doppler is 42.5974 code-rate units, which the control forms as d_k · 2,791,666 / 2\ :sup:`16`
with rounding. The code Doppler of the tile's centre is used for every fine bin of the tile.

Code phase
~~~~~~~~~~

Code phase q (0 to 40,919) is in quarter chips. It means that the pilot primary code chip
received at the snapshot's sample 0 is chip ⌊q/4⌋, entered (q mod 4)/4 of a chip earlier. Cell h
of a pass on block b tests q = b · H + h. Cells with q ≥ 40,920 exist only in the last block and
are masked from the peaks and the noise mean. Code distance is taken modulo 40,920.

Results
-------

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Field
     - Content
   * - ``job``
     - The job as taken
   * - ``pass``
     - Both ratio tests met
   * - ``n0``, ``n0_frac``
     - Receiver sample that sample 0 of the oldest searched snapshot represents, with its fraction
       in units of 2\ :sup:`-8` sample
   * - ``antenna``
     - Antenna of the searched bank
   * - ``peaks[0]`` to ``peaks[3]``
     - Power, code phase q at n0, and absolute Doppler (``centre_doppler`` + 16k + f) in fine bins,
       strongest first. An entry never filled has power 0
   * - ``noise_mean``
     - Mean final sum over every unmasked cell and bin of the job

A decimated sample with number n represents receiver sample n − GD, where the decimator's group
delay GD is (6 · ``DECIMATION`` − 1) / 2 input samples (29.5 in survey, 11.5 in lite). So
n0 = n − 3 · ``DECIMATION`` and ``n0_frac`` is always 128. Snapshot sample k represents receiver
sample n0 + ``n0_frac`` / 256 + k · ``DECIMATION``. The peaks follow the tracker rules of the back
end, which are given in its section below.

The result waits in a one-entry register until ``results.ready``. While it waits, the back end's
next result is held, and the array keeps running passes until the back end stalls.

Snapshot store
--------------

Each bank holds four snapshots of 40,920 samples as a ring of 163,680 samples, packed nine to a
36-bit word (18,187 words) in one-port memory behind ``kg_ram_1p``. Nine samples fill the
2048x39 macro well, so a bank takes nine of them, where eight samples to a 32-bit word would take
eighty 256x32 macros. At any time one bank captures and the other, once a job has frozen it, is
searched.

Capture
~~~~~~~

The capturing bank writes every decimated sample of its antenna into the ring while
``cfg.enable`` is high. Each bank keeps its antenna, its write pointer, the sample number of its
newest sample and its count of valid samples, which stops at 163,680. The count restarts when the
antenna changes, when the sample number is not the previous one plus ``DECIMATION``, and when the
bank starts capturing. The capturing bank's antenna is the job's antenna while a job is choosing
its bank, and otherwise ``hint.antenna`` whenever ``hint.valid`` is high.

Every sample is written by a read-modify-write of its word, so ``decim.valid`` must be low in the
cycle after each sample. The front end gives one sample every 80 cycles in both builds.

Choosing a bank
~~~~~~~~~~~~~~~

A job needs N · 40,920 valid samples of its antenna in one bank.

* A job with ``new_snapshot`` clear searches the frozen bank when that bank's antenna is the job's
  and its count covers the job. Otherwise it is handled as a job with ``new_snapshot`` set.
* A job with ``new_snapshot`` set freezes the capturing bank when that bank's antenna is the job's
  and its count covers the job. Otherwise the job waits while capture goes on and freezes the
  capturing bank in the cycle after the sample that completes the count. Such a job never searches
  the frozen bank, because that bank may hold samples older than the request.

When a bank is frozen the other bank starts capturing with a count of 0. The first job after
reset always waits for its capture. A later job with ``new_snapshot`` clear waits only when neither
bank holds N snapshots of its antenna. A job with ``new_snapshot`` set waits whenever the capturing
bank does not yet hold N snapshots, and a capture takes 3.27 M cycles per snapshot (40,920 samples at 80 cycles). The
control keeps the hint's antenna in the capturing bank between jobs, so a channel manager that
gives the hint early finds the capture ready.

Bank report
~~~~~~~~~~~

The control reports both banks to the channel manager on ``banks`` (``acq_banks_t``), one cycle
after the bank state changes. A bank changes role only at a freeze, which happens only while the
control resolves a job it has taken, so the frozen fields never change while the engine is ready
for a job.

=====================  =====================================================================
field                  value
=====================  =====================================================================
``frozen_valid``       a bank has been frozen since reset
``frozen_antenna``     the frozen bank's antenna
``frozen_snapshots``   whole snapshots in the frozen bank, 0 to 4
``frozen_last_n0``     n0 of the frozen bank's newest snapshot, the sample number of its
                       last write less (40,920 + 2) x ``DECIMATION``
``capture_antenna``    the capturing bank's antenna
``capture_snapshots``  whole snapshots in the capturing bank, 0 to 4
=====================  =====================================================================

A job of N snapshots on the frozen bank gets n0 = ``frozen_last_n0`` - (N - 1) x 40,920 x
``DECIMATION``, the value its result carries.

Windows
~~~~~~~

A frozen bank's window starts at its write pointer, where the next write would have gone. Window
snapshot s (0 to 3) starts at ring address (write pointer + 40,920 · s) mod 163,680, so snapshot 3
ends with the newest sample. A job with N snapshots searches window snapshots 4 − N to 3. With n_w
the number of the bank's newest sample, the oldest searched snapshot has

   n0 = n_w − (163,679 − 40,920 · (4 − N)) · ``DECIMATION`` − 3 · ``DECIMATION``

Reading a snapshot
~~~~~~~~~~~~~~~~~~

The array pulses ``snap.start`` with the bank and window snapshot. From the third cycle after the
pulse the store gives the 40,920 samples in order, one per cycle with ``snap.valid`` high and no
gaps. A new start must not come before the last sample.

The read pointer keeps its slot within the nine samples of a word, so the store never picks a slot
past the word. Should the slot pass the ninth sample, the store gives zero for that sample rather
than an unknown value.

A bank that a pass still needs must not be written. The control holds capture into a bank from
the moment a pass on it is offered until the array has finished every pass it took on it. This
matters only when a job freezes the capturing bank while the array still reads the other bank for
the previous job. The newly capturing bank then starts a little later, and its count starts from
the first sample after the hold.

.. include:: acq_array.rst

.. include:: acq_backend.rst

Status and counters
-------------------

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Field
     - Content
   * - ``busy``
     - The array holds a pass it has taken and not yet finished
   * - ``job_active``
     - A job is in flight
   * - ``bank_frozen``
     - Bit b is set while bank b is frozen. At most one bit is set, and none before the first job
   * - ``capture_antenna``
     - Antenna of the capturing bank
   * - ``accum_cycles``
     - Cycles in which the array accumulated a snapshot sample
   * - ``active_cycles``
     - Cycles in which ``job_active`` was high
   * - ``passes_done``
     - Passes the array has finished
   * - ``jobs_done``
     - Results pushed

The counters saturate and are cleared by reset and by ``counter_clear``. Array busy over a run is
``accum_cycles`` / ``active_cycles``. ``done_event`` pulses in the first cycle of
``results.valid`` for each result. The registers are listed in the register map.

Verification
------------

The control testbench (``dv/unit/acq_ctl``, bench ``acq_ctl``) runs the store and the control with
behavioural stand-ins of the array and the back end. The stand-in array pre-rolls for 24 cycles,
reads each pass's snapshot and checks that it comes without gaps, and the stand-in back end holds
each buffer for 40 cycles and reports peaks made from the job's last pass. The store is built with
600-sample snapshots to keep runs short, and samples arrive every fourth cycle. The testbench keeps
its own model of the capture (count, antenna, gaps, holds and freezes) and checks the following
against it:

* every pass's fields against a pass list built from the job, with the code rate from
  floating-point arithmetic (within one unit),
* every sample of every pass against the sample that the model's window says it must be,
* every result against the model's n0, antenna and the stand-in's peaks, and
* the freeze of a waiting job, within four cycles of the sample that completes its count, and
* the bank report's frozen fields at the first pass of every job, against the model's bank.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Test
     - Case
   * - ``acq_ctl_capture``
     - Capture follows the hint, a switch of antenna (a gap in sample time in lite) restarts the
       count, a two-snapshot job waits for it, the new capturing bank follows a later hint, a gap in
       sample time makes a one-snapshot job wait, and a job on an antenna other than the hint takes
       the capture over (survey)
   * - ``acq_ctl_freeze``
     - A four-snapshot job after a capture of over two rings, a one-snapshot new-snapshot job right
       behind it that waits for its own capture, a reuse of the frozen bank, a reuse that needs more
       snapshots than the bank holds, a new snapshot while the array still reads the frozen bank
       (capture held), and a reuse on another antenna (survey)
   * - ``acq_ctl_order``
     - A block range that wraps with three coarse bins, counts of 0, counts and a block number over
       their limits with eleven bins, and an even bin count
   * - ``acq_ctl_counters``
     - Counters, ``busy`` and ``job_active`` against the testbench's own counts, with a clear in
       the middle of a job, and one ``done_event`` per result

Every test passes under the team simulator and Verilator in survey and lite. The control bench
does not cover the real array and back end, a full-size snapshot, or the throughput target. Those
are covered by the engine's own testbench.

Engine integration
------------------

The engine was built end to end with the real code generator (``kg_codegen``) and the bound
checkers in the survey, lite and layout builds. Verilator (``-Wall``) and slang report nothing on
any file of ``rtl/acq`` in the three builds, and the full survey, lite and layout tops lint clean
with the new macro model.

The engine testbench (``dv/unit/acq``) drives the whole engine from a floating-point signal
model. The following changes came out of its runs:

* A new-snapshot job no longer falls back on a matching frozen bank (``acq_short_follow``). It
  searched samples older than the request.
* The replica's code NCO starts in the middle of the quarter chip (``acq_code_doppler``). With a
  negative code Doppler the peak had been one cell above the true phase.
* The second FFT run negates the partial that holds the code epoch when most of it lies after the
  epoch (``acq_epoch_early``). It had kept that partial's sign, so an epoch 61 samples into a
  partial gave a runner-up three fine bins from the peak at 1/1.5 of its power, and the peak was
  reported one fine bin off. The same split caused the runner-up at 1/2.6 of the peak power in the
  survey run of ``top_search_absent``.

The table gives the runs made before the RTL was tagged ``final-rtl``, with seed amber. The
``acq_ctl`` and ``acq_array`` testbenches do not contain the back end, so their runs were not
repeated after the change to the epoch split. On the tagged RTL (commit d31505d), whose tracker
compares its code and Doppler steps on short words with no change of result, the 12 back-end tests
and the 13 short engine tests were run again under the team simulator in every build of their
testbench, with seed amber, one run target at a time (``make runs-<test>`` lists them). All 63 runs
pass. The Verilator runs, the control and array testbenches and the two long tests were not
repeated on the tag.

.. list-table::
   :header-rows: 1

   * - Testbench
     - Team simulator
     - Verilator
   * - ``acq_ctl`` (4 tests, survey and lite)
     - pass
     - pass
   * - ``acq_array`` (6 tests, three builds, ``acq_array_doppler`` also with seed elm)
     - pass
     - pass
   * - ``acq_backend`` (12 tests, survey and lite)
     - pass
     - pass
   * - ``acq`` (13 short tests, three builds)
     - pass
     - pass in the layout build, survey and lite not run
   * - ``acq_four_after_long``, ``acq_busy_target`` (long, three builds)
     - pass (``acq_busy_target`` at 96.6 % array busy, 99.5 % in the layout build)
     - not run

``acq_busy_target`` had failed its Doppler check on the RTL before the 32-entry wipe table, as
described below.

``acq_wipe_image`` failed with the eight-entry wipe table, and ``acq_busy_target`` failed the same
way. In both, the signal is at −575 Hz and the two nearest tiles wipe at −125 Hz and −1,125 Hz.
With an exact wipe the upper tile wins by only 0.34 dB in ``acq_wipe_image`` and by 1.3 dB in
``acq_busy_target``. The eight-entry table lowered the upper
tile by 2.5 dB, because the −125 Hz wipe turns through few entries in each millisecond and its
images fold onto the signal's fine bin, so the engine reported the signal 16 fine bins too low.
The table now has 32 entries of nearly constant magnitude (see the array section), and both
tests pass. Note that a signal this close to the edge between two tiles is still
decided by a few tenths of a decibel, so it can be reported one coarse bin off.

The RAM wrapper (``kg_ram_1p``) picks the macro shape that needs the fewest padded bits. On a tie
it takes the shape of least macro area, then the one with fewer macros, so the 64x256 macro,
which is about twice as large per bit, loses a tie. The 256x34 macro was added for the partial-sum
buffers, which take 45 of them each with 19-bit partial sums, and the noncoherent memory takes
eight 256x256 macros instead of 64 of 256x32. The choices of the other users of the wrapper (code
store, loop state, register banks) are unchanged.

Both RAM wrappers (``kg_ram_1p`` and the one-read one-write ``kg_ram_1r1w``) keep an array of up to
4,096 bits in registers, through the flop array ``kg_ram_flops`` that they share. When ``DEPTH`` is not a power of two, an address of ``DEPTH`` or more reads
zero and a write to it is dropped, so no read passes the end of the array. A deeper array is built
from macros. There, an address past ``DEPTH`` reaches the spare entries of the last row of macros,
and an address past every row reads zero.

Other known limits are given in the back-end section: ratio test 2 is limited by the exclusion
zone, and the tracker is greedy, so its entries depend on the order in which candidates arrive.
A result that is not taken stalls the back end.

Timing
------

The engine alone (survey build, H = 1,024) was synthesized at the slow corner against the
3,055 ps clock with the team's synthesis script, through a wrapper that brings the interfaces out
as flat ports. The first run failed in three places, which were fixed in the RTL:

* Partial-sum buffers (−881 ps). The address of each buffer reached all of its macros through the
  read and write multiplexer. The buffers now drive every macro pin from a register, and reads take
  one cycle more.
* FFT twiddle multiply (−134 ps). The twiddle lookup sat in front of the multiply. The operands and
  twiddle were then registered first, and each product was formed from the two bytes of the twiddle.
* Tracker noise sum (−65 ps). The 56-bit sum now carries from its low word into its high word one
  cycle later.

Later runs showed two more, which were also fixed:

* Tracker ratio test (−9 ps). The thresholds came straight from the back end's pass register into
  the multipliers. The tracker now keeps its own copy of them.
* Snapshot bank count (−219 ps). The gap and antenna checks waited for the freeze to select the
  target bank. Each bank is now checked on its own, against a stored next sample number.

Once synthesis gave buffer trees to signals read by 16 or more register pins, as layout will, a run
showed these, which were also fixed:

* FFT twiddle multiply (−355 ps). Each bit of the twiddle register drove about 70 pins of the
  multiplier. The first cycle now multiplies both parts of the point by every twiddle magnitude that
  the stage uses, which are constants, and the second cycle picks and signs the products.
* Replica chip buffers (−67 ps). The buffers shifted on the carry of the code NCO's 32-bit add. The
  sum for the next step is now kept in a register.
* Power squares (+4 ps). Each rail is now squared as an upper square, a lower square and a cross
  product, and the four terms are added in the two halves of the next two cycles.
* Tracker ratio test (+79 ps). The choice of the second entry sat in front of its multiplier. The
  second peak now reaches the multiplier from a register.
* Replica chip fetch (+1 ps in one run). The buffer levels chose the stream ahead of the read cut
  and the pointer sums. Both streams are now planned, and the levels only pick a plan.

None of these changes the latency or a value at the ports of a unit. The last run gave 373,000
cells (89,000 registers) and no failing endpoint, with the worst slack of each unit below. The
synthesis estimate of the layout meets the clock with 13 ps to spare, on the path from the position
register of a twiddle stage to the selects of the next butterfly. The figures of a unit move by up
to 100 ps between runs that do not change it, and the tracker's candidate path came out at 171 ps
in the run before the last.

.. list-table::
   :header-rows: 1

   * - Unit
     - Worst slack (ps)
   * - Tracker (``u_backend.u_tracker``)
     - 87.0
   * - Control
     - 360.9
   * - Noncoherent memory
     - 374.0
   * - Snapshot store
     - 505.3
   * - FFT (``u_backend.u_fft``)
     - 508.3
   * - Power
     - 530.3
   * - Cells
     - 772.8
   * - Replica and chip fetch (``u_array.u_replica``)
     - 812.8

The partial-sum buffers, the snapshot macros and the result register have more than 800 ps to
spare. The engine has not been placed and routed, no equivalence check was run on its netlist, and
the lite and layout builds were not synthesized.
