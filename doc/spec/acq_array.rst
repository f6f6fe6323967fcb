Search array
------------

The search array (``kg_acq_array``) correlates one snapshot against H
consecutive quarter-chip code phases at one coarse Doppler bin, which is one
search pass. H is ``NUM_HYPOTHESES`` of the build (1,024 in survey and lite,
128 in the reduced layout build). The array reads one snapshot sample per
cycle, wipes the coarse carrier, and broadcasts the wiped sample through a
registered fan-out tree to H cells. A replica generator with its own code NCO
feeds a delay line of one stage per cell, so that cell h sees the replica h
samples later than cell 0. Each cell adds or subtracts the wiped sample by its
replica sign. Every 4,092 samples the cells copy their sums into a chain of
shadow registers and restart in the same cycle. The chain then shifts one
hypothesis per cycle into the partial-sum port while accumulation goes on, so
the array never stops for readout.

You hand the array passes on ``passes``. It takes one when it is idle and a
partial-sum buffer is free, writes the ten partials of every hypothesis into
that buffer, and then hands the pass, with ``psum_buffer`` set, to the back end
on ``done``.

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
   * - ``passes``
     - in
     - ``kg_stream_if.sink`` of ``acq_pass_t``
     - Passes to run. The array ignores the ``psum_buffer`` it is given
   * - ``code_rd``
     - in and out
     - ``kg_code_rd_if.client``, one client
     - Replica reads of the 10,243-bit Legendre store through the code
       generator's arbiter
   * - ``snap``
     - in and out
     - ``kg_acq_snap_if.array``
     - Snapshot read: ``start`` with ``bank`` and ``snapshot``, then 40,920
       samples with ``valid``
   * - ``psum``
     - out
     - ``kg_acq_psum_if.array``
     - Partial-sum writes, one hypothesis per cycle
   * - ``buf_free``
     - in
     - logic [1:0]
     - Bit b is high when the back end has no unread data in buffer b
   * - ``done``
     - out
     - ``kg_stream_if.source`` of ``acq_pass_t``
     - Finished passes, in order, with ``psum_buffer`` set
   * - ``accumulating``
     - out
     - logic
     - High in each cycle in which a snapshot sample reaches the cells

The array uses these fields of ``acq_pass_t``: ``bank``, ``snapshot``,
``block``, ``carr_rate``, ``code_rate`` and ``pilot_code``. The other fields
are passed through to ``done`` unchanged. ``block`` must be below
``ACQ_BLOCKS``, and ``base_phase`` is not read (the array forms block × H
itself).

Pass sequence
~~~~~~~~~~~~~

``passes.ready`` is high when the array is idle and some buffer b has
``buf_free[b]`` high and is not claimed by the array. A buffer is claimed from
the pass's acceptance until its pass is taken from ``done``. When both buffers
are usable the array takes the one it did not take last. ``passes.ready`` is
low during reset.

After acceptance the array does the following:

1. It sets up the replica generator (two cycles) and restarts its chip
   buffers.
2. It waits until both chip buffers hold 16 values or more.
3. It runs H − 1 pre-roll steps of the replica into the delay line, one per
   cycle.
4. It pulses ``snap.start`` for one cycle with ``bank`` and ``snapshot`` of
   the pass.
5. It accumulates the 40,920 samples that the store returns. The store must
   deliver them in consecutive cycles.

The array is idle again in the cycle after the last sample arrives, so the
next pass can start while the last partials of the previous one are still
being read out. Steps 1 to 4 and the store latency are the pass-to-pass
overhead. With every lane client of the code read port requesting in seven of
eight cycles and a store latency of 1 to 12 cycles, the testbench measured
1,043 to 1,065 cycles for H = 1,024 (1,023 of them pre-roll, about 2.5% of a
pass) and 143 to 149 cycles for H = 128.

The back end must keep ``buf_free[b]`` low from the cycle after it takes a
pass of buffer b from ``done`` until it has read that buffer. The array never
starts a pass in a buffer whose bit is low.

Coarse carrier wipe
~~~~~~~~~~~~~~~~~~~

The wipe phase θ is zero at snapshot sample 0 of every pass and advances by
``carr_rate`` (2\ :sup:`-32` cycle per sample) after each sample. The table
index is k = θ[31:27], so the table has 32 entries. Each entry holds the
cosine and sine at the centre of its phase step, scaled by 8 and rounded, that
is c\ :sub:`k` = round(8 cos((2k + 1)π/32)) and
s\ :sub:`k` = round(8 sin((2k + 1)π/32)). The first quarter turn is:

.. list-table::
   :header-rows: 1

   * - k
     - 0
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
   * - c\ :sub:`k`
     - 8
     - 8
     - 7
     - 6
     - 5
     - 4
     - 2
     - 1
   * - s\ :sub:`k`
     - 1
     - 2
     - 4
     - 5
     - 6
     - 7
     - 8
     - 8

Every further quarter turn rotates the entries, so c\ :sub:`k+8` = −s\ :sub:`k`
and s\ :sub:`k+8` = c\ :sub:`k`.

A decimated sample code c (per rail) stands for the level 2c + 1, and the
wiped sample is w = x × (c\ :sub:`k` − j s\ :sub:`k`), that is
w\ :sub:`I` = x\ :sub:`I` c\ :sub:`k` + x\ :sub:`Q` s\ :sub:`k` and
w\ :sub:`Q` = x\ :sub:`Q` c\ :sub:`k` − x\ :sub:`I` s\ :sub:`k`. This is the
lane's sign convention, so a carrier above nominal is wiped by a positive
rate. Because the sum of the magnitudes of c\ :sub:`k` and s\ :sub:`k` is at most 11, each rail of w lies
within ±33 and is carried in ``WIPED_W`` = 7 bits. The table costs 0.02 dB of
correlation against an exact wipe.

The entry magnitude must stay nearly constant. A tile near 0 Hz turns through
only a few entries in each millisecond, so its gain follows the magnitude of
those entries, while a tile further out averages over the whole table. The
entries of this table lie within 0.5 dB of each other (7.81 to 8.25). A
signal near the edge between two tiles is seen by both with peaks that can be
less than 0.5 dB apart, so a larger spread can make the wrong tile win.

The stepped wipe also leaves images at (1 + 32n)f, the largest 29.8 dB below
the wanted term, and the rounding adds others at least 32.2 dB down. Every
wipe frequency is a multiple of 62.5 Hz, so some of them fold onto the
signal's own fine bin after the 16-point FFT. The eight-entry table used before
had images only 17 dB down and could move a peak by more than 2 dB.

Replica
~~~~~~~

For a pass of block b the generator starts at quarter-chip phase B = b × H,
with chip index n = ⌊B/4⌋ and a 32-bit fraction f = (B mod 4) × 2\ :sup:`30` + 2\ :sup:`29`,
which is the middle of the quarter chip.
Each step gives the replica sample r = C(n) × S(f), where C(n) is +1 for a
pilot primary code bit of 0 and −1 for a bit of 1, and S(f) is +1 when f[31]
is 0 and −1 otherwise (sine BOC(1,1)). The step then adds ``code_rate`` to f,
and a carry moves n on by one, from 10,229 to 0.

The fraction starts in the middle of the quarter chip, so the code Doppler of a pass (at most a
tenth of a quarter chip over a snapshot) never moves a chip boundary by a sample. Started on the
edge, a negative code Doppler would put every boundary one sample late, and the peak would appear
one cell above the true phase. Without code Doppler both starts give the same replica.

The generator reads the code as two streams of Legendre values, one per
pointer of the code, each with a 64-value buffer that asks for a word when it
holds 32 values or fewer. A read stops at the end of its word, at the end of
the store and at the end of the code period, where the pointer reloads to
p − 1 or (p − 1 + w) mod 10,243. This keeps both buffers above one value for
``code_rate`` up to 2\ :sup:`30` + 2\ :sup:`26`, even with seven clients on
the read port and three short reads in a row.

Cells and delay line
~~~~~~~~~~~~~~~~~~~~

The pre-roll puts replica samples 0 to H − 2 into the delay line. Snapshot
sample k then shifts in replica sample H − 1 + k, and cell h multiplies sample
k by replica sample h + k. So cell h tests code phase q = B + h, and with the
nominal rate (``code_rate`` = 2\ :sup:`30`) it sees phase B + h + k at sample
k. In the last block the cells with q ≥ 40,920 work on phases taken modulo
40,920 like the others, and the back end masks them.

Partial m (0 to 9) of cell h is the sum of w × r over samples 4,092m to
4,092m + 4,091. It is held in ``PSUM_W`` = 19 bits per rail, because the worst
case is 4,092 × 33 = 135,036.

