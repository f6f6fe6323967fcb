Layout
======

The layout build is the survey build reduced to one correlator lane (8 channels) and a search array
of 128 hypotheses per pass (``rtl/kg_b1c_pnr.f``, package ``rtl/build/pnr``). Everything else is as in
the survey build: two antennas at 40.92 Msps, the full QMBOC pilot and the same SRAM macros. You take
it from RTL to a routed layout on the ASAP7 PDK with::

   make pnr

The full survey build has about 1.26 million cells after synthesis, far more than the router takes
in an hour on two cores. The reduced build has 418,609 cells and 58 SRAM macros, which is still past
40,000 cells, so it is the reduced size that is laid out. It is laid out whole, from one flow
configuration (``pnr/config.mk``) and one constraint file (``syn/kg_b1c_pnr.sdc``), and not unit by
unit.

Steps
-----

``make pnr`` runs ``pnr/run.sh``, which runs these steps in order and fails when any of them fails or
cannot run. Every output goes to ``build/pnr``.

#. Synthesis of the reduced build at the slow corner with ``syn/kg_b1c_survey.sdc``, as in
   ``make synth``. The netlist is ``build/pnr/synth/kg_b1c_survey.v``.
#. Floorplan, macro placement, placement, clock tree, global and detailed routing, and the final
   report, by the stock OpenROAD-flow-scripts for ``asap7`` with ``pnr/config.mk``. The flow runs in
   ``build/pnr/flow`` and its log is ``build/pnr/flow.log``.
#. The layout checks of ``pnr/check.py`` on the flow's reports.
#. An equivalence proof of the routed netlist (``6_final.v``) against the RTL, in
   ``build/pnr/eqcheck``.
#. A gate-level run of ``top_smoke`` on the synthesized netlist, started from unknown values, with
   the output checker ``rtl/chk/kg_top_outputs_chk.sv`` bound to the top.

You can set ``PNR_CORES`` (2 by default) for the synthesis threads and the flow's ``NUM_CORES``.
``tools/README.rst`` names the tool that runs each step.

Constraints
-----------

The layout constraints differ from those of synthesis only in the resets. Synthesis leaves the reset
inputs untimed because it does not buffer their trees, while the layout times them as inputs from a
reset synchronizer outside the block.

.. list-table::
   :header-rows: 1

   * - Ports
     - Clock
     - Maximum input or output delay
     - Minimum delay
   * - ``clk_core``
     - ``clk_core``, 3,055 ps (327.36 MHz)
     - clock
     - clock
   * - ``ant0_clk``, ``ant1_clk``
     - own, 24,438 ps (40.92 MHz), asynchronous to the core
     - clock
     - clock
   * - ``ant<n>_i``, ``ant<n>_q``
     - ``ant<n>_clk``
     - 0.4 of the period
     - 0.05 of the period
   * - ``ant<n>_rst_n``
     - ``ant<n>_clk``
     - 0.2 of the period
     - 0.02 of the period
   * - ``rst_core_n``, AXI and AXI4-Lite inputs
     - ``clk_core``
     - 0.2 of the period
     - 0.02 of the period
   * - Every output
     - ``clk_core``
     - 0.2 of the period
     - 0.02 of the period

Floorplan
---------

.. list-table::
   :header-rows: 1

   * - Setting
     - Value
   * - Corners
     - ``WC`` (slow, 0.63 V, 100 C) and ``BC`` (fast, 0.77 V, 25 C), NLDM, RVT cells
   * - Core utilization
     - 45 %, aspect ratio 1, 2 um core margin
   * - Placement density
     - 0.60
   * - Macro placement
     - automatic, with a 4 um halo
   * - Routing layers
     - M2 to M7, as the platform sets them

The macros take about 79,000 um\ :sup:`2` of the 142,102 um\ :sup:`2` of cell area that synthesis
reports, so the standard cells fill about 30 % of the rows left between them.

Checks
------

