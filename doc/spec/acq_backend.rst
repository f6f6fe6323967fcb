FFT back end
------------

The back end (``kg_acq_backend``) turns the partial sums of each search pass
into Doppler bin powers, adds them over the snapshots of a tile, and keeps the
four strongest peaks of a job. It stores the partials that the array writes,
and after the array hands over a finished pass it runs a 16-point FFT twice
for every hypothesis. The powers go into the noncoherent memory, and on the
last snapshot of a tile the final sums stream through the peak tracker. When
the last pass of a job is done, you get one ``acq_peaks_t`` on the ``peaks``
stream.

The back end works on one pass while the array fills the other partial-sum
buffer, so a pass of H hypotheses takes 32·H cycles plus a short drain
(32,768 cycles for 1,024 hypotheses, against 40,920 accumulation cycles in a
pass).

Ports
~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Use
   * - ``clk``, ``rst_n``
     - in
     - logic
     - Core clock and synchronous active-low reset
   * - ``psum``
     - in
     - ``kg_acq_psum_if.backend``
     - Partial sums from the array, one hypothesis a cycle
   * - ``buf_free``
     - out
     - logic [1:0]
     - Bit b is high while partial-sum buffer b holds nothing still to be read
   * - ``passes``
     - in
     - ``kg_stream_if.sink`` of ``acq_pass_t``
     - Finished passes, in the order the array wrote them
   * - ``peaks``
     - out
     - ``kg_stream_if.source`` of ``acq_peaks_t``
     - One result per job, Doppler relative to the job centre

Partial-sum buffers
~~~~~~~~~~~~~~~~~~~

Each buffer is its own one-port RAM, so the array can write one buffer while
the back end reads the other. The macros have no write mask, so the back end
gathers eight consecutive hypotheses of one millisecond into a row and writes
the row when the eighth arrives. Row ``ms·(H/8) + h/8`` of a buffer holds
hypotheses 8·(h/8) to 8·(h/8)+7 of millisecond ``ms``, each as I and Q of
``PSUM_W`` bits. A buffer has 10·H/8 rows.

``buf_free[b]`` falls in the cycle after the first partial is written to
buffer b. It rises once the back end has fed the last hypothesis of the pass
in that buffer to the FFT, 32·H + 1 cycles after it took the pass. Note that the flag is still high between the moment
you pick a buffer for a pass and its first write, so the array must remember
its own choice. A pass on the ``passes`` stream must name a buffer that has
been written (``buf_free`` low for it), and the array must never write the
buffer being read. The checker asserts both.

Each buffer drives its macro pins (enable, write enable and address) straight from registers,
because one address net reaches all 45 macros of the buffer (9 in the layout build). The row is written in the cycle after
its eighth hypothesis arrives, and a read gives its row two cycles after the request.

``passes.ready`` is high only while the back end is idle, out of reset and
not holding a result. It takes a pass, reads its buffer for 32·H cycles,
frees the buffer and drains its pipeline before it takes the next one.

FFT
~~~

For every hypothesis the back end feeds the FFT 16 points, the ten partials
p[0] to p[9] followed by six zeros, and then the same 16 points again with
every partial after the code epoch negated. The epoch sample is
k_e = (40,920 − q) mod 40,920 for code phase q. A partial is negated when most
of it lies after the epoch, so the partials m > ⌊(k_e − 2,046)/4,092⌋ are
negated. When k_e is below 2,046 the second run equals the first. The first run
reads the partials from the buffer and keeps them, so the second run does not
read the RAM again.

The partial that holds the epoch is split by the sign change and cannot be
corrected. Note that it must take the sign of its larger part. If it kept its
own sign whenever the epoch falls inside it, an epoch early in the partial would
leave nearly a whole partial of the wrong sign. With the signal half a fine bin
off a bin centre, that gives a second peak three fine bins away as strong as the
first, outside the exclusion zone of the tracker (``acq_backend_flip_early``).

The FFT is a radix-2 decimation-in-frequency pipeline with a single delay
feedback per stage (delays of 8, 4, 2 and 1 points). It takes one point per
cycle with no gaps inside a 16-point block, and it gives the bins in
bit-reversed order (0, 8, 4, 12, 2, 10, 6, 14, 1, 9, 5, 13, 3, 11, 7, 15).
Every value is a signed integer of ``PSUM_W`` + 4 bits, which holds the
largest possible sum of ten partials with no overflow, so no value is scaled
or saturated inside the FFT.

In stage s (s = 0, 1, 2) the difference output at position n of its half is
multiplied by W^(n·2^s), with W = exp(−j2π/16). Stages 0 and 1 rotate over
three pipeline cycles. The first scales both parts of the point by every
twiddle magnitude that the stage uses, the second picks and signs the four
products for position n, and the third adds them. Stage 2 only needs 1 and −j, and stage 3
needs no rotation. The twiddles are rounded to 2^14 as in the table, and
each rotated part is rounded as ⌊(x + 2^13) / 2^14⌋.

