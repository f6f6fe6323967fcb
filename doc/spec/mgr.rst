Channel manager
===============

The channel manager owns the start, stop, antenna and generation of every channel. It takes host
commands from the register file's commit and loss-of-lock events from the loop engine, keeps a
small state per channel, and sends lane commands to the correlator lanes and init, settings and
stop items to the loop engine's ordered queue. A START command carries a code phase given at a
reference sample forward to the channel's start sample with exact integer arithmetic, so the
channel starts on the code phase that the host's reference implies.

Ports
-----

===================  =========  ====================================================================
port                 direction  description
===================  =========  ====================================================================
``slot``             in         sample slot bus, gives the current sample n
``host_cmds``        in         committed host commands (``host_cmd_t``)
``lane_cmd``         out        lane commands (``lane_cmd_t``), lane = channel / 8, slot = channel % 8
``loop_cmds``        out        loop engine items (``loop_cmd_t``)
``loss_events``      in         loss of lock (``loss_event_t``), always accepted
``status``           out        ``mgr_status_t``: active and reacquisition bitmaps, error count, busy
``cmd_error_event``  out        one-cycle pulse for every refused command
===================  =========  ====================================================================

Channel state
-------------

Each channel has an 8-bit generation, an active bit, an allocated bit, its antenna, its
reacquire setting, a reacquisition-pending bit and a release-pending bit. All of them reset to
zero, so every channel starts free and stopped with generation 0. A channel is free when it is not
allocated. START allocates the channel and makes it active, STOP makes it inactive but keeps it
allocated, and RELEASE makes it inactive and free. The free bitmap drives a priority encoder that
gives the lowest free channel. Nothing uses that result yet, and it is kept for the acquisition
results, which will take a channel from it when they ask for automatic assignment.

Commands
--------

Every command is decided in the order of arrival, at the moment it enters the decision stage, with
n the sample on the slot bus in that cycle. The start sample is s1 = n + 512. This margin of 512
samples (4,096 core cycles in survey and 10,240 in lite) covers the manager's 21-cycle pipeline, the
output queues and eight code-fetch loads of one lane at 384 cycles each. Every field of an output that the table below does not name is
zero.

.. list-table::
   :header-rows: 1
   :widths: 10 35 55

   * - command
     - accepted when
     - outputs and state change
   * - START
     - channel below the build's channel count, channel not active, antenna below the build's
       antenna count, ref_chip < 10,230, ref_sec_idx < 1,800, reference in range
     - generation + 1, lane START at s1 with the handoff NCO state, loop INIT with the same
       generation, s1, antenna, rates and loop settings. The channel becomes active and allocated
       and takes the antenna and the reacquire bit from the command.
   * - STOP
     - channel below the build's channel count
     - generation + 1, lane STOP at s1, loop STOP with s1. The channel becomes inactive and its
       pending bits clear.
   * - RELEASE
     - channel below the build's channel count
     - as STOP, and the channel is also freed
   * - MOVE
     - two-antenna build, channel active, 64 <= move_sample - n < 256
     - lane MOVE with the current generation at move_sample, to the antenna other than the
       channel's own, which the manager then records. The bank's antenna field is ignored.
   * - LOOP
     - channel below the build's channel count, channel active
     - loop SETTINGS with the current generation and the command's loop settings. The channel
       takes the new reacquire bit.
   * - NOP
     - always
     - nothing, and it is not counted

A command that fails its condition, or that has an operation code of 6 or 7, is refused. It
produces no output and does not change the channel, ``cmd_error_event`` pulses and
``status.cmd_error_count`` counts it (16 bits, saturating at 65,535). STOP and RELEASE are never
refused for a valid channel, even when the channel is already stopped, so you can always use them
to bring a channel to a known state.

The lane START carries ``op`` = START, the antenna, the codes and spacings of the command,
``sub_dump`` = 1, and the NCO state: carrier phase 0, carrier cycles 0, carrier rate as given, code
rate, chip, fraction, millisecond and secondary index from the handoff below, and subcarrier offset
0. The loop INIT carries the same generation, start sample s1, antenna, carrier rate and code rate,
and the command's loop settings. STOP items and lane STOP commands carry the new generation and the
channel's antenna.

Handoff arithmetic
------------------

A phase given at a sample is the phase that the NCO uses for that sample, before its advance. The
code rate in chips per sample, scaled by 2^32, is

    code_rate = CODE_RATE_NOMINAL + floor(carr_rate / 1540)

