DMA
===

The DMA (``kg_dma``) writes three rings of 64-byte entries in host memory
through one AXI4 write-only master. The rings hold measurement records
(``RING_MEAS``), tracking records (``RING_TRACK``) and raw-sample blocks
(``RING_RAW``). Records arrive on two streams that are never stalled, and raw
blocks are built inside the DMA by the raw capture (``kg_raw_capture``) from the
front end's sample taps. Each ring has its own FIFO, its own sequence number
and its own indices, and no order is kept between rings.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``clk``, ``rst_n``
     - input
     - Core clock and synchronous active-low core reset, which is also the
       AXI reset
   * - ``slot``
     - ``kg_slot_if.sink``
     - Sample slot bus (not used by the present logic)
   * - ``meas_records``
     - ``kg_stream_if.sink``
     - Measurement records (``entry_t``). ``ready`` is always 1
   * - ``track_records``
     - ``kg_stream_if.sink``
     - Tracking records (``entry_t``). ``ready`` is always 1
   * - ``raw``
     - ``kg_raw_if.sink``
     - FIFO-output samples of every antenna, one per slot
   * - ``decim``
     - ``kg_decim_if.sink``
     - Decimated 2-bit I/Q samples of every antenna
   * - ``m_axi_aw*``, ``m_axi_w*``, ``m_axi_b*``
     - AXI4 master
     - Write address, write data and write response channels
   * - ``ring_cfg[NUM_RINGS]``
     - ``ring_cfg_t``
     - Per-ring enable, base, size, read index and write-back settings
   * - ``ring_status[NUM_RINGS]``
     - ``ring_status_t``
     - Per-ring write index, drop count, halt and error state
   * - ``raw_cfg``, ``raw_status``
     - ``raw_cfg_t``, ``raw_status_t``
     - Raw capture control and status
   * - ``ring_event[NUM_RINGS]``
     - output
     - One-cycle pulse when that ring's write index advances
       (``IRQ_RING_MEAS``, ``IRQ_RING_TRACK``, ``IRQ_RING_RAW``)
   * - ``dma_error_event``
     - output
     - One-cycle pulse when a ring halts on an error response
       (``IRQ_DMA_ERROR``)
   * - ``drop_event``
     - output
     - One-cycle pulse in any cycle in which an entry is dropped
       (``IRQ_DROP``)

AXI4 master
-----------

The master only writes. It has no read channels and never reads host memory.

.. list-table::
   :header-rows: 1

   * - Signal
     - Value
   * - ``m_axi_awid``
     - 0 (one ID, so responses return in issue order)
   * - ``m_axi_awsize``
     - 4 (16 bytes per beat)
   * - ``m_axi_awburst``
     - INCR (01)
   * - ``m_axi_awlen``
     - 3 for an entry (four beats), 0 for a write-back
   * - ``m_axi_awcache``
     - 0011 (normal, non-cacheable, bufferable)
   * - ``m_axi_awprot``
     - 000 (unprivileged, secure, data)
   * - ``m_axi_wstrb``
     - all ones, except on a write-back
   * - ``m_axi_bready``
     - 1, except during reset and in the first cycle after it. It rises at the first clock edge that
       samples the reset high.

Each entry is written as one burst of four beats at a 64-byte aligned address,
so no burst crosses a 4 KB boundary and none is longer than 16 beats. Beat 0
carries entry bits 127:0 (words 0 to 3) and beat 3 carries bits 511:384. The
master has at most 8 writes (entry bursts and write-backs) issued on the AW
channel without a response. The master holds the data of up to two writes.
It offers the AW of a write once the previous AW has been accepted and a data
slot is free, and it sends W beats in AW order. W beats can therefore complete
before their AW is accepted, and they can also trail the AW by one write.

An error response (``bresp`` of SLVERR or DECERR) halts the ring that the write
belongs to. EXOKAY is taken as OKAY. ``bid`` is not checked.

Rings
-----

A ring is ``size`` entries of 64 bytes starting at ``base``. Entry i lies at
``base + 64 * i``. The low six bits of ``base`` are ignored (taken as zero), so
you must place a ring on a 64-byte boundary. The write index (``write_index``
in the status) is the next entry the hardware will complete, and ``read_index``
in the configuration is the next entry the host will read. Both run from 0 to
``size`` − 1 and wrap to 0.

