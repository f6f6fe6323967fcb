1PPS and time mark
==================

The timing unit (``kg_timing``) drives the 1PPS output and stamps the time-mark
input of the lite build. Both work in sample time: a time is a receiver sample
number n and the core cycle within that sample's slot, which counts from 0 in
the cycle of ``slot_start``. With 20 core cycles per sample in lite, a pulse
edge is placed and a mark is stamped to 1/20 of a sample (3.055 ns). The unit
is present only in builds with ``HAS_TIMING_PORTS``, and the core ties its
outputs to zero otherwise.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Meaning
   * - ``clk``, ``rst_n``
     - in
     - Core clock and synchronous reset
   * - ``slot``
     - ``kg_slot_if.sink``
     - Sample slot bus, of which ``sample_n`` and ``cycle`` are used
   * - ``time_mark_in``
     - in
     - Asynchronous time-mark input
   * - ``pps_out``
     - out
     - 1PPS output, registered
   * - ``pps_cfg``
     - in, ``pps_cfg_t``
     - Settings, steering and the time-mark acknowledge
   * - ``pps_status``
     - out, ``pps_status_t``
     - Time and count of the pulses
   * - ``time_mark_status``
     - out, ``time_mark_status_t``
     - Stamp, count and flags of the time marks
   * - ``time_mark_event``
     - out
     - One-cycle pulse per time mark
   * - ``pps_event``
     - out
     - One-cycle pulse per pulse edge

.. list-table::
   :header-rows: 1

   * - ``pps_cfg`` field
     - Bits
     - Meaning
   * - ``enable``
     - 1
     - Run the 1PPS schedule
   * - ``polarity``
     - 1
     - 0 for a high pulse on a low idle level, 1 for a low pulse on a high
       idle level
   * - ``first_sample``, ``cycle``
     - 48, 5
     - Time of the first pulse at enable, and of the steered pulse at a steer
       write. ``cycle`` must be below the cycles per sample
   * - ``period``
     - 32
     - Samples from one pulse to the next
   * - ``correction``
     - 16, signed
     - Core cycles added to every period
   * - ``width``
     - 16
     - Pulse width in core cycles
   * - ``steer_write``
     - 1
     - One-cycle pulse: take ``first_sample``, ``cycle``, ``period`` and
       ``correction`` at the next pulse end
   * - ``time_mark_ack``
     - 1
     - One-cycle pulse: the host has read the pending mark

.. list-table::
   :header-rows: 1

   * - Status field
     - Bits
     - Meaning
   * - ``pps_last_sample``, ``pps_last_cycle``
     - 48, 5
     - Time of the last pulse edge
   * - ``pps_count``
     - 32
     - Pulse edges since reset, wrapping
   * - ``sample_n``, ``cycle``
     - 48, 5
     - Stamp of the pending time mark
   * - ``count``
     - 16
     - Time marks since reset, wrapping
   * - ``pending``
     - 1
     - A mark is stamped and not yet acknowledged
   * - ``overrun``
     - 1
     - A further mark came while one was pending

1PPS output
-----------

A pulse is due at a time T, a sample and a cycle. In the cycle whose slot time
equals T the unit fires, so ``pps_out`` leaves its idle level at the clock edge
that ends that cycle and returns to it after ``width`` cycles. ``pps_event``
is high in the first cycle of the pulse, and ``pps_status`` shows T and the
incremented count from that cycle on. The idle level is ``polarity``, so you
should change ``polarity`` only while the output is disabled. A width of 0
gives no pulse on the output, while the event, the status and the schedule go
on as for any other pulse.

When you set ``enable``, the unit takes ``first_sample``, ``cycle``,
``period`` and ``correction``, and the first pulse is due at
(``first_sample``, ``cycle``). Set ``first_sample`` at least one sample ahead
of the current sample before you set ``enable``. After every pulse, in the
cycle after its last cycle (the *pulse end*), the next pulse is scheduled
``period`` samples plus ``correction`` core cycles after the last one. In core
cycles, with P the period, C the correction and CPS the cycles per sample,

   T\ :sub:`k+1` = T\ :sub:`k` + P × CPS + C,

and the sample and cycle of T\ :sub:`k+1` follow from it with the cycle kept
below CPS. The interval P × CPS + C must be at least ``width`` + 8 cycles, or
the unit misses its next time and stops pulsing. A period of 0 gives a single
pulse. Clearing ``enable`` returns the output to the idle level in the next
cycle and drops any steer write not yet taken.

Steering
~~~~~~~~

