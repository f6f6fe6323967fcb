Correlator lanes and channel NCOs
=================================

The correlator array (``kg_lane_array``) holds ``NUM_LANES`` lanes (6 in the
survey build, 2 in lite). Each lane (``kg_lane``) serves eight channels by time
multiplexing. Channel ``lane * 8 + slot`` is processed once per receiver
sample, in cycle ``slot`` of the sample slot, where the cycle of
``slot.slot_start`` is cycle 0. For that sample the lane reads the channel's
NCO state, applies any pending update, forms the replica, wipes the carrier,
accumulates seven taps (six in lite), advances the NCOs and writes the state
back. Dumps leave the array through one event queue ordered by sample, lane and
slot, and the dumped taps are read back through the dump read port.

Each lane owns one code fetch (``kg_code_fetch``), which turns a chip index
and a secondary index into chip values. It is client ``lane`` of the code read
port. All per-channel arrays of a lane (NCO state, configuration, pending
updates, accumulators, dump slots, captures) are flop arrays of less than
4,096 bits each.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``clk``, ``rst_n``
     - input
     - Core clock and synchronous active-low core reset
   * - ``slot``
     - ``kg_slot_if.sink``
     - Sample slot bus. ``sample_n`` and ``sample[]`` are taken at ``slot_start``
   * - ``code_rd``
     - ``kg_code_rd_if.client``
     - Legendre store reads, ``NUM_CLIENTS = NUM_LANES``, client index = lane
   * - ``cmd_update``
     - ``kg_update_if.sink``
     - Channel commands (``lane_cmd_t``) from the channel manager
   * - ``loop_update``
     - ``kg_update_if.sink``
     - Loop updates (``loop_update_t``) from the loop engine
   * - ``dump_events``
     - ``kg_stream_if.source``
     - Dump events (``dump_event_t``) in sample, lane, slot order
   * - ``dump_rd``
     - ``kg_dump_rd_if.lanes``
     - Dump slot read port
   * - ``capture``
     - ``kg_capture_if.lanes``
     - Measurement capture port
   * - ``lane_status``
     - output
     - ``late_count`` and ``stale_count`` per lane
   * - ``late_update_event``
     - output
     - One-cycle pulse in a cycle where any lane applies a late update

Channel state
-------------

Every channel has an NCO state (``nco_state_t``) and a configuration made of
``active``, ``gen``, ``antenna``, ``code_spacing``, ``subc_spacing``,
``sub_dump`` and ``status`` (``chan_status_t``). Reset clears ``active`` and
``gen`` of every channel. An inactive channel makes no code lookups,
accumulates nothing, never dumps and keeps its NCO state frozen.

NCO arithmetic
--------------

All phases and rates are in units of 2\ :sup:`-32` cycle (carrier) or
2\ :sup:`-32` chip (code) per sample. Let S be the state used for sample s,
after the updates of sample s have been applied. The state for sample s + 1 is
formed as follows.

*Carrier.* The 64-bit value ``{carr_cycles, carr_phase}`` is incremented by
``carr_rate`` sign-extended to 64 bits, so a carry out of ``carr_phase``
increments ``carr_cycles`` and a borrow decrements it. ``carr_cycles`` wraps at
2\ :sup:`32`.

*Code.* ``code_frac + code_rate`` (both unsigned 32-bit) gives the new
``code_frac`` and a carry c of 0 or 1. With c = 1 the chip index steps:

.. list-table::
   :header-rows: 1

   * - Condition after the step
     - ``chip_idx``
     - ``ms_idx``
     - ``sec_idx``
   * - ``chip_idx + 1`` = 10,230 (code epoch)
     - 0
     - 0
     - ``(sec_idx + 1) mod 1800``
   * - ``chip_idx + 1`` = 1,023 × (``ms_idx`` + 1) (millisecond boundary)
     - ``chip_idx + 1``
     - ``ms_idx + 1``
     - unchanged
   * - otherwise
     - ``chip_idx + 1``
     - unchanged
     - unchanged

``ms_idx`` is therefore ``chip_idx / 1023`` as long as the loaded state obeys
that rule. A START must load ``chip_idx`` < 10,230, ``ms_idx`` =
``chip_idx / 1023`` and ``sec_idx`` < 1,800. Other values give undefined
indices.

The sample s is the *last sample of an interval* when the step from S to the
state of sample s + 1 is a code epoch, or a millisecond boundary while the
channel's ``sub_dump`` (as it was in S) is set. Sample s + 1 is then the first
sample of the next interval.