The ring is full when advancing the write index would make it equal the read
index, so at most ``size`` − 1 entries hold unread data. The check uses the
allocation index, which is the write index plus the entries written but not yet
answered. A ring with ``size`` below 2 is always full. A ``read_index`` of
``size`` or more never matches, so the ring is never full and overwrites unread
entries. Change ``base``, ``size`` and the write-back fields only while the ring
is stopped.

.. list-table::
   :header-rows: 1

   * - Ring
     - FIFO depth (entries)
     - Source
   * - ``RING_MEAS``
     - 64
     - ``meas_records``
   * - ``RING_TRACK``
     - ``NUM_CHANNELS`` rounded up to a power of two: 64 (survey), 16 (lite),
       8 (reduced layout build)
     - ``track_records``
   * - ``RING_RAW``
     - 8
     - raw capture

FIFO depths
~~~~~~~~~~~

The FIFOs are sized so that no entry is dropped by a FIFO under the worst load
of the receiver. In that case every channel of the build dumps in one burst, a
measurement epoch of every channel falls in the same burst, write-backs are
enabled on all rings, the raw capture runs at its full rate, and W is ready in
half of the cycles. The arrivals are these:

.. list-table::
   :header-rows: 1

   * - Source
     - Survey
     - Lite
   * - Tracking records, one per 16-cycle beat of the loop engine
     - 48 in 768 cycles
     - 16 in 256 cycles
   * - Measurement records of one epoch, one per cycle
     - 48 in about 52 cycles
     - 16 in about 20 cycles
   * - Raw blocks from the sample FIFO
     - one every 384 cycles
     - one every 3,840 cycles
   * - Raw blocks from the decimated samples
     - one every 7,680 cycles
     - one every 7,680 cycles

An entry is four beats and a write-back one beat, so at 50 % W ready an entry
takes 8 cycles of the W channel on average and a write-back 2. Every advance of
a write index requests at most one write-back, so there is at most one
write-back per entry. While both record FIFOs hold entries the writer
alternates them, and raw blocks wait. A tracking record is then written every
10 beats (its own entry, one measurement entry and their two write-backs), or
every 20 cycles, against one arrival every 16 cycles. Over the 768 cycles of a
survey burst that leaves about 10 records in the tracking FIFO, plus about one
for the raw blocks already in the data slots when the burst starts. Random W
and AW stalls add a few more, as the measured peaks below show, so the earlier
depth of 8 lost 2 to 3 records per burst.

Because this peak depends on the W stall pattern, which AXI does not bound, the
tracking FIFO holds every record of a burst instead. No channel dumps more often
than once per millisecond, so no more than ``NUM_CHANNELS`` tracking records
arrive before the first of them can arrive again. A burst is written long
before that. The whole load of one survey millisecond (48 tracking records, 48
measurement records, 853 raw blocks and a write-back for each) is 4,745 beats,
or 9,490 cycles at 50 % W ready, which is under 3 % of the 327,360 cycles of the
millisecond. The depth is rounded up to a power of two because the FIFO pointers
wrap freely.

The measurement FIFO holds one epoch of every channel. It gets at least every
second record write, so one survey epoch is written within about 1,100 cycles at
50 % W ready, and an epoch period of 1 ms or more never fills it. The raw FIFO
waits while records are written. A survey burst of 96 records with their
write-backs takes about 960 cycles at 50 % W ready, in which 3 raw blocks
arrive, and the 8 entries of the raw FIFO cover 3,072 cycles.

``make test-dma_burst`` runs this load four times per seed with random W ready
at 50 %, 30 % AW stalls and responses delayed by up to 24 cycles, and checks
that no ring drops an entry. The peak levels it reports over its two seeds and
both simulators are below. With the tracking FIFO set back to 8 entries it
fails in the survey build (seed amber, simulator) with 12 records dropped in
four bursts.

.. list-table::
   :header-rows: 1

   * - FIFO
     - Peak level, survey
     - Peak level, lite
   * - Measurement
     - 45
     - 14
   * - Tracking
     - 14
     - 6
   * - Raw
     - 3
     - 1