.. list-table::
   :header-rows: 1

   * - Check
     - Passes when
   * - Routing
     - Every signal net with two or more pins has wires, and the router reports no DRC violation
   * - Setup and hold
     - The worst slack is zero or more at both corners, with propagated clocks and the parasitics
       extracted from the routed layout
   * - Equivalence
     - The routed netlist is proved equal to the RTL (exit status 0)
   * - Gate-level run
     - ``top_smoke`` passes from unknown values, and every valid, ready, interrupt and gain output
       is known on every core cycle after the reset is released (the write last-beat flag only
       with its valid)

Results
-------

These figures come from one call of ``make pnr`` on commit a3db6ea, with the hold margin of
``pnr/config.mk``, on two cores of a loaded machine. An earlier run without the margin, made step by
step on commit dabf833, missed hold at the fast corner by 2.2 ps on four SRAM write data pins.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Figure
     - Result
   * - Cells after synthesis
     - 422,814, of which 108,745 are registers, with the 58 SRAM macros (18 ``fakeram7_2048x39``,
       18 ``fakeram7_256x34``, 8 ``fakeram7_128x64``, 8 ``fakeregfile_64x64``, 4
       ``fakeram7_64x256``, 2 ``fakeram7_256x32``), 142,178 um\ :sup:`2`
   * - Worst slack after synthesis (slow corner, ideal clock)
     - -132.1 ps in the acquisition tracker, -73.7 ps in a lane NCO and -62.4 ps in the loop filter,
       15 endpoints in all. Synthesis's own layout estimate calls the clock met with 1 ps to spare.
       Layout meets setup with wide margins, as the rows below show
   * - Design area after routing
     - 147,913 um\ :sup:`2`, 46 % of the core
   * - Routing
     - 478,255 signal nets, none unrouted
   * - Router DRC violations
     - 0
   * - Setup, slow corner (WC)
     - met, worst slack 438.1 ps
   * - Hold, slow corner (WC)
     - met, worst slack 42.6 ps
   * - Setup, fast corner (BC)
     - met, worst slack 1,286.8 ps
   * - Hold, fast corner (BC)
     - met, worst slack 11.2 ps
   * - Run time and memory
     - synthesis 188 s wall (287 s of processor time, 2.6 GB), layout 34.0 min in all steps
       (clock tree 7 min, global routing 4.6 min, detailed routing 5.9 min), at most 5.5 GB
   * - Equivalence of the routed netlist
     - no result. The proof had been running for about 40 minutes of its hour when this release was
       made, and its result is not recorded here
   * - Gate-level run
     - not reached in this call, because it follows the proof. In the earlier run on commit
       dabf833, ``top_smoke`` passed on the synthesized netlist from unknown values (12 checks,
       0 failed, 184 s wall), and the output checker found every control output but the write
       last-beat flag known on all 14,655 cycles after reset

Full survey build
-----------------

``make synth`` synthesizes the full survey build at the slow corner against the 3,055 ps clock, and
``tools/synth_report.py`` gives the worst slack of each unit from its log. The figures below come
from a run on commit d3c89f5, with two threads on a loaded machine (about 25 minutes of wall
time). A run on commit b1e06cd, whose CORDIC differs only in how its operands are written, gave the
same slack at every endpoint in 18 minutes. The clock is met with 46.1 ps to spare and no failing endpoint, with 1,274,300 cells
(327,634 registers) and 320,664 um\ :sup:`2`. Synthesis's own layout estimate gives 143 ps to
spare.

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - Unit
     - Worst slack (ps)
     - Endpoint
   * - ``u_mgr``
     - 46.1
     - ``s1_move_ahead[47]``, from ``s0_cmd``
   * - ``u_loop``
     - 85.5
     - ``divide_den[39]``, from ``phase``
   * - ``u_meas``
     - 172.1
     - ``remainder[31]``
   * - ``u_lanes``
     - 312.7
     - ``u_nco.state_q``
   * - ``u_acq``
     - 365.6
     - ``u_backend.u_tracker.mean_low[31]``
   * - ``u_dma``
     - 443.7
     - ``g_ring[0].u_ring.level[6]``
   * - ``u_front``
     - 1,051.9
     - ``u_agc.window_high[30]``
   * - ``u_regs``
     - 1,128.6
     - ``u_banks.commit_buf[64]``
   * - ``u_codegen``
     - 1,347.9
     - ``secondary_word[1]``
   * - ``u_sync``
     - 1,486.4
     - ``u_stream.left[11]``
   * - Top-level ports
     - 1,578.7
     - ``m_axi_wdata[18]``
   * - Core glue
     - 2,600.9
     - ``codegen_ready_q``

