Loop engine
===========

The loop engine (``kg_loop_engine``) closes the carrier and code loops of every
tracking channel. It takes the lanes' dump events, the channel manager's
loop commands and the secondary-code synchronizer's results through one
ordered input, reads each dump's taps and the
channel's loop state, and for every dump it sends exactly one NCO update to the
lane and one tracking record to the DMA. One shared pipeline serves all
channels. It accepts one item per 16-cycle beat, runs the discriminators on a
shared pipelined CORDIC and a pipelined shift-subtract divider, and does the
read, update and writeback of the channel's loop state inside one beat, so
items of one channel can follow each other back to back.

The carrier loop is a third-order PLL with a Costas (two-quadrant)
discriminator, assisted by a second-order FLL during pull-in. It tracks the
weighted full-QMBOC prompt (``TAP_QMBOC_P``) in the survey build and the pilot
BOC(1,1) prompt (``TAP_PILOT_P``) in the lite build. The code loop is a
carrier-aided first-order DLL on ``TAP_PILOT_E`` and ``TAP_PILOT_L`` with a
normalized early-minus-late envelope discriminator. A first-order SLL on
``TAP_PILOT_SE`` and ``TAP_PILOT_SL`` steers the subcarrier offset, and
side-peak recovery steps it by half a subcarrier period when it strays more
than a quarter period from the code. A channel starts in pull-in with 1 ms
sub-dumps and switches to 10 ms dumps once all three lock detectors agree.

Once a channel is locked on 10 ms dumps, the engine collects one pilot prompt
sign per code period and sends the sign vector to the synchronizer
(``kg_sec_sync``). A found result sets the secondary index and the pilot
polarity through the next update. From then on the PLL is four-quadrant, the
secondary code is wiped from the pilot prompt, and the pilot can be integrated
coherently over 20 to 100 ms. A channel whose settings ask for streaming mode
gets no closed loop. Every dump of it gives a dump record with all taps, and
its updates carry the carrier and code rates that the host writes.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 20 22 58

   * - Port
     - Type
     - Description
   * - ``clk``, ``rst_n``
     - input
     - Core clock and synchronous active-low core reset
   * - ``slot``
     - ``kg_slot_if.sink``
     - Sample slot bus. The engine itself does not use it. The bound checker
       reads ``sample_n`` from it
   * - ``dump_events``
     - ``kg_stream_if.sink``, ``dump_event_t``
     - Dump events in dump order (sample, then lane, then slot)
   * - ``dump_rd``
     - ``kg_dump_rd_if.reader``
     - Tap read of one dump slot
   * - ``loop_cmds``
     - ``kg_stream_if.sink``, ``loop_cmd_t``
     - INIT, SETTINGS, STOP and RATES from the channel manager
   * - ``loop_update``
     - ``kg_update_if.source``, ``loop_update_t``
     - One NCO and status update per live dump
   * - ``track_records``
     - ``kg_stream_if.source``, ``entry_t``
     - One tracking record (``track_record_t`` layout) per dump
   * - ``loss_events``
     - ``kg_stream_if.source``, ``loss_event_t``
     - One event per channel that loses lock
   * - ``sync_reqs``
     - ``kg_stream_if.source``, ``sync_req_t``
     - Sign vectors to the synchronizer
   * - ``sync_results``
     - ``kg_stream_if.sink``, ``sync_result_t``
     - Results from the synchronizer, in any channel order
   * - ``cfg``
     - ``loop_global_cfg_t``
     - ``apply_delay`` D in samples, ``sync_enable`` and ``sync_signs``. The
       engine does not use ``sync_threshold`` and ``sync_margin``
   * - ``pullin_cfg``
     - ``loop_pullin_cfg_t``
     - Pull-in schedule (``LOOP_PULLIN``), see `Pull-in schedule`_
   * - ``status``
     - ``loop_status_t``
     - Counters, see the status section below
   * - ``loss_event_pulse``
     - output
     - One-cycle pulse the cycle after each accepted loss event (interrupt
       ``IRQ_LOSS_OF_LOCK``)
   * - ``sync_event``
     - output
     - One-cycle pulse after each sync result that is taken for a live
       channel, found or failed (interrupt ``IRQ_SEC_SYNC``)

A channel number is ``{lane, slot}``, that is ``lane * 8 + slot``, and loop
commands name a channel by that number.

Reset
-----

``rst_n`` clears the beat counter, the generation table (every channel
inactive), the output FIFOs and the status counters. While ``rst_n`` is low and
in the first cycle after it rises, ``dump_events.ready``, ``loop_cmds.ready``,
``sync_results.ready`` and ``dump_rd.req`` are low. Every output ``valid`` is gated with ``rst_n``, so
no port is active in reset, even before the first clock edge. The loop-state
memory is not cleared, because a channel's row is only read after an INIT has
written it. An item accepted before a reset is lost with the reset.

Input and beat timing
---------------------

The engine runs in beats of 16 cycles. It accepts at most one item at the
first cycle of a beat and holds every ``ready`` low in the other 15 cycles. When
several inputs are valid at a beat start, a loop command goes first, then a
sync result, then a dump, so the acceptance order is the processing order. Dump
events are taken in the order they arrive.

One cycle after accepting a dump (offset 1) the engine raises ``dump_rd.req``
for one cycle with the dump's lane and slot. It takes the taps in the cycle
``dump_rd.rvalid`` is high, which must be 1 to 14 cycles after ``req``. The
lanes' read latency is the localparam ``DUMP_RD_LATENCY`` (2 cycles), and the
bound checker asserts it. Any fixed latency from 1 to 14 cycles works in a
testbench.

