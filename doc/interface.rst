##########################
B1C baseband interface
##########################

This document gives what you see at the ports of the two tops, ``kg_b1c_survey`` and
``kg_b1c_lite``, at the register file and in host memory. The behaviour behind the ports is in the
specification. Every figure that a test needs is stated once, here or there.

Clocks and resets
=================

The block has one core clock and one sample clock per antenna. The core clock runs at 327.36 MHz,
which is 8 times the survey sample rate of 40.92 Msps and 20 times the lite sample rate of
16.368 Msps. The sample clocks must come from the same reference as the core clock, so they are
frequency-locked with unknown phase. You must state this in the integration. The flush handshake of
each sample FIFO relies on it: while a flush is in progress, every sample clock period must hold 6 to
10 core clock edges in survey and 15 to 25 in lite.

Each clock domain has its own active-low reset, already synchronized to its clock. The resets act as
follows.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Reset
     - Effect
   * - Core (``rst_core_n``)
     - Resets all core state, flushes both sample FIFOs through their handshake and restarts the sample
       counter at 0. It is also the reset of the AXI4 master and of the AXI4-Lite slave. You must assert
       it together with the reset of the attached interconnect and memory, because a burst or register
       access in progress is abandoned and no response is owed across it. Neither AXI port accepts a
       transfer while the reset is asserted. The slave's AWREADY, WREADY and ARREADY fall at the first
       clock edge that samples the reset low, and a transfer whose handshake falls on that edge is
       dropped with the reset. The master's AWVALID, WVALID and BREADY are gated by the reset pin
       itself, so they fall with it, before any clock edge.
   * - Antenna 0 (``ant0_rst_n``)
     - Flushes antenna 0's FIFO through the handshake. Sample time stops until antenna 0's samples
       return. Antenna 1's FIFO is flushed as well and its pairing restarts. A realignment event is
       reported.
   * - Antenna 1 (``ant1_rst_n``, survey)
     - Flushes antenna 1's FIFO through the handshake and restarts its pairing. A realignment event is
       reported. Sample time goes on.

A flush request stays up until the other side of the FIFO has emptied its pointer and acknowledged
through the synchronizers, so a reset of a single cycle on either side is handled in full. No sample
that was in a FIFO when its flush started is ever delivered. The flush of an antenna reset starts
when the core side sees its request, up to three core cycles after the antenna clock edge that
samples the reset. A sample popped before then is delivered.

Survey top ports
================

.. list-table::
   :header-rows: 1
   :widths: 22 8 8 62

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk_core``
     - in
     - 1
     - Core clock, 327.36 MHz
   * - ``rst_core_n``
     - in
     - 1
     - Core reset, active low, synchronous to ``clk_core``, also the AXI reset
   * - ``ant0_clk``, ``ant1_clk``
     - in
     - 1
     - Sample clock of antenna 0 and 1, 40.92 MHz
   * - ``ant0_rst_n``, ``ant1_rst_n``
     - in
     - 1
     - Antenna reset, active low, synchronous to its sample clock
   * - ``ant0_i``, ``ant0_q``, ``ant1_i``, ``ant1_q``
     - in
     - 4
     - Sample rails, taken at every rising edge of the antenna clock while its reset is released. A
       two's-complement code c stands for the odd level 2c + 1, from -15 to +15
   * - ``ant0_gain``, ``ant1_gain``
     - out
     - 6
     - Gain to the RF front end, driven from a ``clk_core`` register
   * - ``m_axi_aw*``, ``m_axi_w*``, ``m_axi_b*``
     - AXI4
     - 128-bit data, 40-bit address, 4-bit ID
     - Write-only AXI4 master on ``clk_core``. The block never reads host memory, so it has no read
       channels
   * - ``s_axil_*``
     - AXI4-Lite
     - 32-bit data, 16-bit address
     - Register slave on ``clk_core``
   * - ``irq``
     - out
     - 1
     - Interrupt level, registered, high from the cycle after an enabled interrupt status bit is
       set until the cycle after the last one is cleared or disabled

Lite top ports
==============

The lite top has the same core clock, core reset, AXI ports and interrupt as the survey top, and the
ports below in place of the survey antenna ports.

.. list-table::
   :header-rows: 1
   :widths: 22 8 8 62

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``ant0_clk``
     - in
     - 1
     - Sample clock, 16.368 MHz
   * - ``ant0_rst_n``
     - in
     - 1
     - Antenna reset, active low, synchronous to ``ant0_clk``
   * - ``ant0_sign``, ``ant0_mag``
     - in
     - 1
     - Real IF sample at fs/4, value (sign ? -1 : +1) x (mag ? 3 : 1)
   * - ``ant0_gain``
     - out
     - 6
     - Gain to the RF front end, driven from a ``clk_core`` register
   * - ``pps_out``
     - out
     - 1
     - 1PPS pulse, steered in steps of one core cycle
   * - ``time_mark_in``
     - in
     - 1
     - Asynchronous time-mark input, captured on its rising edge

