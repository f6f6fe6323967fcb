Register file
=============

The register file is a 32-bit AXI4-Lite slave with a 16-bit byte address (64 KB). It runs on the
core clock and is reset by the core reset. It holds the global control and status registers, the
configuration of every unit, the status that the units report, one shadow bank per channel with a
commit register, and the interrupt status. The C header ``sw/include/kg_b1c_regs.h`` gives every
offset and field. It is generated together with the tables at the end of this section by
``sw/include/kg_b1c_regs_gen.py``, so you should change the map there and run the script from the
repository root.

Header names follow three patterns. ``KG_REG_<NAME>`` is a register's byte offset, and for
registers that repeat per antenna, lane, ring or channel it is a macro of the index
(``KG_REG_FE_CTRL(a)``). ``KG_<REG>_<FIELD>_SHIFT`` and ``KG_<REG>_<FIELD>_MASK`` give a field's
lowest bit and its mask in place. ``KG_CHAN_BANK(ch)`` is the base of channel ``ch``'s bank, and
``KG_BANK_<NAME>`` is a word's offset inside a bank.

Bus behaviour
-------------

The slave handles one transaction at a time in each direction, and a read and a write can be in
progress together. Counting clock edges from the edge at which a handshake completes (edge k):

* a register write is carried out in the cycle after the later of its AW and W handshakes, and
  BVALID rises at edge k + 1;
* a shadow-bank write reads, merges and writes the bank word, and BVALID rises at edge k + 4 at
  the earliest;
* a register read samples the register in the cycle after its AR handshake, and RVALID rises at
  edge k + 1;
* a shadow-bank read returns RVALID at edge k + 2 at the earliest.

Bank accesses wait while a commit reads the bank RAM, and a bank read that arrives together with a
bank write is served first. A bank read accepted while a bank write is between its handshake and
its ``BVALID`` may return the old or the new word, and one accepted after ``BVALID`` returns the new
word. AWREADY, WREADY and ARREADY fall at the first clock edge that samples the core reset low,
and a transfer whose handshake falls on that edge is dropped with the reset. They stay low in the
first cycle after the reset is released and rise at the first clock edge that samples the reset
high, so a transfer that is valid in the first cycle after reset is accepted one cycle later and
completes normally. The core reset is also the reset of the AXI-Lite interconnect, so no response
is owed across it, and a response that was pending when the reset came is dropped.

========================================  ========================================================
case                                      outcome
========================================  ========================================================
read of a mapped register                 OKAY with the register value
write to a read-write register            OKAY, the strobed bytes are written
write to a read-only register             OKAY, the write is ignored
access to an unmapped address             SLVERR, read data zero, a write has no effect
register absent in this build (below)     OKAY, reads zero, writes are ignored
write with partial strobes                only the strobed bytes change
write with no strobe bit set              OKAY, nothing changes and no commit is made
read and write accepted in one cycle      the read returns the value from before the write
========================================  ========================================================

The address bits 1:0 are ignored. Reserved bits read zero and ignore writes, in shadow banks too.
Every write-only register reads zero.
The registers absent in a build are those of antenna 1 in a one-antenna build, the lane counters
of lanes at and above the build's lane count, the 1PPS and time-mark registers in a build without
timing ports, and the banks of channels at and above the build's channel count.

A read of a status register returns the value on the unit's status port in the cycle after the
address was accepted. Four 48-bit sample numbers are split over two words. Reading the low word
(``SAMPLE_LO``, ``MEAS_LAST_LO``, ``TMARK_SAMPLE_LO``, ``PPS_LAST_LO``) latches bits 47:32 of the
same sample, and
the high word returns the latched bits, so you must read the low word first to get a consistent
48-bit value. The latches reset to zero. The other two-word values (the manager bitmaps, the ring
and capture addresses, the start samples) are not latched. You should disable a unit before you
change its two-word start sample.

Shadow banks and commit
-----------------------

Each channel has a bank of sixteen words that holds every field of a channel command. The banks
are kept in RAM and have no reset value, so you must write every word of a bank before its first
commit. Writing ``CMD_COMMIT`` with a channel and an operation reads that channel's bank and sends
it to the channel manager as one command, which is offered on the manager port 18 cycles after the
commit write's BVALID. ``CMD_STATUS.BUSY`` is set from the commit write until the manager has
accepted the command. A commit written while ``BUSY`` is set is dropped, and it sets
``CMD_STATUS.REFUSED`` and the ``CMD_ERROR`` interrupt. The write itself answers OKAY. Bank
accesses by AXI wait while a commit reads the bank RAM, which adds at most 18 cycles to them. A
commit reads the bank as it is at the end of the commit write, and later bank writes do not change
a command in flight.

A commit with partial strobes takes zero for the unstrobed bytes, so a commit that does not strobe
byte 1 sends operation NOP, which the manager ignores. A commit names channels 0 to 63. The
manager refuses a channel at or above the build's channel count, and the register file then sends
zeros for its bank fields.

A committed command and a command raised inside the hardware for the same channel (a release after
loss of lock) are ordered by their arrival at the channel manager, and the manager's rules for the
channel's state and generation decide the outcome.

