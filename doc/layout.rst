Layout
======

The layout build is the survey build reduced to one correlator lane (8 channels) and a search array
of 128 hypotheses per pass (``rtl/kg_b1c_pnr.f``, package ``rtl/build/pnr``). Everything else is as in
the survey build: two antennas at 40.92 Msps, the full QMBOC pilot and the same SRAM macros. You take
it from RTL to a routed layout on the ASAP7 PDK with::

   make pnr

The full survey build has about 1.26 million cells after synthesis, far more than the router takes
in an hour on two cores. The reduced build has about 434,000 cells and 58 SRAM macros, which is still
past 40,000 cells, so it is the reduced size that is laid out. It is laid out as one block, from one
flow configuration (``pnr/config.mk``) and one constraint file (``syn/kg_b1c_pnr.sdc``). Ten units
are kept as modules through synthesis and layout, so that the routed netlist can be proved equal to
the RTL one unit at a time.

.. list-table::
   :header-rows: 1

   * - Kept unit
     - Instance
   * - ``kg_sample_front``
     - ``u_front``
   * - ``kg_codegen``
     - ``u_codegen``
   * - ``kg_lane_array``
     - ``u_lanes``
   * - ``kg_loop_engine``
     - ``u_loop``
   * - ``kg_sec_sync``
     - ``u_sync``
   * - ``kg_acq_engine``
     - ``u_acq``
   * - ``kg_chan_mgr``
     - ``u_mgr``
   * - ``kg_meas_latch``
     - ``u_meas``
   * - ``kg_dma``
     - ``u_dma``
   * - ``kg_regfile``
     - ``u_regs``

Everything outside these units (``kg_b1c_core`` and the top) is flattened into the top module.

Steps
-----

``make pnr`` runs ``pnr/run.sh``, which runs these steps in order and fails when any of them fails or
cannot run. Every output goes to ``build/pnr``.

#. Synthesis of the reduced build at the slow corner with ``syn/kg_b1c_survey.sdc``, as in
   ``make synth``, with the units above kept in place under their own names and ports. It writes
   the netlist ``build/pnr/synth/kg_b1c_survey.v`` and no stages for the proof.
#. Floorplan, macro placement, placement, clock tree, global and detailed routing, and the final
   report, by the stock OpenROAD-flow-scripts for ``asap7`` with ``pnr/config.mk``. The flow reads
   the netlist with its hierarchy (``OPENROAD_HIERARCHICAL``), and the router keeps the ports of the
   kept modules, so that buffers, clock trees and repairs stay on one side of each unit port. The
   flow runs in ``build/pnr/flow`` and its log is ``build/pnr/flow.log``.
#. The layout checks of ``pnr/check.py`` on the flow's reports.
#. The equivalence proof of the routed netlist (``6_final.v``) against the RTL, in
   ``build/pnr/equivalence``, with its log in ``build/pnr/equivalence.log``.
#. A gate-level run of ``top_smoke`` on the synthesized netlist, started from unknown values, with
   the output checker ``rtl/chk/kg_top_outputs_chk.sv`` bound to the top.

The equivalence proof and the gate-level run follow the layout, so you can expect one call to take
about as long as the layout and the proof together. You can set ``PNR_CORES`` (2 by default) for
the synthesis threads, the flow's ``NUM_CORES`` and the number of proof jobs that run at once. ``tools/README.rst``
names the tool that runs each step.

Equivalence
-----------

The routed netlist is proved unit by unit, in eleven jobs that all read the same ``6_final.v``.
A proof of the whole flat netlist had no answer after 46 minutes on one thread, and a second one
with registers paired one to one was stopped without an answer after 10 minutes, so the whole
netlist is not proved in one job.

#. The top job proves the logic outside the units, with all ten units as boxes whose pins are
   compared.
#. Each unit job proves one unit in place, with the other nine as boxes. A unit is proved inside
   the top rather than alone, because several units have interface ports whose widths come from
   parameters that only the instantiation in ``kg_b1c_core`` sets.

