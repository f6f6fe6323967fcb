Sample front end
================

The sample front end (``kg_sample_front``) takes the quantized samples of
each antenna on that antenna's own sample clock and delivers them to the core
clock domain as one sample slot per receiver sample. It contains one
``kg_frontend`` per antenna and the slot timer. Each ``kg_frontend`` holds an
asynchronous FIFO (``kg_async_fifo``) from the sample clock into the core
clock, followed in core order by DC removal, the lite fs/4 mix, AGC
statistics with the gain loop, pulse blanking, the adaptive notch filters
with their requantizer, and the decimator for acquisition. The slot timer paces the slots from antenna 0, pops every
antenna once per slot, counts the receiver sample number ``n`` and pairs
antenna 1 with antenna 0.

Every output, ``ant_gain`` included, is driven from a core-clock register.
The sample clocks are assumed frequency-locked to the core clock with unknown
phase, at exactly ``CYCLES_PER_SAMPLE`` core cycles per sample.

Ports
-----

========================  ===========  =============================================
Port                      Direction    Meaning
========================  ===========  =============================================
``clk``, ``rst_n``        in           Core clock and its synchronous reset
``ant_clk[a]``            in           Sample clock of antenna ``a``
``ant_rst_n[a]``          in           Reset of antenna ``a``, synchronous to ``ant_clk[a]``
``ant_sample[a]``         in           Raw sample code, taken on every rising edge of ``ant_clk[a]`` while ``ant_rst_n[a]`` is high
``ant_gain[a]``           out          6-bit gain to the RF front end (core clock)
``slot``                  source       Sample slot bus (``kg_slot_if``)
``raw``                   source       Raw tap (``kg_raw_if``)
``decim``                 source       Decimated stream (``kg_decim_if``)
``fe_cfg[a]``             in           Configuration per antenna (``fe_cfg_t``)
``fe_status[a]``          out          Status per antenna (``fe_status_t``)
``notch_cfg[a]``          in           Notch settings per antenna (``notch_cfg_t``)
``notch_status[a]``       out          Notch status per antenna (``notch_status_t``)
``notch``                 source       Notch events (``kg_notch_if``)
``time_status``           out          Sample time (``time_status_t``)
``sample_error_event``    out          One-cycle pulse per overflow or underrun
``realign_event``         out          One-cycle pulse per realignment
========================  ===========  =============================================

Input formats
-------------

========  ==================  ===============================================
Build     ``RAW_SAMPLE_W``    Code and value
========  ==================  ===============================================
survey    8                   ``{I[3:0], Q[3:0]}``. Each 4-bit two's-complement
                              code ``c`` stands for the odd level ``2c+1``, so
                              each rail takes the values -15, -13, ..., +15.
lite      2                   ``{sign, magnitude}``. The value is
                              ``(sign ? -1 : +1) * (magnitude ? 3 : 1)``, a
                              real IF centred at fs/4.
========  ==================  ===============================================

Sample FIFO
-----------

Each antenna has an asynchronous FIFO of 8 entries of ``RAW_SAMPLE_W`` bits
with Gray-coded pointers, which cross the domains through two-flop
synchronizers. The FIFO storage is written on the sample clock and read on the
core clock, and the level seen by the core lags the writes by two or three
core cycles. A sample that arrives while the FIFO is full is dropped and
counted in ``overflow_count``. The FIFO output codes are the raw samples of
the raw tap.

The FIFO is the common wrapper ``kg_async_fifo``. Its flush handshake is
described under Resets.

==================  ============================================================
Parameter           Meaning
==================  ============================================================
``WIDTH``           Data bits
``DEPTH``           Entries, a power of two, at least 4
``RD_EDGES_MIN``    Fewest rising edges of ``rd_clk`` in one ``wr_clk`` period
``RD_EDGES_MAX``    Most rising edges of ``rd_clk`` in one ``wr_clk`` period
==================  ============================================================