A LOOP commit with ``CMD_COMMIT.RATES`` set is a rate write for a channel in the software-loop
mode. It sends the carrier rate in ``CH_CARR_RATE``, the code rate in ``CH_REF_CODE_FRAC`` (2^-32
chip per sample) and the apply sample in ``CH_MOVE_SAMPLE`` to the loop engine, instead of the
bank's loop settings. ``CH_LOCK_CFG.STREAM_MODE`` selects that mode for a channel, and
``HANDOFF_LOCK_CFG.STREAM_MODE`` does so for a channel started by a handoff.

Search jobs and events
----------------------

You describe a search in the job window (``JOB_CTRL`` to ``JOB_THRESHOLDS``) and write one to
``JOB_PUSH`` bit 0 to push it into the channel manager's queue of eight. The push takes a copy of
the window, so you can write the next job at once, and the window keeps its values. A push into a
full queue is dropped, counts in ``MGR_JOBS.REFUSED_COUNT`` and sets ``IRQ_STATUS.JOB_REFUSED``.
``MGR_JOBS.LEVEL`` gives the jobs waiting. A host job always has ``reacq`` and ``gen`` zero.

The event window (``EVENT_HEAD`` to ``EVENT_NOISE``) shows the oldest event of the manager's event
queue, read live. ``EVENT_HEAD.VALID`` tells whether there is one. You read the words you need and
then write one to ``EVENT_POP`` bit 0, which drops the event, so the window shows the next one from
the cycle after the pop. Every event that enters the queue sets ``IRQ_STATUS.MGR_EVENT``, and a
``NOTCH`` event sets ``IRQ_STATUS.NOTCH`` in the same cycle. ``MGR_EVENTS.DROP_COUNT`` counts the
events lost to a full queue or a full holding register, and the notch events that the front end
dropped. The result words are meaningful for a ``RESULT`` event. A ``NOTCH`` event gives its sample
in ``EVENT_N0_LO`` and ``EVENT_N0_HI``, and every other result word is zero, as it is for the other
kinds. The kinds are listed in the channel manager's section.

Code phases are counted in quarter chips, q from 0 to 40,919. Code block b of ``JOB_BLOCKS`` holds
the phases b × H to b × H + H − 1, where H is ``BUILD_SIZES.HYPOTHESES``, so the last block of a
build is ⌈40,920 / H⌉ − 1 (39 for H = 1,024). The blocks run from ``FIRST`` to ``LAST`` and wrap
past the last block. A peak's ``CODE_PHASE`` q means that the pilot primary chip received at
sample n0 + ``FRAC`` / 256 is chip ⌊q / 4⌋, entered (q mod 4) / 4 of a chip earlier. A peak's
``DOPPLER`` is the absolute Doppler in signed fine bins of 62.5 Hz, positive for a signal above the
nominal carrier, and n0 is the receiver sample that sample 0 of the oldest searched snapshot
represents.

Write-only strobes
------------------

``ACQ_CLEAR``, ``PPS_STEER``, ``TMARK_ACK``, ``JOB_PUSH`` and ``EVENT_POP`` act when a write has bit
0 set and byte 0 strobed. Each gives a one-cycle pulse in the cycle after the
write is carried out. ``ACQ_CLEAR`` clears the acquisition counters. ``PPS_STEER`` makes the timing
unit take the 1PPS settings (``PPS_CTRL``, ``PPS_FIRST_LO``, ``PPS_FIRST_HI``, ``PPS_PERIOD`` and
``PPS_CORRECTION``) at the next second, so you write all of them first. ``TMARK_ACK`` clears
``TMARK_STATUS.PENDING`` and ``OVERRUN``. ``PPS_STEER`` and ``TMARK_ACK`` do nothing in a build
without timing ports.

Interrupts
----------

Each unit raises one-cycle events on its interrupt lines, with the bit numbers of ``IRQ_STATUS``.
An event sets its status bit at the end of the cycle in which it is raised. Writing one to a status
bit clears it at the end of the cycle in which the write is carried out. An event in that same
cycle wins, so the bit stays set and the event is never lost, and an event in the cycle before is
cleared by the write. The ``irq`` output is the OR over all bits of ``IRQ_STATUS`` AND
``IRQ_ENABLE``. It is registered, so it follows a change of either by one cycle. The register file
raises ``CMD_ERROR`` itself for a refused commit, in addition to the manager's own command errors.

Verification
------------

The register file's testbench (``dv/unit/regfile``) runs five tests in both builds under the
simulator and under Verilator, with the bound checker's assertions on. Its register model is
generated from the same map as the header and these tables.

=====================  =============================================================================
test                   what it checks
=====================  =============================================================================
``regfile_map``        reset values, status inputs, read-write masks, partial strobes, unmapped
                       addresses, absent registers, every bank word, an access in the first cycle
                       after reset
``regfile_race``       a read and a write in one cycle, commits, refused commits, interrupts, resets
                       in mid-transfer
``regfile_strobes``    every write-only strobe, the job window and push, the event window and the
                       new interrupt bits, at the offsets and shifts of the C header