For each job the reference is written from the RTL with the boxed units as black boxes, and the
candidate is a copy of the routed netlist without those modules. Each job is guided by the stages
of a synthesis of its own, run with the constraints of the first step, in which the boxed units are
black boxes and the proved unit is kept in place. That synthesis writes only the stages, not a
netlist. The checker takes a stage as a hint only where every box of the job has a partner in it.
Stages of the first step would hold all ten units and guide no job, so the first step writes none.
The hints steer the search for related registers and are not believed, so
they change how long a job takes but not what it proves.

The jobs run side by side on one thread each, the top first and then the units in the order of
``pnr/run.sh``, which puts the four slowest first. Every job must end with exit status 0 within its
own budget of 3,600 s and 3 GB (``EQUIVALENCE_WALL`` and ``EQUIVALENCE_MEMORY`` change them), which
does not count the synthesis of its stages. A job that ends any other way fails the step, as does a
unit that the routed netlist no longer has as a module. You can run chosen jobs again on their own
with ``EQUIVALENCE_JOBS`` (for example ``kg_loop_engine``), as ``tools/README.rst`` describes.

Every job compares registers freely, not one to one, and requires each power-up state of the
netlist to behave as some power-up state of the RTL (mode ``replace``). An unknown value of the RTL
is one that the netlist must match whatever it is, so no unknown is left free. Because
the design has three clocks, glitches and clock crossings are not checked.

Constraints
-----------

The layout constraints differ from those of synthesis in the resets and in the clock uncertainty.
Synthesis leaves the reset inputs untimed because it does not buffer their trees, and keeps 50 ps of
setup uncertainty on the core clock, while the layout times the resets as inputs from a reset
synchronizer outside the block and takes the core clock without uncertainty.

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

The core and sample clocks are not declared asynchronous, because a clock group would cut every
bound on the paths between them. These paths are the bits of each sample FIFO's synchronizer words,
in both directions, and the FIFO storage that the core reads. Each of them must arrive within one
core period (3,055 ps) of its launch, without clock latency
(``set_max_delay -ignore_clock_latency``), so that the bits of one word reach the synchronizer within
one core edge of each other and the storage read has settled before the synchronized pointer shows
the entry.
Hold is not checked on these paths (``set_false_path -hold``), and the two sample clocks share no
path. The same bounds stand in the synthesis constraints of the survey and lite builds.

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
   * - Hierarchy
     - the netlist is read with its kept units (``OPENROAD_HIERARCHICAL``), and no stage adds a port
       to a kept unit or moves logic across one
   * - Repairs
     - the netlist's logic is kept, and setup repair removes no buffer (``SKIP_BUFFER_REMOVAL``)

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
   * - Crossing paths
     - At both corners, a path is timed each way between the core clock and every sample clock, and
       the worst slack of these paths against their bound of one core period is zero or more
   * - Port delays
     - Every port bit of the top but the clocks has both a minimum and a maximum input or output
       delay in the flow's final constraints (``6_final.sdc``)
   * - Equivalence
     - Each of the eleven jobs ends with exit status 0
   * - Gate-level run
     - ``top_smoke`` passes from unknown values, and every valid, ready, last, interrupt and gain
       output is known on every core cycle after the reset is released

``pnr/check.py`` reads the routing, slack and timing reports of the flow and fails when a report or
a figure in it is missing. It also prints the wall time and peak memory of each layout step. The
crossing paths are reported by ``pnr/signoff.tcl`` in ``6_signoff_<corner>_crossing.rpt``, with the
worst path for each clock pair and direction, and a pair without a timed path fails the check.

Results
-------