An item moves through four beats. Offsets below count cycles from the
acceptance cycle.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Offset
     - Step
   * - 0
     - Item accepted
   * - 1
     - ``dump_rd.req``, taps captured on ``rvalid``
   * - 17 to 21
     - CORDIC operations issued (PLL prompt, subcarrier early, subcarrier
       late, early, late)
   * - 17, 18
     - Coherent sum of the channel read and the wiped prompt added
   * - 22
     - CORDIC operation on the coherent sum
   * - 37 to 42
     - CORDIC results
   * - 41, 43
     - Divider operations issued (subcarrier, then code)
   * - 49
     - Loop-state row read, generation check
   * - 59, 61
     - Divider results (subcarrier, then code)
   * - 63
     - Loop-state row and coherent sum written, generation table written,
       update, record, loss event and sync request pushed to their output
       FIFOs
   * - 64
     - Outputs valid at the ports

The outputs leave through first-word fall-through FIFOs of depth 4 (depth 2
for sync requests). At the start of a beat the engine holds, accepting nothing
and advancing nothing, for as long as any of the four output FIFOs is full. Nothing is ever dropped.

Throughput and budget
---------------------

Every update applies at ``apply_sample = dump.sample + D`` with D =
``cfg.apply_delay`` (default 240 samples in survey and 96 in lite, 1,920 cycles
in both). D must be at least the budget below and less than one millisecond of
samples (40,920 in survey, 16,368 in lite), because the mode switch assumes no
sub-dump falls between a dump and its update.

The worst window is all 48 channels dumping on one sample with C loop commands
and sync results queued ahead of them. The last dump is accepted at most 15 + 16 x (47 + C)
cycles after the events are offered, and its update is valid 64 cycles later
(the specified bound is 384). With the lane's transport of at most one slot
(8 cycles in survey, 20 in lite) the window fits 1,920 cycles for C up to 46
in both builds, even at the latency bound:

.. list-table::
   :header-rows: 1

   * - Item
     - Cycles
   * - Wait for the first beat
     - 15
   * - 47 further dumps at 16 cycles
     - 752
   * - 46 loop commands and sync results at 16 cycles
     - 736
   * - Latency bound (nominal 64)
     - 384
   * - Transport to the lane, at most
     - 20
   * - Total
     - 1,907

With the nominal latency, C can reach 65.

The channel manager sends at most one INIT and one STOP per channel event, and
a channel has at most one sync request out, so the queue never holds that many
items in practice.

Loop state
----------

Each channel has one row of 1,007 bits in a one-port RAM (``kg_ram_1p``, 48
rows, four 64 x 256 macros), holding its ``loop_cfg_t``, filter accumulators,
detectors, mode, secondary code parameters, sync state with its sign vector,
coherent count, the rate in force, the last epoch sample and the host rates. A
separate flop table holds each channel's generation and an active bit. The row is read at offset 49 and written back at offset 63 of
the same item, and the next item's read comes at offset 65 at the earliest, so
there is no read-after-write hazard, even for back-to-back items of one
channel.

Items are handled as follows.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Item
     - Action
   * - INIT
     - Writes the channel's generation table entry (``gen``, active) and the
       initial row. ``acc_freq = carr_rate * 2^24``, ``acc_accel = 0``,
       ``code_base = code_rate - aid(carr_rate)``, state ``TRACK_PULL_IN``,
       ``sub_dump = 1``, polarity 0, ``subc_ofs = 0``, ``pll_avg = 8192``,
       every other detector average, count and flag, C/N0 filter and ``prev``,
       side-peak
       count, soft-symbol sum and pull-in count zero, and ``loop_cfg_t`` from
       the command. It also stores ``sec_code``, clears the sync state and the
       coherent count, sets the rate in force and the host rates to the
       command's rates and the last epoch sample to ``start_sample``.
       ``antenna`` is not used. No update, no record
   * - SETTINGS
     - If ``gen`` equals the channel's generation and the channel is active,
       replaces the row's ``loop_cfg_t`` and keeps everything else. A change
       of ``coherent_epochs`` restarts the coherent interval. Otherwise it is
       ignored. No update, no record
   * - RATES
     - If ``gen`` is live, stores ``carr_rate``, ``code_rate`` and
       ``start_sample`` as the channel's next host rates, replacing any that
       are still waiting. No update, no record
   * - Sync result
     - Taken as described in `Secondary-code synchronization`_. No update, no
       record
   * - STOP
     - Writes ``gen`` into the generation table and clears active. The row is
       left as it is. No update, no record
   * - Dump, live
     - ``gen`` equals the generation table entry and the channel is active.
       Runs the loops, writes the row back, sends one update and one record
   * - Dump, stale
     - Any other dump. Sends one record with ``FLAG_DISCARDED`` and no update,
       writes nothing, counts ``discard_count``

The writeback is gated by the generation table at the write cycle (it is
dropped if the generation changed after the read). Because read and writeback
of one item are in one beat and the table only changes at an item's offset 63,
this is exactly the stale test above. So every live dump gives exactly one
update and one record, every stale dump exactly one record, and the outputs of
one channel leave in acceptance order.

A dump or command whose channel number is at or above the build's channel count
(48 in survey, 16 in lite) touches no state. Such a dump gets a discarded
record, and such a sync result counts as stale.

Discriminators
--------------

The engine works on the dump's taps as 32-bit signed I and Q values. The PLL
prompt P is ``taps[TAP_QMBOC_P]`` in survey and ``taps[TAP_PILOT_P]`` in lite.
The prompt angle atan2(Q, I) is taken as the signal's carrier phase minus the
NCO phase, so a positive angle calls for a higher ``carr_rate``. The early tap
is the replica advanced by half the code spacing, so ``|E| > |L|`` means the
replica lags and calls for a higher ``code_rate``. In the same way
``|SE| > |SL|`` means the replica subcarrier lags and calls for a higher
``subc_ofs``.

The CORDIC (vectoring mode, 18 iterations, 42-bit internal width with six guard
bits, angle kept to 2^-20 cycle) returns for each operand the four-quadrant
angle theta in units of 2^-16 cycle (16-bit, wrapping) and the magnitude
multiplied by the CORDIC gain (about 1.64676). The gain cancels in every ratio
below, so the magnitudes are used as they come.

Angles are reduced to a half cycle by
``fold(x) = ((x + 2^14) mod 2^15) - 2^14``, which gives a value in
[-2^14, 2^14).