``kg_frontend`` sets the edge counts to ``CYCLES_PER_SAMPLE`` minus and plus a
quarter of it (6 and 10 in survey, 15 and 25 in lite), which leaves room for a
quarter of a sample period of jitter on the locked sample clock.

=================  =========  =================================================
Port               Direction  Meaning
=================  =========  =================================================
``wr_clk``         in         Write clock
``wr_rst_n``       in         Write-side reset, synchronous to ``wr_clk``
``wr_valid``       in         Write ``wr_data`` on this edge
``wr_data``        in         Data, ``WIDTH`` bits
``rd_clk``         in         Read clock
``rd_rst_n``       in         Read-side reset, synchronous to ``rd_clk``
``rd_flush``       in         Raise a read-side flush request, held while high
``rd_pop``         in         Pop the head; only allowed while ``rd_level`` is
                              not zero
``rd_data``        out        Head of the FIFO
``rd_level``       out        Entries seen by the read side, zero while busy
``rd_busy``        out        The read side is in a flush handshake
``rd_peer_flush``  out        The write side's flush request, as seen by the
                              read side
``rd_overflow``    out        One-cycle pulse on the read clock per sample
                              dropped at a full FIFO
=================  =========  =================================================

Slot timing
-----------

A slot starts when antenna 0's FIFO holds a sample, as seen through the
synchronizers, and at least ``CYCLES_PER_SAMPLE`` core cycles (8 survey, 20
lite) have passed since the previous slot start. Consecutive ``slot_start``
pulses are therefore at least ``CYCLES_PER_SAMPLE`` cycles apart, and exactly
that far apart while antenna 0 keeps its FIFO supplied. Each slot pops one
sample from every antenna and carries the receiver sample number ``n``. The
first slot after a core reset has ``n = 0``, and every slot adds one.

==================  =========================================================
Signal              Behaviour
==================  =========================================================
``slot_start``      One-cycle pulse in cycle 0 of the slot
``sample_n``        ``n`` of the slot, stable from ``slot_start`` until the
                    next ``slot_start``