``regfile_bank_race``  a bank read from two cycles before to six cycles after a partial bank write,
                       to the same word, another word and another bank. A read of the same word
                       accepted after the write's handshake and before its response may return the
                       old or the new word, because this section does not fix which
``regfile_pop_event``  event pops with a new event one cycle before, in and one cycle after the pop
                       pulse, against a model of the manager's queue, every event read in order
=====================  =============================================================================

Register tables
---------------

Offsets are byte addresses. Reset values marked build come from the build parameters, and
bank words have no reset value.

Identity and global control
~~~~~~~~~~~~~~~~~~~~~~~~~~~

======  =============  ======  =====  =================  ==========  ===============================================================================
offset  register       access  bits   field              reset       description
======  =============  ======  =====  =================  ==========  ===============================================================================
0x0000  BLOCK_MAGIC    RO      31:0   MAGIC              0x4B47B1C0  Block identifier 0x4B47B1C0
0x0004  BLOCK_VERSION  RO      15:0   VERSION            0x0100      Block version, major in bits 15:8
0x0008  BUILD_ID       RO      7:0    ID                 build       0 survey, 1 lite, 2 reduced survey
                               11:8   ANTENNAS           build
                               23:16  CHANNELS           build
                               31:24  CYCLES_PER_SAMPLE  build
0x000C  BUILD_CONFIG   RO      7:0    SAMPLES_PER_CHIP   build       Build options
                               11:8   LANES              build
                               15:12  DECIMATION         build
                               16     FULL_QMBOC         build
                               17     REAL_IF            build
                               18     TIMING_PORTS       build
0x0010  BUILD_SIZES    RO      15:0   HYPOTHESES         build       Search array size and sample rate
                               31:16  SAMPLE_RATE_KHZ    build
0x0014  STATUS         RO      0      CODEGEN_READY      0           Legendre stores filled
                               1      TIME_RUNNING       0           Sample slots are running
0x0018  SAMPLE_LO      RO      31:0   SAMPLE             0           Receiver sample counter bits 31:0. Reading it latches bits 47:32 into SAMPLE_HI
0x001C  SAMPLE_HI      RO      15:0   SAMPLE             0           Sample counter bits 47:32 as latched by the last SAMPLE_LO read
0x0020  IRQ_STATUS     W1C     0      SAMPLE_ERROR       0           Interrupt status, set by events, cleared by writing one
                               1      REALIGN            0
                               2      CODEGEN_READY      0
                               3      LATE_UPDATE        0
                               4      MEAS_EPOCH         0
                               5      RING_MEAS          0
                               6      RING_TRACK         0
                               7      RING_RAW           0
                               8      DMA_ERROR          0
                               9      DROP               0
                               10     LOSS_OF_LOCK       0
                               11     CMD_ERROR          0
                               12     TIME_MARK          0
                               13     ACQ_DONE           0
                               14     JOB_REFUSED        0
                               15     SEC_SYNC           0
                               16     MGR_EVENT          0
                               17     PPS                0
                               18     NOTCH              0
0x0024  IRQ_ENABLE     RW      0      SAMPLE_ERROR       0           Interrupt enable, same bit layout as IRQ_STATUS
                               1      REALIGN            0
                               2      CODEGEN_READY      0
                               3      LATE_UPDATE        0
                               4      MEAS_EPOCH         0
                               5      RING_MEAS          0
                               6      RING_TRACK         0
                               7      RING_RAW           0
                               8      DMA_ERROR          0
                               9      DROP               0
                               10     LOSS_OF_LOCK       0
                               11     CMD_ERROR          0
                               12     TIME_MARK          0
                               13     ACQ_DONE           0
                               14     JOB_REFUSED        0
                               15     SEC_SYNC           0
                               16     MGR_EVENT          0
                               17     PPS                0
                               18     NOTCH              0
0x0028  CMD_COMMIT     WO      5:0    CHANNEL            0           Channel whose bank is sent
                               10:8   OP                 0           Command code (NOP 0, START 1, STOP 2, RELEASE 3, MOVE 4, LOOP 5)
                               11     RATES              0           With LOOP, send the bank's rates instead of its loop settings
0x002C  CMD_STATUS     W1C     0      BUSY               0           A commit is being read out or waits for the manager (read-only)
                               1      REFUSED            0           A commit arrived while busy and was dropped (write one to clear)
======  =============  ======  =====  =================  ==========  ===============================================================================

Front end, one block per antenna
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

There are 2 copies at 0x0100 + a x 0x40.
The offsets below are those of copy 0.
Antenna 1 reads zero and ignores writes in a one-antenna build.

======  ==============  ======  =====  =============  =====  ===========================================================
offset  register        access  bits   field          reset  description
======  ==============  ======  =====  =============  =====  ===========================================================
0x0100  FE_CTRL         RW      0      DC_ENABLE      0      Front-end enables and gain override
                                7:4    DC_SHIFT       0
                                8      BLANK_ENABLE   0
                                9      AGC_ENABLE     0
                                16     GAIN_OVERRIDE  0
                                29:24  GAIN_VALUE     0