Updates
-------

Both update ports carry ``lane``, ``slot``, ``gen``, ``apply_sample`` and a
payload. An update is accepted in a cycle where ``valid`` and ``ready`` are
high. Each channel has one pending register per port, and ``ready`` is low
while the addressed channel's register for that port is full. A START command
also needs the lane's code fetch to take a load in the same cycle, so
``cmd_update.ready`` is low for a START while that fetch is not ready for a
load. Both ``ready`` outputs are low during reset. An update addressed to a
lane number of ``NUM_LANES`` or more is accepted and dropped.

Channel k's pending registers are examined in cycle k + 1 of every slot. A
pending update is *due* when the slot's sample s is at or after its
``apply_sample``. To be on time, an update must be accepted no later than cycle
k of the slot of its apply sample. A due update applies in that slot and its
register is freed in the same cycle, so another update for the same channel can
be accepted from the next cycle on. Updates from one port for one channel
therefore apply in the order they were accepted.

When both registers are due in one slot, the command applies first and the
loop update second, against the state that the command left.

.. list-table::
   :header-rows: 1

   * - Update
     - Effect when it applies
   * - START
     - Loads ``nco``, ``antenna``, ``code_spacing``, ``subc_spacing``,
       ``sub_dump``, sets ``active`` and ``gen`` from the update, clears
       ``status`` and discards the channel's partial accumulation. The first
       sample of the new generation starts a new interval.
   * - STOP
     - Clears ``active`` and sets ``gen``. The partial accumulation is dropped
       without a dump.
   * - MOVE
     - Sets ``antenna`` and ``gen``. The NCO and accumulation continue.
   * - NONE
     - Sets ``gen`` only.
   * - loop update, ``gen`` equal to the channel's
     - Replaces ``carr_rate``, ``code_rate``, ``subc_ofs``, ``sub_dump`` and
       ``status``, and sets ``sec_idx`` to
       ``(sec_idx + sec_adjust) mod 1800``
   * - loop update, ``gen`` different
     - Discarded and counted in ``stale_count``

Commands are never discarded, because the channel manager owns the generation.
The new rates act from the advance of the apply sample on, so the phase at
sample s + 1 includes one step of the new rate. With updates on time, the phase
at every sample equals the loaded phase plus the sum of the rates in force at
each earlier sample, bit for bit.

A START is loaded into the lane's code fetch when it is accepted, and the code
fetch needs 144 cycles after a load before the first lookup. So a START must be
accepted at least 144 cycles before the ``slot_start`` of its apply sample (18
samples in survey, 8 in lite). The code fetch also takes at most one load per
384 cycles, so ``cmd_update.ready`` stays low for a second START to the same
lane within that time. A START accepted by cycle k + 5 of a slot stops that
slot's lookup for channel k. From then until the START applies, the channel
accumulates nothing, while its NCO still advances and its dumps still fire with
``sec_chip`` = 0.

The code fetch steps its chip buffers at most once per eight lookups, so
``code_rate`` must stay at or below 2\ :sup:`29` (1/8 chip per sample). The
nominal rates are 1/40 (survey) and 1/16 (lite) chip per sample.

Late updates
~~~~~~~~~~~~

An update that is due with s > ``apply_sample`` is late. It applies in that
slot, is counted once in ``late_count`` and raises ``late_update_event``. Its
lateness is L = min(s − ``apply_sample``, 255). The phase is corrected before
the state is used for sample s:

* a late START adds ``carr_rate`` × L to ``{carr_cycles, carr_phase}`` and
  ``code_rate`` × L to the code phase;
* a late loop update adds (new ``carr_rate`` − old ``carr_rate``) × L and
  (new ``code_rate`` − old ``code_rate``) × L, where old is the rate in force
  just before the loop update applies (after a command of the same slot);
* STOP, MOVE and NONE get no correction.

The code correction is a signed value in 2\ :sup:`-32` chip. Added to
``code_frac`` it gives the new ``code_frac`` and a whole number of chips j
(absolute value below 1,023). ``chip_idx`` moves by j modulo 10,230, ``ms_idx`` follows it
across at most one millisecond boundary in either direction (modulo 10), and
``sec_idx`` steps by ±1 modulo 1,800 when the move crosses a code epoch. The
carrier and code phase then equal the on-time sum for L ≤ 255. A boundary
crossed by the correction itself does not end an interval. A loop update that
is stale is counted only in ``stale_count``. A loop update must never name an
apply sample before the START of its generation.

