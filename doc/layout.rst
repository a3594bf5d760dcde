.. _layout:

Layout
======

``make pnr`` takes the layout build of ``jy_c2c`` from RTL to a routed ASAP7
design and checks the result. The layout build has a 64-entry replay buffer
and 32 entries in each tracker (``LLRB_DEPTH=64``, ``MEM_TRACKERS=32``,
``CACHE_TRACKERS=32``). Every other parameter keeps its default, so the cache
channels and both spare lanes are present. The tools that run each step are
named in ``tools/README.rst``.

Reduced sizes
-------------

The requirements allow a block of more than 40,000 cells to be laid out at
reduced sizes or unit by unit, from one set of settings and one SDC. The
reduced sizes were chosen. The whole block is then placed with its real ports,
the port budgets of the SDC apply where they are meant to, and the routed
netlist is proved against the RTL of the whole block, with no budgets for the
borders between units.

The reduction is smaller than the parameters suggest. The full-size design
synthesizes to about 249,000 cells, and the layout build still synthesizes to
201,986 cells (35,245 of them registers, 105 of them RAM macros), measured by
``make pnr``. The lane datapath, the receive queues and the packer do not
depend on the three parameters. The layout build is therefore far above the
40,000 cells of the requirements, and no unit-by-unit layout was run.

What make pnr runs
------------------

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Step
     - What it does
   * - ``synthesis``
     - Synthesizes the layout build at the slow corner with
       ``syn/jy_c2c.sdc``, keeps every register at the polarity of the RTL
       and writes the inner stages of synthesis for the equivalence check.
   * - ``netlist`` to ``finish``
     - The stock OpenROAD flow (``$FLOW_HOME/Makefile``) with
       ``syn/config.mk``, one stage per make call: the synthesized netlist is
       read in, then floorplan, placement, clock tree, routing and the final
       report. Each stage is timed.
   * - ``equivalence_rtl``
     - Proves the synthesized netlist equal to the RTL of the layout build,
       with the inner stages of synthesis as hints. It starts when synthesis
       ends and runs beside the layout stages, on 2 threads.
   * - ``equivalence_layout``
     - Proves the routed netlist (``6_final.v``) equal to the synthesized
       netlist, register by register. Together with ``equivalence_rtl`` this
       proves the routed netlist equal to the RTL. Only a proof counts; a
       difference, no answer, a refused input or a time-out is a miss.
   * - ``gates``
     - Runs the synthesized netlist in the simulator with the ASAP7 cell
       models and the RAM macro models: ``gates_mem_basic`` (the top-level
       test ``c2c_mem_basic`` with the netlist as the device) and
       ``gates_x_start`` (``dv/tb/tb_x_start.sv``).
   * - report
     - ``syn/pnr_report.py`` reads the reports of all steps, prints each
       figure and fails on any miss.

``make pnr`` needs ``FLOW_HOME`` set to the ``flow`` folder of
OpenROAD-flow-scripts with the ASAP7 platform. Its output goes to
``build/pnr``: the log of each step, the status and time of each step in
``steps/``, and the flow's own ``logs``, ``reports`` and ``results`` under
``build/pnr/flow``. ``PNR_CORES`` sets the threads of synthesis and layout (4
by default). ``PNR_STEPS`` names the steps to run (``synthesis``, ``layout``,
``equivalence_rtl``, ``equivalence_layout`` and ``gates``, all by default).
Without ``synthesis`` the other steps run on the results already in
``build/pnr``, and the report covers the old and the new steps together.

The target fails when a step fails, when a report or a section of one is
missing, when a line of a report cannot be read, or when a figure misses its
target. A later layout stage is not started after a failed one, and the
equivalence check needs the routed netlist, so both are reported as not run.

Gate-level runs
~~~~~~~~~~~~~~~

The netlist has no parameters. ``dv/tb/tb_gates.f`` defines ``JY_DUT`` as
``tb_gates_dut``, a wrapper with the ports and parameters of ``jy_c2c`` that
holds the netlist and stops the run if it is instantiated with sizes other
than those of the layout build. The netlist's top module is renamed
``jy_c2c_gates`` in a copy, because the testbench compiles the RTL of the
block as well. The training check of the testbench probes the device's own
hierarchy, so it stops a gate-level run that asks for it. Path delays and
timing checks of the cell models are off.

``gates_x_start`` starts the netlist with every register unknown and every
input idle, holds both resets for 10 cycles, then releases ``por_rst_ni`` and,
3 cycles later, ``rst_ni``. It checks that
each control output is known and has its reset value (the "Reset" column of
:ref:`interface`) at the end of reset, and that each one stays known for
200 cycles after. The control outputs are the valids and readies of the AXI4
and cache ports, ``cache_flush_req_o``, ``pready_o``, ``pslverr_o``,
``irq_o``, ``sb_tx_o`` and ``lane_tx_data_o``.

Settings
--------

The layout settings are OpenROAD flow variables in ``syn/config.mk``:

.. list-table::
   :header-rows: 1
   :widths: 32 20 48

   * - Variable
     - Value
     - Reason
   * - ``CORNER``, ``CORNERS``
     - ``WC``, ``WC BC``
     - Slow and fast corner, each timed for setup and hold. Both corners read
       the Liberty files of the RAM macros.
   * - ``CORE_UTILIZATION``
     - 35
     - Room for the 105 macros, their halos and the buffers of repair.
   * - ``PLACE_DENSITY``
     - 0.55
     -
   * - ``MACRO_PLACE_HALO``
     - ``2 2``
     - A 2 um halo around each RAM macro, kept free of logic cells.
   * - ``SIGNOFF_MACRO_HALO``
     - ``MACRO_PLACE_HALO``
     - The halo for the check of the sign-off report, since the final stage
       of the flow does not see ``MACRO_PLACE_HALO``.
   * - ``PLACE_PINS_ARGS``
     - ``-min_distance 1 -min_distance_in_tracks``
     - The lane and AXI4 ports need more pin positions than every second
       track of the die edge gives.
   * - ``HOLD_SLACK_MARGIN``
     - 20 (ps)
     - Hold repair at the fast corner aims 20 ps above zero.
   * - ``POST_FLOORPLAN_TCL``
     - ``syn/time_resets.tcl``
     - Times the reset pins from placement on (see below).
   * - ``POST_FINAL_REPORT_TCL``
     - ``syn/signoff_report.tcl``
     - Writes ``6_signoff.rpt``: routed nets, the worst setup and hold slack
       of each corner, cells, macros and cells inside macro halos.
   * - ``GDS_ALLOW_EMPTY``
     - ``fake.*``
     - The RAM macros of the platform have no GDS.

Constraints
-----------

The constraints are those of ``syn/jy_c2c.sdc``, shared with ``make synth``.
The clock is 2500 ps (400 MHz) with 50 ps of uncertainty. Every input except
the clock, and every output, has a maximum delay of 1000 ps (40 % of the
cycle) and a minimum delay of 20 ps. ``sb_rx_i`` enters through a two-flop
synchronizer and is a false path.

Synthesis leaves the reset nets unbuffered, so the SDC leaves the reset
pins of the registers untimed until placement. The flow's floorplan hook
removes that exception before the floorplan's constraints are written, so
placement, clock tree synthesis, routing and the final report time the reset
pins for recovery and removal like any other pin.

Results
-------

The figures below come from one complete run of ``make pnr`` on the RTL
before the latest merge of timing and training changes. That run still proved
the routed netlist against the RTL in one job, which was ended unfinished. The
two proofs described above then ran on the same results, through
``make pnr PNR_STEPS=equivalence_rtl`` and
``make pnr PNR_STEPS=equivalence_layout``. After the merge, ``make pnr PNR_STEPS='synthesis gates'``
was run on its own: the layout build then synthesizes to 201,727 cells and
both gate-level runs pass. No layout of the merged RTL has been run.

.. list-table::
   :header-rows: 1
   :widths: 40 22 38

   * - Measure
     - Target
     - Result
   * - Signal nets routed
     - every net
     - 342,311 of 342,311
   * - Router DRC violations
     - none
     - 0
   * - Worst setup slack, slow corner (WC)
     - not negative
     - -82.1 ps, not met
   * - Worst hold slack, slow corner (WC)
     - not negative
     - -338.0 ps, not met
   * - Worst setup slack, fast corner (BC)
     - not negative
     - 207.8 ps
   * - Worst hold slack, fast corner (BC)
     - not negative
     - -210.0 ps, not met
   * - Cells, synthesized
     -
     - 201,986, of them 105 RAM macros
   * - Logic cells after layout (without fill and tap cells)
     -
     - 335,480
   * - RAM macros placed
     - every macro
     - 105 of 105
   * - Logic cells inside the 2 um macro halos
     - none
     - 0 (see below)
   * - Synthesized netlist against the RTL
     - proven
     - undecided after 3137 s, not met
   * - Routed netlist against the synthesized netlist
     - proven
     - proven, in 50 s
   * - ``gates_mem_basic``
     - passes
     - passes
   * - ``gates_x_start``
     - passes
     - passes

The halo check of that run read a halo of 0, because the final stage of the
flow does not see ``MACRO_PLACE_HALO``. ``config.mk`` now passes the halo on
as ``SIGNOFF_MACRO_HALO``; the sign-off report run on the routed database of
the same run with the 2 um halo found no logic cell inside a halo.

The gate-level runs of the complete run are those of the RTL before the
merge. Its ``gates_mem_basic`` fails when run against the merged testbench,
whose host end checks the training sequence that the merged RTL changed; on
the netlist of the merged RTL both runs pass.

Each stage took, in seconds on 4 threads of a shared machine: synthesis 453,
reading the netlist 27, floorplan 572, placement 1383, clock tree 2039,
routing 1857 and the final stage 155.

Misses
~~~~~~

All three timing misses come from the data ports. Every input has a minimum
delay of 20 ps from the edge of ``clk_i`` at the port, while the clock tree
reaches the registers about 550 ps later, so each register that an input
reaches directly needs some 550 ps of delay to meet hold. Before repair
30,990 endpoints missed hold. Hold repair stops at its limit of buffers
(48,692 after the clock tree, 57,837 more after global routing) and is taken
back where it would cost setup, which leaves the hold misses at the slow and
fast corners. The worst setup path at the slow corner
(``lane_rx_lock_i[1]`` to ``jy_train`` ``rx_lane_of_q[4]``) runs through the
hold buffers of that input. The worst register-to-register path at the slow
corner misses by 10.6 ps (a receive-queue RAM macro to ``jy_rxq``
``out_q``).

The proof of the synthesized netlist against the RTL found no relation
between the registers within its time: 7,451 registers of the netlist had no
partner. The job names no reset, so the netlist may start in states that the
RTL never reaches after ``por_rst_ni`` and ``rst_ni``. Naming both resets in
the job is the next step; it has not been run.

The port budgets are not relaxed to close the timing misses. The ways left are budgets
that are counted from the clock at the registers (a virtual clock that
follows the tree) once the interface specification states them so, or
registers on every input with their hold delay placed before the fan-out.