.. list-table::
   :header-rows: 1
   :widths: 16 54 30

   * - Output
     - Definition
     - Units
   * - ``pll_disc`` e\ :sub:`p`
     - ``fold(theta(P))``, the Costas error
     - 2^-16 cycle, range ±0.25 cycle
   * - ``fll_disc`` e\ :sub:`f`
     - ``fold(e_p - r_prev)`` when the previous live dump of the channel had
       the same dump length (``prev_valid``), else 0. r\ :sub:`prev` is the
       reference phase that the previous dump stored (see `Carrier loop`_).
       The fold reduces the step to a half cycle, so secondary-code flips do
       not disturb it
     - 2^-16 cycle per dump interval
   * - ``dll_disc`` e\ :sub:`d`
     - ``sign(|E| - |L|) * min(floor(2^15 * abs(|E| - |L|) / (|E| + |L|)),
       32767)``, and 0 when ``|E| + |L| = 0``. The divider is a 16-step
       restoring shift-subtract pipeline
     - 2^-15, range ±1
   * - ``sll_disc`` e\ :sub:`s`
     - The same as e\ :sub:`d`, with ``TAP_PILOT_SE`` and ``TAP_PILOT_SL`` in
       place of E and L
     - 2^-15, range ±1

The polarity bit negates the PLL input, which turns theta by half a cycle. The
Costas fold removes exactly that, so e\ :sub:`p` does not depend on polarity.
The record's ``pll_disc`` is always e\ :sub:`p`, and the FLL and the lock
detectors always use it. Once the channel is synchronized, the carrier filter
takes the four-quadrant error e\ :sub:`c` instead (see `Coherent integration`_).

For a verifier, e\ :sub:`p` is within ±4 LSB of the rounded floating-point
value when ``|P| >= 1024``, and e\ :sub:`d` and e\ :sub:`s` are within
±(1 + 8192 / S) LSB of the floating-point ratio, where S is the sum of the two
tap magnitudes (±3 LSB at S = 4096). The divider works on magnitudes with six
fraction bits, which the CORDIC keeps, while the C/N0 estimator takes the
integer magnitude.

Everything after the discriminators (``fll_disc``, rates, subcarrier offset,
detectors, mode, polarity, sync requests and flags) is an exact integer
function of the record's ``pll_disc``, ``dll_disc``, ``sll_disc``,
``coherent_disc``, ``cn0`` and ``pilot_i``, the dump event, the sync results,
the loop commands and the channel's earlier records, so a model can check it
bit for bit from the records. A streamed dump record carries no
discriminators, so this holds only for closed-loop tracking.

Carrier loop
------------

Let M\ :sub:`2` = 1 while the state's ``sub_dump`` is 1 (1 ms dumps) and
M\ :sub:`2` = 10 N otherwise, where N is the coherent epoch count (1 before
synchronization, see `Coherent integration`_). M\ :sub:`3` is
M\ :sub:`2`\ :sup:`2`. The FLL terms are used only in ``TRACK_PULL_IN``. All
products are of a signed 16-bit error and an unsigned 16-bit coefficient from
``loop_cfg_t``, and the accumulators are 56-bit signed values that wrap. The
error e is e\ :sub:`p` before synchronization and e\ :sub:`c` after it.