.. list-table::
   :header-rows: 1

   * - n
     - 0
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
   * - Real part of W^n
     - 16,384
     - 15,137
     - 11,585
     - 6,270
     - 0
     - −6,270
     - −11,585
     - −15,137
   * - Imaginary part of W^n
     - 0
     - −6,270
     - −11,585
     - −15,137
     - −16,384
     - −15,137
     - −11,585
     - −6,270

Power
~~~~~

The power of a bin is P = min(2^32 − 1, (X_re² + X_im²) >> ``power_shift``)
for each run, and the back end keeps the larger of the two runs. Bin b is the
fine bin f = b for b < 8 and f = b − 16 otherwise.

Noncoherent memory
~~~~~~~~~~~~~~~~~~

The noncoherent memory holds one row of 16 bin sums of 32 bits for each
hypothesis. For every hypothesis of a pass the back end reads the row while
the first FFT run goes by, adds the 16 powers of the second run with
saturation at 2^32 − 1, and writes the row back. On the first snapshot of a
tile the powers replace the row instead, so you never need to clear it.

A second one-port RAM keeps, for each hypothesis, the sum of bin f = −8 of the
last tile that finished. The tracker uses it to resolve the edge bin.

.. list-table::
   :header-rows: 1

   * - Memory
     - Words × bits
     - Count
     - Macros for H = 1,024 (H = 128)
   * - Partial-sum buffer
     - 10·H/8 × 16·``PSUM_W`` (1,280 × 304 for H = 1,024)
     - 2
     - 45 of 256x34 each (9 each)
   * - Noncoherent sums
     - H × 512
     - 1
     - 8 of 256x256 (8 of 128x64)
   * - Edge bins of the previous tile
     - H × 32
     - 1
     - 4 of 256x32 (flops)

Peak tracker
~~~~~~~~~~~~

On the last snapshot of a tile every final sum S is offered to the tracker,
hypotheses in increasing order and bins in the FFT order above. A candidate
has its power S, its code phase q = base + h, its tile k (the coarse bin) and
its Doppler d = 16k + f in fine bins. Candidates with q ≥ 40,920 are surplus
cells of the last code block. They are dropped before any rule below, and
they count neither in the peaks nor in the noise mean.

A candidate c and an entry e are near when both of the following hold:

* The circular code distance, the smaller of the code phase difference and
  40,920 minus it, is at most 4 quarter chips.
* The Doppler difference, taken without sign, is at most 2, or lies from 14 to 18
  (the alias across a coarse-bin edge). A candidate or entry from bin f = −8
  is tried at both of its frequencies, 16k − 8 and 16k + 8.

The candidate beats an entry when its power is greater, or when the powers
are equal and its tile k is greater. The four entries are kept in order,
strongest first. For each candidate the tracker does the following in one
cycle:

#. An entry from bin f = −8 of tile k takes the candidate power as its upper
   neighbour when the candidate is from bin f = −8 of tile k + 1 at the same
   code phase.
#. If the candidate is near an entry that it does not beat, it is dropped.
#. Otherwise every entry near the candidate is removed, and the candidate is
   inserted before the first remaining entry it beats, or into the first
   empty place. An entry pushed past the fourth place is dropped.

An entry from bin f = −8 carries a lower neighbour too, which is the same
bin and code phase in tile k − 1 of the same code block when that tile was
searched (0 otherwise). The upper neighbour is 0 until tile k + 1 supplies it.
When the result is formed, such an entry is reported at d = 16k + 8 when its
upper neighbour is greater than its lower neighbour, and at d = 16k − 8
otherwise. A peak on a coarse-bin edge is seen at f = −8 in both tiles next to
the edge, with nearly equal power, so the rule picks the edge that the
stronger neighbouring tile shares. With a single coarse bin the lower edge is
reported.

Noise mean and ratio tests
~~~~~~~~~~~~~~~~~~~~~~~~~~

The tracker adds every unmasked final sum of the job into a 56-bit sum and
counts them. At the end of the job a restoring shift-and-subtract divider
gives mean = ⌊sum / count⌋ in 56 cycles (0 when the count is 0). With peak1
and peak2 the powers of entries 0 and 1 (0 when empty) and the thresholds t1
and t2 of the last pass in unsigned 8.8 format, the job passes when
peak1·256 ≥ t1·mean and peak1·256 ≥ t2·peak2. The product t1·mean is built up
by shift and add from the last 32 quotient bits as the divider gives them, and
t2·peak2 is formed from two 16 × 16 multiplies.

Result
~~~~~~

.. list-table::
   :header-rows: 1

   * - Field
     - Content
   * - ``peaks[0]`` to ``peaks[3]``
     - Power, code phase q and Doppler d relative to the job centre in fine
       bins, strongest first. An entry never filled is all zero
   * - ``noise_mean``
     - Mean of every unmasked final sum of the job
   * - ``pass``
     - Both ratio tests met

