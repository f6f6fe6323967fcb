Adaptive notch filters
======================

Each antenna's front end (``kg_frontend``) holds a cascade of complex adaptive
notch sections between the pulse blanker and both of its outputs, the slot
sample and the decimator input, followed by an output requantizer. A section
removes one narrowband interferer. It is the first-order filter::

    H(z) = (1 - z0 z^-1) / (1 - ka z0 z^-1),    ka = 1 - 2^-a

an AR part that resonates at the zero ``z0`` followed by an MA part that removes
it. Both parts share the product ``p = z0 * xf[k-1]``. The zero adapts by
normalized LMS, so it moves to an interferer's frequency ``f = arg(z0) * fs /
2 pi`` and towards the unit circle. You read ``z0`` from the section's status.

The survey build has two sections per antenna, each free to settle on one
complex interferer. The lite build has four sections on its one antenna, used
in two pairs. After the fs/4 mix a real interferer at IF + d gives two equal
tones, at ``z0`` and at its image ``-conj(z0)``. The second section of a pair
therefore uses ``-conj(z0)`` of the first and does not adapt, so a pair is a
real second-order notch that removes one real interferer with its image. In
this document a *unit* is a section in survey and a pair in lite. Each antenna
has ``NOTCH_UNITS`` = 2 units, and settings, status, events and modes are per
unit.

The notch does not change the samples while no unit of an antenna notches.
Both outputs are then the blanker's samples bit for bit, as without the notch.
In the lite build the DC removal now comes before the fs/4 mix, so that the
ADC's offset is removed as DC (Processing chain).

Number formats
--------------

All arithmetic is integer. ``>>>`` is an arithmetic shift right, which rounds
towards minus infinity, and a product is exact. Each complex value has an ``i``
and a ``q`` rail.

=============  =====  =========  =============================================
Quantity       Bits   Fraction   Meaning
=============  =====  =========  =============================================
``x``, ``y``   10     2          Section input and output, -128 to +127.75
                                 levels. The first section's ``x`` is the
                                 blanker sample times 4.
``xf``         16     2          AR state, -8,192 to +8,191.75 levels
``p``          18     2          Shared product
``z0``         24     22         Zero, kept in the section, -2 to +2
``z``          16     14         Zero operand of every product, ``z0 >>> 8``
``g``          28     4          Update product
``P``          32     4          Power estimate of ``xf``
``D``          24     22         Pending update
=============  =====  =========  =============================================

``xf`` holds a clipped full-scale CW at the resonance with ``a`` = 8 and one bit
to spare. A clipped CW of the survey quantizer's full scale (15 levels per
rail) has a fundamental of 4/pi times 15, or 19.1 levels, and the AR part
raises it at most 2^a = 256 times, to 4,889, against a range of 8,192.

Section
-------

A section processes the samples of its antenna in order. Each sample is
*live* or *held*. A sample is held when the blanker zeroed it or when antenna
1 had no sample for the slot (Antenna pairing), and live otherwise. For sample
``k`` with zero operand ``z`` and last AR state ``xf[k-1]``::

    p.i   = (z.i * xf.i[k-1] - z.q * xf.q[k-1] + 2^13) >>> 14
    p.q   = (z.i * xf.q[k-1] + z.q * xf.i[k-1] + 2^13) >>> 14
    r     = (p + c) >>> a,   c = 2^a - 1 for an odd sample number n, else 0
    live: xf[k] = clip_xf(x[k] + p - r)
          y[k]  = sat_y(xf[k] - p)
    held: xf[k] = clip_xf(p)
          y[k]  = 0

Each rail is computed alone. ``clip_xf`` limits a rail to -32,768 ..
+32,767 (units of 2^-2), and ``sat_y`` to -511 .. +511, which is symmetric so
that saturation adds no bias. The leak ``r`` is ``2^-a p`` rounded down in
samples of even ``n`` and up in samples of odd ``n``, so its error averages
to zero and adds no DC to ``xf``. Rounding to nearest would instead leave the
leak at zero for small ``p``, and the zero would then wander in noise alone. In
the lite build the second section of a pair takes ``c`` for even ``n`` instead,
so that the pair's errors also cancel at fs/2. A held sample enters as the
prediction ``r``, so the resonance keeps its phase and amplitude across a blank
and the output is exactly zero. ``a`` is the unit's setting limited to 3 .. 8 (a value
below 3 acts as 3 and above 8 as 8).