With the order of sample numbers across the wrap
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make pnr PNR_CORES=3`` was called on commit 72c664b, the final design RTL. It adds to the tree
below the order of sample numbers by their 48-bit difference in the measurement latch, the timing
unit, the raw capture and the channel manager, the manager's booking load after a reset, and the
lane's carrier cycle steps formed a stage ahead. Later commits change only documents. It started
from an empty build folder on the shared machine, beside a full synthesis and continuous
integration, took 24 minutes and passed every step. A call on commit b2284fa, without the lane's
change, also passed every step.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Figure
     - Result
   * - Cells after synthesis
     - 480,873, of which 117,169 are registers, 148,805 um\ :sup:`2`
   * - Worst slack after synthesis (slow corner, ideal clock)
     - +122.9 ps beyond the 50 ps setup uncertainty, with no failing endpoint. Synthesis's own layout
       estimate meets the clock with 15 ps to spare
   * - Synthesis time
     - 52 s wall (72 s of processor time), 1.7 GB
   * - Layout time and memory
     - 533 s wall for the flow (8.4 minutes in its steps), 6.4 GB at most
   * - Setup slack, routed, extracted wires
     - 364.0 ps at the slow corner and 1,287.6 ps at the fast corner, no failing endpoint
   * - Hold slack, routed, extracted wires
     - 36.0 ps at the slow corner and 14.6 ps at the fast corner, no failing endpoint
   * - Crossing paths against their bound
     - 2,736.5 ps at the slow corner and 2,903.9 ps at the fast corner (``ant0_clk`` to
       ``clk_core``), all four clock pairs timed
   * - Routing
     - 533,168 signal nets, none without wires, no DRC violation reported by the router
   * - Port delays
     - all 376 port bits have both a minimum and a maximum delay
   * - Equivalence of the routed netlist
     - all eleven jobs equivalent (exit 0) in 816 s, the slowest ``kg_acq_engine`` (797 s) and
       ``kg_chan_mgr`` (259 s)
   * - Gate-level run
     - ``top_smoke`` passed on the synthesized netlist from unknown values (18 s wall), and the
       output checker found every control output known on all 14,655 core cycles after reset

With the crossing bounds and the reset-crossing mends
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make pnr PNR_CORES=3`` was called on commit e3861dd, the design RTL with the mends of the sample
FIFO's reset crossing, the measurement latch's arming, the raw capture and the event window, and the
constraints that bound the crossing paths. The commits up to 6d28822 change only tests, the
mutant table and documents. It started from an empty build folder on a machine shared with continuous integration, a
full synthesis and long simulations, took 43.5 minutes and passed every step.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Figure
     - Result
   * - Cells after synthesis
     - 480,126, of which 117,104 are registers, 148,662 um\ :sup:`2`
   * - Worst slack after synthesis (slow corner, ideal clock)
     - +40.1 ps beyond the 50 ps setup uncertainty, in the loop engine's coherent sum, with no failing
       endpoint. Synthesis's own layout estimate meets the clock with 0 ps to spare
   * - Synthesis time
     - 109 s wall (202 s of processor time), 1.7 GB
   * - Layout time and memory
     - 977 s wall for the flow (15.3 minutes in its steps), 6.3 GB at most
   * - Setup slack, routed, extracted wires
     - 369.2 ps at the slow corner and 1,247.8 ps at the fast corner, no failing endpoint
   * - Hold slack, routed, extracted wires
     - 46.0 ps at the slow corner and 16.6 ps at the fast corner, no failing endpoint
   * - Crossing paths against their bound
     - 2,516.2 ps at the slow corner and 2,800.8 ps at the fast corner (``ant1_clk`` to ``clk_core``),
       all four clock pairs timed
   * - Routing
     - 552,602 signal nets, none without wires, no DRC violation reported by the router
   * - Port delays
     - all 376 port bits have both a minimum and a maximum delay
   * - Equivalence of the routed netlist
     - all eleven jobs equivalent (exit 0), the slowest ``kg_acq_engine`` (1,427 s) and
       ``kg_chan_mgr`` (710 s)
   * - Gate-level run
     - ``top_smoke`` passed on the synthesized netlist from unknown values (36 s wall), and the
       output checker found every control output known on all 14,655 core cycles after reset

With the notch filters
~~~~~~~~~~~~~~~~~~~~~~