0x0104  FE_BLANK        RW      5:0    THRESHOLD      0      Pulse-blanking magnitude threshold
0x0108  FE_AGC          RW      4:0    WINDOW_LOG2    0      AGC statistics window, magnitude level and occupancy target
                                13:8   LEVEL          0
                                31:16  TARGET         0
0x010C  FE_OVERFLOW     RO      15:0   COUNT          0      FIFO overflow count
0x0110  FE_UNDERRUN     RO      15:0   COUNT          0      FIFO underrun count
0x0114  FE_REALIGN      RO      15:0   COUNT          0      Realignment count
0x0118  FE_BLANK_COUNT  RO      31:0   COUNT          0      Blanked samples
0x011C  FE_AGC_HIGH     RO      31:0   COUNT          0      Samples over the AGC level in the last window
0x0120  FE_GAIN         RO      5:0    GAIN           32     Gain output and pairing state
                                8      PAIRED         0
0x0124  FE_DC           RO      15:0   I              0      DC estimates
                                31:16  Q              0
======  ==============  ======  =====  =============  =====  ===========================================================

Adaptive notch, one block per antenna
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

There are 2 copies at 0x0180 + a x 0x40.
The offsets below are those of copy 0.
Antenna 1 reads zero and ignores writes in a one-antenna build.

======  ===================  ======  =====  =============  =========================  =============================================================
offset  register             access  bits   field          reset                      description
======  ===================  ======  =====  =============  =========================  =============================================================
0x0180  NOTCH_SETTLE         RW      31:0   SETTLE         122,760,000 or 49,104,000  Samples that the flag stays set after the last notched sample
0x0184  NOTCH_GAIN_CTRL      RW      7:0    LEVEL          49 or 15                   Output power, 1/8 octave
                                     8      GAIN_OVERRIDE  0                          Use GAIN_VALUE
                                     23:16  GAIN_VALUE     64                         Host gain code, 64 is a gain of one
0x0188  NOTCH_STATUS         RO      0      FLAG           0                          Notch flag of the current slot
                                     15:8   GAIN           0                          Gain code of the last sample
                                     31:16  CLIP_COUNT     0                          Samples clipped by the requantizer
0x0190  NOTCH_U0_CTRL        RW      1:0    MODE           0                          Off 0, auto 1, forced 2, fixed 3
                                     7:4    A              6                          Pole contraction, 3 to 8 in effect
                                     11:8   STEP_SHIFT     10                         Step shift, at least A in effect
                                     31:16  HOLD           2048                       Samples of an engage or disengage run
0x0194  NOTCH_U0_THRESHOLDS  RW      15:0   ON             32768                      Engage above, 2^-16
                                     31:16  OFF            16,384 or 24,576           Disengage below, 2^-16
0x0198  NOTCH_U0_FIXED_Z     RW      15:0   I              0                          Zero in fixed mode, signed, 2^-14
                                     31:16  Q              0
0x019C  NOTCH_U0_STATUS      RO      0      NOTCHING       0                          The unit notches the current sample
                                     1      XF_LIMIT       0                          The AR state was clipped since reset
                                     31:16  ENGAGE_COUNT   0                          Starts of notching, saturating
0x01A0  NOTCH_U0_CLIP        RO      15:0   CLIP_COUNT     0                          Samples with the output saturated while notching
0x01A4  NOTCH_U0_Z           RO      15:0   I              0 or 8,192                 Zero operand of the first section, signed, 2^-14
                                     31:16  Q              0
0x01A8  NOTCH_U1_CTRL        RW      1:0    MODE           0                          Off 0, auto 1, forced 2, fixed 3
                                     7:4    A              6                          Pole contraction, 3 to 8 in effect
                                     11:8   STEP_SHIFT     10                         Step shift, at least A in effect
                                     31:16  HOLD           2048                       Samples of an engage or disengage run
0x01AC  NOTCH_U1_THRESHOLDS  RW      15:0   ON             32768                      Engage above, 2^-16
                                     31:16  OFF            16,384 or 24,576           Disengage below, 2^-16
0x01B0  NOTCH_U1_FIXED_Z     RW      15:0   I              0                          Zero in fixed mode, signed, 2^-14
                                     31:16  Q              0
0x01B4  NOTCH_U1_STATUS      RO      0      NOTCHING       0                          The unit notches the current sample
                                     1      XF_LIMIT       0                          The AR state was clipped since reset
                                     31:16  ENGAGE_COUNT   0                          Starts of notching, saturating
0x01B8  NOTCH_U1_CLIP        RO      15:0   CLIP_COUNT     0                          Samples with the output saturated while notching
0x01BC  NOTCH_U1_Z           RO      15:0   I              0 or 8,192                 Zero operand of the first section, signed, 2^-14
                                     31:16  Q              0
======  ===================  ======  =====  =============  =========================  =============================================================

Correlator lanes
~~~~~~~~~~~~~~~~

There are 6 copies at 0x0200 + l x 0x4.
The offsets below are those of copy 0.
Lanes at and above the build's lane count read zero.

