###############################
B1C baseband specification
###############################

The baseband tracks BeiDou B1C signals from one or two antennas in hardware loops and writes
measurements, tracking records with soft symbols, and raw samples to host memory. Everything from the
sample FIFOs onward runs on the core clock. The ports, registers and host-memory formats are in the
interface document. This document gives the behaviour behind them, to the precision that a reference
model needs.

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

A third package, used only for layout, is the survey build reduced to one lane (8 channels).

Sample time
===========

Antenna 0 is the timing master. A sample slot starts when antenna 0's FIFO holds a sample and at least
one sample period of core cycles has passed since the previous slot start. In each slot every antenna
gives one sample and the 48-bit receiver sample counter n advances by one. The first slot after a
core reset has n = 0. All times in the block are sample numbers: dumps, updates, epochs, raw blocks
and timestamps. If antenna 0 stops, sample time stops and every channel freezes.

Channel state has one writer per field. The loop engine writes the NCO rates, the subcarrier offset,
the secondary-index adjustment and the channel status. The channel manager writes start, stop,
antenna and generation. Every update and dump carries the channel generation, and a unit that sees a
stale generation discards the item and counts it. Dumps are processed in the order they occurred,
ordered by sample, then lane, then slot.

Units not in this release
=========================

The following units of the architecture are not built. Their rules are stated here so that the units
that are built already respect them.

* The acquisition engine (snapshots, the 1,024-hypothesis array, the FFT back end, the top-four
  tracker). Its rules from the design review are these. A peak in an edge fine bin is reported at the
  edge frequency shared by the two adjacent tiles, after comparing that bin in both. The frequency part
  of the exclusion zone and of the alias rule is two fine bins. Each snapshot bank tracks its valid
  samples and antenna, a job that needs a new snapshot searches the frozen bank when its antenna and
  count match and waits otherwise, and four-snapshot windows start at the ring's write pointer. The
  last code tile's 40 surplus cells (phases 40,920 to 40,959) are ignored by the tracker and the noise
  mean, and code-phase distance is taken modulo 40,920.
* The secondary-code synchronizer and its own read port on the 3,607-bit store. Until it exists, the
  Costas phase ambiguity of the PLL is not resolved, so the polarity bit and the sign of the soft
  symbols are those of the loop's own lock point.
* Serving the reacquisition bitmap. The channel manager keeps the bitmap, but nothing searches for
  its channels yet.
* Correlator-dump streaming and run-time blanking thresholds beyond the present register.

.. include:: spec/frontend.rst

.. include:: spec/codegen.rst

.. include:: spec/lane.rst

.. include:: spec/loop.rst

.. include:: spec/mgr.rst

.. include:: spec/meas.rst