.. code-block:: text

   P1 = e * pll_k1 * 2^w                                             LSB 2^-16 rate
   P2 = e * pll_k2 * M2 * 4^w + FLL * e_f * fll_k1 * 2^w * 2^8       LSB 2^-24 rate
   P3 = e * pll_k3 * M3 * 8^w + FLL * e_f * fll_k2 * 4^w * 2^8       LSB 2^-31 rate

   acc_accel' = acc_accel + P3
   acc_freq'  = acc_freq + P2 + (acc_accel' >>> 7)
   carr_rate  = ((acc_freq' + P1 * 2^8 + 2^23) >>> 24) mod 2^32

Here w is the widening of the `Pull-in schedule`_ (0 outside it), ``>>>`` is
an arithmetic shift (floor) and "rate" is one LSB of
``carr_rate`` (2^-32 cycle per sample). ``acc_freq`` is the carrier rate with
24 fraction bits. The proportional term joins it before a single rounding,
because truncating the two parts separately leaves a dead band of up to two
rate LSB, which a 0.5 Hz loop at 100 ms cannot tolerate. On a dump that does not close a coherent interval, and on
every dump in streaming mode, the filter holds: the accumulators keep their
values and ``carr_rate`` repeats the rate in force.

Every live dump stores a reference phase r for the next dump's e\ :sub:`f`.
On a 1 ms sub-dump on which the filter runs rather than holds, r takes out
the phase that the proportional term adds over the next millisecond. On every
other dump, r is e\ :sub:`p`.

.. code-block:: text

   r = e_p - ((P1 * S) >>> 32)      S = 40,920 in survey, 16,368 in lite (samples per ms)

With this, e\ :sub:`f` measures the signal's frequency against ``acc_freq``
rather than against the NCO rate, so the FLL terms leave the proportional term
to pull the phase. If e\ :sub:`f` took the plain step of e\ :sub:`p`, the FLL
terms would build up a frequency offset that cancels the proportional term. A
channel that starts a quarter cycle from a Costas point would then hold its
phase error until the slow integrator removed it, which can take hundreds of
milliseconds.

The coefficients are normalized to T = 1 ms. With the sample rate fs,
K\ :sub:`r` = 2^32 / fs rate LSB per hertz, a PLL noise bandwidth B\ :sub:`n`,
ω\ :sub:`0` = B\ :sub:`n` / 0.7845, an FLL noise bandwidth B\ :sub:`f` and
ω\ :sub:`f` = B\ :sub:`f` / 0.53:

.. list-table::
   :header-rows: 1

   * - Field
     - Value (T = 0.001 s)
     - Survey, B\ :sub:`n` = 10 Hz, B\ :sub:`f` = 10 Hz
   * - ``pll_k1``
     - 2.4 ω\ :sub:`0` K\ :sub:`r`
     - 3,211
   * - ``pll_k2``
     - 1.1 ω\ :sub:`0`\ :sup:`2` T K\ :sub:`r` 2^8
     - 4,803
   * - ``pll_k3``
     - ω\ :sub:`0`\ :sup:`3` T\ :sup:`2` K\ :sub:`r` 2^15
     - 7,125
   * - ``fll_k1``
     - 1.414 ω\ :sub:`f` K\ :sub:`r`
     - 2,800
   * - ``fll_k2``
     - ω\ :sub:`f`\ :sup:`2` T K\ :sub:`r` 2^7
     - 4,782

The same B\ :sub:`n` holds in every mode, so B\ :sub:`n` T grows with the
update interval. Keep B\ :sub:`n` T at or below about 0.1, and narrow the loop
with a SETTINGS command before you ask for coherent integration (for example
4 Hz at 20 ms and 0.5 Hz at 100 ms). Coefficients must fit 16 bits, which
limits a lite PLL to about 15 Hz.

Pull-in schedule
----------------

A handoff leaves up to one fine bin (62.5 Hz) of Doppler error and a quarter
chip of code error. A 10 Hz PLL that also has to take out the phase error
needs well over 100 ms, and a 0.5 Hz DLL takes most of a second to remove the
code error. The engine therefore widens the loops early in pull-in, without
changing the coefficients in the row.

While a channel is in ``TRACK_PULL_IN`` and its pull-in count (live dumps
since INIT, before this one) is below ``pullin_cfg.dumps``, the carrier
widening is w = ``pullin_cfg.shift`` (3 reads as 2). It multiplies the PLL
bandwidth by 2^w (see `Carrier loop`_) and the FLL gains by 2^w and 4^w. The
channel is then on its set carrier loop from dump ``dumps`` on, normally
before the switch to 10 ms dumps. The reference phase r uses the widened P1.
``dumps`` = 0 or ``shift`` = 0 turns the carrier widening off.

On every dump of a channel in ``TRACK_PULL_IN`` the DLL term is multiplied by
2^v, with v = ``pullin_cfg.dll_shift`` (see `Code loop`_), and the SLL step by
2^u, with u = ``pullin_cfg.sll_shift`` (see `Subcarrier loop`_). The dump that
switches the channel to 10 ms dumps is still widened, and its code rate holds
for the first 10 ms interval. At the reset values the 0.5 Hz handoff DLL runs
at 4 Hz and the 10 Hz SLL at 80 Hz through pull-in.

The SLL must be the faster of the two. A start a quarter chip off puts the
replica subcarrier a quarter period from the signal's, where the early and late
taps, which keep the prompt's subcarrier, are equal and the DLL discriminator
carries only noise. The code error then moves only once the SLL has turned the
subcarrier towards the main peak. A DLL widened to 16 Hz (v = 5) around a 10 Hz
SLL walks the code up to 0.1 chip further out in the first 10 ms, past the
point where the SLL turns towards the inverted peak, and the prompt, and with it
the PLL, is lost. The schedule therefore widens the SLL more than the DLL.

Keep ``dumps`` from 40 to 50 with the handoff settings. With 30 the narrowed
10 Hz PLL is still left to take out up to a quarter cycle, and with 60 more
channels switch to 10 ms dumps on the widened FLL.

The schedule applies to every channel in pull-in, host starts included, and it
is tuned for the handoff settings. A channel that you start with gains of your
own, in particular with the SLL off, can lose lock after the switch to 10 ms
dumps with the schedule on (seen in ``top_reacq_outage`` with the test's own
10 Hz gains). Write 0 to ``LOOP_PULLIN`` while such channels pull in, or give
them the handoff settings.

.. list-table::
   :header-rows: 1

   * - ``LOOP_PULLIN`` field
     - Bits
     - Reset
     - Meaning
   * - ``DUMPS``
     - 7:0
     - 45
     - Pull-in dumps with the widened PLL
   * - ``PLL_SHIFT``
     - 9:8
     - 1
     - Carrier widening w
   * - ``DLL_SHIFT``
     - 12:10
     - 3
     - DLL widening v
   * - ``SLL_SHIFT``
     - 14:13
     - 3
     - SLL widening u

Handoff settings
~~~~~~~~~~~~~~~~

Use a first-order FLL for handed-off channels (``fll_k2`` = 0). The FLL's
second integrator shares ``acc_accel`` with the PLL and keeps the frequency
ramp of the pull-in after the Doppler error is gone. With the 10 Hz FLL of
the tests, the frequency overshoots by 5 to 8 Hz after a 50 Hz start, which
is at the edge of the hold range of a 10 Hz PLL's proportional term (about
7.6 Hz at a quarter cycle), so the Costas error slips and the PLL lock
detector waits for the slow 75 ms decay of the overshoot.

Keep the FLL at 20 Hz and let the schedule widen it to 40 Hz. The FLL still
runs on the dump that switches the channel to 10 ms dumps, and the frequency
step it takes from one noisy 1 ms phase difference then holds for 10 ms. A
40 Hz FLL steps by about 3 Hz rms at 45 dB-Hz, so a 3-sigma step slips the
10 ms PLL and the channel is lost soon after its lock. The reset values of the handoff settings (``HANDOFF_LOOP_CFG0`` to
``HANDOFF_LOOP_CFG3`` and ``HANDOFF_LOCK_CFG``) are these, at code and
subcarrier spacings of 32.

.. list-table::
   :header-rows: 1

   * - Field
     - Survey
     - Lite
     - Setting
   * - ``pll_k1``, ``pll_k2``, ``pll_k3``
     - 3,211, 4,802, 7,123
     - 8,027, 12,006, 17,808
     - PLL 10 Hz
   * - ``fll_k1``, ``fll_k2``
     - 5,600, 0
     - 14,001, 0
     - First-order FLL 20 Hz
   * - ``dll_k1``
     - 1,469
     - 3,673
     - DLL 0.5 Hz
   * - ``sll_k1``
     - 10,485
     - 10,485
     - SLL 10 Hz
   * - ``lock_count``, ``cn0_lock_min``, ``coherent_epochs``
     - 10, 7,680, 1
     - 10, 7,680, 1
     - 30 dB-Hz

With these settings and the reset schedule, a handed-off channel at 45 dB-Hz
must reach ``TRACK_LOCKED`` with PLL lock within 100 ms of its start and hold
it, for every start within the acquisition's accuracy (code within a quarter
chip, Doppler within 62.5 Hz of either sign, any carrier phase).