======  ===========  ======  =====  =====  =====  =======================================
offset  register     access  bits   field  reset  description
======  ===========  ======  =====  =====  =====  =======================================
0x0200  LANE_COUNTS  RO      15:0   LATE   0      Late-update and stale-generation counts
                             31:16  STALE  0
======  ===========  ======  =====  =====  =====  =======================================

Loop engine
~~~~~~~~~~~

======  ================  ======  =====  =========  =========  ==============================================================================
offset  register          access  bits   field      reset      description
======  ================  ======  =====  =========  =========  ==============================================================================
0x0240  LOOP_APPLY_DELAY  RW      15:0   DELAY      240 or 96  Samples from a dump to its update (240 survey, 96 lite after reset)
0x0244  LOOP_ITEM_COUNT   RO      31:0   COUNT      0          Items processed
0x0248  LOOP_LATENCY      RO      15:0   MAX        0          Worst item latency
0x024C  LOOP_COUNTS       RO      15:0   LOSS       0          Loss-of-lock and discarded-item counts
                                  31:16  DISCARD    0
0x0250  LOOP_SYNC_CTRL    RW      0      ENABLE     0          Secondary-code synchronizer settings
                                  15:8   SIGNS      0          Signs N per search, 1 to 128
                                  23:16  THRESHOLD  0          Lowest best score that is accepted
                                  31:24  MARGIN     0          Least lead of the best score over the runner-up
0x0254  LOOP_SYNC_COUNTS  RO      15:0   FOUND      0          Synchronizer searches that found and failed
                                  31:16  FAILED     0
0x0258  LOOP_SYNC_STALE   RO      15:0   COUNT      0          Synchronizer results dropped for a stale generation
0x025C  LOOP_SYNC_LAST    RO      5:0    CHANNEL    0          Last synchronizer result
                                  6      FOUND      0
                                  7      POLARITY   0
                                  15:8   GEN        0
                                  26:16  OFFSET     0
0x0260  LOOP_SYNC_SCORES  RO      7:0    BEST       0          Scores of the last synchronizer result
                                  15:8   SECOND     0
0x0264  LOOP_PULLIN       RW      7:0    DUMPS      45         Pull-in dumps with the PLL and FLL widened
                                  9:8    PLL_SHIFT  1          PLL gains times 2^w, 4^w and 8^w and FLL gains times 2^w and 4^w (3 acts as 2)
                                  12:10  DLL_SHIFT  3          DLL gain times 2^v in pull-in
                                  14:13  SLL_SHIFT  3          SLL gain times 2^u in pull-in
======  ================  ======  =====  =========  =========  ==============================================================================

Channel manager
~~~~~~~~~~~~~~~

======  =================  ======  =====  ===============  =============  =========================================================================
offset  register           access  bits   field            reset          description
======  =================  ======  =====  ===============  =============  =========================================================================
0x0280  MGR_ACTIVE_LO      RO      31:0   CHANNELS         0              Active channels 31:0
0x0284  MGR_ACTIVE_HI      RO      15:0   CHANNELS         0              Active channels 47:32
0x0288  MGR_REACQ_LO       RO      31:0   CHANNELS         0              Reacquisition pending, channels 31:0
0x028C  MGR_REACQ_HI       RO      15:0   CHANNELS         0              Reacquisition pending, channels 47:32
0x0290  MGR_STATUS         RO      15:0   ERROR_COUNT      0              Refused commands and busy flag
                                   16     BUSY             0
0x0294  MGR_JOBS           RO      3:0    LEVEL            0              Jobs waiting in the queue, 0 to 8
                                   31:16  REFUSED_COUNT    0              Pushes refused by a full queue
0x0298  MGR_EVENTS         RO      15:0   DROP_COUNT       0              Events dropped, notch events dropped in the front end included
                                   16     VALID            0              The event window holds an event
0x02A0  HANDOFF_SETUP      RW      7:0    CODE_SPACING     0              Tap spacings of a handed-off channel
                                   15:8   SUBC_SPACING     0
0x02A4  HANDOFF_LOOP_CFG0  RW      15:0   PLL_K1           3211 or 8027   PLL gains of a handed-off channel
                                   31:16  PLL_K2           4802 or 12006
0x02A8  HANDOFF_LOOP_CFG1  RW      15:0   PLL_K3           7123 or 17808  PLL and FLL gains of a handed-off channel
                                   31:16  FLL_K1           5600 or 14001
0x02AC  HANDOFF_LOOP_CFG2  RW      15:0   FLL_K2           0              FLL and DLL gains of a handed-off channel
                                   31:16  DLL_K1           1469 or 3673
0x02B0  HANDOFF_LOOP_CFG3  RW      15:0   SLL_K1           10485          SLL gain of a handed-off channel
0x02B4  HANDOFF_LOCK_CFG   RW      3:0    COHERENT_EPOCHS  1              Integration, lock detection and reacquisition of a handed-off channel
                                   11:4   LOCK_COUNT       10
                                   12     REACQUIRE        0
                                   13     STREAM_MODE      0
                                   31:16  CN0_LOCK_MIN     7680