A correction that moves ``chip_idx`` makes the lookup jump, which the code fetch
answers with ``chips_ok`` = 0 until its buffers refill, so the taps of those
samples stay unchanged. A nonzero ``sec_adjust`` makes the secondary index jump,
and ``sec_chip`` then reads 0 for up to 1,024 cycles.

Correction module
~~~~~~~~~~~~~~~~~

The correction is built in ``kg_lane_late_fix``, which sits beside
``kg_lane_nco`` in each lane. ``kg_lane_nco`` holds the channel state, the
pending registers and the slot pipeline, and the two are joined by the
interface ``kg_late_fix_if`` (modport ``nco`` drives it and modport ``fix``
answers). For channel k the NCO hands over the factors and the lateness in
cycle k + 2 of the slot and takes the corrected state back in cycle k + 5, so
the module adds no cycle to the pipeline. A factor is passed whole and only its
lateness is gated, because a lateness of zero gives no correction.

.. list-table::
   :header-rows: 1

   * - Signal
     - Cycle
     - Description
   * - ``cmd_late``, ``loop_late``
     - k + 2
     - A late START applies, or a late loop update is taken
   * - ``cmd_lateness``, ``loop_lateness``
     - k + 2
     - L of the command or the loop update (8 bits)
   * - ``cmd_carr_factor``, ``cmd_code_factor``
     - k + 2
     - ``carr_rate`` and ``code_rate`` of the command, 33-bit signed
   * - ``loop_carr_factor``, ``loop_code_factor``
     - k + 2
     - New less old ``carr_rate`` and ``code_rate`` of the loop update, 33-bit
       signed
   * - ``ms_idx``
     - k + 3
     - ``ms_idx`` of the state
   * - ``state``
     - k + 4
     - The state after the updates and the ``sec_adjust`` of the slot
   * - ``fixed_state``
     - k + 5
     - That state with the correction added, returned to the NCO

Replica and taps
----------------

For sample s the lane uses the state S and the antenna sample
x = ``slot.sample[antenna]`` (I and Q, 6-bit signed) of the slot.

*Carrier wipe.* The LUT index is k = ``carr_phase[31:27]``. The table holds
c\ :sub:`k` = round(13 cos(2π(k + 0.5)/32)) and s\ :sub:`k` = round(13
sin(2π(k + 0.5)/32)):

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
     - 13
     - 12
     - 11
     - 10
     - 8
     - 6
     - 4
     - 1
   * - s\ :sub:`k`
     - 1
     - 4
     - 6
     - 8
     - 10
     - 11
     - 12
     - 13

For k = 8 to 31, c\ :sub:`k+8` = −s\ :sub:`k` and s\ :sub:`k+8` = c\ :sub:`k`
(a quarter turn). The wiped sample is w = x × (c\ :sub:`k` − j s\ :sub:`k`),
that is w\ :sub:`I` = x\ :sub:`I` c\ :sub:`k` + x\ :sub:`Q` s\ :sub:`k` and
w\ :sub:`Q` = x\ :sub:`Q` c\ :sub:`k` − x\ :sub:`I` s\ :sub:`k`.

*Chips.* A code bit b maps to +1 for 0 and −1 for 1. C\ :sub:`d`\ (n) and
C\ :sub:`p`\ (n) are the data and pilot chips at ``chip_idx`` n, with n − 1
and n + 1 taken modulo 10,230. The early chip is C\ :sub:`p`\ (n + 1) when
``code_frac + code_spacing × 2``\ :sup:`24` carries out of 32 bits, else
C\ :sub:`p`\ (n). The late chip is C\ :sub:`p`\ (n − 1) when ``code_frac`` <
``code_spacing × 2``\ :sup:`24`, else C\ :sub:`p`\ (n).

*Subcarriers.* The subcarrier phase is φ = (``code_frac + subc_ofs``) mod
2\ :sup:`32`. sc11(φ) is +1 when φ[31] = 0 and −1 otherwise. sc61(φ) is +1
when h = (12 φ) >> 32 (0 to 11) is even and −1 when odd. The subcarrier-early
and -late phases are φ ± ``subc_spacing × 2``\ :sup:`24` modulo 2\ :sup:`32`.

*Taps.* Each tap adds w × conj(r) for its replica r. With a = sc61(φ) and
b = sc11(φ):