``make pnr PNR_CORES=3`` was called on commit 663ce6f, the design RTL with the notch filters, the
loop engine's pull-in schedule and the paths retimed for the clock (the notch section's leak and
output, the loop filter's FLL products, rate and code base, and the DMA ring's allocation index).
Later commits change only tests and documents. It started from an empty build folder on a machine
shared with a full synthesis, continuous integration and long simulations (load 12 to 18), took
about 40 minutes and passed every step.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Figure
     - Result
   * - Cells after synthesis
     - 479,664, of which 117,123 are registers, 148,806 um\ :sup:`2`
   * - Worst slack after synthesis (slow corner, ideal clock)
     - +36.9 ps, in the channel manager's handoff arithmetic (``advance_pp_ll``), with no failing
       endpoint. Synthesis's own layout estimate meets the clock with 3 ps to spare. The
       constraints of this build hold no clock uncertainty, unlike those of ``make synth``
   * - Synthesis time
     - 83 s wall (78 s of processor time), 1.8 GB
   * - Layout time and memory
     - 894 s wall for the flow (13.7 minutes in its steps), 6.6 GB at most
   * - Setup slack, routed, extracted wires
     - 376.3 ps at the slow corner and 1,170.4 ps at the fast corner, no failing endpoint
   * - Hold slack, routed, extracted wires
     - 44.5 ps at the slow corner and 14.4 ps at the fast corner, no failing endpoint
   * - Routing
     - 544,180 signal nets, none without wires, no DRC violation reported by the router
   * - Port delays
     - all 376 port bits have both a minimum and a maximum delay
   * - Equivalence of the routed netlist
     - all eleven jobs equivalent (exit 0) in 1,355 s wall, the slowest ``kg_chan_mgr`` (1,032 s),
       ``kg_acq_engine`` (736 s) and ``kg_sample_front`` with the notch (617 s)
   * - Gate-level run
     - ``top_smoke`` passed on the synthesized netlist from unknown values (48 s wall), and the
       output checker found every control output known on all 14,655 core cycles after reset

An earlier call on commit d2a8d8b, before the loop filter's rate and code base and the DMA ring were
retimed, also passed
every step (synthesis +97.4 ps, setup +487.7 and +1,259.4 ps, hold +44.4 and +14.4 ps, 529,628
nets, eleven proof jobs equivalent, the gate-level run passed). The call on commit 28e0148, before the
section's rounding, passed with setup +378.9 and +1,239.5 ps and hold +39.8 and +15.0 ps, but its
synthesis missed the clock by 131.1 ps on the loop engine's divider operands, which the layout closed.

Release 1.0
~~~~~~~~~~~

``make pnr PNR_CORES=3`` was called on commit 9182f5e, which is the design RTL of the tag
``final-rtl`` (commit d31505d) with the proof's hints of commits 4ea6d51 and 9182f5e, on a machine
shared with other jobs. It started from an empty build folder, took 47.1 minutes and passed
every step: synthesis, the layout, the layout checks, all eleven proof jobs and the gate-level run.
A second call, on commit 326103e, has the same design RTL. In it the proof's folder and log are
named after the step (``equivalence``), and the proof script prints a failed job's verdict lines.
It also started from an empty build folder on the shared machine, took about 48 minutes and passed
every step with the same figures for synthesis slack, setup and hold slack, routing and port delays.
Its layout took 1,202 s, its eleven proof jobs were all equivalent in 1,403 s (the slowest were
``kg_chan_mgr`` at 1,210 s and ``kg_acq_engine`` at 771 s), and the gate-level run passed. The
tables below give the first call.

An earlier call on d31505d wrote the same synthesized and routed netlists byte for byte, and
passed every step but the proof, which refused to start because the proof script was changed
during the call and no longer took the arguments that the running ``pnr/run.sh`` gave it. On that routed netlist the ``kg_loop_engine`` job, run alone with its own
stages, proved the unit equal in 283 s (exit 0). On the previous RTL (cb5a4f1), with the stages of
the full synthesis as hints, the same job had ended after 1,617 s without an answer (exit 2). All
eleven jobs with their own stages also proved the synthesized netlist of d31505d equal.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Figure
     - Result
   * - Cells after synthesis
     - 445,372, of which 111,923 are registers, with the 58 SRAM macros, 144,287 um\ :sup:`2`
   * - Worst slack after synthesis (slow corner, ideal clock)
     - 57.7 ps in the loop filter (``u_loop/u_track``, ``pll_freq``), no failing endpoint. Every
       other unit has 107.0 ps or more, the closest being the front end's slot timer. Synthesis's
       own layout estimate calls the clock met with 43 ps to spare
   * - Synthesis time and memory
     - 203 s wall at 3 threads (169 s of processor time), 3.1 GB
   * - Layout time and memory
     - 1,518 s wall for the flow (24.2 minutes in its steps, of which clock tree 343 s, global
       routing 247 s and detailed routing 219 s), 5.9 GB at most
   * - Setup slack, routed, extracted wires
     - 391.4 ps at the slow corner and 1,294.2 ps at the fast corner, no failing endpoint
   * - Hold slack, routed, extracted wires
     - 46.7 ps at the slow corner and 15.6 ps at the fast corner, no failing endpoint
   * - Routing
     - 508,977 signal nets, none without wires, no DRC violation reported by the router
   * - Port delays
     - all 376 port bits but the three clocks have both a minimum and a maximum delay in
       ``6_final.sdc``
   * - Top-level nets mended by the layout hook
     - none. At every stage the hook found no undriven top-level net
   * - Equivalence of the routed netlist
     - all eleven jobs equivalent (exit 0), in 1,061 s wall at three jobs at a time and 2.0 GB at
       most, as the table below gives
   * - Gate-level run
     - ``top_smoke`` passed on the synthesized netlist from unknown values (12 checks, 0 failed,
       41 s wall), and the output checker found every control output known on all 14,655 core
       cycles after reset