``sample[a]``       Processed complex sample of antenna ``a`` (``SAMPLE_W`` =
                    6 bits per rail, two's complement), stable like
                    ``sample_n``
``cycle``           0 in the ``slot_start`` cycle, then +1 per core cycle,
                    saturating at 31. It reads 31 after a core reset until
                    the first slot.
``notch_flag[a]``   Notch flag of antenna ``a`` for the slot's sample, stable
                    like ``sample_n``
``raw.valid``       Pulses in the ``slot_start`` cycle, with the FIFO output
                    codes of every antenna and ``raw.sample_n`` = ``n``
``decim.valid``     Pulses 2 cycles after the ``slot_start`` of every slot
                    with ``n mod DECIMATION = DECIMATION - 1``, with
                    ``decim.sample_n`` = that ``n``
==================  =========================================================

The processed sample of a slot enters the slot bus ``5 + NOTCH_LATENCY`` core
cycles after the slot timer pops it from the FIFO, which is 9 cycles in survey
and 11 in lite. The raw tap code, ``n`` and the decimator phase travel with the
sample, so the relations in the table hold unchanged. After a core reset ``slot.sample_n`` reads
0 and ``slot.sample`` reads zero until the first slot.

``time_status.sample_n`` equals ``slot.sample_n``. ``time_status.running``
is set by each slot start and cleared while antenna 0's FIFO is in a flush
handshake, so it reads 0 from a core or antenna 0 reset until the first slot
that follows.

Antenna pairing
---------------

This section applies to the survey build. Antenna 1 is unpaired after a core
reset and after every flush of its FIFO. While it is unpaired, its slot
sample is zero and its FIFO is not popped. At a slot start where antenna 1's
FIFO holds at least two samples, antenna 1 becomes paired and is popped in
that slot and in every later slot. A paired antenna 1 whose FIFO is empty at
a slot start gives a zero sample, and ``underrun_count`` of antenna 1 is
incremented. ``fe_status[1].paired`` shows the pairing state.
``fe_status[0].paired`` equals ``time_status.running``.

A zero sample is zero on both rails of the slot bus and enters the decimator
as zero. It leaves the DC estimates unchanged, is not counted by the AGC
statistics and is never blanked. Its raw tap code is all zeros, which is also
a valid survey code, so use ``underrun_count`` and ``paired`` to tell the two
apart.

Resets
------

Each domain has its own synchronous reset. A reset of one side of a FIFO, or a
read-side flush, raises a flush request on that side. The other side, once it
sees the request through its synchronizer, sets its own pointer to zero and
acknowledges by sending the request back as its synchronizer shows it. The
request drops when the acknowledgment is seen, and the handshake ends when the
acknowledgment is seen low. While a side has a flush pending or requested,
sees a request from the other side, or sees its own request acknowledged, it
holds its pointer at zero and neither writes nor reads. Samples that arrive
during the handshake are discarded and are not counted as overflows.

A reset clears every handshake register and synchronizer of its side and sets
the side's request, so even a one-cycle reset completes a whole handshake, in
whatever cycle it comes. The side then settles before it takes an
acknowledgment, because until then the other side may still echo a request
from before the reset. The settling time counts the side's own clock cycles
from the last cycle of the reset:

=============  ==========================================================
Side           Settling time
=============  ==========================================================
Write          3 cycles, or 4 when ``RD_EDGES_MIN`` is 1
Read           ``4 * RD_EDGES_MAX`` cycles (40 in survey, 100 in lite)
=============  ==========================================================

The write time covers the two stages of the other side's synchronizer and the
two of its own, so an acknowledgment taken after it comes from a sample of the
request taken after the reset. The read time holds four ``wr_clk`` edges.
After a read reset, a late synchronizer bit or a write reset can leave an echo
of the old request on its way to the read side for up to three ``wr_clk``
periods, and the fourth edge keeps the time valid for any ``RD_EDGES_MIN`` of
2 or more. The times hold only while ``rd_clk`` rises between ``RD_EDGES_MIN``
and ``RD_EDGES_MAX`` times in every ``wr_clk`` period of a handshake. The
sample clocks are frequency-locked to the core clock, so this holds, and
``kg_async_fifo_chk`` asserts it (``a_clock_ratio``) in every write period
in which the write side is busy and whose two edges find ``wr_rst_n`` high. It
also asserts that the read side settles only after four ``wr_clk`` edges since
its reset (``a_rd_settle_writes``), with two exceptions. The read side may
settle earlier while the write side was in reset at its last ``wr_clk`` edge,
because that side has cleared its synchronizer and its own request keeps the
read side busy. It may also settle earlier when ``wr_clk`` was stopped as the
read reset ended, with the write side idle or in reset, because no old echo is
then on its way, however soon the clock restarts. A stop is a ``wr_clk``
period longer than ``RD_EDGES_MAX`` read clock edges.
A sample clock may stop while its FIFO is idle or its write side is held in
reset. The survey build may leave antenna 1 unused with ``ant1_rst_n`` held
low, and its clock may then stop at any point of that reset. Note that
antenna 1's FIFO is also flushed while antenna 0's core side is in a
handshake, so hold ``ant1_rst_n`` low whenever antenna 1's clock may stop
without notice. A core reset during the stop keeps the core side busy until
the clock runs again, and the restart bounds below then count from the first
``wr_clk`` edge after the restart.

A side clears its pointer one clock edge after its request or flush flag
rises, so the first cycle of a reset leaves the pointer as it was, and a
sample offered in a reset cycle is never written. The clear is not a Gray step
and crosses in the same synchronizer word as the request, so the other side
sees the request no later than the cleared pointer. The write side is busy
from the edge at which it sees either the read side's request or its flush
flag, because the two rise together but can be captured on different edges.
This holds while the bits of each synchronizer word arrive within one core
clock period of each other, which is why each crossing path is
bounded to one core period.

A write reset drops the write side's acknowledgment on the same edge that
raises its request, and the read side can capture the two bits on different
edges. The read side therefore stays busy for one more cycle after it sees the
acknowledgment low, so that it never reads the write pointer from before the
reset.

A read-side flush that comes while the request is up is merged into it, and
the request is held while ``rd_flush`` stays high. A flush that comes after the
request has dropped stays pending until the acknowledgment is seen low while
no write request is seen. A write reset clears the acknowledgment for a few
cycles, and its synchronizer may then still echo the old request, so a low
acknowledgment seen beside a write request does not end the old handshake. This
way an old acknowledgment never answers a new request. At power-up, both resets
must be held until each side has seen at least one clock edge.

With the clocks at their nominal ratio, the write side accepts samples again
within 10 sample-clock cycles after the reset of either side is released, or
within 12 when the reset comes in the last cycles of an earlier handshake, and
the first sample it accepts is the first one delivered afterwards. No sample
taken before or during a reset is delivered after its flush has started. The
interface document gives when the flush starts (Clocks and resets).

================  ===========================================================
Reset             Effect
================  ===========================================================
Core              Resets every core register, including counts and the
                  sample number, and flushes every FIFO. Antenna 1 becomes
                  unpaired. No realignment is reported.
Antenna 0         Flushes antenna 0's FIFO. Slots stop, so sample time
                  stops, until samples return after the handshake. While
                  antenna 0's core side is in the handshake, antenna 1's FIFO
                  is held in a flush as well, and antenna 1 then pairs again
                  as above.
Antenna 1         Flushes antenna 1's FIFO. Antenna 1 becomes unpaired and
                  pairs again as above. Time keeps running.
================  ===========================================================

Realignment
-----------

A sample-domain reset can change the offset between the sample stream and
``n``, or between the antennas, so each re-pairing after one is reported. The
``realign_count`` of antenna 0 is incremented at the first slot after an
antenna 0 flush. The ``realign_count`` of antenna 1 is incremented at the slot
where antenna 1 pairs again after a flush caused by a reset of antenna 0 or
antenna 1. A flush caused by a core reset is not a realignment, and neither is
the first start of an antenna after a core reset, because an antenna counts
realignments only once it has delivered a sample since the core reset.
``realign_event`` pulses in the ``slot_start`` cycle of every slot in which at
least one ``realign_count`` is incremented.

Sample errors
-------------

``overflow_count`` and ``underrun_count`` are sticky until a core reset and
saturate at 65,535. ``sample_error_event`` pulses for one cycle in every cycle
in which an overflow or underrun of any antenna is counted, saturated counts
included. An overflow is counted in the core domain a few core cycles after
the drop.

Processing chain
----------------

Each slot's sample passes through the stages below in order. All arithmetic
is integer, and ``>>>`` is an arithmetic shift right (floor).

Decode
~~~~~~

The survey build decodes each rail to ``x = 2c + 1``. The lite build decodes
the real value ``v`` onto the I rail, with the Q rail zero, and mixes it only
after DC removal, so that the DC removal takes out the ADC's offset.

DC removal
~~~~~~~~~~

Each rail keeps a signed estimate ``d`` in units of 2^-16 (24 bits). For a
present sample with input ``x``, the output and the next estimate are::

    y = sat31(x - ((d + 2^15) >>> 16))
    d = d + (((x << 16) - d) >>> dc_shift)

where ``sat31`` clips to -31..+31. The output uses the estimate from earlier
samples only. While ``dc_enable`` is 0, ``y = x`` and ``d`` is cleared to 0.
A core reset clears ``d``. ``fe_status.dc_i`` and ``dc_q`` are ``d >>> 8``,
in units of 1/256 level. In the lite build the estimate runs on the real
value, and ``dc_q`` reads 0.

Mix
~~~

The lite build mixes the DC-removed real value ``v`` (the I rail) to complex
baseband with the phase ``m = n mod 4`` of the slot:

=====  ==============
``m``  ``(I, Q)``
=====  ==============
0      ``(v, 0)``
1      ``(0, -v)``
2      ``(-v, 0)``
3      ``(0, v)``
=====  ==============

AGC
~~~

The statistics use the DC-removed sample, before the blanker, so a burst of
blanked samples still lowers the gain. A present sample is high when ``|I| >=
agc_level`` or ``|Q| >= agc_level``. A window is ``2^agc_window_log2``
present samples. At the last sample of a window, ``agc_high_count`` takes the
number of high samples in that window and both window counters restart. If
``agc_window_log2`` is lowered below the current position, the window closes
at the next sample.

At the end of each window, if ``agc_enable`` is 1 and ``gain_override`` is 0,
the gain register steps by one code toward the target occupancy, saturating
at 0 and 63:

=================================  ============
Condition                          Gain
=================================  ============
``agc_high_count > agc_target``    minus 1
``agc_high_count < agc_target``    plus 1
equal                              unchanged
=================================  ============

A higher gain code means a higher front-end gain. The gain register resets to
32 and is held while the loop is disabled. ``ant_gain`` is ``gain_value``
while ``gain_override`` is 1 and the gain register otherwise, and
``fe_status.gain`` shows the same value. A step from a window that closes at
the sample of one slot is on ``ant_gain`` by the next ``slot_start``, and a
change of ``gain_override`` or ``gain_value`` reaches ``ant_gain`` one cycle
later.

Pulse blanking
~~~~~~~~~~~~~~

When ``blank_enable`` is 1, a present sample with ``|I| > blank_threshold`` or
``|Q| > blank_threshold`` is replaced by zero on both rails and counted in
``blank_count``. The blanker output goes through the notch to the slot sample
and the decimator input. Each antenna has its own enable, threshold and count.

You can change ``blank_enable`` and ``blank_threshold`` while samples flow.
The blanker copies both fields from ``fe_cfg[a]`` in the cycle of every
``slot_start``, and the copy applies to the samples after that slot. So the
values in force in the ``slot_start`` cycle of sample n decide samples n + 1
and later, and a change never splits a sample or its count. Before the first
``slot_start`` after a core reset the blanker follows the register directly.

Adaptive notch
~~~~~~~~~~~~~~

The blanker output passes through the antenna's notch cascade and its
requantizer, which the document *Adaptive notch filters* describes. While no
unit of the antenna notches, which includes every unit in mode off (the reset
default), the notch passes the blanker's sample bit for bit and only adds
``NOTCH_LATENCY`` cycles. A blanked sample and a zero sample of an unpaired or
underrun antenna 1 enter the notch as held samples.

Decimator
~~~~~~~~~

The decimator is a real-coefficient polyphase FIR applied to each rail, with
``N = 6 * DECIMATION`` taps ``h[0..N-1]``. At every slot with ``n mod
DECIMATION = DECIMATION - 1`` it produces, from the notch outputs ``b``::

    y(n) = sum over t = 0..N-1 of h[t] * b(n - t)

Samples before the first slot after a core reset count as zero. A
sample-domain reset does not clear the filter, so the outputs around a realignment
mix samples from both sides of it. Each rail of ``y`` is quantized to a 2-bit
two's-complement code ``c`` that stands for the level ``2c + 1``, like the
survey input:

=====================  ======  =======
Condition              ``c``   Level
=====================  ======  =======
``y >= T``             1       +3
``0 <= y < T``         0       +1
``-T <= y < 0``        -1      -1
``y < -T``             -2      -3
=====================  ======  =======

=====================================  ===========  ==========
Quantity                               survey       lite
=====================================  ===========  ==========
Decimation                             10           4
Taps ``N``                             60           24
Threshold ``T``                        9,216        1,312
Sum of taps (DC gain)                  5,782        2,358
Group delay (input samples)            29.5         11.5
=====================================  ===========  ==========

The taps are symmetric, so the group delay is exactly ``(N - 1) / 2`` input
samples. A decimated sample with ``decim.sample_n = n`` represents the input
at ``n - 29.5`` (survey) or ``n - 11.5`` (lite). The thresholds suit an input
noise of about 6 levels RMS per rail in survey and a lite input whose
magnitude bit is set on about a third of the samples.

Survey taps, ``h[0]`` to ``h[59]``::

    2, 3, 4, 4, 3, 1, -2, -7, -14, -21, -29, -38, -44, -48, -48, -43, -31,
    -12, 16, 51, 94, 143, 197, 252, 307, 359, 404, 441, 467, 480, 480, 467,
    441, 404, 359, 307, 252, 197, 143, 94, 51, 16, -12, -31, -43, -48, -48,
    -44, -38, -29, -21, -14, -7, -2, 1, 3, 4, 4, 3, 2

Lite taps, ``h[0]`` to ``h[23]``::

    2, 3, -1, -14, -34, -48, -35, 24, 132, 270, 400, 480, 480, 400, 270, 132,
    24, -35, -48, -34, -14, -1, 3, 2

The taps are a Kaiser-windowed sinc (beta 5, cutoff 1.7 MHz) scaled to a peak
of 480 and rounded. The table is generated by
``rtl/frontend/kg_fe_decim_taps_gen.py``.

Configuration
-------------

``fe_cfg[a]`` applies to antenna ``a`` and takes effect from the next sample,
except the blanking fields, which follow the ``slot_start`` rule under Pulse
blanking.

=====================  ======  ==============================================
Field                  Bits    Meaning
=====================  ======  ==============================================
``dc_enable``          1       Enable DC removal
``dc_shift``           4       Leak shift of the DC estimate
``blank_enable``       1       Enable pulse blanking
``blank_threshold``    6       Blanking magnitude threshold (unsigned)
``agc_enable``         1       Enable the gain loop
``agc_window_log2``    5       Statistics window is 2^value samples
``agc_level``          6       Magnitude at or above which a sample is high
``agc_target``         16      Target high count per window
``gain_override``      1       Drive ``gain_value`` on ``ant_gain``
``gain_value``         6       Host gain
=====================  ======  ==============================================

Status
------

Every count saturates at its maximum and is cleared by a core reset only.

=====================  ======  ==============================================
Field                  Bits    Meaning
=====================  ======  ==============================================
``overflow_count``     16      Samples dropped at a full FIFO
``underrun_count``     16      Slots with a paired but empty antenna 1 FIFO
``realign_count``      16      Realignments of this antenna
``blank_count``        32      Blanked samples
``agc_high_count``     32      High count of the last complete window
``gain``               6       Value driven on ``ant_gain``
``dc_i``, ``dc_q``     16      DC estimates, signed, 1/256 level
``paired``             1       Antenna 1 pairing state, or time running for
                               antenna 0
=====================  ======  ==============================================

Blanking verification
---------------------

The ``fe_blank_runtime`` test runs pulsed interference into every antenna
and lowers, raises and switches off each antenna's blanking on a random cycle
of a slot, at different times per antenna. The front-end reference model
applies the ``slot_start`` rule above, and every slot sample and every
``blank_count`` is compared with it. The test also checks that each
antenna's count grows more under its low threshold than under its high one and
by less than a quarter of that while blanking is off. It passes in both builds under both
simulators with seeds ``amber`` and ``birch``, as do the other front-end tests
with the rule in their model. ``kg_frontend_blank_chk`` asserts that the
settings move only at a slot start and that the count steps by at most one,
with a sample.
