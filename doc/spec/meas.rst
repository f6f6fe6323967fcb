Measurement latch
=================

The measurement latch (``kg_meas_latch``) takes a snapshot of every active
channel on one common receiver sample, the measurement epoch, and sends one
measurement record per active channel to the DMA. The lanes do the copying in
the channel's own slot of the epoch sample, so every record describes the state
that was used for that sample, before its advance. The latch itself only
schedules epochs, arms the lanes, reads the copies back and formats them.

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
     - Sample slot bus. Only ``slot_start``, ``sample_n`` and ``notch_flag`` are used
   * - ``capture``
     - ``kg_capture_if.latch``
     - Arm, done and read-back port to the lanes
   * - ``records``
     - ``kg_stream_if.source``
     - Measurement records (``entry_t`` in the ``meas_record_t`` layout)
   * - ``cfg``
     - ``meas_cfg_t``
     - ``enable``, ``start_sample`` and ``period`` (in samples)
   * - ``status``
     - ``meas_status_t``
     - ``epoch_count``, ``last_epoch`` and ``missed_count``
   * - ``epoch_event``
     - output
     - One-cycle pulse per latched epoch (interrupt ``IRQ_MEAS_EPOCH``)

Epoch schedule
--------------

Epochs fall on the samples ``start_sample + k * period`` (k = 0, 1, 2 and so
on) while ``enable`` is set. The latch keeps the current sample number, which
is the ``sample_n`` of the most recent ``slot_start``.

The schedule is taken up in the first cycle in which ``enable`` is seen set
with a nonzero ``period`` and no epoch is armed or being read out, after
``enable`` has been clear (or after reset). At that moment the latch notes the
current sample n\ :sub:`e` and looks for the first grid point at or after
n\ :sub:`e` + 16. Sample numbers wrap at 2\ :sup:`48`, and the latch compares
them modulo 2\ :sup:`48`. A ``start_sample`` less than 2\ :sup:`47` samples
after the reference is at or after it, and any other is in the past. If
``start_sample`` is at or after that reference, the first epoch is
``start_sample``. If it is earlier (a start sample already in the past or too
close), the first epoch is the smallest ``start_sample + k * period`` that is
at or after n\ :sub:`e` + 16, so the grid is kept. The latch finds k with a
shift-subtract remainder, which takes 53 cycles, well inside the 16 samples of
lead. While ``period`` is zero the schedule is not taken up, and no epoch is
armed or counted. A nonzero ``period`` written later, while ``enable`` stays
set, takes it up then. Once the schedule runs, changes of ``start_sample`` or
``period`` (a change to zero included) have no effect until ``enable`` is
cleared and set again.

Clearing ``enable`` stops the arming of further epochs. An epoch that is
already armed is still latched, read out and reported. It lies at most 16
samples after the current sample at the clear, because no epoch is armed
further ahead (see Capture handshake).

You re-align a running schedule by clearing ``enable`` and setting it again
with the new ``start_sample`` and ``period``. If an epoch of the old schedule
is still armed or being read out when ``enable`` is set again, the new schedule
is taken up two cycles after the last ``capture.rvalid`` of that readout, and
n\ :sub:`e` is the current sample of that cycle. The first epoch of the new
schedule is therefore never missed because of the old one. A ``start_sample``
less than 16 samples after that n\ :sub:`e` moves to the next grid point as
described above.

Capture handshake
-----------------

For each epoch E the latch raises ``capture.arm`` with ``capture.epoch_sample``
= E. It arms E only while E is at least three and at most 16 samples after the
current sample n, where the current sample is updated in the cycle after each
``slot_start``. So the lanes see the arm during at least the whole slot of
sample E − 1, and an epoch set far ahead waits unarmed until it comes within
16 samples. Counted as d = (E − n) mod 2\ :sup:`48`, E is armed while
3 ≤ d ≤ 16, waits while 16 < d ≤ 2\ :sup:`47` + 16 and is missed otherwise.
``arm`` and ``epoch_sample`` are then held steady until the lanes pulse
``capture.done``, and ``arm`` is low from the cycle after ``done``. The
lanes must pulse ``done`` once, after every lane has copied the state of its
eight channels in the slot of sample E (14 cycles after that ``slot_start``).

After ``done`` the latch reads the copies back in channel order (lane 0 slot 0
first, then slot 1, and so on, lane by lane) with one-cycle ``capture.req``
pulses that carry ``capture.lane`` and ``capture.slot``. Requests can be sent on
back-to-back cycles. The lanes answer each request with ``capture.rvalid`` and
``capture.state`` exactly ``CAPTURE_READ_LATENCY`` = 2 cycles after the
request. The latch sends a request only when its output buffer (four entries)
has room for every answer still outstanding, so the reads slow down only if
``records.ready`` is held low.

A record is pushed for every answer whose ``state.active`` is set. Inactive
channels give no record.

Missed epochs
-------------