A FIFO over 4,096 bits is placed in register-file macros by the RAM wrapper
(``kg_ram_1r1w``). The survey tracking FIFO takes eight 64 × 64 macros, like
the measurement FIFO. The lite tracking FIFO takes eight 64 × 64 macros of
which it uses 16 rows. The reduced layout build has 8 channels, so its tracking
FIFO stays at 4,096 bits in flops.

Normal operation
~~~~~~~~~~~~~~~~

Set ``base``, ``size``, ``read_index`` = 0 and the write-back fields, then set
``enable``. The ring starts with write index 0 and sequence number 0. Every
entry that arrives at a running ring takes the ring's next 32-bit sequence
number, which is written into word 1 (``seq_num``) of the entry, and is placed
in the ring's FIFO. The sequence number is taken on arrival, so an entry that is
dropped later still uses up its number and the host sees a gap. Numbers wrap at
2\ :sup:`32`.

When an entry reaches the head of its FIFO it is written if the ring is neither
full nor halted. It is dropped otherwise, as described under Drops. The write
index advances by one when the OKAY response of an entry write arrives. Because
responses return in issue order, every earlier write of the ring has then
been answered with OKAY. ``ring_event`` pulses in the cycle in which the new
write index appears in the status.

Write-back
~~~~~~~~~~

With ``writeback_enable`` set, every advance of the write index requests a
write-back, a single-beat write of the write index to ``writeback_addr``.
Requests that meet before the write-back is issued are merged, and the value
written is the write index at the moment the write-back is issued. So the last
write-back of a burst of advances carries the final index. The write-back is
issued only after its index advanced, and thus after the OKAY of every earlier
write of the ring. Note that ``ring_event`` comes with the advance, before the
write-back lands in memory.

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ``m_axi_awaddr``
     - ``writeback_addr`` with bits 3:0 cleared
   * - ``m_axi_awlen``
     - 0
   * - ``m_axi_wstrb``
     - 0x000F shifted left by 4 × ``writeback_addr[3:2]``
   * - ``m_axi_wdata``
     - the write index, zero-extended to 32 bits, in all four 32-bit lanes

Bits 1:0 of ``writeback_addr`` are ignored, so you must give a 4-byte aligned
address. A write-back counts as a write of its ring for ordering and errors.

Arbitration
~~~~~~~~~~~

The master picks a new write when no AW is waiting, a data slot is free and
fewer than 8 writes are outstanding. Pending write-backs go first (meas, then
track, then raw). Next come entries of the two record rings, taken
round-robin. When both have an entry ready, the ring that was not served last
wins, and after reset the measurement ring wins the first tie. Raw blocks are
written only when neither record ring has an entry ready.

Drops
~~~~~

The DMA never stalls a producer. An entry is dropped in these cases:

* it arrives while its ring's FIFO is full;
* it reaches the head of the FIFO while the ring is full;
* it reaches the head of the FIFO, or arrives, while the ring is halted.

Under the load described in FIFO depths, no FIFO fills, so entries are dropped
only by a full or halted ring.

Each dropped entry increments ``drop_count`` (saturating at 65,535) and sets the
sticky ``dropped`` flag. ``drop_event`` pulses in the cycle in which the new
``drop_count`` appears in the status. Up to two
entries of one ring can be dropped in one cycle (one on arrival and one at the
head), and ``drop_count`` then advances by two.

Errors and restart
~~~~~~~~~~~~~~~~~~

An error response to any write of a ring (entry or write-back) sets ``halted``,
stores the response in ``error_resp`` and pulses ``dma_error_event`` in the
cycle in which ``halted`` appears. From then
on the write index and the write-back are frozen, the responses to the ring's
remaining writes are ignored, and its entries are dropped and counted. Entries
whose writes were already issued when the error arrived (at most 7) are
neither counted as drops nor covered by the write index. The other rings are
not affected.

To restart a ring, clear ``enable``, set up the ring again (with
``read_index`` = 0) and set ``enable``. While ``enable`` is clear the ring is
stopped: arriving entries are ignored (not counted and given no sequence
number), the FIFO is emptied, and responses to writes already issued are
absorbed without effect. The status keeps its values while the ring is stopped,
so you can read the write index and the error after clearing ``enable``. The
ring starts in the first cycle in which ``enable`` is set and none of its writes
is outstanding. Starting clears ``write_index``, the sequence number,
``drop_count``, ``dropped``, ``halted``, ``error_resp`` and any pending
write-back.