In the table below, the wall time of a job does not count the synthesis of its stages, which
took from 1 s (top) to 73 s (``kg_acq_engine``). The checker reports whether the stages served. In
the ``kg_acq_engine`` job it ran out of its share of time or memory while reading them, and in the
``kg_chan_mgr`` job its share of the budget ran out with compare points open, so these two jobs were
proved by the search alone. They took the longest, and each ended within a quarter of its budget
of 3,600 s.

.. list-table:: Proof of the routed netlist, three jobs at a time, one thread each
   :header-rows: 1

   * - Job
     - Result
     - Stages
     - Wall time
     - Peak memory
   * - ``top``
     - exit 0, equivalent
     - served
     - 3 s
     - 0.09 GB
   * - ``kg_loop_engine``
     - exit 0, equivalent
     - served
     - 255 s
     - 1.84 GB
   * - ``kg_lane_array``
     - exit 0, equivalent
     - served
     - 290 s
     - 1.95 GB
   * - ``kg_acq_engine``
     - exit 0, equivalent
     - left out
     - 834 s
     - 2.00 GB
   * - ``kg_chan_mgr``
     - exit 0, equivalent
     - left out
     - 725 s
     - 1.39 GB
   * - ``kg_dma``
     - exit 0, equivalent
     - served
     - 87 s
     - 0.79 GB
   * - ``kg_sample_front``
     - exit 0, equivalent
     - served
     - 34 s
     - 0.36 GB
   * - ``kg_regfile``
     - exit 0, equivalent
     - served
     - 127 s
     - 0.56 GB
   * - ``kg_codegen``
     - exit 0, equivalent
     - served
     - 37 s
     - 0.37 GB
   * - ``kg_sec_sync``
     - exit 0, equivalent
     - served
     - 18 s
     - 0.25 GB
   * - ``kg_meas_latch``
     - exit 0, equivalent
     - served
     - 11 s
     - 0.23 GB

Full builds
-----------

``make synth`` synthesizes the full survey and lite builds at the slow corner against the 3,055 ps
clock, each with its own constraints (``syn/kg_b1c_survey.sdc``, ``syn/kg_b1c_lite.sdc``), and
``tools/synth_report.py`` gives the worst slack of each unit and of the crossing paths from its log.
The README gives the figures of both builds on commit 72c664b. The survey figures below come
from an earlier run on commit a6d7989 with two threads, in 465 s wall on a loaded machine. The clock is met
with 98.5 ps to spare and no failing endpoint, with 1,261,377 cells (323,489 registers) and
320,711 um\ :sup:`2`. Synthesis's own layout estimate leaves 46 ps to spare.

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - Unit
     - Worst slack (ps)
     - Endpoint
   * - ``u_loop``
     - 98.5
     - ``divide_den[39]``, from ``phase``
   * - ``u_mgr``
     - 145.9
     - ``predict_shift[47]``, from ``predict_target``
   * - ``u_meas``
     - 196.8
     - ``aligned_epoch[47]``
   * - ``u_dma``
     - 237.9
     - ``g_ring[0].u_ring.level[6]``
   * - ``u_lanes``
     - 321.8
     - ``u_nco.state_q[0][188]``
   * - ``u_acq``
     - 323.8
     - ``u_backend.u_tracker.peak_high[31]``
   * - ``u_front``
     - 838.4
     - ``u_decimator.product_i[2][14]``
   * - ``u_sync``
     - 1,047.4
     - ``u_stream.buffer[30]``
   * - ``u_regs``
     - 1,121.7
     - ``reacq_cfg[24]``
   * - ``u_codegen``
     - 1,282.8
     - ``secondary_word[3]``
   * - Top-level ports
     - 1,576.9
     - ``m_axi_wdata[34]``
   * - Core glue
     - 2,456.9
     - ``codegen_ready_q``