An epoch is missed when it is less than three samples ahead of the current
sample and has not been armed. This happens when the previous epoch is still
armed or being read out (for example with a period of a few samples, or with
``records.ready`` held low). A missed epoch increments ``missed_count``
(saturating at 65,535) and is skipped without a record, a ``done`` or an
``epoch_event``. The next grid point is then scheduled as usual. With
``records.ready`` held high, the readout ends about NUM_CHANNELS + 4 cycles
after ``done``, so a period of 12 samples or more is never missed in either
build.

Status and event
----------------

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
   * - ``epoch_count``
     - Number of epochs latched (one per ``done``), wraps at 2\ :sup:`32`
   * - ``last_epoch``
     - Sample number E of the latest latched epoch
   * - ``missed_count``
     - Number of epochs skipped, saturates at 65,535

``epoch_event`` pulses in the cycle after ``done``, together with the update of
``epoch_count`` and ``last_epoch``. All three fields are cleared by the core
reset only.

Measurement record
------------------

Each record is one 64-byte entry in the ``meas_record_t`` layout of the shared
package. Word 0 is bits 31:0 of the entry and lies at the lowest address, and
the DMA writes the entry as four 128-bit beats with beat 0 holding bits 127:0
(words 0 to 3).

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
     - Source
   * - 0
     - 7:0
     - ``entry_type``
     - ``ENTRY_TYPE_MEAS`` (0x01)
   * - 0
     - 15:8
     - ``channel``
     - lane × 8 + slot
   * - 0
     - 23:16
     - ``gen``
     - ``state.gen``
   * - 0
     - 31:24
     - ``flags``
     - see the flag table below
   * - 1
     - 31:0
     - ``seq_num``
     - 0 from the latch, filled in by the DMA
   * - 2
     - 31:0
     - ``sample_lo``
     - E bits 31:0
   * - 3
     - 15:0
     - ``sample_hi``
     - E bits 47:32
   * - 3
     - 19:16
     - ``ms_idx``
     - ``state.nco.ms_idx``
   * - 3
     - 23:20
     - ``track_state``
     - ``state.status.state``, zero-extended
   * - 3
     - 24
     - ``antenna``
     - ``state.antenna``
   * - 3
     - 25
     - ``notch``
     - ``slot.notch_flag[state.antenna]`` of sample E
   * - 4
     - 13:0
     - ``chip_idx``
     - ``state.nco.chip_idx``
   * - 4
     - 26:16
     - ``sec_idx``
     - ``state.nco.sec_idx``
   * - 5
     - 31:0
     - ``code_frac``
     - ``state.nco.code_frac``
   * - 6
     - 31:0
     - ``carr_phase``
     - ``state.nco.carr_phase``
   * - 7
     - 31:0
     - ``carr_cycles``
     - ``state.nco.carr_cycles``
   * - 8
     - 31:0
     - ``carr_rate``
     - ``state.nco.carr_rate``
   * - 9
     - 31:0
     - ``code_rate``
     - ``state.nco.code_rate``
   * - 10
     - 31:0
     - ``subc_ofs``
     - ``state.nco.subc_ofs``
   * - 11
     - 15:0
     - ``cn0``
     - ``state.status.cn0``

Every bit not listed (word 3 bits 31:26, word 4 bits 15:14 and 31:27, word 11
bits 31:16, and words 12 to 15) is zero.

.. list-table::
   :header-rows: 1

   * - Flag bit
     - Name
     - Source
   * - 0
     - ``FLAG_POLARITY``
     - ``state.status.polarity``
   * - 1
     - ``FLAG_PLL_LOCK``
     - ``state.status.pll_lock``
   * - 2
     - ``FLAG_FLL_LOCK``
     - ``state.status.fll_lock``
   * - 3
     - ``FLAG_CODE_LOCK``
     - ``state.status.code_lock``
   * - 4
     - ``FLAG_SEC_SYNC``
     - ``state.status.sec_sync``
   * - 5 to 7
     - (none)
     - zero

The record carries exactly what the lane returned, apart from the ``notch``
bit. A code epoch on the measurement sample is resolved by the lane, which
copies the state used for the sample before its advance.

The latch takes the notch flags of every antenna from ``slot.notch_flag`` in the
cycle after the ``slot_start`` of sample E, while E is armed, and keeps them
until the next epoch. Each record then carries the flag of the antenna that its
channel used at E, so every channel of an epoch sees the flags of the same
sample. The front end sets the flag while the antenna notches and for
``settle`` samples after its last notched sample (Adaptive notch filters, Record
flag and events), so you can drop or deweight a measurement whose code and
carrier may carry the notch's bias. A lite record of antenna 1, which does not
exist there, has the bit clear.

Reset
-----

The core reset clears the schedule, drops ``arm`` and ``req``, empties the
output buffer and clears the status. After reset the schedule is taken up again
only when ``enable`` is seen set, as described above.