The section's output is ``y[k]`` while the unit notches and ``x[k]``
otherwise. The AR state runs on ``x`` in every mode except off, whether or
not the unit notches, so a unit that starts to notch has its resonance ready.

A rail that ``clip_xf`` limits sets the unit's ``xf_limit`` status bit, which
stays set until a core reset. Each sample with a rail that ``sat_y`` limits
while the unit notches adds one to the unit's ``clip_count``. In the lite
build a sample in which either section of a pair limits adds one to the
pair's ``clip_count``, and a ``clip_xf`` limit in either section sets the
pair's ``xf_limit``.

Adaptation
~~~~~~~~~~

A unit adapts in the modes auto and forced. The second unit of an antenna in
auto adapts only while the first unit notches, because it would otherwise
settle on the same interferer as the first. For every sample that the first
unit does not notch, the second unit in auto acts exactly as in mode off (its
AR state, power estimate, pending update, engaged state and run count cleared,
its zero at the rest value), so it never stays engaged on a frozen zero. When the first unit lets go of an interferer while another
remains, the first unit settles on the one that remains and the second starts
again from rest. In forced the second unit always adapts. The second section
of a lite pair never adapts.

For a live sample ``k`` of an adapting section, the update and the power
estimate are::

    g.i  = y.i[k] * xf.i[k-1] + y.q[k] * xf.q[k-1]
    g.q  = y.q[k] * xf.i[k-1] - y.i[k] * xf.q[k-1]
    E    = index of the highest set bit of P, or 0 when P < 2
    s    = max(step_shift, a)
    D    = sat_d(((g << 22) + 2^(s+E-1)) >>> (s + E))       each rail
    P    = P + (((xf.i[k]^2 + xf.q[k]^2) - P) >>> 5)

``E`` and ``P`` on the right are the values before the sample's own update, so
``E`` is taken from the power of earlier ``xf``, the regressor of ``g``.
``D`` is rounded to nearest, because a floor would pull both rails of the
zero down by half a step in every sample and set it about 0.5 kHz below the
interferer in survey. ``sat_d`` limits a rail to -(2^21 - 1) .. +(2^21 - 1),
which is below 0.5. The
step is 2^-s divided by the power of ``xf`` to within a factor of two, so the
update is normalized LMS without a divider. The step shift is never below
``a``, because the mean of ``|z0|^2`` in noise alone is about 2^(a-1-s).

The update lands one sample late (delayed LMS). ``D`` of sample ``k`` is added
to ``z0`` after sample ``k + 1`` has used ``z0``, so it first acts on sample
``k + 2``. In every sample, in this order:

1. ``p``, ``xf[k]`` and ``y[k]`` are formed with the current ``z``.
2. A ``D`` pending from the sample before is added, through the bound below,
   if the sample's mode is auto or forced, and the pending ``D`` is cleared.
   In fixed and off the pending ``D`` is dropped.
3. A live sample of an adapting section sets a new pending ``D`` and updates
   ``P``. A held sample does neither, so adaptation is frozen across it.

The bound keeps ``|z0| <= 1`` in every state. The sum ``v = z0 + D`` is formed
exactly in 25 bits per rail, and with ``w = v >>> 8`` the section takes ``z0 =
v`` only if ``w.i^2 + w.q^2 <= 2^28``. Otherwise each rail of ``z0`` takes
``z0 - (z0 >>> 12)``, which pulls the zero in by about 2^-12 of its radius. A
zero that stayed on the circle would reject every later update and hold still
while a swept interferer moves away. The pole radius ``ka |z|`` is below one in
every case, and the section is stable for every input and setting.

In the lite build the first section of a pair also takes ``z0 = v`` only if
``v.i >= 2^21`` (the real part at least 0.5), and a pulled-in zero only if its
real part is at least 2^21. Its rest value is ``z0 = 2^21`` (0.5) instead of
zero. A real interferer at IF + d gives equal tones at
``+d`` and at ``fs/2 - d``, whose lag-one correlation points at the midpoint
``+fs/4`` between them. A zero that starts at zero follows it there and never
reaches either tone. Kept in the half-plane of real part 0.5 and above, the
zero can only settle on the tone at ``+d``, so the pair removes a real
interferer with ``|d| < fs/6`` (2.73 MHz), which holds the BOC(1,1) main lobe.
The *adaptation region* is ``|z0| <= 1`` in survey, and ``|z0| <= 1`` with a
real part of at least 0.5 for the first section of a lite pair.