0x02B8  REACQ_SEARCH       RW      3:0    COARSE_BINS      0              Coarse bins, snapshots, power shift and retries of a reacquisition search
                                   6:4    NONCOH_COUNT     0
                                   12:8   POWER_SHIFT      0
                                   19:16  RETRIES          0
0x02BC  REACQ_THRESHOLDS   RW      15:0   T1               0              Peak over noise mean, unsigned 8.8
                                   31:16  T2               0              Peak over runner-up, unsigned 8.8
======  =================  ======  =====  ===============  =============  =========================================================================

Measurement epochs
~~~~~~~~~~~~~~~~~~

======  ================  ======  ====  =======  =====  =======================================================================
offset  register          access  bits  field    reset  description
======  ================  ======  ====  =======  =====  =======================================================================
0x0300  MEAS_CTRL         RW      0     ENABLE   0      Epoch scheduler enable
0x0304  MEAS_START_LO     RW      31:0  SAMPLE   0      First epoch 31:0
0x0308  MEAS_START_HI     RW      15:0  SAMPLE   0      First epoch 47:32
0x030C  MEAS_PERIOD       RW      31:0  SAMPLES  0      Epoch period in samples
0x0310  MEAS_EPOCH_COUNT  RO      31:0  COUNT    0      Epochs taken
0x0314  MEAS_LAST_LO      RO      31:0  SAMPLE   0      Last epoch sample 31:0. Reading it latches bits 47:32 into MEAS_LAST_HI
0x0318  MEAS_LAST_HI      RO      15:0  SAMPLE   0      Last epoch sample 47:32 as latched
0x031C  MEAS_MISSED       RO      15:0  COUNT    0      Missed epochs
======  ================  ======  ====  =======  =====  =======================================================================

DMA rings (0 measurements, 1 tracking, 2 raw)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

There are 3 copies at 0x0400 + r x 0x40.
The offsets below are those of copy 0.

======  ================  ======  =====  ================  =====  =============================================
offset  register          access  bits   field             reset  description
======  ================  ======  =====  ================  =====  =============================================
0x0400  RING_CTRL         RW      0      ENABLE            0      Ring enable and write-index write-back enable
                                  1      WRITEBACK_ENABLE  0
0x0404  RING_BASE_LO      RW      31:0   ADDR              0      Ring base 31:0
0x0408  RING_BASE_HI      RW      7:0    ADDR              0      Ring base 39:32
0x040C  RING_SIZE         RW      15:0   ENTRIES           0      Ring size in entries
0x0410  RING_READ_INDEX   RW      15:0   INDEX             0      Host read index
0x0414  RING_WB_ADDR_LO   RW      31:0   ADDR              0      Write-back address 31:0
0x0418  RING_WB_ADDR_HI   RW      7:0    ADDR              0      Write-back address 39:32
0x041C  RING_WRITE_INDEX  RO      15:0   INDEX             0      Hardware write index
0x0420  RING_STATUS       RO      15:0   DROP_COUNT        0      Drops, halt and error response
                                  16     HALTED            0
                                  18:17  ERROR_RESP        0
                                  19     DROPPED           0
======  ================  ======  =====  ================  =====  =============================================

Raw capture
~~~~~~~~~~~

======  ============  ======  ====  ==========  =====  ==========================
offset  register      access  bits  field       reset  description
======  ============  ======  ====  ==========  =====  ==========================
0x0500  RAW_CTRL      RW      0     ARM         0      Raw capture control
                              1     ANTENNA     0
                              2     SOURCE      0      0 FIFO output, 1 decimated
                              3     CONTINUOUS  0
0x0504  RAW_START_LO  RW      31:0  SAMPLE      0      Start sample 31:0
0x0508  RAW_START_HI  RW      15:0  SAMPLE      0      Start sample 47:32
0x050C  RAW_LENGTH    RW      31:0  BLOCKS      0      Capture length in blocks
0x0510  RAW_STATUS    RO      0     BUSY        0      Capture running
0x0514  RAW_BLOCKS    RO      31:0  COUNT       0      Blocks written
======  ============  ======  ====  ==========  =====  ==========================

1PPS and time mark
~~~~~~~~~~~~~~~~~~

In a build without timing ports (survey) these registers read zero and ignore writes.

======  ===============  ======  =====  ========  =====  =========================================================================
offset  register         access  bits   field     reset  description
======  ===============  ======  =====  ========  =====  =========================================================================
0x0580  PPS_CTRL         RW      0      ENABLE    0      1PPS enable, sub-sample cycle and width
                                 1      POLARITY  0      One gives an active-low pulse
                                 12:8   CYCLE     0      Core cycle of the slot at which the pulse rises
                                 31:16  WIDTH     0      Pulse width in core cycles
