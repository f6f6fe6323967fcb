Channel manager
===============

The channel manager owns the start, stop, antenna and generation of every channel, and it connects
the acquisition engine to the channels. It holds the host's search jobs in a queue, offers them to
the acquisition engine, and hands every passing result with the handoff flag to a channel, so a
satellite is found, started in pull-in and tracked with no host arithmetic. It also carries out the
host's channel commands, restarts channels that lose lock through narrow reacquisition searches,
and reports results, channel events and the notch events of the front end to the host through an
event queue.

Every command that changes a channel goes through one pipeline. The pipeline picks the sample at
which the command applies in the lane, from a booking of the lane port that guarantees that no
START is ever late, and moves the code phase from its reference sample to that sample with exact
integer arithmetic. The lane command then goes to the correlator lanes and the matching item to the
loop engine's ordered queue.

Ports
-----

=====================  =========  ==================================================================
port                   direction  description
=====================  =========  ==================================================================
``slot``               in         sample slot bus, gives the current sample n
``host_cmds``          in         committed host commands (``host_cmd_t``)
``host_jobs``          in         search jobs pushed by the host (``acq_job_t``)
``lane_cmd``           out        lane commands (``lane_cmd_t``), lane = channel / 8, slot = channel
                                  % 8
``loop_cmds``          out        loop engine items (``loop_cmd_t``)
``loss_events``        in         loss of lock (``loss_event_t``), always accepted
``acq_jobs``           out        jobs to the acquisition engine (``acq_job_t``)
``acq_hint``           out        antenna of the next job (``acq_hint_t``)
``acq_banks``          in         frozen window and capture of the engine (``acq_banks_t``)
``acq_results``        in         search results (``acq_result_t``)
``notch``              in         notch events of the front end (``kg_notch_if``), with its drop pulse
``handoff_cfg``        in         spacings and loop settings of a channel started by a handoff
``reacq_cfg``          in         coarse bins, snapshots, power shift and thresholds of a
                                  reacquisition search
``event_pop``          in         one-cycle pulse that drops the oldest event
``status``             out        ``mgr_status_t``, described under Status
``cmd_error_event``    out        one-cycle pulse for every refused host command
``job_refused_event``  out        one-cycle pulse for every job pushed into a full queue
``mgr_event``          out        one-cycle pulse for every event that enters the event queue
``notch_event``        out        one-cycle pulse for every notch event that enters the event queue
=====================  =========  ==================================================================

``host_cmds.ready``, ``host_jobs.ready``, ``loss_events.ready`` and ``acq_results.ready`` are low in
reset and in the first cycle after it, and ``acq_jobs.valid`` is low in reset. ``host_jobs.ready``
and ``loss_events.ready`` are high at all other times. ``notch.ready`` is low in reset and while the
notch holding register is full.

Channel state
-------------

Each channel has an 8-bit generation, an active bit, an allocated bit, its antenna, its reacquire
setting, four request bits (reacquisition pending, reacquisition searching, wait for a new capture
and release pending) and a 4-bit retry count. All of them reset to zero, so every channel starts
free and stopped with generation 0. A channel is free when it is not allocated. START allocates
the channel and makes it active, STOP makes it inactive but keeps it allocated, and RELEASE makes
it inactive and free. Every START, STOP and RELEASE raises the generation and clears the request
bits and the retry count. The lowest free channel is found by a priority encoder over the free
bitmap.

Host commands
-------------

Every command is decided in order of arrival. With n the sample on the slot bus when the command
enters the pipeline, its apply sample s1 comes from the lane-port booking below. Every field of an
output that the table does not name is zero.