Code loop
---------

.. code-block:: text

   aid(r)    = (r * 2788940) >>> 32            2788940 = round(2^32 / 1540)
   code_rate = (code_base + aid(carr_rate) + (((e_d * dll_k1) >>> 18) * 2^v)) mod 2^32

``aid`` is the carrier aiding (B1C carrier and chip rate differ by exactly
1,540), using the new ``carr_rate`` of the same dump, and v is the DLL widening of the
`Pull-in schedule`_ (0 outside it). ``code_base`` is set at
INIT and never changes in closed-loop tracking, so the DLL is first order
around the aided rate. For a DLL noise bandwidth B\ :sub:`d` and a
discriminator slope K\ :sub:`d` (e\ :sub:`d` / 2^15 per chip of error),
``dll_k1`` = 32 B\ :sub:`d` K\ :sub:`r` / K\ :sub:`d`.

Use K\ :sub:`d` = 1 / (1 - Δ), where Δ = ``code_spacing`` / 256 chip is the
shift of the early and late chips (1.143 for the default spacing of 32). The
lanes move only the chip edges of the early and late taps and keep the prompt's
subcarrier, so once the SLL has aligned the subcarrier the two taps behave like
a BPSK early-late pair. The slope of a full BOC(1,1) replica, 3 / (1 - 3Δ),
is about four times larger and would set the DLL to a quarter of the wanted
bandwidth. While the subcarrier is still far from aligned, the slope is smaller
than K\ :sub:`d`.

Subcarrier loop
---------------

``subc_ofs`` is the subcarrier phase offset from the code phase, in 2^-32
chip, so 2^31 is half a BOC(1,1) subcarrier period. The SLL adds a phase step
to it at every live dump, with M\ :sub:`2` = 1 on a 1 ms dump and 10 on a
10 ms dump, whatever the coherent epoch count.

.. code-block:: text

   subc_ofs' = (subc_ofs + ((e_s * sll_k1 * M2 * 2^u) >>> 4)) mod 2^32     (signed)

For an SLL noise bandwidth B\ :sub:`s` and a discriminator slope K\ :sub:`s`
(e\ :sub:`s` / 2^15 per chip of subcarrier error), ``sll_k1`` = 4 B\ :sub:`s`
T 2^21 / K\ :sub:`s` with T = 0.001 s. With ``sll_k1`` = 0 the offset stays at
0 and no side-peak step can happen. u is the SLL widening of the
`Pull-in schedule`_ on a 1 ms dump in ``TRACK_PULL_IN``, and 0 otherwise.

Side-peak recovery then looks at the new offset. The count is
``side_count`` in the row, and N is the lock-detector limit below.

.. code-block:: text

   if |subc_ofs'| > 2^30:
       if side_count + 1 >= N:
           subc_ofs' = subc_ofs' + 2^31 (mod 2^32), polarity toggles, side_count = 0
       else:
           side_count = side_count + 1
   else:
       side_count = 0

The step moves the offset by half a period toward zero. It inverts the
BOC(1,1) prompts, and the polarity bit toggles (see `Polarity`_) so that the
soft symbol keeps its sign. The update and record of the stepping dump carry
the new offset.

C/N0 estimator
--------------

The estimator keeps the mean magnitude m of the PLL prompt magnitude ``mag``
(CORDIC output), the mean absolute step a between the magnitudes of successive
live dumps, and the previous magnitude ``prev``, all 36-bit unsigned, and
compares m and a in the log domain. Taking steps between dumps keeps slow
amplitude changes (code pull-in, AGC) out of the noise estimate. For Gaussian
noise of σ per component the mean step is 2σ / sqrt(π), so
C/N0 = 2 m\ :sup:`2` / (π a\ :sup:`2` T).

.. code-block:: text

   first live dump after INIT:  m' = mag,  a' = mag >> 2
   later dumps:                 m' = m + ((mag - m) >>> 4)
                                a' = a + ((|mag - prev| - a) >>> 4)
   every live dump:             prev' = mag

   log2q(x) = 0 for x = 0, else 1024 * e + LOG2_TABLE[f]
              e = index of the leading one of x
              f = the 6 bits below the leading one (zero-filled when e < 6)
              LOG2_TABLE[f] = round(1024 * log2(1 + f / 64))

   cn0 = clamp((((log2q(m') - log2q(a')) * 1541) >>> 10) + OFS, 0, 65535)
   OFS = 7178 while sub_dump = 1 (T = 1 ms), 4618 otherwise (T = 10 ms)

``cn0`` is in 1/256 dB-Hz (1541 / 1024 is 20 log10(2) x 256 / 1024, and the
offsets are -10 log10(π T / 2) x 256). It is within about 0.3 dB of the exact
formula for m' and a' above 2^10. When a dump switches the channel to 10 ms
dumps, the stored m, a and prev are rescaled for the next dump to
``m' * 10``, ``(a' << 1) + a' + (a' >> 3) + (a' >> 5)`` (3.15625 a') and
``mag * 10`` for ``prev``, each saturating at 2^36 - 1.

Lock detectors
--------------

The PLL and FLL detectors judge running averages rather than single dumps,
because a 1 ms discriminator is too noisy to tell a slowly slipping carrier
from a locked one. Both averages are 16-bit values in the row, and
``>>>`` is an arithmetic shift.

.. code-block:: text

   pll_avg' = pll_avg + ((|e_p| - pll_avg) >>> A)          every live dump
   fll_avg' = fll_avg + ((e_f - fll_avg) >>> A)            live dumps with prev_valid
   A = 4 while sub_dump = 1 (1 ms dumps), 1 otherwise (10 ms dumps)