where the division is exact floor division of the signed carrier rate (toward minus infinity), and
``CODE_RATE_NOMINAL`` is floor(2^32 / samples per chip). Let d = s1 - ref_sample as a signed number.
The command is accepted when -2^24 < d < 2^24, that is within 0.41 s in survey and 1.02 s in lite,
and refused otherwise. The reference may lie before or after s1. The code phase in units of 2^-32
chip is

    F = (ref_chip * 2^32 + ref_code_frac) + d * code_rate

and the phase at s1 is

    frac = F mod 2^32,  T = floor(F / 2^32)

    chip = T mod 10,230,  sec_idx = (ref_sec_idx + floor(T / 10,230)) mod 1,800

    ms_idx = floor(chip / 1,023)

where every mod gives a result from 0 up. The reference millisecond index is not used, because the
chip index already gives it. The hardware computes these with constant reciprocal multiplies and a
one-step correction, and the results are exact for every accepted input.

Loss of lock
------------

A loss event whose generation differs from the channel's, or that names an inactive channel, is
stale and dropped. A loss event that arrives in the same cycle as a decision that changes the
channel's generation is stale too. For a current event, a channel whose reacquire bit is set gets
its reacquisition-pending bit, which is tagged with the channel's generation because any change of
generation clears it. The bit stays set and is shown in ``status.reacq_pending`` until STOP or
RELEASE clears it. It will be served round-robin ahead of the host commands once the acquisition
engine exists. A channel without the reacquire bit gets its release-pending bit instead, and the
manager releases it as if the host had sent RELEASE. Release requests are taken lowest channel
first, ahead of host commands, one per cycle while the pipeline has room. A release whose channel
generation has changed since the loss is dropped.

Because both bitmaps take one event per cycle and hold it until it is served, loss events from all
channels at once are never lost.

Throughput and status
---------------------

Commands enter a fixed-length pipeline. A command accepted at clock edge k is decided (its
generation and state change, or its refusal) in the cycle after edge k + 1, and its outputs enter
the output queues at edge k + 21. The manager accepts a new command while the number of commands
in the pipeline plus the fuller output queue's level is below four, so four commands can be in
flight and commands can be accepted on consecutive cycles. ``host_cmds.ready`` and
``loss_events.ready`` are low in reset and in the first cycle after it, and ``loss_events.ready``
is high at all other times.

The lane port is a single queue in command order, and the lane holds a channel's next command
until the previous one for that channel has applied. A lane also takes a START only when its code
fetch can take a load, which is at most once per 384 cycles. A burst of STARTs is therefore on time
when you issue them round-robin over the lanes (channel 0, 8, 16 and so on), and STARTs that wait
behind another lane's loads can apply late. A second command for a channel less than 512
samples after its START, or before its MOVE's sample, therefore also delays the commands queued
behind it. Those can reach the lane after their apply sample, and the lane then applies them late
with its phase correction (exact for up to 255 samples) and counts them. The MOVE lead of at most
255 samples keeps every such delay within that range. You avoid the delay by leaving a channel
alone until its last command has applied. Outputs leave in command order on each port. ``status.active`` and
``status.reacq_pending`` show the channel bits (bits at and above the build's channel count are
zero), and ``status.cmd_busy`` is set while any command is in the pipeline or an output queue.

1PPS and time mark
==================

A build with timing ports (lite) has a 1PPS output and a time-mark input, handled on the core clock
against the sample slot bus. A slot's cycle number starts at 0 in the cycle of ``slot_start`` and
counts up to the next slot start.

1PPS output
-----------

With ``pps_cfg.enable`` set, a pulse is due in the cycle whose slot is that of sample
``first_sample + k * period`` (k = 0, 1, ...) and whose slot cycle equals ``pps_cfg.cycle``. The
output is registered, so ``pps_out`` rises at the clock edge that ends that cycle and stays high for
``pps_cfg.width`` cycles. You can place the edge in steps of one core cycle (1/20 of a sample in
lite). The first pulse is scheduled when the enable is set, so you must set
``first_sample`` ahead of the current sample before you enable the output, and ``cycle`` below the
cycles per sample. A pulse scheduled while the output is already high restarts the width count. A
width of zero gives no pulse, and a period of zero gives a single pulse. Clearing the enable lowers
the output in the next cycle.

Time mark
---------

The time-mark input is asynchronous. It passes a two-flop synchronizer, and a rising edge records
the sample number and slot cycle, counts (16 bits, wrapping) and pulses the time-mark event for one
cycle. The recorded time is the slot's sample number and cycle two cycles before the one in which the
synchronizer output is first seen high, which removes its latency and is the cycle in which the
input rose. The edge happened in the recorded cycle, or one cycle earlier when the
first flop resolved late, so the uncertainty is one core cycle (3.055 ns). The input must stay high
and low for at least two core cycles for every edge to be seen.