.. list-table::
   :header-rows: 1

   * - Tap
     - Replica r
     - Added to I
     - Added to Q
   * - ``TAP_DATA_P``
     - C\ :sub:`d`\ (n) b
     - w\ :sub:`I` C\ :sub:`d` b
     - w\ :sub:`Q` C\ :sub:`d` b
   * - ``TAP_PILOT_P``
     - j C\ :sub:`p`\ (n) b
     - w\ :sub:`Q` C\ :sub:`p` b
     - −w\ :sub:`I` C\ :sub:`p` b
   * - ``TAP_PILOT_E``, ``TAP_PILOT_L``
     - j × early or late chip × b
     - as pilot prompt with that chip
     - as pilot prompt with that chip
   * - ``TAP_PILOT_SE``, ``TAP_PILOT_SL``
     - j C\ :sub:`p`\ (n) sc11(φ ± spacing)
     - as pilot prompt with that subcarrier
     - as pilot prompt with that subcarrier
   * - ``TAP_QMBOC_P`` (survey)
     - C\ :sub:`p`\ (n) (3a + 8jb)
     - C\ :sub:`p` (3a w\ :sub:`I` + 8b w\ :sub:`Q`)
     - C\ :sub:`p` (3a w\ :sub:`Q` − 8b w\ :sub:`I`)

The weights are ``QMBOC_WEIGHT_BOC61`` = 3 and ``QMBOC_WEIGHT_BOC11`` = 8.
Each accumulator is a 32-bit two's complement value. With each rail of x at most 32 in magnitude
the largest QMBOC term is 32 × 152 = 4,864, so a 10 ms dump of 409,200 samples
stays below 2\ :sup:`31` and never wraps.

When the code fetch flags a lookup with ``chips_ok`` low, every tap adds zero
for that sample. The NCO, the dump timing and the labels are not affected.

Dumps
-----

When sample s is the last sample of an interval, the accumulators including
sample s are copied to the channel's dump slot and cleared, so sample s + 1
(the epoch sample) is the first product of the new interval. The lane pushes a
``dump_event_t``:

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ``lane``, ``slot``
     - The channel
   * - ``gen``, ``antenna``
     - As used for sample s
   * - ``sample``
     - s + 1, the first sample of the new interval (the epoch sample)
   * - ``epoch``
     - 1 when the interval closed at a code epoch, 0 at a millisecond boundary
   * - ``ms_idx``, ``sec_idx``
     - Those of S, the last sample of the closed interval
   * - ``sec_chip``
     - Secondary code bit at ``sec_idx`` of S (0 or 1, not mapped to ±1), as
       given by the code fetch for sample s, and 0 when sample s made no lookup

The queue delivers events ordered by ``sample``, then ``lane``, then ``slot``.
It holds 16 events per lane and 64 distinct samples with events, which covers
every channel dumping twice while ``dump_events.ready`` is low. An event
arriving at a full queue is lost, which is asserted never to happen.

Dump read port
~~~~~~~~~~~~~~

The reader pulses ``dump_rd.req`` with ``lane`` and ``slot`` and gets
``rvalid`` with that channel's ``taps`` exactly 2 cycles later, which the
loop engine takes as its ``DUMP_RD_LATENCY``. Requests can be sent on back-to-back cycles. A read frees the
dump slot. A dump into a slot that is still unread is asserted never to
happen. A read of a slot in the cycle that a new dump lands returns the earlier
dump, and the new dump stays unread.

Capture
-------

The measurement latch raises ``capture.arm`` with ``epoch_sample`` = E during
at least one full slot before the slot of E and holds both until ``done``. In
the slot of sample E each lane copies, for each of its channels, a
``capture_t``: ``active``, ``gen``, ``antenna``, the state S used for sample E
(after the updates of E, before the advance) and the ``status`` after the
updates of E. ``done`` pulses once, in cycle 14 after the ``slot_start`` of E,
when every lane has written all eight captures.

The latch then reads with ``req``, ``lane`` and ``slot`` and gets ``rvalid``
with ``state`` exactly ``CAPTURE_READ_LATENCY`` = 2 cycles later. Requests can
be back to back. A capture stays readable until the next capture overwrites it.

Status
------

``lane_status[lane].late_count`` counts late updates of either port and
``stale_count`` counts discarded loop updates. Both are 16-bit and saturate at
65,535. Core reset clears them.

Reset
-----

A core reset clears every pending register, every channel's ``active`` and
``gen``, all dump-slot and queue contents and both counters, and holds both
``ready`` outputs low. The first update can be accepted in the first cycle
after reset ends.