INIT sets ``pll_avg`` to 8192 (45 degrees, the mean of a free-running carrier)
and ``fll_avg`` to 0. The short average on 10 ms dumps lets the detectors
recover quickly from the transient of the switch, and those dumps are quiet
enough not to need more.

Each detector then has a count c, with N = ``lock_count`` (or 1
when ``lock_count`` is 0). A good dump sets c to min(c + 1, N), a bad dump to
max(c - 1, 0). A dump that leaves c at N sets the flag and one that leaves it at
0 clears it, whichever way c moved, and any other dump keeps the flag. A count
above an N that SETTINGS has lowered therefore steps down by one on each
bad dump and sets the flag when it reaches N.

.. list-table::
   :header-rows: 1

   * - Detector
     - Good dump
     - Updated on
   * - PLL
     - ``pll_avg' <= 4096`` (22.5 degrees)
     - Every live dump
   * - FLL
     - ``|fll_avg'| <= 910`` (5 degrees per dump, 14 Hz at 1 ms)
     - Live dumps with ``prev_valid``
   * - Code
     - ``cn0 >= cn0_lock_min`` (the new cn0)
     - Every live dump

Mode and loss of lock
---------------------

The state machine runs once per live dump, after the detectors.

.. list-table::
   :header-rows: 1
   :widths: 18 50 32

   * - State
     - Condition (new detector flags)
     - Result
   * - ``TRACK_PULL_IN``
     - PLL, FLL and code lock all set, and ``epoch`` = 1
     - ``TRACK_LOCKED``, ``sub_dump`` = 0 in this update, ``prev_valid``
       cleared, C/N0 filters rescaled, polarity set as below
   * - ``TRACK_PULL_IN``
     - Otherwise, when this is the 1,000th live dump since INIT
     - ``TRACK_LOST``, loss event
   * - ``TRACK_LOCKED``
     - Code lock clear, or PLL lock and FLL lock both clear
     - ``TRACK_LOST``, loss event
   * - ``TRACK_LOST``
     - Any
     - Stays lost until the next INIT

The pull-in time depends mostly on the carrier phase error at the start,
because the Costas error is weakest near a quarter cycle. At 45 dB-Hz with
B\ :sub:`n` = B\ :sub:`f` = 10 Hz and ``lock_count`` = 10, a channel started
on the true rate with a phase error of 0.17 to 0.24 cycle set PLL lock 51 to
89 ms after its start in ``make test-loop_lock_time`` (both builds, both
simulators). The two channels of ``top_lock``, whose phases are random,
reached ``TRACK_LOCKED`` 44 to 104 ms after their start (both builds, team
simulator).

A channel started by a handoff begins with the search's Doppler error, which
can reach a fine bin (62.5 Hz), and the FLL takes it out with the overshoot of
a second-order loop. The frequency integrator can then stay 3 to 5 Hz off for
about 100 ms while the PLL's proportional term holds the phase, and the FLL
detector's 14 Hz at 1 ms does not see it. With a small ``lock_count`` two good
1 ms dumps can declare lock in that state, and the 10 ms loop, whose FLL
detector allows 1.4 Hz, loses the channel again a few dumps later. Set
``lock_count`` to 10 in ``HANDOFF_LOCK_CFG``. A detector then needs ten bad 10
ms dumps to clear, and in ``top_reacq_outage`` a channel that locked in that
state kept its lock.

A locked channel whose PLL lock alone drops keeps tracking, so a carrier
transient (such as the one after the switch to 10 ms) is reported in the
flags without ending the track, as long as the frequency is held.

The switch happens only on a dump whose interval closed at the code epoch, and
its update applies D samples later, well before the next millisecond boundary,
so the next interval is exactly 10 ms. A lost channel keeps running its loops
in the mode it had (FLL terms off), keeps updating its detectors and keeps
sending one update per dump. ``loss_count`` counts loss events and
``loss_event_pulse`` is high for one cycle, the cycle after each is accepted on
``loss_events``. Loss of lock also clears the channel's sync state, so a lost
channel is back on the Costas error with ``sec_sync`` clear.

.. list-table::
   :header-rows: 1

   * - Loss event field
     - Value
   * - ``channel``, ``gen``, ``antenna``
     - From the dump that declared the loss
   * - ``epoch_sample``
     - The dump's ``sample`` if it closed at a code epoch, else the ``sample``
       of the channel's last dump that did (its INIT's ``start_sample`` before
       the first one). This is the sample at which the last code period began
   * - ``carr_rate``, ``code_rate``
     - The rates of that dump's update

Secondary-code synchronization
------------------------------

Each channel's sync state is one of collecting, waiting, found and done. INIT
puts it in collecting with no signs.

A live dump adds a sign when the state is collecting, the channel was in
``TRACK_LOCKED`` on 10 ms dumps before the dump, the dump closed at a code
epoch, ``cfg.sync_enable`` is set and the dump's new PLL lock flag is set. The
sign is 1 when the PLL prompt's I value is zero or positive, so sign i of a
vector is the raw prompt sign of the epoch at secondary index ``start_idx`` + i
(mod 1,800). A sign whose dump's ``sec_idx`` does not continue the vector
starts a new one at that dump. A dump that adds no sign while the state is
collecting clears the vector. When the vector holds N signs, with N =
``cfg.sync_signs`` (0 and values above 128 mean 128), the dump pushes a request
(``channel``, ``gen``, ``sec_code`` from the INIT, ``count`` N, ``start_idx``,
``signs``) and the state becomes waiting. Each channel has at most one request
out.

A sync result is matched to the channel by its ``channel`` field and taken as
follows.

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Result
     - Action
   * - ``gen`` live and state waiting, ``found`` set
     - State found, ``offset`` and ``polarity`` stored, ``sync_found_count``,
       ``sync_event``
   * - ``gen`` live and state waiting, ``found`` clear
     - State collecting with no signs, so the channel retries with a new
       vector, ``sync_failed_count``, ``sync_event``
   * - Any other result (stale generation, stopped channel, state not
       waiting, channel out of range)
     - Dropped, ``sync_stale_count``