Synthesis margin
~~~~~~~~~~~~~~~~

Every unit must meet the clock with at least 50 ps to spare, in the full survey build and in the
reduced build with its units kept. The reduced build is synthesized here with the command, script
and units of the first step of ``make pnr``. The results of a unit move between runs even where
its text does not change, by up to 165 ps, because any change of the text makes synthesis draw the
cells anew. Several of the paths below were built as chains of full adders, which is how synthesis
builds a sum that it takes to have time to spare.

On commit 9b65d54 the reduced build missed the clock by 356.8 ps. The paths below were shortened in
the RTL, in commits 102e3a5 to a6d7989, without a change of latency or of any result that the
specifications define. The slack of each is from the run that found it.

.. list-table::
   :header-rows: 1
   :widths: 25 20 55

   * - Path
     - Slack found
     - Change
   * - DMA write address (``m_axi_awaddr``, from a ring's ``alloc_index``)
     - -356.8 ps, reduced build
     - Synthesis had shared one adder of base and index among the rings, behind the writer's choice
       of ring. Each ring now registers its head address from the index of the cycle before. The
       address is stale only in the cycle after a take, in which the writer takes nothing because
       its AW is outstanding (assertion ``a_take_spaced`` of ``kg_dma_ring_chk``). A write of
       ``base`` reaches the address a cycle late, which the rule of ``doc/spec/dma.rst`` that
       ``base`` changes only while the ring is stopped allows.
   * - Peak tracker entries (``entries``, from ``candidate.doppler``)
     - -115.7 ps, 194 endpoints, reduced build
     - The code and Doppler steps are compared with fixed bands instead of taking their magnitude
       first. The Doppler step is formed on 10 bits, which hold every difference of two Dopplers of
       the search grid (-136 to 119 fine bins). Assertion ``a_doppler_in_range`` of
       ``kg_acq_tracker_chk`` holds every entry to that range.
   * - Loop filter acceleration (``pll_accel_scaled``, from ``pll_accel_lower``)
     - -111.3 ps, reduced build
     - The two parts of the product are scaled to 10 ms apart at step 4 and joined with the FLL
       term in one sum at step 5.
   * - Subcarrier loop gain (``sll_product``, from the divider's quotient)
     - +62.7 ps, reduced build
     - The product is taken by the two bytes of the gain at step 11. At step 12 the two parts, the
       10 ms scaling and the old offset are added in one sum, with the offset added above the
       4-bit shift so that the truncated result is unchanged.
   * - Loop filter aiding (``aid_high_lower``, from the item's command)
     - +44.3 ps, reduced build
     - The aiding rate, which is the command's rate for a new channel, is registered at step 10
       beside ``carr_rate``, so that its choice no longer fans out to every product bit at step 11.

On a6d7989 the reduced build misses the clock only in the manager, by 50.7 ps at ``frozen_n0``
(the frozen window's last n0 less the window length that the reacquisition setting picks, a 48-bit
subtraction) and by 7.1 ps at ``predict_shift``. Both are in ``rtl/mgr/kg_chan_mgr.sv`` and were
left as they are here. Every other unit has 130.8 ps or more, the closest being the loop divider's
``remainder``. In the full build the manager has 145.9 ps (``predict_shift``) and 170.5 ps
(``frozen_n0``).

The release RTL (f772380) adds a register for the manager's window span. Its reduced build, as
synthesized by ``make pnr``, misses the clock only at ``predict_shift``, by 21.1 ps, and every other
unit has 85.8 ps or more. The full build of the release RTL (``make synth`` on commit 5800c06, 276 s
wall at three threads) meets the clock with 108.1 ps to spare, the manager's ``predict_shift`` being
closest, and the loop unit has 203.2 ps.

An earlier run on commit 5569b39 met the clock by 7.8 ps. Five groups of paths came within 50 ps
of the clock there or in a trial run, and four were shortened in the RTL without a change of
latency or of any result. The slack after each change is that of a run on commit fd49fb6.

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

The channel manager's move check (``s1_move_ahead``, +30.3 ps before, +46.1 ps on d3c89f5) was then
rebuilt from an 8-bit subtraction and a compare of the upper bits, and it is no longer among the
closest paths (``doc/spec/mgr.rst``, Timing).

On fd49fb6 the cells had grown by about 21,000 (1.7 %) against 5569b39 and the registers by 8,800,
nearly all in the lanes. There the NCO's command registers show 241 bits per slot against 139 before,
which the few registers added by the changes do not explain. The cause was not traced.

Known limits
------------

* Hold is repaired with a margin of 20 ps (``HOLD_SLACK_MARGIN``), because without it the flow
  repairs hold on estimated wires after the clock tree, and the extracted wires of the routed layout
  took 2.2 ps more from four SRAM write data paths than the repair had left.
* The platform's fast-corner library of simple cells has no arc group for the ``A`` to ``Y`` arcs of
  ``XOR2`` and ``XNOR2`` cells that the slow one has (warning STA-1122), so these arcs are left out
  of the fast-corner timing.
* Keeping the units costs timing in synthesis, because no logic crosses a unit port. The worst
  slack of synthesis went from -132.1 ps with the design flat to -211.0 ps with the units kept,
  before the out-of-range reads were defined, and was -111.3 ps after. On the release RTL it was
  -21.1 ps, in the manager alone (see Synthesis margin above), which missed the margin of 50 ps that
  synthesis should leave each unit. On the RTL of ``final-rtl`` it is 57.7 ps, in the loop filter,
  so the margin is met there.
* The proof is split at the ports of the ten units. A job compares the boxed units at their pins
  only, so a fault that the netlist and the RTL share at a unit port, or in the boxes themselves, is
  left to the job of that unit. Glitches and clock crossings are not checked, because the design has
  three clocks, and the SRAM macros are compared at their pins as the library describes them.
* Every proof starts from the power-up states of the netlist (``mode: replace``), each of which must
  behave as some power-up state of the RTL. A register that the RTL never resets can therefore take
  any start value in both.
* The gate-level run uses the synthesized netlist, not the routed one, and runs without timing.
* The unit netlists can be proved only while the router keeps every unit port whole in the
  hierarchical netlist that it writes, and three of its steps did not. Each was found by the proof
  refusing the netlist or by a count of the nets of the top that nothing drives. Global placement
  added up to 130 ports to each unit until the hook of ``tools/`` set ``-keep_module_ports`` in
  every stage, because the router's own setting for it had no effect. The floorplan's dead logic
  removal left 360 nets of the top without a driver and 962 unit pins unconnected, although the
  flat connectivity stayed complete, so the hook skips it and the dead logic (4,521 instances)
  stays in the layout. After that the floorplan netlist is whole and proves equal, as the results
  above give.
* The buffer removal before timing-driven placement leaves 64 nets of the top undriven and 370 unit
  pins unconnected when it is run alone on the placed design, so the hook skips it as well. With
  both steps skipped, the netlist after timing-driven global placement still had 65 undriven nets
  and 370 unconnected pins. Global placement therefore runs without timing
  (``GPL_TIMING_DRIVEN = 0``). In a trial run with that setting (commit 478374e, the variable given
  on the command line), the netlists after global placement and after resizing had no undriven net
  and no unconnected unit pin, and the top, ``kg_sec_sync``, ``kg_meas_latch`` and ``kg_codegen``
  jobs proved the resized netlist equal. The cost of this setting in timing has not been measured.
* Resizing and the clock tree stage still leave top-level nets undriven where a net also reaches a
  unit input that nothing inside the unit reads, and the clock tree stage removed the driver of two
  such nets, as the first call of the results found. The hook joins those inputs back to their
  drivers' nets, and the repairs keep the netlist's logic and remove no buffer. The hook can mend
  only inputs that are unused inside their unit, and it names every undriven net that it leaves,
  which the proof then refuses.