Engage and disengage
~~~~~~~~~~~~~~~~~~~~

A unit is engaged when ``|z|^2`` of its first section has stayed above the
on-threshold for ``hold`` samples, and disengaged when it has stayed below the
off-threshold for ``hold`` samples. With ``m = (z.i^2 + z.q^2) >>> 12`` (units
of 2^-16, 0 .. 65,536) for the ``z`` of each sample, live or held:

* while disengaged, a sample with ``m > on_threshold`` adds one to the run
  count and any other clears it;
* while engaged, a sample with ``m < off_threshold`` adds one and any other
  clears it;
* when the run count reaches ``max(hold, 1)``, the state changes and the run
  count is cleared.

The new state applies from the next sample. The mode, thresholds and hold
that apply to a sample decide its step. The engaged state and the run count
are cleared by every sample in a mode other than auto.

Modes
~~~~~

==========  =====  =========================================================
Mode        Code   Behaviour
==========  =====  =========================================================
off         0      No notch. ``xf``, ``P``, the pending ``D``, the engaged
                   state and the run count are cleared, and ``z0`` takes its
                   rest value (zero, or 0.5 in a lite pair).
auto        1      Adapts, and notches while engaged
forced      2      Adapts, and always notches
fixed       3      ``z0`` is the host's ``fixed_z`` (``z0 = fixed_z << 8``),
                   never adapts, and always notches. A ``fixed_z`` with
                   ``fixed_z.i^2 + fixed_z.q^2 > 2^28`` is taken as zero.
==========  =====  =========================================================

A unit *notches* in forced and fixed, and in auto while engaged. A change from
fixed to auto or forced starts the adaptation from the zero that fixed mode
used for the last sample when it lies in the adaptation region, and from the
rest value otherwise. In the
lite build the second section of a pair uses ``-conj(z)``, that is ``(-z.i,
z.q)``, of the first section's ``z`` of the same sample, and its ``a``, mode
and notching are the pair's.

Settings are taken at a slot start, as the blanker's are. Every field of
``notch_cfg[a]`` is copied in the ``slot_start`` cycle and applies from the
next sample on, so you can change any setting while samples flow. Before the
first ``slot_start`` after a core reset the notch follows the register
directly, except that ``fixed_z`` is checked against the unit circle and
applied together one core cycle later. A ``fixed_z`` written in the two cycles
before the first sample after a core reset can therefore miss that sample. A
change of ``a`` keeps the AR state.

Requantizer
-----------

The cascade output ``c`` (10 bits, 2 fraction bits) goes back to the slot
sample width of 6 bits by a gain, with rounding and saturation. While no unit
of the antenna notches, the requantizer passes the blanker's sample instead,
bit for bit. Its gain follows the power of the cascade output, so that the
output keeps the level that the lanes and the decimator's 2-bit quantizer
expect (the level of the AGC-controlled input) for whichever set of units
notches.

For each live sample::

    Q  = Q + (((c.i^2 + c.q^2) - Q) >>> 5)

with ``Q`` a 20-bit power estimate in units of 2^-4 level^2. With ``R =
max(Q, 8)``, ``e`` the index of the highest set bit of ``R`` and ``L = 8e + ((R
>> (e - 3)) & 7)`` (8 times log2 of ``Q``, piecewise linear), the gain code for
a sample is::

    G = gain_value                            if gain_override
    G = min(max(level + 96 - L, 0), 255)      otherwise

with ``Q`` as it stood before the sample. The gain is ``M[G & 15] / 64 * 2^((G
>> 4) - 4)``, where ``M`` is the table of ``round(64 * 2^(i/16))``::

    64, 67, 70, 73, 76, 79, 83, 87, 91, 95, 99, 103, 108, 112, 117, 123