.. list-table::
   :header-rows: 1
   :widths: 10 35 55

   * - command
     - accepted when
     - outputs and state change
   * - START
     - channel below the build's channel count, channel not active, antenna below the build's
       antenna count, ref_chip < 10,230, ref_sec_idx < 1,800, -2^24 < s1 - ref_sample < 2^24
     - generation + 1, lane START at s1 with the handoff NCO state, loop INIT with the same
       generation, s1, antenna, rates, secondary code and loop settings. The channel becomes active
       and allocated and takes the antenna and the reacquire bit from the command.
   * - STOP
     - channel below the build's channel count
     - generation + 1, lane STOP and loop STOP at s1. The channel becomes inactive.
   * - RELEASE
     - channel below the build's channel count
     - as STOP, and the channel is also freed
   * - MOVE
     - two-antenna build, channel active, 64 <= move_sample - n < 256, and move_sample after the
       booked port time
     - lane MOVE with the current generation at move_sample, to the antenna other than the
       channel's own, which the manager then records. The bank's antenna field is ignored.
   * - LOOP
     - channel below the build's channel count, channel active
     - loop SETTINGS with the current generation and the command's loop settings, and the channel
       takes the new reacquire bit. With ``rates`` set (``CMD_COMMIT.RATES``) the item is a loop
       RATES item instead, described below.
   * - NOP
     - always
     - nothing, and it is not counted

A command that fails its condition, or that has an operation code of 6 or 7, is refused. It
produces no output and does not change the channel, ``cmd_error_event`` pulses and
``status.cmd_error_count`` counts it (16 bits, saturating). STOP and RELEASE are never refused for
a valid channel, so you can always use them to bring a channel to a known state.

The lane START carries the antenna, the codes and spacings of the command, ``sub_dump`` = 1, and
the NCO state: carrier phase 0, carrier cycles 0, carrier rate as given, code rate, chip, fraction,
millisecond and secondary index from the handoff arithmetic, and subcarrier offset 0.

A rate write is meant for a channel in the software-loop mode (``stream_mode`` set). It takes three
fields of the committed bank: the carrier rate from ``CH_CARR_RATE``, the code rate from
``CH_REF_CODE_FRAC`` and the apply sample from ``CH_MOVE_SAMPLE``. The loop RATES item carries
them as ``carr_rate``, ``code_rate`` and ``start_sample``, with the current generation and the
bank's loop settings. The loop engine applies the rates at that sample, so you must give a sample
far enough ahead for the loop engine's queue.

Start scheduling
----------------

A lane takes a START only at least 144 cycles before the slot of its apply sample, takes one START
per 384 cycles into its code fetch, and holds a channel's next command until the previous one has
applied. The lane port is one queue in command order, so a command waits for the lane of every
command ahead of it. The manager therefore books the port. It keeps ``port_free``, the sample from
which every command sent so far has applied, and for each lane ``lane_free``, the sample from which
that lane's code fetch can take another START. With e = n + PIPE, a command is booked as follows,
where max gives the later sample.

=========================  ===================================  ====================================
command                    taken by the lane at sample a        apply sample and new bookings
=========================  ===================================  ====================================
START to lane l            a = max(e, port_free, lane_free[l])  s1 = a + FETCH, port_free = s1 + 1,
                                                                lane_free[l] = a + LOAD
STOP, RELEASE              a = max(e, port_free)                s1 = a + 2, port_free = s1 + 1
MOVE                       a = max(e, port_free)                move_sample, which must be after a,
                                                                port_free = move_sample + 1
=========================  ===================================  ====================================

=========  =========================================  ======  ====
constant   meaning                                    survey  lite
=========  =========================================  ======  ====
PIPE       pipeline and queue latency, in samples     5       3
FETCH      START lead over the sample it is taken in  23      13
LOAD       code-fetch interval, in samples            49      21
MINLEAD    least lead that the lane needs             19      9
=========  =========================================  ======  ====

A command is booked when it enters the pipeline, before its checks, so a refused command can only
delay later ones. A MOVE is booked only when move_sample lies in its window (64 <= move_sample - n <
256), so a refused MOVE with a far sample cannot hold back the commands after it. Since every START is taken by sample a and applies FETCH samples later, and
FETCH is above the lane's least lead, no START is ever late. The bound checker asserts this at the
lane port (``a_start_on_time``: a START taken in sample n has ``apply_sample`` at least MINLEAD
samples after n, and any other command has ``apply_sample`` after n). Booking only delays a START and
never changes its phase, because the handoff is computed for the booked sample. After a reset every
booking holds n of the first cycle after it, which is the cleared count when the front end is reset
with the core, and a booking that e has passed is moved up to e, the port's in every cycle and the
lanes' one per cycle in turn, so that no booking grows old enough to look ahead of n again.