Note that the exclusion zone is only two fine bins wide, while ten partials
zero-padded to 16 points leave sidelobes of a strong peak three or more bins
away. These sidelobes become entries of their own at the same code phase. The
run with the negated partials makes them stronger, because its spectrum is
spread when the signal has no sign change. Over all epoch positions and
Doppler offsets the strongest such sidelobe is 9.4 dB below the peak (12.2 dB
with the first run alone). When the signal does change sign, the split partial
raises the sidelobes further. The worst case is an epoch in the middle of a
partial with the signal half a fine bin off a bin centre, where the sidelobe is
7.9 dB below the peak and the peak is 2.5 dB below that of an unbroken 10 ms
integration on a bin centre. So for one strong signal without noise,
peak1/peak2 can be as low as 6.1. Keep t2 below that (0x0600 in 8.8 format)
when you search for a single signal.

Reset
~~~~~

A reset drops the pass in progress and any result not yet taken. Both
``buf_free`` bits are high and ``passes.ready`` is high in the first cycle
after the reset ends, and the next pass must start a job (first tile and first
snapshot). The memories are not cleared, because nothing is read from them
before it is written again.

Timing
~~~~~~

.. list-table::
   :header-rows: 1

   * - Step
     - Cycles
   * - Pass accepted to its buffer freed
     - 32·H + 1
   * - Pass accepted to the next pass taken
     - 32·H + 39
   * - Last pass accepted to ``peaks.valid``
     - 32·H + 98

Verification
~~~~~~~~~~~~

The unit testbench (``dv/unit/acq_backend``) plays the array. It writes
partials made from noise and modelled signals, honours ``buf_free``, and
compares every bin power, every final sum and every result with a model
written from this section. The model computes the FFT as stated above, so
powers and results must match exactly. Every power is also compared with a
floating-point DFT of the same partials, within the error that the twiddle
rounding allows. Every test also checks that each pass frees its buffer
within 90% of a pass time (36,828 cycles) after it is taken.

.. list-table::
   :header-rows: 1

   * - Test
     - Case
   * - ``acq_backend_plain``
     - One peak on a fine bin
   * - ``acq_backend_flip``
     - Sign flip at the code epoch, the second run wins and the peak does not
       split
   * - ``acq_backend_flip_early``
     - Sign flip 61 samples into partial 4 with the signal between two fine
       bins, the runner-up at least eight times weaker than the peak
   * - ``acq_backend_offset``
     - Doppler 30 Hz off a fine bin
   * - ``acq_backend_edge``
     - Peaks on both edges of the centre tile, each seen in two tiles
   * - ``acq_backend_wrap``
     - Peaks at code phase 20 and across 40,919 and 0, blocks wrapping
   * - ``acq_backend_surplus``
     - Loud surplus cells in the last code block
   * - ``acq_backend_four``
     - Four peaks in order and a fifth signal merged into the first
   * - ``acq_backend_absent``
     - Noise alone fails the ratio tests
   * - ``acq_backend_buffers``
     - Two passes queued, buffer reuse, a stalled result
   * - ``acq_backend_reset``
     - Reset while the FFT runs and the array writes, then a whole job at
       once
   * - ``acq_backend_tie``
     - Two tiles of equal power merged as aliases, the higher tile labels
       the peak

Each test was run with seed amber in the survey and lite builds, under the
team simulator (started from random register values) and under Verilator.
The layout build (H = 128) was run by hand under the team simulator only.
For ``acq_backend_flip_early``, which came later, the table gives only its
simulator runs with seed amber.

.. list-table::
   :header-rows: 1

   * - Test
     - Survey, simulator
     - Survey, Verilator
     - Lite, simulator
     - Lite, Verilator
     - Layout build, simulator
   * - ``acq_backend_plain``
     - pass
     - pass
     - pass
     - pass
     - pass
   * - ``acq_backend_flip``
     - pass
     - pass
     - pass
     - pass
     - pass
   * - ``acq_backend_flip_early``
     - pass
     - not run
     - pass
     - not run
     - not run
   * - ``acq_backend_offset``
     - pass
     - pass
     - pass
     - pass
     - pass
   * - ``acq_backend_edge``
     - pass
     - pass
     - pass
     - pass
     - pass
   * - ``acq_backend_wrap``
     - pass
     - pass
     - pass
     - pass
     - pass
   * - ``acq_backend_surplus``
     - pass
     - pass
     - pass
     - pass
     - pass
   * - ``acq_backend_four``
     - pass
     - pass
     - pass
     - pass
     - pass
   * - ``acq_backend_absent``
     - pass
     - pass
     - pass
     - pass
     - pass
   * - ``acq_backend_buffers``
     - pass
     - pass
     - pass
     - pass
     - pass
   * - ``acq_backend_reset``
     - pass
     - pass
     - pass
     - pass
     - pass
   * - ``acq_backend_tie``
     - pass
     - pass
     - pass
     - pass
     - pass

A synthesis of the back end alone in the layout build met the 3,055 ps clock
at the slow corner by the synthesis estimate, with about 34,000 cells. The
full-size back end was not synthesized, no layout was run, and no coverage was
measured.