0x0584  PPS_FIRST_LO     RW      31:0   SAMPLE    0      First pulse 31:0
0x0588  PPS_FIRST_HI     RW      15:0   SAMPLE    0      First pulse 47:32
0x058C  PPS_PERIOD       RW      31:0   SAMPLES   0      Pulse period in samples
0x0590  TMARK_SAMPLE_LO  RO      31:0   SAMPLE    0      Time-mark sample 31:0. Reading it latches bits 47:32 into TMARK_SAMPLE_HI
0x0594  TMARK_SAMPLE_HI  RO      15:0   SAMPLE    0      Time-mark sample 47:32 as latched
0x0598  TMARK_STATUS     RO      4:0    CYCLE     0      Time-mark slot cycle, state and count
                                 8      PENDING   0      A mark waits for TMARK_ACK
                                 9      OVERRUN   0      A second mark came before TMARK_ACK
                                 31:16  COUNT     0
0x059C  PPS_CORRECTION   RW      15:0   CYCLES    0      Signed core cycles added to each second
0x05A0  PPS_STEER        WO      0      STEER     0      Write one to take the 1PPS settings at the next second
0x05A4  TMARK_ACK        WO      0      ACK       0      Write one to clear PENDING and OVERRUN
0x05A8  PPS_COUNT        RO      31:0   COUNT     0      Pulses given
0x05AC  PPS_LAST_LO      RO      31:0   SAMPLE    0      Last pulse sample 31:0. Reading it latches bits 47:32 into PPS_LAST_HI
0x05B0  PPS_LAST_HI      RO      15:0   SAMPLE    0      Last pulse sample 47:32 as latched
0x05B4  PPS_LAST_CYCLE   RO      4:0    CYCLE     0      Core cycle of the slot at which the last pulse rose
======  ===============  ======  =====  ========  =====  =========================================================================

Acquisition engine
~~~~~~~~~~~~~~~~~~

======  =================  ======  ====  ===============  =====  ==============================================
offset  register           access  bits  field            reset  description
======  =================  ======  ====  ===============  =====  ==============================================
0x0600  ACQ_CTRL           RW      0     ENABLE           0      Search engine enable
0x0604  ACQ_CLEAR          WO      0     COUNTERS         0      Write one to clear the acquisition counters
0x0608  ACQ_STATUS         RO      0     BUSY             0      A search pass is running
                                   1     JOB_ACTIVE       0      A job is accepted and not finished
                                   3:2   BANK_FROZEN      0      Snapshot banks held for searching
                                   4     CAPTURE_ANTENNA  0      Antenna of the capturing bank
0x060C  ACQ_ACCUM_CYCLES   RO      31:0  COUNT            0      Cycles in which the array accumulated a sample
0x0610  ACQ_ACTIVE_CYCLES  RO      31:0  COUNT            0      Cycles from job acceptance to result
0x0614  ACQ_PASSES         RO      31:0  COUNT            0      Search passes done
0x0618  ACQ_JOBS_DONE      RO      15:0  COUNT            0      Jobs finished
======  =================  ======  ====  ===============  =====  ==============================================

Search job window
~~~~~~~~~~~~~~~~~

======  ==============  ======  =====  ============  =====  ======================================================
offset  register        access  bits   field         reset  description
======  ==============  ======  =====  ============  =====  ======================================================
0x0640  JOB_CTRL        RW      7:0    TAG           0      Host label returned with the result
                                8      ANTENNA       0
                                9      NEW_SNAPSHOT  0      Search a new snapshot rather than reuse the frozen one
                                10     HANDOFF       0      Start a channel from a passing result
                                11     AUTO_ASSIGN   0      Take the lowest free channel rather than CHANNEL
                                21:16  CHANNEL       0      Channel started when AUTO_ASSIGN is clear
0x0644  JOB_PILOT_CODE  RW      12:0   W             0      Pilot primary code Weil index and phase
                                29:16  P             0
0x0648  JOB_DATA_CODE   RW      12:0   W             0      Data primary code Weil index and phase
                                29:16  P             0
0x064C  JOB_SEC_CODE    RW      10:0   W             0      Pilot secondary code Weil index and phase
                                27:16  P             0
0x0650  JOB_DOPPLER     RW      15:0   CENTRE        0      Centre Doppler, signed fine bins of 62.5 Hz
                                19:16  COARSE_BINS   0      Coarse bins of 1 kHz, 1 to 11
0x0654  JOB_BLOCKS      RW      8:0    FIRST         0      Code blocks searched
                                24:16  LAST          0
0x0658  JOB_SEARCH      RW      2:0    NONCOH_COUNT  0      Snapshots summed, 1 to 4
                                12:8   POWER_SHIFT   0      Right shift of each bin power
0x065C  JOB_THRESHOLDS  RW      15:0   T1            0      Peak over noise mean, unsigned 8.8
                                31:16  T2            0      Peak over runner-up, unsigned 8.8
0x0660  JOB_PUSH        WO      0      PUSH          0      Write one to push the window into the job queue
======  ==============  ======  =====  ============  =====  ======================================================

Event window
~~~~~~~~~~~~

======  =================  ======  =====  ==========  =====  ==============================================================
offset  register           access  bits   field       reset  description
======  =================  ======  =====  ==========  =====  ==============================================================
0x0680  EVENT_HEAD         RO      0      VALID       0      The window holds an event
                                   6:4    KIND        0      RESULT 0, STARTED 1, LOST 2, RELEASED 3, NO_CHANNEL 4, NOTCH 5
                                   13:8   CHANNEL     0
                                   23:16  GEN         0