The run on the commit before these changes (5569b39) met the clock by 7.8 ps. Five groups of
paths came within 50 ps of the clock there or in a trial run, and four were shortened in the RTL
without a change of latency or of any result:

* Lane NCO chip offset (+7.8 ps) and carrier products (+40.3 ps). Each rate factor is multiplied
  in two halves by each lateness nibble, and the phase sums are added in two parts split at the
  phase, with the carry into the whole cycles and chips added a stage later. These endpoints now
  have 700 ps (sums) and 1,051 ps (products) to spare, and the NCO as a whole 313 ps.
* Loop CORDIC (+31.3 ps, now 907 ps). Each 42-bit add is split in halves, and the carry of the
  lower half picks one of two upper sums.
* Loop host lead (+33.3 ps, now 1,377 ps). The 48-bit lead is subtracted in halves at step 4 and
  joined at step 5.
* Lane tap accumulators (+16.5 ps in a trial run, +61.5 ps before, now 356 ps). The restart and add
  flags, which fan out to every tap bit, now pick among finished sums instead of steering the
  adders.

The channel manager's move check (``s1_move_ahead``, +30.3 ps before, +46.1 ps here) was not
changed and is the one path left within 50 ps. Its 48-bit subtraction of the current sample from the
move sample can be split in halves in stage 1, with the checks of stage 2 taken from the halves and
the borrow. Results of a unit that did not change move by up to 165 ps between runs, as the loop's
divider operands (``divide_num`` at 219 ps before, ``divide_den`` at 85.5 ps here) show.

The cells grew by about 21,000 (1.7 %) against the earlier run and the registers by 8,800, nearly
all in the lanes. There the NCO's command registers show 241 bits per slot against 139 before,
which the few registers added by the changes do not explain. The cause was not traced.

Known limits
------------

* Hold is repaired with a margin of 20 ps (``HOLD_SLACK_MARGIN``), because without it the flow
  repairs hold on estimated wires after the clock tree, and the extracted wires of the routed layout
  took 2.2 ps more from four SRAM write data paths than the repair had left.
* The platform's fast-corner library of simple cells has no arc group for the ``A`` to ``Y`` arcs of
  ``XOR2`` and ``XNOR2`` cells that the slow one has (warning STA-1122, 36 times), so these arcs are
  left out of the fast-corner timing.
* No equivalence proof of a routed netlist has ended. In the earlier run it had no answer after
  about 2,000 s on one thread, when it was stopped for lack of time, and the proof of the run above
  had not ended when this release was made. ``make pnr`` has therefore never passed. A trial proof of the synthesized netlist had no answer after 46 minutes on
  one thread, when it was stopped to keep the memory of all jobs under 9 GB. The proof must
  treat unknown values in the RTL as free, because the RTL reads past the end of two arrays
  (``rtl/common/kg_ram_1r1w.sv`` and ``rtl/acq/kg_acq_snapshot.sv``), and glitches and clock
  crossings are not checked because the design has three clocks.
* The gate-level run uses the synthesized netlist, not the routed one, and runs without timing.
* ``m_axi_wlast`` was unknown after reset until the DMA writer had filled its first slot in the run
  above. The writer's last-beat registers now have a reset, and the output checker counts
  ``m_axi_wlast`` among the control outputs, but the gate-level run was not repeated on that change.
* The run above is the first in one ``make pnr`` call. It went through synthesis, layout and the
  layout checks in one call, and it was still in the equivalence proof when this release was made.