The next live dump of a channel in the found state applies the result. Its
update carries ``sec_adjust`` = ``offset``, so the lane adds the offset to its
secondary index at the update's apply sample, and the polarity bit becomes the
result's ``polarity``. The state becomes done, and that update and record
carry ``sec_sync`` set. Because the dump's own labels are still the old ones,
four-quadrant tracking starts with the dump after it.

Loss of lock clears the sync state to collecting with no signs. A side-peak
step does the same to a channel that is not yet done, because it inverts the
prompt signs, and a result still out for it is then dropped as stale. STOP and
a restart clear the sync state through the generation and the next INIT.

Coherent integration
--------------------

Once the sync state is done, the engine wipes the secondary chip from the PLL
prompt (negates it when the dump's ``sec_chip`` is 1) and sums the wiped
prompts of N consecutive 10 ms dumps, where N is ``coherent_epochs`` (0 reads
as 1 and values above 10 as 10) of the committed settings. The sums are kept
per channel in a 48 x 72-bit flop array, read in the dump's issue beat and
written back with the row. Because of that, two dumps of one channel must be
at least three items apart, which always holds while the budget above is met,
and the checker asserts it.

The four-quadrant error of a dump that closes an interval is

.. code-block:: text

   e_c = angle(S) + polarity * 2^15        (mod 2^16, LSB 2^-16 cycle)

where S is the interval's sum shifted right by 4 before the CORDIC. For the
first dump of an interval the engine takes angle(wiped prompt) from the
dump's own prompt angle instead of the sum. The carrier filter runs on the
closing dump with e\ :sub:`c` and M\ :sub:`2` = 10 N, and holds on the other
dumps of the interval, whose updates repeat the rate in force. The record's
``coherent_disc`` is e\ :sub:`c` on a closing dump and 0 on every other dump.
Intervals count dumps, not secondary indices, so a sum runs across the wrap of
the secondary code from chip 1799 to 0 like any other. A side-peak step, loss
of lock and a change of ``coherent_epochs`` restart the interval. A change of
``coherent_epochs`` by SETTINGS, and the application of a sync result while
``coherent_epochs`` asks for more than 10 ms, also clear ``acc_accel``,
because the acceleration is held per update and would be wrong by the ratio
of the intervals. ``acc_freq`` is kept. A loop narrowed in one step carries
the wide loop's frequency error into a slow transient, so narrow in steps (for
example 10 ms at 10 Hz, then 20 ms at 4 Hz, then 100 ms at 0.5 Hz) and let
each settle.

The DLL, SLL, C/N0 estimator and lock detectors keep working on every 10 ms
dump, and soft symbols stay 10 ms long.

Polarity
--------

The polarity bit says that the Costas loop settled half a cycle off, so that
the pilot prompt has the opposite sign to the one the signal definition gives.
It changes in three places:

* On the dump that switches a channel to ``TRACK_LOCKED``, it is set to the
  sign bit of the PLL prompt's I value, inverted when the dump's ``sec_chip``
  is 1 (secondary chip 0 counts as +1 and chip 1 as -1).
* On every side-peak step it toggles. When both happen on one dump, the step
  toggles the value set at the switch.
* On the dump that applies a sync result, it is set to the result's
  ``polarity``.

The first rule resolves the half cycle only if the lane's secondary index is
right, as after a start with a known secondary phase. Without that, the bit
is arbitrary until secondary synchronization sets it. The update and record
of the dump that changes the bit carry the new value, while that dump's own
soft symbol uses the old one.

Soft symbol
-----------

The soft symbol is the data prompt's in-phase value with polarity applied
(negated when the polarity bit is 1). In 10 ms mode every dump with
``epoch`` = 1 closes a symbol, and its value is that dump's data I. In pull-in
the engine sums the sub-dumps' data I and counts them (saturating at 15). A
sub-dump with ``epoch`` = 1 closes a symbol only if the count including it is
exactly 10, and the sum and count restart at zero after every ``epoch`` = 1
dump. The sum wraps at 32 bits. ``FLAG_SYMBOL`` marks a record that closes a
symbol, and ``soft_symbol`` is 0 in every other record.

Update
------

Every live dump gives one update, and no other item does. This also holds in
streaming mode.

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ``lane``, ``slot``, ``gen``
     - From the dump event
   * - ``apply_sample``
     - ``dump.sample + cfg.apply_delay`` (48-bit wrap), or the host's sample
       in streaming mode (see `Streaming mode`_)
   * - ``carr_rate``, ``code_rate``
     - New rates from the loops, or the host rates in streaming mode
   * - ``subc_ofs``
     - New subcarrier offset
   * - ``sec_adjust``
     - The sync offset on the dump that applies a sync result, else 0
   * - ``sub_dump``
     - 1 in pull-in, 0 from the switching dump on
   * - ``status.cn0``
     - New cn0
   * - ``status.state``
     - New state
   * - ``status`` flags
     - New PLL, FLL and code lock flags, ``sec_sync`` (set once the sync
       state is done), polarity bit

Tracking record
---------------

Every dump gives one record (``track_record_t`` packed into ``entry_t``),
except a live dump in streaming mode, which gives a dump record instead.