The bound follows from the table. With nothing booked, a START entering at sample n applies at n +
PIPE + FETCH, and k STARTs to one lane in a burst apply at most at n + PIPE + FETCH + (k - 1) x LOAD.
Eight handoffs to one lane therefore all apply within 371 samples (9.1 us) in survey and 163
samples (10.0 us) in lite. A command for a channel right after another one waits for the first one
to apply, and a MOVE holds the port until its sample, which is at most 255 samples ahead.

Handoff arithmetic
------------------

A phase given at a sample is the phase that the NCO uses for that sample, before its advance. The
code rate in chips per sample, scaled by 2^32, is

    code_rate = CODE_RATE_NOMINAL + floor(carr_rate / 1540)

where the division is floor division of the signed carrier rate and ``CODE_RATE_NOMINAL`` is
floor(2^32 / samples per chip). With d = s1 - ref_sample as a signed number (-2^24 < d < 2^24, that
is within 0.41 s in survey and 1.02 s in lite), the code phase in units of 2^-32 chip is

    F = (ref_chip x 2^32 + ref_code_frac) + d x code_rate

and the phase at s1 is

    frac = F mod 2^32,  T = floor(F / 2^32)

    chip = T mod 10,230,  sec_idx = (ref_sec_idx + floor(T / 10,230)) mod 1,800

    ms_idx = floor(chip / 1,023)

where every mod gives a result from 0 up. The hardware computes these with constant reciprocal
multiplies and a one-step correction, and the results are exact for every accepted input.

Search jobs
-----------

A job pushed by the host enters a queue of eight. A push that finds the queue full is dropped,
counted in ``status.job_refused_count`` (16 bits, saturating) and reported by
``job_refused_event``. The queue offers its jobs in order, and a job leaves the queue only in a
cycle in which the engine is ready, so that a reacquisition search can go ahead of it (see
Reacquisition). ``status.job_level`` gives the jobs in the queue.

``acq_hint`` gives the antenna of the job the engine will take next, so that its idle bank captures
that antenna. In order of precedence it is the antenna of the job on ``acq_jobs``, of a
reacquisition job being built, of the next reacquisition channel (see Reacquisition), and of the
queue's head.
``acq_hint.valid`` is low when no job waits.

Handoff from a search result
----------------------------

A result starts a channel when its job has ``handoff`` set and the result passed. The channel is
the lowest free one when the job has ``auto_assign``, the job's named channel otherwise, and for a
reacquisition the channel that lost lock. The start goes through the same pipeline and scheduling
as a host START, with the settings below, and the channel starts in pull-in with 1 ms sub-dumps.

=====================  ==========================================================================
START field            value
=====================  ==========================================================================
ref_sample             n0 of the result
ref_chip, code frac    q x 2^30 + 2^29 - round(n0_frac x CODE_RATE_NOMINAL / 256) in 2^-32
                       chip, plus 10,230 x 2^32 when negative
ref_sec_idx            0, the secondary synchronizer finds the secondary phase later
carr_rate              round(d x 2^32 x 62.5 / fs) for the Doppler d of peak 1, within one step
antenna, codes         antenna of the result, pilot, data and secondary codes of its job
spacings, loop         ``handoff_cfg``, with ``reacquire`` forced on for a reacquisition
=====================  ==========================================================================

The code phase q of peak 1 counts quarter chips at n0 + n0_frac / 256 samples, so the fraction is
taken back to the whole sample n0 with the nominal code rate. Cell q matches every phase from q up
to q + 1 quarter chips, because the acquisition replica starts in the middle of the quarter chip.
The handoff therefore adds half a cell (2^29, 1/8 chip), which removes the mean bias of the cell
index and leaves an error within ±1/8 chip of the cell. Its code-Doppler error is below 10^-5
chip. The carrier rate is computed as ``(abs(d) * K + 2^15) >> 16`` with the sign of d, where K =
round(2^48 x 62.5 / fs) is 429,916,570 in survey and 1,074,791,425 in lite, so no divider is
needed. The start is refused, with an event ``NO_CHANNEL``, when no channel is free, when the named
channel is active, or when s1 - n0 is out of range. A reacquisition start is dropped without an
event when the channel's generation has changed.

Accuracy of the start
~~~~~~~~~~~~~~~~~~~~~