Status
~~~~~~

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
   * - ``write_index``
     - Next entry to be completed
   * - ``drop_count``
     - Entries dropped since the ring started, saturating at 65,535
   * - ``dropped``
     - Set by the first drop, cleared when the ring starts
   * - ``halted``
     - Set by an error response, cleared when the ring starts
   * - ``error_resp``
     - ``bresp`` of the error that halted the ring

Raw capture
-----------

The raw capture packs samples of one antenna into ``raw_block_t`` entries for
``RING_RAW``. It starts when ``arm`` goes from 0 to 1 while no capture is
running. It then latches ``antenna``, ``source``, ``start_sample``,
``length_blocks`` and ``continuous``, sets ``busy`` and clears
``blocks_done``. The lite build has one antenna and always captures antenna 0.

The first sample captured is the first valid sample of the chosen source that
``start_sample`` does not lie after. Sample numbers are compared modulo
2\ :sup:`48`, so a start sample 2\ :sup:`47` or more samples ahead is in the
past and the capture starts with the next sample. From then on every valid
sample of the source is packed, in order, from the low bits of payload byte 0
upward.

.. list-table::
   :header-rows: 1

   * - Source
     - Build
     - Bits per sample
     - Sample format
     - Samples per block
   * - ``RAW_SOURCE_FIFO`` (0), ``raw``
     - survey
     - 8
     - {I[3:0], Q[3:0]}
     - 48
   * - ``RAW_SOURCE_FIFO`` (0), ``raw``
     - lite
     - 2
     - {sign, magnitude}
     - 192
   * - ``RAW_SOURCE_DECIM`` (1), ``decim``
     - both
     - 4
     - {I[1:0], Q[1:0]}
     - 96

Sample k of a block occupies payload bits k × b + b − 1 down to k × b, where b
is the bits per sample. Payload byte 0 is entry byte 16, so it lies at offset 16
from the entry address. Each block also carries the sample number of its first
sample (the ``sample_n`` that came with it on the source interface), the
antenna, the source and ``valid_bytes``.

A capture ends in one of two ways:

* With ``continuous`` clear, it ends when ``length_blocks`` blocks have been
  filled. Every block is full (``valid_bytes`` = 48). A ``length_blocks`` of
  zero ends the capture at once without a block. Its start still latches the
  fields and clears ``blocks_done``, and ``busy`` is never set.
* Clearing ``arm`` ends any capture, counted or continuous. If the block being
  filled holds at least one sample, it is sent as the last block with
  ``valid_bytes`` equal to the number of bytes that hold a sample (the sample
  bits rounded up to whole bytes), and its unused bits are zero. A block with no
  sample is not sent.

``busy`` drops in the cycle after the last block is handed to the ring.
``blocks_done`` counts the blocks handed to the ring in the current capture,
including blocks that the ring then drops. To start another capture, clear
``arm`` and set it again.

Entry formats
-------------

Every entry is 512 bits. Word 0 is bits 31:0 of the entry and lies at the
lowest address. Beat 0 of the burst carries words 0 to 3. Bits not listed are
zero in measurement, dump and raw entries. The DMA changes only word 1 of an entry
and writes every other bit as its producer gave it.

The ``flags`` byte (word 0 bits 31:24) of the measurement, tracking and dump records has the bits
below, which the C header gives as ``KG_FLAG_<NAME>`` masks. A measurement record uses bits 0 to 4.

=========  ==================
Flag bit   Name
=========  ==================
0          ``FLAG_POLARITY``
1          ``FLAG_PLL_LOCK``
2          ``FLAG_FLL_LOCK``
3          ``FLAG_CODE_LOCK``
4          ``FLAG_SEC_SYNC``
5          ``FLAG_DISCARDED``
6          ``FLAG_EPOCH``
7          ``FLAG_SYMBOL``
=========  ==================