so a code of 64 is a gain of one and each code is 1/16 of an octave. ``level``
is the target output power, ``2^(level/8)`` level^2 per complex sample. The
output is::

    out = sat31((c * M[G & 15] * 2^(G >> 4) + 2^11) >>> 12)      each rail

where ``sat31`` limits to -31 .. +31. Each sample in which the antenna notches
and ``sat31`` limits a rail adds one to the antenna's ``clip_count``. A held
sample has ``c`` = 0 and leaves ``Q`` unchanged. The estimate's time constant
is 32 samples, so after a change of the notching set the gain settles within
160 samples (4 us in survey, 10 us in lite).

Output and latency
------------------

The notch adds ``NOTCH_LATENCY`` core cycles between the blanker and both
outputs, in every mode and in both antennas, and the raw tap and the sample
number move with the sample, so every output keeps its sample's own label
``n``. The slot sample enters the slot bus ``5 + NOTCH_LATENCY`` core cycles
after the slot timer pops it.

============================  ========  ======
Quantity                      survey    lite
============================  ========  ======
``NOTCH_LATENCY`` (cycles)    4         6
============================  ========  ======

Record flag and events
----------------------

An antenna's notch flag is set for the slot of sample ``n`` when a unit of the
antenna notches sample ``n``, or when the last notched sample ``m`` satisfies
``n - m <= settle``. It is driven on ``slot.notch_flag[a]`` with the slot's
sample and shown in the antenna's status. Every measurement record carries the
flag of its channel's antenna at the epoch sample (record word 3, bit 25), so
you can drop or deweight measurements whose code and carrier carry the notch's
bias.

Each change of a unit's notching raises an event with the first sample in the
new state. Events pass through a queue in the front end, of one entry per unit
and antenna, into the channel manager's event queue. The manager holds one
notch event at a time and enters it into its queue after any loss, decision or
result event held in the same cycle (Channel manager, Events). The event shows
``KIND`` 5 (``NOTCH``), the unit in ``CHANNEL`` bit 0, the antenna in
``CHANNEL`` bit 1, the new state in ``GEN`` bit 0 (1 when the unit starts to
notch) and the sample in ``EVENT_N0_LO`` and ``EVENT_N0_HI``. Every other bit of
the event window reads zero.

Each notch event that enters the manager's queue sets ``IRQ_STATUS.NOTCH`` in
the cycle after it enters, the same cycle in which it sets
``IRQ_STATUS.MGR_EVENT``. An event that finds the front end's queue full, or
the manager's queue full, is dropped and counted in ``MGR_EVENTS.DROP_COUNT``,
and it sets neither bit. A core reset puts every unit in the state of mode off,
with its zero at the rest value (0.5 for a lite pair) from the first cycle
after the reset, and raises no event.

Settings and status
-------------------

=====================  ======  ======================  ========================
Field                  Bits    Default                 Meaning
=====================  ======  ======================  ========================
``mode``               2       0 (off)                 Unit mode
``a``                  4       6                       Pole contraction, 3 .. 8
``step_shift``         4       10                      Step shift, at least
                                                       ``a`` in effect
``on_threshold``       16      32,768 (0.5)            Engage above, 2^-16
``off_threshold``      16      16,384 (0.25) survey,   Disengage below, 2^-16
                               24,576 (0.375) lite
``hold``               16      2,048                   Samples of a run
``fixed_z``            2x16    0                       Zero in fixed mode, 2^-14
``settle``             32      3 s of samples          Flag hold after the last
                                                       notched sample, samples
``level``              8       49 survey, 15 lite      Output power, 1/8 octave
``gain_override``      1       0                       Use ``gain_value``
``gain_value``         8       64                      Host gain code
=====================  ======  ======================  ========================

The defaults of ``level`` give 72 level^2 per sample (6 levels RMS per rail) in
survey and 3.7 level^2 in lite, the levels that the AGC keeps at the input.
The default ``settle`` is 122,760,000 samples in survey and 49,104,000 in
lite.

==================  ======  ===================================================
Status              Bits    Meaning
==================  ======  ===================================================
``notching``        1       The unit notches the current sample
``xf_limit``        1       ``clip_xf`` has limited a rail since a core reset
``engage_count``    16      Changes from not notching to notching, saturating
``clip_count``      16      Samples with ``y`` saturated while notching
``z``               2x16    Zero operand ``z`` of the first section, 2^-14
``gain``            8       Gain code ``G`` of the last sample (per antenna)
``clip_count``      16      Samples clipped by the requantizer (per antenna)
``flag``            1       Notch flag of the current slot (per antenna)
==================  ======  ===================================================