When the signal is present for the whole 10 ms window, peak 1 lies within a quarter chip and one
fine bin (62.5 Hz) of the signal, and so does the channel's start. A window that the signal covers
only partly, such as one that straddles the return of the signals after an outage, has the
frequency resolution of the part with signal. The peak is wider and can pass the ratio tests more
than one fine bin away from the signal. The code phase is not affected.

For a window with m ms of signal (whole milliseconds, rounded down), the start's Doppler error
bound is

* one fine bin for m = 9 or 10,
* two fine bins (125 Hz) for m below 9,

and the code bound stays a quarter chip. The table gives the acquisition model's figures that back
these bounds, for a signal at 45 dB-Hz present in the last m ms of the window, with a narrow search
of 3 blocks and 1 coarse bin and thresholds T1 = 20 and T2 = 2. Each row has 400 searches (200 per
build, seed ``amber``) with the signal at eight offsets within the fine bin, up to 3 fine bins from
the job's centre and anywhere in the code period. The errors and ratios are those of the passing
searches. You can remake a build's half of the table with
``make build/make/acq/partial_window.<build>.<seed>.txt``.

====  ==========  ===============  ===========  ==============  ====================  ============
m     passing     Doppler error    code error   lowest peak /   lowest peak /         Doppler
(ms)  searches    (fine bins)      (chip)       noise mean      runner-up             bound (bins)
====  ==========  ===============  ===========  ==============  ====================  ============
1     0           \-               \-           \-              \-                    2
2     0           \-               \-           \-              \-                    2
3     18          1.25             0.134        20.1            2.01                  2
4     215         1.38             0.134        20.0            2.02                  2
5     304         1.25             0.133        20.5            2.00                  2
6     363         1.62             0.130        21.8            2.01                  2
7     396         0.88             0.134        25.7            2.03                  2
8     400         1.75             0.131        28.5            2.65                  2
9     400         0.62             0.132        34.7            2.47                  1
10    400         0.62             0.132        43.8            2.92                  1
====  ==========  ===============  ===========  ==============  ====================  ============

A search with under 3 ms of signal did not pass in the model. With 3 ms it passed in about one
search in 20, and from 7 ms on nearly always. Each bound is the largest error of any row with at
least as much signal, rounded up to a whole fine bin, so it does not shrink as the signal grows
shorter. The two-bin bound is well inside the pull-in range of the channel. In pull-in the FLL
error e\ :sub:`f` is folded to a quarter cycle per 1 ms sub-dump (see the loop engine
specification, Discriminators), so the FLL resolves up to ±250 Hz, four fine bins.

Reacquisition
-------------

A current loss event for a channel with the reacquire bit sets that channel's pending bit and
stores the event's ``epoch_sample`` (E, the last code epoch before the loss) and ``carr_rate``. A
channel without the reacquire bit is released instead, as if the host had sent RELEASE, with an
event ``RELEASED``. Loss events are stale, and dropped, when their generation differs from the
channel's, when the channel is inactive, or when a decision changes the channel's generation in the
same cycle. A channel counts as lost before a window when E lies before the window's n0.