Where requests meet
===================

The table lists every place where two requests can reach one address or resource in the same cycle,
and the outcome. Where the order is free, the table says so.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Requests
     - Outcome
   * - AXI4-Lite read and write of one register accepted in one cycle
     - The read returns the value from before the write.
   * - Write-one-to-clear of an interrupt status bit and a new event on that bit in one cycle
     - The event wins and the bit stays set.
   * - Commit of a channel's shadow bank and a loss-of-lock event of that channel
     - Both reach the channel manager. A loss event that arrives in the same cycle as a decision that
       changes the channel's generation, or after it, is stale and dropped.
   * - Commit while the previous commit has not been accepted
     - The new commit is refused with an error bit and ``IRQ_CMD_ERROR``.
   * - Bank read and bank write in one cycle
     - The read is served first.
   * - Bank read accepted after a bank write's handshake and before its ``BVALID``
     - The order is free. The read returns the word from before the write or the written word. A
       bank read accepted after the write's ``BVALID`` returns the written word.
   * - Channel command and loop update due on the same sample for one channel
     - The command applies first, and the loop update applies to the state the command left. Each is
       checked against the channel generation when it applies.
   * - A loop update whose generation is stale
     - It is discarded and counted in the lane's stale count.
   * - Dumps of several channels on one sample
     - They are taken in sample, lane, slot order, and each gives exactly one update and one tracking
       record in per-channel order.
   * - A measurement epoch on a channel's code-epoch sample
     - The record holds the state used for that sample, before its advance, so the chip index is 0 and
       the ms index 0.
   * - Entries of different rings
     - The order between rings is free. Within a ring, entries are written and the write index
       advances in sequence order.
   * - Host read-index write and hardware write-index advance of one ring
     - Both take effect. The ring is full when advancing the allocation index (the write index plus
       the entries written but not yet answered) would make it equal to the read index seen in that
       cycle.
   * - Code-store reads of several lanes and of the acquisition replica
     - Grants rotate round-robin over all clients, the replica included (7 clients in survey, 3 in
       lite), so a held request is granted within that many cycles. A primary and a secondary read are
       never granted in the same cycle. A first lookup comes at least 144 cycles (``LOAD_WAIT``) after
       its load, when every refill it needs has landed.
   * - Synchronizer reads of the secondary store and reads of the lanes or the replica
     - Both are served. The synchronizer has its own read multiplexer, so it is never refused and never
       delays the other clients.
   * - Loop command, sync result and dump offered to the loop engine at one beat start
     - The loop command is taken first, then the sync result, then the dump, one per beat. The order of
       acceptance is the order of processing.
   * - Host rate write (``CMD_COMMIT.RATES``) and a loop update for one channel
     - Both pass through the loop engine's ordered input. The rates are stored as the channel's waiting
       host rates and go out with the update of the first dump that finds them due, which applies at the
       written sample, or at the dump's own apply sample when the written one has passed. A later rate
       write replaces one that is still waiting. A rate write with a stale generation is ignored.
   * - Sync result and a change of its channel's generation
     - A STOP or INIT offered at the same beat start is taken first. A result whose generation is no
       longer live, whose channel is stopped, or whose channel is not waiting for a result is dropped
       and counted in ``LOOP_SYNC_STALE.COUNT``. A side-peak step or a loss of lock before the channel
       is synchronized has the same effect on a result still out. The synchronizer itself never drops
       a request and passes stale generations through.
   * - A write of ``LOOP_SYNC_CTRL.THRESHOLD`` or ``MARGIN`` while a search is queued or runs
     - The values in force when the search ends are used. Change them only while no request is queued
       or in progress.
   * - Internal release, result handoff, reacquisition prediction and host command ready for the
       channel manager in one cycle
     - They enter the manager's pipeline in that order. A host command and a command raised in hardware
       for the same channel are decided in order of arrival, by the manager's rules for the channel's
       state and generation.
   * - Result handoff to a named channel and a host START of that channel
     - The one that arrives second finds the channel active. A host START is then refused, counted in
       ``MGR_STATUS.ERROR_COUNT`` and reported in ``IRQ_STATUS.CMD_ERROR``. A handoff is refused with a
       ``NO_CHANNEL`` event.
   * - STARTs to several channels of one lane in a burst
     - They are booked in command order and applied ``LOAD`` samples apart (49 in survey, 21 in lite).
       No START is late, and eight handoffs to one lane apply within 371 samples in survey and 163 in
       lite.
   * - Host job push to a full job queue
     - The push is dropped, counted in ``MGR_JOBS.REFUSED_COUNT`` and reported in
       ``IRQ_STATUS.JOB_REFUSED``, also when a job leaves the queue in the same cycle. The jobs
       already queued keep their order.
   * - Reacquisition search and the head of the host job queue, both waiting for the acquisition
       engine
     - The reacquisition search goes first. A host job leaves the queue only in a cycle in which the
       engine is ready and no channel is pending, also one that waits for a new capture. Eligible
       channels are served round-robin, starting after the channel served last.
   * - Loss events of several channels at once
     - A current loss of a channel with the reacquire bit sets that channel's pending bit, so no
       request is lost. Every channel lost before the engine's frozen window is searched on that
       window, and the others on the next complete capture, which they then share. A channel is then
       restarted, or after a fail searched again on a later window up to
       ``REACQ_SEARCH.RETRIES`` times, and released after the last fail. A channel without the bit
       is released with a ``RELEASED`` event.
   * - Loss event of a channel whose reacquisition request waits or whose search runs
     - A loss event counts only when its generation is the channel's, the channel is active and no
       decision changes the generation in the same cycle. Otherwise it is stale and dropped. The loop
       engine sends one loss event per generation, because a lost channel stays lost until its next
       INIT.
   * - STOP or RELEASE of a channel while its reacquisition request waits or its search runs
     - The command raises the generation and clears the pending, searching and wait bits and the
       retry count. A waiting request is never searched, and a channel stopped during its search, or
       while its search job waits for the engine, is never restarted or searched again. The search
       result is stale and is only reported as a ``RESULT`` event.
   * - Events from the loss, decision, result and notch sources in one cycle
     - Each source has a one-event holding register, and the holding registers enter the event queue one
       per cycle, losses first, then decisions, results and notch events. A loss or decision event that
       finds its holding register full is dropped and counted in ``MGR_EVENTS.DROP_COUNT``. A search
       result waits in the acquisition engine, and a notch event in the front end's queue, until its
       holding register is free. A search result and a notch event that reach their holding registers in
       one cycle enter the queue in two cycles, the result first.
   * - ``EVENT_POP`` and a new event in one cycle
     - The pop drops the oldest event, and the event window shows the next one from the following
       cycle. An event that reaches a full queue is dropped and counted in ``MGR_EVENTS.DROP_COUNT``,
       also in the cycle of a pop, because the pop frees its entry only from the next cycle. Every
       event that enters the queue sets ``IRQ_STATUS.MGR_EVENT``, and a notch event sets
       ``IRQ_STATUS.NOTCH`` in the same cycle. A dropped event sets neither bit.
   * - Notch event dropped in the front end and a drop at the manager in one cycle
     - Both are counted, so ``MGR_EVENTS.DROP_COUNT`` can rise by up to four in one cycle, and it
       saturates at 65,535.
   * - Measurement epoch on a sample next to a change of the notch flag
     - The record's ``notch`` bit is the flag of the channel's antenna for the epoch sample itself, as
       driven with that sample on the slot bus. Every channel of the epoch is read from the same sample.
   * - A job choosing its snapshot bank and a hint for another antenna
     - The job's antenna decides what the capturing bank captures while the job chooses its bank. The
       hint decides it at all other times.
   * - A job that freezes the capturing bank while the search array still reads the other bank
     - Capture into a bank is held from the moment a pass on it is offered until the array has finished
       every pass it took on it. The newly capturing bank then starts later, and its count starts from
       the first sample after the hold.
   * - Search array writes and back-end reads of one partial-sum buffer
     - They never meet. The array takes a pass only into a buffer whose ``buf_free`` bit is high and
       that it has not claimed, and the back end keeps the bit low until it has read the buffer. The
       checker asserts both.
   * - 1PPS steer write (``PPS_STEER``) near a pulse
     - The held settings are taken at the first pulse end at or after the write. A write during a pulse
       or in the cycle of its end applies at that pulse's end, and a later write at the end of the next
       pulse. The written time is used only when its sample is at least two samples after the sample of
       the pulse end, otherwise the next pulse follows from the last one with the new period and
       correction. A later write before the pulse end replaces an earlier one. A steer write has no
       effect while the output is disabled, and clearing ``enable`` drops a write not yet taken.
   * - Time mark while an earlier mark is pending
     - ``TMARK_STATUS.COUNT`` increments and ``IRQ_STATUS.TIME_MARK`` is set as for every mark.
       ``OVERRUN`` is set and the first stamp is kept. A mark that is first seen high in the cycle of
       the acknowledge pulse (the cycle after the ``TMARK_ACK`` write is carried out) or later is
       stamped and pending, with ``OVERRUN`` clear. One seen earlier is cleared by the acknowledge.
   * - Write of a blanking threshold or enable in the middle of a sample
     - The blanker copies both fields in the ``slot_start`` cycle of every sample. The values in force
       in the ``slot_start`` cycle of sample n decide samples n + 1 and later, so a change never splits
       a sample or its blank count.

.. include:: spec/registers.rst

.. include:: spec/dma.rst
