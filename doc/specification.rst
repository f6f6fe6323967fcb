###############################
B1C baseband specification
###############################

The baseband searches for BeiDou B1C signals from one or two antennas, starts a tracking channel on
every signal it finds and tracks it in hardware loops. It writes measurements, tracking records with
soft symbols, correlator dumps of channels that host software tracks, and raw samples to host memory.

The acquisition engine searches one satellite per job over code phase and Doppler on snapshots of
decimated samples. The channel manager starts a channel from every passing result whose job asks for
a handoff, with exact integer arithmetic and no work by the host, and it restarts channels that lose
lock through reacquisition searches. Once a channel is locked on 10 ms dumps, the secondary-code
synchronizer finds its secondary phase and the polarity of its carrier. From then on the loop engine
tracks the carrier in four quadrants and can integrate the pilot coherently over 20 to 100 ms. The
lite build also drives a steered 1PPS output and stamps a time-mark input.

Everything from the sample FIFOs onward runs on the core clock. The ports, registers and host-memory
formats are in the interface document. This document gives the behaviour behind them, to the
precision that a reference model needs.

The signal is the one of "Analysis on BDS B1C Signal Interface", section 1 (signal characteristics)
and section 2 (ranging codes). The data component is sine BOC(1,1) at 1/4 of the power. The pilot
carries BOC(1,1) in quadrature at 29/44 and BOC(6,1) in phase at 1/11. The ranging codes are Weil
codes truncated to 10,230 chips (primary) and 1,800 chips (pilot secondary). You give the (w, p)
parameters of each channel's codes, because the document does not hold the PRN tables.

Builds
======

One RTL source serves both builds. A build package fixes the parameters below, and the file list of
each build picks its package.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Survey
     - Lite
   * - Antennas
     - 2
     - 1
   * - Sample input
     - 4-bit I and Q complex baseband
     - 2-bit real IF at fs/4
   * - Sample rate fs
     - 40.92 Msps
     - 16.368 Msps
   * - Core cycles per sample
     - 8
     - 20
   * - Lanes x channels per lane
     - 6 x 8 = 48
     - 2 x 8 = 16
   * - Samples per chip
     - 40
     - 16
   * - Pilot taps
     - BOC(1,1) taps and the weighted full-QMBOC prompt
     - BOC(1,1) taps
   * - Decimation to 4.092 Msps
     - 10
     - 4
   * - 1PPS output and time-mark input
     - no
     - yes
   * - Search hypotheses per pass
     - 1,024
     - 1,024

A third package, used only for layout, is the survey build reduced to one lane (8 channels) and to
128 search hypotheses per pass.

Sample time
===========

Antenna 0 is the timing master. A sample slot starts when antenna 0's FIFO holds a sample and at least
one sample period of core cycles has passed since the previous slot start. In each slot every antenna
gives one sample and the 48-bit receiver sample counter n advances by one. The first slot after a
core reset has n = 0. All times in the block are sample numbers: dumps, updates, epochs, raw blocks
and timestamps. If antenna 0 stops, sample time stops and every channel freezes.

The counter wraps from 2\ :sup:`48` − 1 to 0 (after about 80 days in survey and 199 days in lite),
and every unit goes on through the wrap. Two sample numbers are compared by their difference
modulo 2\ :sup:`48`. Sample a lies after sample b when a − b modulo 2\ :sup:`48` is between 1 and
2\ :sup:`47` − 1, and before it when the difference is 2\ :sup:`47` or more. A time that you
write, such as a start sample or a 1PPS time, must therefore lie less than 2\ :sup:`47` samples
ahead of the current sample, or it is taken as a time in the past.

Channel state has one writer per field. The loop engine writes the NCO rates, the subcarrier offset,
the secondary-index adjustment and the channel status, and a host rate write for a channel in
streaming mode passes through the loop engine as well. The channel manager writes start, stop,
antenna and generation. Every update and dump carries the channel generation, and a unit that sees a
stale generation discards the item and counts it. Dumps are processed in the order they occurred,
ordered by sample, then lane, then slot.

Units not in this release
=========================

Every unit of the architecture is built in this release.

.. include:: spec/frontend.rst

.. include:: spec/codegen.rst

.. include:: spec/lane.rst

.. include:: spec/loop.rst

.. include:: spec/loop_verification.rst

.. include:: spec/sync.rst

.. include:: spec/acq.rst

.. include:: spec/mgr.rst

.. include:: spec/timing.rst

.. include:: spec/meas.rst