Counts saturate and are cleared by a core reset only. Each field shows the
sample of a slot in that slot's ``slot_start`` cycle, and can change in any
later cycle of the slot. ``z`` reads the rest value for a sample in off, and
zero for a sample in fixed whose ``fixed_z`` is taken as zero. The front end
takes the notch changes of a sample in its ``slot_start`` cycle and queues
them in the next cycles, antenna 0 before antenna 1 and unit 0 before unit 1.
``drop`` of the event path pulses for one cycle for each change that finds the
front end's queue full.

Each antenna has a ``NOTCH`` register block at 0x0180 + a x 0x40, which holds
the fields above (Register file, Register tables). Antenna 1 reads zero in the
lite build.

=========================  =================================================
Register                   Fields
=========================  =================================================
``NOTCH_SETTLE``           ``settle``
``NOTCH_GAIN_CTRL``        ``level``, ``gain_override``, ``gain_value``
``NOTCH_STATUS``           ``flag``, ``gain``, ``clip_count`` of the antenna
``NOTCH_U<u>_CTRL``        ``mode``, ``a``, ``step_shift``, ``hold``
``NOTCH_U<u>_THRESHOLDS``  ``on_threshold``, ``off_threshold``
``NOTCH_U<u>_FIXED_Z``     ``fixed_z``
``NOTCH_U<u>_STATUS``      ``notching``, ``xf_limit``, ``engage_count``
``NOTCH_U<u>_CLIP``        ``clip_count`` of the unit
``NOTCH_U<u>_Z``           ``z``
=========================  =================================================

Performance with the default settings
-------------------------------------

The figures below come from the floating-point model of the quantizer, AGC and
notch (``make notch-model``). The model runs the section, the engage rule and
the requantizer as above in floating point, with white noise in the sample
band and the AGC settled on the total input from the onset of a CW.

Engage time is measured from the onset of a CW to the first notched sample,
over eight seeds per point. The requirement is at most 1 ms for J/N of 10 dB
and above.

======  =========  ================  ==================  =====================
Build   J/N (dB)   Offset (MHz)      Engage, worst (ms)  Frequency error,
                                                         mean / RMS (Hz)
======  =========  ================  ==================  =====================
survey  10         +0.3, +0.7, +1.0  0.074               -15 .. 0 / 266 .. 275
survey  20         +0.3, +0.7, +1.0  0.073               +3 .. +6 / 64
survey  30         +0.3, +0.7, +1.0  0.073               +7 .. +12 / 37 .. 40
======  =========  ================  ==================  =====================

In the lite build the first section of a pair adapts in the half-plane of real
part 0.5 and above (Adaptation). Without that rule the model never engaged on a
real CW, because the zero settled midway between the tone and its image, at
+fs/4, with ``|z0|`` of 0.1 to 0.4. With it the model engages on the tone in
every run and never on the image:

======  =========  ======================  ==================  ================
Build   J/N (dB)   Offset (MHz)            Engage, worst (ms)  Frequency error,
                                                               mean / RMS (Hz)
======  =========  ======================  ==================  ================
lite    10         +0.3, -0.7, +1.0, +2.0  0.197               -93 .. +315 /
                                                               157 .. 354
lite    20         +0.3, -0.7, +1.0, +2.0  0.185               -98 .. +357 /
                                                               104 .. 371
lite    30         +0.3, -0.7, +1.0, +2.0  0.190               -89 .. +346 /
                                                               81 .. 352
======  =========  ======================  ==================  ================

In noise alone no unit engaged in four runs of 100 ms per build. The largest
``|z|^2`` seen was 0.27 in survey and 0.39 in lite, against the on-threshold
of 0.5.