.. list-table::
   :header-rows: 1

   * - Field
     - Live dump
     - Stale dump
   * - ``entry_type``
     - ``ENTRY_TYPE_TRACK``
     - same
   * - ``channel``
     - ``{lane, slot}`` zero-extended
     - same
   * - ``gen``, ``sample_hi``, ``sample_lo``, ``ms_idx``, ``sec_idx``,
       ``sec_chip``, ``antenna``
     - From the dump event
     - same
   * - ``seq_num`` and all reserved fields
     - 0
     - 0
   * - ``flags``
     - ``FLAG_POLARITY``, ``FLAG_PLL_LOCK``, ``FLAG_FLL_LOCK``,
       ``FLAG_CODE_LOCK`` and ``FLAG_SEC_SYNC`` as in the update,
       ``FLAG_EPOCH`` = ``epoch``, ``FLAG_SYMBOL`` as above
     - ``FLAG_DISCARDED`` and ``FLAG_EPOCH`` = ``epoch`` only
   * - ``track_state``
     - New state, zero-extended
     - 0 (``TRACK_IDLE``)
   * - ``pilot_i``, ``pilot_q``
     - The PLL prompt tap as dumped (no polarity)
     - same
   * - ``data_i``, ``data_q``
     - ``TAP_DATA_P`` as dumped
     - same
   * - ``soft_symbol``
     - As above
     - 0
   * - ``pll_disc``, ``fll_disc``, ``dll_disc``, ``sll_disc``,
       ``coherent_disc``
     - As above
     - 0
   * - ``cn0``, ``carr_rate``, ``code_rate``, ``subc_ofs``
     - As in the update
     - 0

Streaming mode
--------------

A channel whose committed ``loop_cfg_t`` has ``stream_mode`` set is tracked by
host software. The engine still runs the discriminators, C/N0 estimator, lock
detectors, mode, loss of lock and secondary sync on every dump, but it closes
no loop. The carrier filter holds, the SLL and side-peak recovery are off, so
``subc_ofs`` stays where it was, and every update carries the host rates in
force.

The host writes rates with a RATES item, with the apply sample h in
``start_sample``. A later RATES item replaces one that is still waiting. For a
dump with base apply sample b = ``sample`` + D, waiting rates are due when
h − b < W, with W = one millisecond of samples less 64 (40,856 in survey and
16,304 in lite), because the lane's pending register must be free again before
the next dump's update arrives. Due rates become the rates in force and go out
with that dump's update, whose ``apply_sample`` is h when h > b and b
otherwise, so rates written late apply at the first possible sample. Rates that
are not yet due wait for a later dump. The rates in force start as the INIT's
rates and follow the loop's own rates while the channel is in closed-loop
tracking, so switching to streaming mode keeps the channel where it was. While
streaming, the engine sets ``acc_freq`` to the rate in force and ``code_base``
to the code rate in force less its aiding, so clearing ``stream_mode`` resumes
closed-loop tracking from the host's rates.

Every live dump of a streaming channel gives one dump record
(``dump_record_t``, entry type ``ENTRY_TYPE_DUMP``) on ``track_records``. A
stale dump still gives a discarded tracking record.

.. list-table::
   :header-rows: 1
   :widths: 22 14 64

   * - Field
     - Bits
     - Value
   * - ``entry_type``, ``channel``, ``gen``
     - 8 each
     - ``ENTRY_TYPE_DUMP``, ``{lane, slot}``, the dump's generation
   * - ``flags``
     - 8
     - ``FLAG_POLARITY``, the lock flags and ``FLAG_SEC_SYNC`` as in the
       update, ``FLAG_EPOCH`` = ``epoch``
   * - ``seq_num``
     - 32
     - 0, stamped by the DMA
   * - ``sample_hi``, ``sample_lo``
     - 16, 32
     - The dump sample
   * - ``ms_idx``, ``sec_chip``, ``sec_idx``
     - 4, 1, 11
     - The dump event's labels
   * - ``taps[k].i``, ``taps[k].q``
     - 27 each
     - Tap k of the dump (``TAP_DATA_P`` = 0 to ``TAP_QMBOC_P`` = 6) shifted
       right by ``tap_shift`` (arithmetic). Tap 6 is 0 in lite
   * - ``tap_shift``
     - 3
     - The smallest shift (0 to 5) that fits every tap of the dump into 27
       bits
   * - ``antenna``
     - 1
     - The dump's antenna

The tap fields are narrowed to 27 bits because seven complex 32-bit taps and
the header do not fit 512 bits. The lane specification bounds a 10 ms QMBOC
tap to 31 bits, so a plain 27-bit field could overflow. The per-record shift
keeps every value exact up to 2^26 in magnitude and drops at most the shift's
low bits above that, so no tap ever wraps.

Status
------

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
   * - ``item_count``
     - Items accepted (dumps, loop commands and sync results), wrapping
   * - ``max_latency``
     - Largest number of cycles from a dump's acceptance cycle to the cycle its
       update is accepted on ``loop_update``, saturating at 65,535
   * - ``loss_count``
     - Loss events accepted, wrapping
   * - ``discard_count``
     - Stale dumps, wrapping
   * - ``sync_found_count``, ``sync_failed_count``, ``sync_stale_count``
     - Sync results taken as found, failed and stale (see
       `Secondary-code synchronization`_), wrapping
   * - ``sync_last``
     - The last sync result accepted on ``sync_results``, stale or not

``reacquire`` is not used by the engine, because the channel manager decides
what a loss event leads to.

Assertions
----------

The bound checker (``kg_loop_engine_chk``) asserts the following:

* ``valid`` and payload of every output hold until ``ready``.
* Inputs are accepted only at beat starts, at most one per beat and one input
  at a time.
* Two dumps of one channel are accepted at least three beats apart.
* A sync request holds until ``ready``, and its count is 1 to 128 and its
  start index below 1,800.
* ``dump_rd.rvalid`` comes ``DUMP_RD_LATENCY`` cycles after ``req``.
* Each accepted dump gives exactly one record and, if live, one update, in
  acceptance order. The checker keeps its own generation table from the
  accepted INIT and STOP commands to decide which dumps are live, and checks
  ``FLAG_DISCARDED``, ``gen``, ``sample``, the entry type and
  ``apply_sample``, which is the dump sample plus D or up to one millisecond
  of samples later.
* Every dump's record and update leave within 384 cycles of its acceptance,
  unless an output was held by ``ready`` since the queue was last empty.
* Every update's ``apply_sample`` is later than the current ``sample_n`` when
  it leaves, once a ``slot_start`` has been seen (the budget is met).
* The divider results arrive in phases 11 and 13 of a beat.
* No output is valid in the cycle after a reset cycle.
