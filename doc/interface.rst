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
frequency-locked with unknown phase. You must state this in the integration.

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
       transfer while the reset is asserted.
   * - Antenna 0 (``ant0_rst_n``)
     - Flushes antenna 0's FIFO through the handshake. Sample time stops until antenna 0's samples
       return. Antenna 1's FIFO is flushed as well and its pairing restarts. A realignment event is
       reported.
   * - Antenna 1 (``ant1_rst_n``, survey)
     - Flushes antenna 1's FIFO through the handshake and restarts its pairing. A realignment event is
       reported. Sample time goes on.

A flush request stays up until the other side of the FIFO has emptied its pointer and acknowledged
through the synchronizers, so a reset of a single cycle on either side is handled in full. No sample
that was in a FIFO when its flush started is ever delivered.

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
     - Interrupt level, high while any enabled interrupt status bit is set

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
   * - Code-store reads of several lanes
     - Round-robin, and no lane's chip buffer runs dry under the worst arbitration.

.. include:: spec/registers.rst

.. include:: spec/dma.rst