A linear sweep at J/N 30 dB (survey, forced) from a CW held at +0.3 MHz raises
the notch output power by 0.7 dB at 200 kHz/ms, 1.4 dB at 300 kHz/ms, 2.2 dB
at 400 kHz/ms, 3.1 dB at 500 kHz/ms and 7.2 dB at 1,000 kHz/ms over the static
case. The sweep limit of the defaults is therefore 400 kHz/ms, taken as the
largest rate that keeps the output power within 3 dB of the static case.
The output is limited by the quantizer's products of the CW, which the notch
does not remove, so the limit says how fast the zero follows the tone.

A notch fixed on the unit circle at an offset from the carrier biases a
BOC(1,1) pilot tracked with the default code and subcarrier spacings of 32. The
tables give the code bias in metres (positive is a longer range) and the
carrier bias in degrees, as code / carrier. A negative offset gives the same
code bias and the opposite carrier bias.

===  ============  ============  ============  ============  ============
a    0.1 MHz       0.3 MHz       0.5 MHz       1.0 MHz       2.0 MHz
===  ============  ============  ============  ============  ============
3    -16.9 / +1.1  -18.1 / +2.5  -21.4 / +1.1  +5.8 / -33.1  +11.1 / -26.2
4    -12.2 / +1.9  -12.5 / +4.8  -14.2 / +5.0  -4.7 / -14.2  +8.7 / -13.0
5    -7.1 / +1.7   -7.3 / +4.3   -8.5 / +4.3   -5.7 / -8.1   +5.6 / -6.3
6    -3.7 / +1.2   -3.9 / +2.9   -4.8 / +2.7   -4.1 / -4.5   +3.1 / -3.1
7    -1.9 / +0.7   -2.0 / +1.7   -2.6 / +1.5   -2.6 / -2.3   +1.6 / -1.5
8    -0.9 / +0.4   -1.0 / +0.9   -1.3 / +0.8   -1.4 / -1.2   +0.8 / -0.7
===  ============  ============  ============  ============  ============

The table above is the survey build. The lite notch is narrower by the ratio of
the sample rates, so its bias is smaller:

===  ============  ============  ============  ============  ============
a    0.1 MHz       0.3 MHz       0.5 MHz       1.0 MHz       2.0 MHz
===  ============  ============  ============  ============  ============
3    -10.5 / +1.9  -10.7 / +5.0  -12.3 / +5.3  -5.6 / -12.0  +8.0 / -10.2
4    -5.7 / +1.6   -5.9 / +4.0   -7.1 / +3.9   -5.4 / -6.7   +4.9 / -4.9
5    -3.0 / +1.1   -3.1 / +2.5   -3.9 / +2.3   -3.7 / -3.6   +2.6 / -2.4
6    -1.5 / +0.6   -1.6 / +1.4   -2.1 / +1.2   -2.2 / -1.9   +1.3 / -1.2
7    -0.8 / +0.3   -0.8 / +0.7   -1.1 / +0.7   -1.2 / -0.9   +0.7 / -0.6
8    -0.4 / +0.2   -0.4 / +0.4   -0.5 / +0.4   -0.6 / -0.5   +0.3 / -0.3
===  ============  ============  ============  ============  ============

The post-correlation C/N0 loss of a 45 dB-Hz signal is taken against the same
front end without interference, from the prompt of the lane's PLL tap (QMBOC
in survey, pilot in lite) after 2 ms for the notch to settle. The model writes
the table to ``dv/tests/cases/notch_cn0.txt`` for the top-level tests.

======  ====================================================  ========  ========
Build   Case                                                  Off (dB)  Auto (dB)
======  ====================================================  ========  ========
survey  CW at +0.5 MHz, J/N 10 dB                             21.5      0.9
survey  CW at +0.5 MHz, J/N 20 dB                             31.1      3.2
survey  CW at +0.5 MHz, J/N 30 dB                             39.6      8.1
survey  CWs at +0.3 MHz (20 dB) and -1.2 MHz (25 dB)          35.2      8.2
survey  CW at +0.7 MHz (20 dB), 1 us pulses at 10 % blanked   32.5      9.2
survey  CW at 20 dB swept over +-1 MHz at 100 kHz/ms          28.5      4.0
lite    Real CW at IF + 0.5 MHz, J/N 10 dB                    14.4      2.9
lite    Real CWs at IF + 0.4 MHz (15 dB) and IF - 1.1 MHz     25.7      11.2
        (20 dB), ADC offset of 0.3 level
======  ====================================================  ========  ========