Fan-out tree
~~~~~~~~~~~~

The sample, its flags and the delay-line shift reach the cells through a tree
of registers. Each leaf drives a group of 16 cells and each node drives four
nodes below it. The replica bit goes along a delay of the same depth to the
last cell. The copies carry the ``keep`` attribute so that synthesis does not
join them.

.. list-table::
   :header-rows: 1

   * - H
     - Leaves
     - Levels (nodes per level)
   * - 1,024
     - 64
     - 3 (4, 16, 64)
   * - 128
     - 8
     - 2 (2, 8)

Readout and timing
~~~~~~~~~~~~~~~~~~

The sample that closes partial m is copied into the shadow registers together
with its own contribution, and the next sample starts the next partial from
zero. The chain then shifts towards cell 0 once per cycle for H cycles, and
each value that leaves cell 0 is written to ``psum`` with ``hyp`` from 0 to
H − 1, the partial's ``ms`` and the pass's buffer. Writes of one partial come
in consecutive cycles, and the partials of a pass come in ms order.

Let t be the cycle in which the closing sample of a partial is on
``snap.sample`` with ``snap.valid`` high, and L the number of tree levels.

.. list-table::
   :header-rows: 1

   * - Event
     - Cycle
   * - The sample counts in ``accumulating``
     - t + 2
   * - Hypothesis h of the partial is written
     - t + L + 4 + h
   * - ``done.valid`` rises after the last partial of the pass
     - one cycle after the write of hypothesis H − 1 of ms 9

The finished passes wait in a two-entry queue, which cannot overflow because
at most two passes are claimed at a time.

Reset
~~~~~

A reset drops the pass in progress, its remaining writes and any pass waiting
on ``done``, and frees both claims. The array can take a pass in the first
cycle after the reset ends, and it then waits for the code generator to be
ready before it starts reading chips. The cell sums and shadow registers are
not reset, because every partial starts from zero and every shadow is loaded
before it is read.

Checks
~~~~~~

The bound checkers (``kg_acq_array_chk``, ``kg_acq_fetch_chk``) assert that
passes and finished passes hold until taken, that a pass is only taken into a
free buffer that the array has not claimed, that partials go only to a claimed
buffer and in hypothesis order, that samples arrive only while a pass runs,
that closing a partial and draining the chain never meet, that the done queue
has room, that code reads are held until granted and are all expected, and
that a chip buffer never runs dry or over.

Verification
~~~~~~~~~~~~

The unit testbench (``dv/unit/acq_array``) runs the array with a real code
generator whose lane clients request almost every cycle, a snapshot store model
with a random start latency and a back-end model that holds buffers busy until
a set time after it takes a pass. It compares partials with a model written
from this section: its own Legendre table, code NCO, wipe table and the
cell-to-phase rule. Every partial of every hypothesis of every pass is
compared. Every test also checks the readout latency, the ``done`` timing and
the ``accumulating`` count.

.. list-table::
   :header-rows: 1

   * - Test
     - Case
   * - ``acq_array_pass``
     - One pass at a random block, coarse bin and code
   * - ``acq_array_last_block``
     - The last block (surplus cells) with w = 5,121 and p = 10,243
   * - ``acq_array_doppler``
     - Two passes with code Doppler of +3,400 and −3,400 (2\ :sup:`-32` chip
       per sample)
   * - ``acq_array_back_to_back``
     - Two passes queued, measuring the gap between their sample streams
   * - ``acq_array_buffer_wait``
     - Both buffers busy (no pass taken), then one freed, then a pass that
       waits for a buffer still being read
   * - ``acq_array_reset``
     - Reset in the middle of a pass, and a pass offered in the first cycle
       after reset

Every test passes under the team simulator and Verilator in the survey, lite
and reduced builds with seed amber, and ``acq_array_doppler`` also with seed
elm. Run by hand, every test also passed in both simulators and all three
builds with seeds birch, cedar, dune, elm and fir. Gate-level simulation,
formal proofs and coverage have not been run for the array.

Synthesis of the array alone at the slow corner gave 256,000 cells (72,000 of
them registers) in the survey build and 32,000 cells in the reduced build.
Both meet the 3,055 ps clock by the synthesis estimate of the layout, with
about 110 ps and 240 ps to spare. The worst path runs from a leaf of the tree
through a cell adder into its shadow register. The array has not been placed
and routed.