Channels that lose lock together share one capture. Every channel lost before the frozen window
is searched narrowly on that window, and only a channel lost after it waits for the next capture.
The engine reports both banks on ``acq_banks`` (``acq_banks_t``, see Bank report in the
acquisition engine's specification): whether a bank is frozen, its antenna, the whole snapshots it
holds and ``last_n0``, the n0 of its newest snapshot, and the antenna and whole snapshots of the
capturing bank. A search of N snapshots on the frozen window has

    n0(N) = last_n0 - (N - 1) x 40,920 x DECIMATION

where N is ``reacq_cfg.noncoh_count`` limited to 1 to 4 as the engine limits it.

Choosing the window
~~~~~~~~~~~~~~~~~~~

Each channel also has a wait bit, which is set when the channel needs a window newer than the
frozen one, and which every change of the reported window clears for all channels. A pending
channel is eligible when its wait bit is clear, or when the capture is complete for its antenna
(defined below). The eligible channels are served round-robin, starting after the channel served
last, in a cycle in which the engine is ready and no other job is offered. The served channel's
pending bit moves to searching, its loss data is read, and one of three things follows.

==================================================  ===============================================
condition, in order                                 outcome
==================================================  ===============================================
reuse: the wait bit is clear, the frozen window     reuse job, ``new_snapshot`` = 0, code blocks
is valid, its antenna is the channel's, it holds    predicted for n0(N)
at least N snapshots and E before n0(N)
the capture is complete for the channel's antenna   new-snapshot job, code blocks predicted for
                                                    the take
otherwise                                           no job, the channel goes back to pending with
                                                    its wait bit set
==================================================  ===============================================

A channel sent back waits in the manager until the capture is complete, so a new-snapshot
reacquisition is never taken by an engine that would then wait for its capture. The antenna hint
names the next eligible channel, or while none is eligible the lowest waiting one, so that the
capturing bank fills with the antenna that is needed. Host jobs stay in the queue while any
channel is pending or being predicted.

The capture is complete for an antenna when the engine reports that its capturing bank holds at
least N snapshots of that antenna and the hint names that antenna. A capture only grows while the
engine is idle and the hint names its antenna, so a capture complete when the channel is served is
still complete when the engine takes the job, and the engine freezes the window that ends at the
take. That window lies wholly after the previous freeze, so it starts after every window searched
before.

Prediction and code blocks
~~~~~~~~~~~~~~~~~~~~~~~~~~

The handoff pipeline carries chip 0 at E forward with the channel's carrier-aided code rate to the
prediction sample P, which is n0(N) for a reuse job and n + 8 for a new-snapshot job, n being the
sample when the prediction enters the pipeline. A new-snapshot window frozen at the take starts at
the phase predicted for n + 8, less a few hundredths of a chip of code Doppler over its snapshots,
because a snapshot lasts one nominal code period. The age of the loss is P - E.

The searched code blocks are centred on the block of the predicted phase (modulo the build's block
count) and widen with the age as the code uncertainty requires. The uncertainty is taken as 1
chip at the loss plus the code drift of a carrier error as wide as the widest narrow search spans
(5.5 kHz for 11 coarse bins of 1 kHz, which is 3.6 chips per second at 1,540 carrier cycles per
chip). Up to the age at which the handoff arithmetic's range ends, that is below 2.5 chips in
survey and 4.7 chips in lite, and a block spans 256 chips in both builds (32 in the layout build).
One block on each side therefore covers it, and the rule has two steps.

========================================  ============================================
age P - E, in samples                     code blocks searched
========================================  ============================================
below 2^24 (0.41 s survey, 1.02 s lite)   3, the predicted block and one on each side
2^24 and above                            every block (40 in survey and lite)
========================================  ============================================

The centre Doppler is round(carr_rate x (fs / 62.5) / 2^32) fine bins. The job takes coarse bins,
noncoherent count, power shift and thresholds from ``reacq_cfg``, asks for a handoff, and carries
``reacq`` = 1, the channel and the channel's generation. Its tag is the channel number.

Keeping the window of a reuse job
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A reuse job carries the window it was predicted for (n0(N) and antenna) beside it up to the job
port. The engine freezes only while it resolves a job it has taken, and between the service of a
channel and the take of its job no other job is offered, so the reported window cannot change in
that time. If it has changed all the same when the job reaches the job port, the job is not
offered in that form. It becomes a full search with a new snapshot: ``new_snapshot`` = 1 and
every code block, with the same Doppler, channel and generation. A job once offered is held
unchanged until the engine takes it, as the handshake requires. The bound checker asserts that a
reuse job is only offered while the reported window is the one it was predicted for
(``a_reuse_window``).

Results and retries
~~~~~~~~~~~~~~~~~~~

When the result comes back with the generation still current and the channel still searching, a
pass restarts the channel through the handoff above. A fail retries while the channel has used
fewer than ``reacq_cfg.retries`` retries since its loss: the retry count goes up by one, the
channel goes back to pending, and its wait bit is set when the failed window's n0 does not lie
before the reported n0(N), that is when the failed window is still the frozen one. The retry therefore
searches a window that starts after the failed one's. A fail with every retry used releases the
channel with an event ``RELEASED``, so with ``retries`` = 0 the first fail releases it. Every result
goes to the event queue as a ``RESULT`` event. A result whose generation is not current, or whose
channel is not searching, is stale and only reported.

STOP, RELEASE and any other change of generation clear the pending, searching and wait bits and
the retry count, so a channel stopped while its request waits is never searched, a channel stopped
while its search runs (or while its reuse job waits for the engine) is never restarted or retried,
and its result is stale. A new loss also clears the retry count. Because each request is one bit
per channel, loss of lock on every channel at once loses no request, and every channel is searched
and then restarted, retried or released.

Recovery time after a common outage
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Let k channels of one antenna lose lock together and the signals return at sample R, with no host
job in the engine or queue and no other channel pending. A pass is 40,920 cycles (125 us), a
snapshot captures in 80 passes, and a search of 2m + 1 blocks takes s = (2m + 1) x B x N passes,
where m is 1 or, past the age limit above, the search covers all 40 blocks (s = 40 x B x N). Then

* a waiting channel becomes eligible at most 80 x N + 2 passes after the previous freeze (the
  capture, and up to 2 passes in which the array still reads the bank that starts capturing),
  and the eligible channels ahead of it in the round-robin take at most (k - 1) x s passes, so
  successive windows are frozen at most 80 x N + 2 + (k - 1) x s passes apart,
* the first window that starts at or after R is frozen at most 80 x N passes (its own length) plus
  one such interval after R,
* every channel is then eligible to reuse that window or a later one, and the k searches are
  issued back to back, and a result leaves the engine at most 3 passes after its last pass is
  issued (up to one pass in the array ahead of it, its own pass, and the back end's 32 x H + 1
  cycles).

The last restart therefore comes at most

    T = 160 x N + (2k - 1) x s + 5 passes

after R, plus the handoff of under 10 us. With s = 3 x B x N this is 160 x N + 3 x B x N x (2k - 1)
+ 5 passes, for example 234 passes (29 ms) for k = 12 and B = N = 1, and 1,171 passes (146 ms) for
k = 24, B = 3 and N = 2. The bound holds when every channel still has a retry left. A channel is
searched on at most (R - E) / (80 x N passes) + 2 windows that start before R, because windows
are frozen at least 80 x N passes apart, so the retry count must cover that many failures.

Events
------

The event queue holds four events for the host. Each event has a kind, a channel and a
generation, and a ``RESULT`` event also carries the whole search result.

==============  =======  ===============================================================
kind            code     when
==============  =======  ===============================================================
``RESULT``      0        every search result, with the job's channel and generation
``STARTED``     1        a handoff started a channel, with its new generation
``LOST``        2        a current loss of lock
``RELEASED``    3        the manager released a channel after a loss or a failed search,
                         with its new generation
``NO_CHANNEL``  4        a passing handoff result found no channel to start
``NOTCH``       5        a notch unit of the front end started or stopped notching
==============  =======  ===============================================================

Each of the four sources (losses, decisions, results and notch events) has a one-event holding
register, and the holding registers enter the queue one per cycle in that order, losses first. A
loss or decision event that finds its holding register full, and any event that reaches a full
queue, is dropped and counted in ``status.event_drop_count`` (16 bits, saturating). A result or a
notch event is never dropped at its holding register, because the manager takes none while that
register is full, and the event waits in its source. Each ``notch.drop`` pulse, which marks a notch
event that the front end dropped at its own queue, also adds one to the count. Up to four drops can
be counted in one cycle. ``status.event_valid`` and ``status.event_head`` show the oldest event in
the same cycle, and ``event_pop`` drops it. While the queue is empty, every bit of
``status.event_head`` is zero.

A notch event is put into the host format as it enters the queue. ``channel`` bit 0 holds the unit
and bit 1 the antenna, ``gen`` bit 0 holds the new state (1 when the unit starts to notch),
``result.n0`` holds the first sample in the new state, and every other bit is zero.

``mgr_event`` pulses in the cycle after an event enters the queue, and ``notch_event`` pulses in the
same cycle when that event is a notch event. The register file sets ``IRQ_STATUS.MGR_EVENT`` and
``IRQ_STATUS.NOTCH`` from them, so every notch event that reaches the host window sets both bits. A
notch event dropped at the full queue or in the front end sets neither bit.

Status
------

``status.active`` shows the active bits and ``status.reacq_pending`` the channels with a pending or
running reacquisition (bits at and above the build's channel count are zero).
``status.cmd_busy`` is set while a command is in the pipeline or an output queue.
``status.cmd_error_count``, ``status.job_level``, ``status.job_refused_count`` and
``status.event_drop_count`` are described above.

Throughput
----------

Commands enter a fixed-length pipeline. A command accepted at clock edge k is decided in the cycle
after edge k + 2, and its outputs enter the output queues at edge k + 22. The manager accepts a new
command at most every other cycle, because a command's booking of the lane port is written back one
cycle after the next command could read it, and only while the commands in the pipeline plus the
fuller output queue's level are below four.
Internal releases go first, then result handoffs, then reacquisition predictions, then host
commands. The manager takes a search result at most every 4 cycles, or every 13 cycles when the
result starts a channel. Outputs leave in command order on each port.

The pipeline is a module of its own, ``kg_mgr_cmd``, which takes a command in, books the lane port,
checks the offsets, decides against the channel state and fills the lane and loop output queues.
``kg_chan_mgr`` keeps the channel state, the pickers, the reacquisition requests and predictions,
the result handling, the job and event queues and the status, and it connects the two through
``kg_mgr_cmd_if``. On the manager's side (modport ``manager``) the interface carries the internal
requests and the channel state, and on the pipeline's side (modport ``pipe``) the admissions, the
decision of the last stage, every finished prediction and a busy flag.

Timing
------

The move window is checked with no subtraction wider than a byte. Stage 0 registers n and also
the part of n above its low byte plus one. In the next cycle the low bytes of ``move_sample`` and n
are subtracted, and the borrow picks which of the two high parts ``move_sample`` must equal. The
move lies in its window when the high parts are equal and the low difference is at least 64. The
port time is the later of ``port_free`` and e, so ``move_sample`` is compared with each of them in
parallel. This gives the same result as the 48-bit subtraction for every input, the counter's wrap
included, and the MOVE is decided in the same cycle as before. Stage 1 uses the window flag also to
leave a MOVE outside its window unbooked (see Start scheduling).

You can synthesize the manager alone with ``make synth-unit-kg_chan_mgr``. It reads the wrapper
``syn/kg_chan_mgr_unit.sv``, which registers every port, so every path it times starts and ends at a
register. The survey build was synthesized this way at the slow corner against the 3,055 ps clock
before the change to the move check and after it, with the booking rule of Start scheduling.

=================================================  ==============  =============
endpoint                                           before (ps)     after (ps)
=================================================  ==============  =============
``s1_move_ahead`` (48-bit difference, removed)     +217.4
``s1_move_in_window``                                              +1,939.7
``s1_move_after_port``                             +1,087.4        +1,319.8
``s2_move_ok``                                     +2,774.7        +2,920.1
``s0_now_high_next`` (n above its low byte, + 1)                   +1,441.5
``sched_free``                                     +824.1          +879.6
``u_handoff.advance_pp_ll`` (16x16 multiply)       +372.0          +369.6
``u_handoff.chip_17``                              +462.7          +401.2
``s1_ref_early``                                   +451.3          +526.5
worst of the manager                               +217.4          +369.6
=================================================  ==============  =============

Before the change the move check was the closest path, as it was in the last synthesis of the full
survey build (+30.3 ps there, 187 ps less than alone). After it, the closest paths of the manager
are the handoff's first multiply, the chip reduction of the handoff and the reference offset of
stage 1, and no move check path is within 1,300 ps of the clock. Paths whose logic did not change
moved by up to 75 ps between the two runs (``s1_ref_early``).

On the final RTL (tag ``final-rtl``, commit d31505d), ``make synth-unit-kg_chan_mgr`` gives a worst
slack of +182.4 ps, from the slot's sample count to the command pipeline's stage-0 register
(``u_cmd.s0_cmd``), with 84,984 cells of which 26,412 are registers. The wrapper registers the
engine's bank report (``acq_banks``) like every other port, so the frozen window's n0 and the
prediction registers are timed. The prediction shift subtracts its low halves as the loss is read
and its high halves a cycle later, and the closest path of the manager's own logic is the frozen
window's base (``frozen_base``, +488.0 ps). Before that split, on commit f772380, the same run gave
+100.9 ps, and the prediction shift was the manager's closest path at +106.4 ps. The synthesis of
the full survey build (``make synth``) was run before the split (commit 5800c06), and there the
manager's worst path is the prediction shift, at +108.1 ps.

Verification
------------

The manager's testbench (``dv/unit/mgr``) runs every test below in both builds under the simulator
and under Verilator, with the bound checker's assertions on. Expected phases come from an exact
integer model and a floating-point model written from this section, and the lane is modelled with
its one-START-per-384-cycles rule and one command register per channel.

======================  ======================================================================
test                    what it checks
======================  ======================================================================
``mgr_job_refuse``      a push to a full queue is refused and counted, the queue keeps order,
                        the hint follows the head
``mgr_commands``        rate write, settings, move at its sample, refused START, RELEASE
``mgr_move_window``     MOVE leads of 63, 64, 65, 128, 255, 256 and -1 samples at four low bytes
                        of n (with and without a borrow), a MOVE before the port booked by
                        another, and a STOP right after a refused MOVE 2^40 + 100 samples ahead.
                        Every MOVE is refused in lite.
``mgr_handoff``         host starts bit for bit against the integer model, wrap corners,
                        offset limits
``mgr_result_handoff``  results with every n0 fraction corner, Doppler and code-phase edges,
                        start within 0.01 chip and one rate step, lowest free channel, named
                        channel, no free channel, events
``mgr_handoff_burst``   eight results for the channels of one lane, none late, 49 samples apart
                        in survey and 21 in lite
``mgr_reacq_all``       every channel loses lock at once, every channel searched once and
                        restarted or released, the prediction inside the searched blocks, events
                        queued or counted as dropped
``mgr_reacq_stop``      stop and release while the request waits and while the search runs,
                        stale results dropped
``mgr_reacq_capture``   a reacquisition of two snapshots after a host job that waited for two
                        snapshots waits in the manager until the capture after that job's freeze
                        is complete, then searches it narrowly
``mgr_reacq_share``     channels lost before the frozen window get reuse jobs with narrow blocks
                        for its n0, a channel lost after it (also in the middle of a capture)
                        waits for the next capture, the window changed before the take of a reuse
                        job, the two-step widening at ages on both sides of 2^24
``mgr_reacq_retry``     retries up to the count on windows that start after the failed one's,
                        release after the last fail, a stop while a reuse job is queued, a
                        generation change between the freeze and the result
``mgr_reset``           reset with commands, jobs and a reacquisition in flight, ports low in
                        reset and in the first cycle after it, a command and a push held over
                        that cycle
``mgr_reset_short``     a one-cycle reset in mid-traffic at a large n that clears n with it, then
                        a START, a STOP and a MOVE in the first cycles after it, each apply
                        sample against the booking table from the new n
``mgr_credit_full``     eight host STARTs to the channels of one lane, four commands in flight
                        and the host port held low until the lane takes the next START, then
                        every START in order, LOAD samples apart
``mgr_notch_event``     a notch event of every unit, antenna and state in the host format, a
                        result and a notch event reaching their holding registers in one cycle,
                        notch events at a full queue and the front end's drop pulses counted,
                        one ``notch_event`` pulse with each ``mgr_event`` pulse of a notch event
``mgr_wrap_cmd``        from 2,000 samples before the wrap, a MOVE and a STOP whose samples lie
                        past it, then STARTs and a STOP after it behind port and lane bookings
                        made before it, each apply sample against the booking table
``mgr_wrap_reacq``      the scenario of ``mgr_reacq_share`` with the window just before the wrap
                        and a loss after it, a retry that reuses the next window at once, then
                        with the window just after the wrap and the losses before it
======================  ======================================================================

The manager's timing is given under Timing. The shared reacquisition window with its retries came
after the synthesis runs given there. The structural check finds
no latch, loop, undriven or multiply driven net and no read past the end of an array in the manager
or the register file, in either build. The unit tests do not cover a real acquisition engine. The
testbench's engine model keeps two banks, freezes the capturing bank at the take of a job that does
not reuse the frozen one, and reports both banks as the engine does, so the choice of window and the
predicted blocks are checked against the bank model. The recovery bound above is derived, not
measured in the unit tests. The top-level tests ``top_reacq`` and ``top_reacq_stop`` run the manager
with the real engine.