Measurement record (``meas_record_t``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - 0
     - 7:0, 15:8, 23:16, 31:24
     - ``entry_type`` (0x01), ``channel``, ``gen``, ``flags``
   * - 1
     - 31:0
     - ``seq_num``
   * - 2
     - 31:0
     - ``sample_lo``
   * - 3
     - 15:0, 19:16, 23:20, 24, 25
     - ``sample_hi``, ``ms_idx``, ``track_state``, ``antenna``, ``notch``
   * - 4
     - 13:0, 26:16
     - ``chip_idx``, ``sec_idx``
   * - 5
     - 31:0
     - ``code_frac``
   * - 6
     - 31:0
     - ``carr_phase``
   * - 7
     - 31:0
     - ``carr_cycles``
   * - 8
     - 31:0
     - ``carr_rate``
   * - 9
     - 31:0
     - ``code_rate``
   * - 10
     - 31:0
     - ``subc_ofs``
   * - 11
     - 15:0
     - ``cn0``
   * - 12 to 15
     - 31:0
     - reserved

Tracking record (``track_record_t``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - 0
     - 7:0, 15:8, 23:16, 31:24
     - ``entry_type`` (0x02), ``channel``, ``gen``, ``flags``
   * - 1
     - 31:0
     - ``seq_num``
   * - 2
     - 31:0
     - ``sample_lo``
   * - 3
     - 15:0, 19:16, 23:20, 24, 25
     - ``sample_hi``, ``ms_idx``, ``track_state``, ``antenna``, ``sec_chip``
   * - 4
     - 10:0
     - ``sec_idx``
   * - 5
     - 31:0
     - ``pilot_i``
   * - 6
     - 31:0
     - ``pilot_q``
   * - 7
     - 31:0
     - ``data_i``
   * - 8
     - 31:0
     - ``data_q``
   * - 9
     - 31:0
     - ``soft_symbol``
   * - 10
     - 15:0, 31:16
     - ``pll_disc``, ``fll_disc``
   * - 11
     - 15:0, 31:16
     - ``dll_disc``, ``sll_disc``
   * - 12
     - 15:0, 31:16
     - ``cn0``, ``coherent_disc``
   * - 13
     - 31:0
     - ``carr_rate``
   * - 14
     - 31:0
     - ``code_rate``
   * - 15
     - 31:0
     - ``subc_ofs``

Dump record (``dump_record_t``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A channel in streaming mode gives a dump record instead of a tracking record
for every live dump, on the tracking ring. The taps do not fall on word
boundaries, so the table gives entry bits. Tap k (``TAP_DATA_P`` = 0 to
``TAP_QMBOC_P`` = 6) takes 54 bits from bit 128 + 54k, Q in the low 27 bits
and I in the high 27 bits, each a two's-complement value shifted right by
``tap_shift``.

.. list-table::
   :header-rows: 1

   * - Entry bits
     - Field
   * - 7:0, 15:8, 23:16, 31:24
     - ``entry_type`` (0x04), ``channel``, ``gen``, ``flags``
   * - 63:32
     - ``seq_num``
   * - 95:64
     - ``sample_lo``
   * - 111:96, 115:112, 116, 127:117
     - ``sample_hi``, ``ms_idx``, ``sec_chip``, ``sec_idx``
   * - 505:128
     - ``taps[0]`` to ``taps[6]``
   * - 508:506, 509
     - ``tap_shift``, ``antenna``
   * - 511:510
     - reserved

Raw block (``raw_block_t``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - 0
     - 7:0, 15:8, 23:16, 31:24
     - ``entry_type`` (0x03), ``antenna``, ``source``, ``valid_bytes``
   * - 1
     - 31:0
     - ``seq_num``
   * - 2
     - 31:0
     - ``sample_lo`` (first sample)
   * - 3
     - 15:0
     - ``sample_hi`` (first sample)
   * - 4 to 15
     - 31:0
     - payload bytes 0 to 47, byte 0 in word 4 bits 7:0

Reset
-----

The core reset ``rst_n`` is also the reset of the AXI master. You must assert
it together with the reset of the attached interconnect and memory, because a
burst that is cut by the reset is never finished and its response is never
awaited. While ``rst_n`` is low the master offers no transfer and accepts none.
``awvalid``, ``wvalid`` and ``bready`` are gated by ``rst_n`` itself, so they
are 0 from the first cycle of the reset. Reset stops every ring, empties
the FIFOs, clears every status field and ends any raw capture without a block.
After reset a ring starts in the first cycle in which ``enable`` is seen set,
and a raw capture starts when ``arm`` is seen set (an ``arm`` held through the
reset starts a new capture).