You steer the output by writing ``first_sample``, ``cycle``, ``period`` and
``correction`` and pulsing ``steer_write``. The unit holds these values and
takes them at the first pulse end that comes at or after the write, so a write
during a pulse or in the cycle of its end applies at that pulse's end, and a
later write applies at the end of the next pulse. A steer write while the
output is disabled has no effect. At that pulse end the held
period and correction become the ones in force, and the next pulse is due at
the written (``first_sample``, ``cycle``) when ``first_sample`` is at least two
samples after the sample of the pulse end. Otherwise the written time is
dropped and the next pulse follows from the last one with the new period and
correction. A later write before the pulse end replaces an earlier one.

So you normally steer once per second: after the pulse of second k you write
the time of the pulse of second k + 2 together with the period and correction
that follow it, and it applies at the end of pulse k + 1. A pulse is never
moved once it is scheduled and is never cut short, because the next one is
scheduled only after its end. After a single pulse (period 0), a steer write
with a written time ahead schedules the next pulse.

Time mark
---------

The input passes a two-flop synchronizer (``kg_sync_2ff``). A rising edge is
stamped with the slot time of the cycle in which the input rose, which is the
cycle two before the one in which the synchronizer output is first seen high.
The edge happened in the stamped cycle, or one cycle earlier when the first
flop resolved late, so the uncertainty is one core cycle. The input must stay
high and low for at least two core cycles for every edge to be seen.

Every rising edge increments ``count`` and pulses ``time_mark_event`` once,
three cycles after the cycle in which the input rose. A mark that comes while
none is pending is stamped into ``sample_n`` and ``cycle`` and sets
``pending``. A mark that comes while one is pending sets ``overrun`` and keeps
the first stamp. ``time_mark_ack`` clears ``pending`` and ``overrun``. A mark
that is first seen high in the cycle of the acknowledge pulse (the cycle after
the ``TMARK_ACK`` write is carried out) or later is stamped and pending, with
``overrun`` clear. One seen earlier is cleared by the acknowledge.

Reset
-----

A core reset sets ``pps_out`` low, clears both status records and both events,
and drops the schedule and any held steer write. From the first cycle after
reset the unit behaves as after a new enable, so an ``enable`` already set
schedules the first pulse at (``first_sample``, ``cycle``), and a time mark in
that cycle is stamped.

Assertions
----------

``kg_mgr_timing_chk`` asserts that the output is at the idle level while
disabled and low in reset, that every pulse lasts exactly ``width`` cycles,
that no edge comes while a pulse is active, that both events are single
cycles, and that ``overrun`` is only set with ``pending``.

Verification
------------

The testbench (``dv/unit/timing``) drives a slot bus that crosses a 32-bit
sample boundary and checks the unit against a reference model of the rules
above, stepped once per cycle. For ``timing_wrap`` it restarts sample time in
reset shortly before the wrap of the 48-bit counter. The model computes pulse times in core cycles
and splits them into sample and cycle itself. Time marks come from the
time-mark source model at random offsets from the clock edges.

.. list-table::
   :header-rows: 1

   * - Test
     - Content
   * - ``timing_pps``
     - Random periods, widths and first times in both polarities, a single
       pulse, a zero width, and a disable in the middle of a pulse
   * - ``timing_steer``
     - Twelve seconds of 4,000 samples with random corrections up to
       ±32,767 cycles in lite, steer writes during a pulse, in the cycle of
       its end, one cycle after it and between pulses, and a written time in
       the past, every edge time and width checked
   * - ``timing_mark``
     - Forty marks at random times with their stamps, counts and events,
       overrun set by a second mark and cleared by the acknowledge
   * - ``timing_reset``
     - Reset in the middle of a pulse with a mark pending, then the output
       enabled and a mark stamped in the first cycle after reset
   * - ``timing_wrap``
     - Pulse trains that step across the wrap, onto its last cycle and onto
       sample 0, a steer from before the wrap to after it, a time before the
       wrap written after it and dropped, and written times 2\ :sup:`47` (dropped) and
       2\ :sup:`47` − 1 (taken) samples after the pulse end

All five tests pass in both builds under both simulators with seeds ``amber``
and ``birch``.
The survey build has no timing ports, and its run checks the unit with 8 core
cycles per sample only. The periods are far shorter than a second to keep the
runs short, which the rules do not depend on. At the top level, ``top_pps``,
``top_time_mark``, ``top_pps_modes`` and ``top_mark_stamp`` run the unit
through the registers in the lite build, and in the survey build they check
that its registers read zero.