0x0684  EVENT_JOB          RO      7:0    TAG         0      Search that the event reports
                                   8      PASS        0      The ratio tests passed
                                   9      ANTENNA     0
                                   10     REACQ       0      Reacquisition search
0x0688  EVENT_N0_LO        RO      31:0   SAMPLE      0      Sample n0 of the searched snapshot, bits 31:0
0x068C  EVENT_N0_HI        RO      15:0   SAMPLE      0      Sample n0 bits 47:32 and its fraction
                                   31:24  FRAC        0      Fraction of n0, 2^-8 sample
0x0690  EVENT_PEAK0_POWER  RO      31:0   POWER       0      Power of peak 1
0x0694  EVENT_PEAK0_PLACE  RO      15:0   CODE_PHASE  0      Quarter chips at n0
                                   31:16  DOPPLER     0      Signed fine bins
0x0698  EVENT_PEAK1_POWER  RO      31:0   POWER       0      Power of peak 2
0x069C  EVENT_PEAK1_PLACE  RO      15:0   CODE_PHASE  0      Quarter chips at n0
                                   31:16  DOPPLER     0      Signed fine bins
0x06A0  EVENT_PEAK2_POWER  RO      31:0   POWER       0      Power of peak 3
0x06A4  EVENT_PEAK2_PLACE  RO      15:0   CODE_PHASE  0      Quarter chips at n0
                                   31:16  DOPPLER     0      Signed fine bins
0x06A8  EVENT_PEAK3_POWER  RO      31:0   POWER       0      Power of peak 4
0x06AC  EVENT_PEAK3_PLACE  RO      15:0   CODE_PHASE  0      Quarter chips at n0
                                   31:16  DOPPLER     0      Signed fine bins
0x06B0  EVENT_NOISE        RO      31:0   MEAN        0      Noise mean of the search
0x06B4  EVENT_POP          WO      0      POP         0      Write one to drop the oldest event
======  =================  ======  =====  ==========  =====  ==============================================================

Channel shadow banks
~~~~~~~~~~~~~~~~~~~~

There are 48 copies at 0x1000 + ch x 0x40.
The offsets below are those of copy 0.
Banks at and above the build's channel count read zero and ignore writes.

======  =================  ======  =====  ===============  =====  ===========================================================================================
offset  register           access  bits   field            reset  description
======  =================  ======  =====  ===============  =====  ===========================================================================================
0x1000  CH_REF_SAMPLE_LO   RW      31:0   SAMPLE           none   Reference sample 31:0 (START)
0x1004  CH_REF_SAMPLE_HI   RW      15:0   SAMPLE           none   Reference sample 47:32
0x1008  CH_MOVE_SAMPLE_LO  RW      31:0   SAMPLE           none   Move sample 31:0 (MOVE), apply sample of a rate write
0x100C  CH_MOVE_SAMPLE_HI  RW      15:0   SAMPLE           none   Move sample 47:32
0x1010  CH_REF_CODE        RW      13:0   CHIP             none   Chip index 0 to 10229
                                   19:16  MS               none   Millisecond index, not used by the manager
                                   30:20  SEC              none   Secondary index 0 to 1799
0x1014  CH_REF_CODE_FRAC   RW      31:0   FRAC             none   Chip fraction at the reference sample, 2^-32 chip. A rate write takes the code rate from it
0x1018  CH_CARR_RATE       RW      31:0   RATE             none   Carrier rate, signed, 2^-32 cycle per sample
0x101C  CH_DATA_CODE       RW      12:0   W                none   Data primary code Weil index and phase
                                   29:16  P                none
0x1020  CH_PILOT_CODE      RW      12:0   W                none   Pilot primary code Weil index and phase
                                   29:16  P                none
0x1024  CH_SEC_CODE        RW      10:0   W                none   Pilot secondary code Weil index and phase
                                   27:16  P                none
0x1028  CH_SETUP           RW      7:0    CODE_SPACING     none   Tap spacings and antenna
                                   15:8   SUBC_SPACING     none
                                   16     ANTENNA          none
0x102C  CH_LOOP_CFG0       RW      15:0   PLL_K1           none   PLL gains
                                   31:16  PLL_K2           none
0x1030  CH_LOOP_CFG1       RW      15:0   PLL_K3           none   PLL and FLL gains
                                   31:16  FLL_K1           none
0x1034  CH_LOOP_CFG2       RW      15:0   FLL_K2           none   FLL and DLL gains
                                   31:16  DLL_K1           none
0x1038  CH_LOOP_CFG3       RW      15:0   SLL_K1           none   SLL gain
0x103C  CH_LOCK_CFG        RW      3:0    COHERENT_EPOCHS  none   Integration, lock detection, reacquisition and dump streaming
                                   11:4   LOCK_COUNT       none
                                   12     REACQUIRE        none
                                   13     STREAM_MODE      none
                                   31:16  CN0_LOCK_MIN     none
======  =================  ======  =====  ===============  =====  ===========================================================================================
