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

The reduction is smaller than the parameters suggest. The lane datapath, the
receive queues, the packer and link encryption do not depend on the three
parameters. The full-size design synthesizes to 1,161,132 cells (``make
synth``) and the layout build to 1,018,174 logic cells and 105 RAM macros (the
synthesis step of ``make pnr``), of which link encryption takes about four
fifths. The layout build is therefore far above the 40,000 cells of the
requirements, and it is laid out in one piece. No unit-by-unit layout was run.

What make pnr runs
------------------

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Step
     - What it does
   * - ``synthesis``
     - Synthesizes the layout build at the slow corner with
       ``syn/jy_c2c.sdc``, keeps every register at the polarity and under
       the name of the RTL (only registers that are constant or that nothing
       reads are dropped) and writes the inner stages of synthesis and its
       hints for the equivalence check.
   * - ``netlist`` to ``finish``
     - The stock OpenROAD flow (``$FLOW_HOME/Makefile``) with
       ``syn/config.mk``, one stage per make call: the synthesized netlist is
       read in, then floorplan, placement, clock tree, routing and the final
       report. Each stage is timed.
   * - ``equivalence_rtl``
     - Proves the synthesized netlist equal to the RTL of the layout build,
       with the inner stages of synthesis as hints, from the state that both
       reach with ``por_rst_ni`` and ``rst_ni`` held low for 4 cycles, with
       the checker's rule on pulses at clocks and clears off (see
       Equivalence). It starts when synthesis ends and runs beside the layout
       stages on 2 threads, or on ``PNR_CORES`` threads without them.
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
       figure and fails on any miss. It also traces the clock, clear and
       preset pins of the synthesized and the routed netlist back to their
       sources (see Equivalence).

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
missing, when a line of a report, of the synthesized or routed netlist or of
the gate-level runs cannot be read, or when a figure misses its target. The
synthesized netlist must hold RAM macros, and the layout must place as many as
the netlist holds. A later layout stage is not started after a failed one, and the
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
cycle) and a minimum delay of 20 ps. Every input except the clock is driven
by a ``BUFx2_ASAP7_75t_R`` output, as the output buffer of a neighbour's flop.
The SDC names the cell without its library, so each corner takes the cell from
its own Liberty files (the slow one at WC and the fast one at BC). The router
keeps that mapping also after it writes the SDC out between stages with the
slow library named. This was checked on a small netlist, where the input slew
was 10.4 ps at WC and 5.2 ps at BC both before and after such a round trip.

``sb_rx_i`` enters through a two-flop synchronizer and is a false path. The
reset inputs are asynchronous as well. ``por_rst_ni`` reaches only the clears
of three flops of the reset control and is a false path; the fourth,
``u_rst_ctrl.warm_second_q``, is cleared by ``u_rst_ctrl.por_sync_q``, a
clocked path timed for recovery and removal. ``rst_ni`` is a
false path into the first flop that samples it (``u_rst_ctrl.warm_first_q``),
but its path through the port enables to the ready and valid outputs and to
the registers behind them keeps its port budget, which bounds how fast the
ports close. A fall of ``rst_ni`` close to a clock edge can still leave
those registers unsettled for that edge, and the functional reset clears them
two edges later. The reset control does not depend on its first stages
resolving in the same cycle, so no bound on the skew between them is needed.

As :ref:`interface` specifies, the port delays count from the clock at the
flip-flops. The SDC gives every port delay the clock pin of
``u_rst_ctrl.por_sync_q`` as its reference pin, so after clock tree synthesis
each corner times the ports from that pin's own clock arrival. Before the tree
is built the clock is ideal and the reference is the clock edge itself. The
report of ``make pnr`` reads the port delays of the final SDC and fails unless
every port has a minimum and a maximum delay and all of them count from one
flip-flop clock pin, and unless every input with a port delay has a driving
cell. A layout run with the delays counted from the ``clk_i``
port missed hold by 210 ps at the fast corner and setup by 82 ps at the slow
one: each register that an input reaches directly needed the whole insertion
delay of the tree as hold delay, more than hold repair could insert.

Synthesis leaves the reset nets unbuffered, so the SDC leaves the reset
pins of the registers untimed until placement. The flow's floorplan hook
removes that exception before the floorplan's constraints are written, so
placement, clock tree synthesis, routing and the final report time the reset
pins for recovery and removal like any other pin. The false paths from
``por_rst_ni`` and ``rst_ni`` are not removed by the hook and stay in place.

Results
-------

These figures come from ``make pnr`` on commit ``7df19ef`` with
``PNR_CORES=8``, on a machine of 8 cores and 24 GB, run in two parts on the
same build folder: ``PNR_STEPS="synthesis layout"``, then
``PNR_STEPS="equivalence_rtl equivalence_layout gates"``, so that the proof
against the RTL did not share the memory of routing. Up to four test jobs of
the simulator ran beside the layout stages, and up to six test jobs and a
full-size synthesis beside the proofs and the gate-level runs. The layout build holds link
encryption, the reset control whose functional reset is one flop, and the
input drive. The layout build's 64-entry replay buffer cannot hold the least
wrap value of the 256-byte flit mode, so this build does not advertise the
mode (``Flit256Cap`` is 0), and synthesis removes most of the mode's logic.

.. list-table::
   :header-rows: 1
   :widths: 40 22 38

   * - Measure
     - Target
     - Result
   * - Signal nets routed
     - every net
     - 1,291,265 of 1,291,265
   * - Router DRC violations
     - none
     - 0
   * - Worst setup slack, slow corner (WC)
     - not negative
     - 84.7 ps (``rst_ni`` to ``m_axi_bready_o``)
   * - Worst hold slack, slow corner (WC)
     - not negative
     - 23.7 ps
   * - Worst setup slack, fast corner (BC)
     - not negative
     - 242.2 ps
   * - Worst hold slack, fast corner (BC)
     - not negative
     - 14.0 ps
   * - Port delays
     - a minimum and a maximum on every data port
     - 3,753 of 3,753 port bits, all counted from ``u_rst_ctrl.por_sync_q``
   * - Inputs with a driving cell
     - every input with a port delay
     - 1,811 of 1,811 (``BUFx2_ASAP7_75t_R``)
   * - Cells, synthesized
     -
     - 1,019,918 logic cells and 105 RAM macros, worst slack +120.9 ps in
       synthesis's own report
   * - Logic cells after layout (without fill and tap cells)
     -
     - 1,284,008
   * - RAM macros placed
     - every macro
     - 105 of 105
   * - Logic cells inside the 2 um macro halos
     - none
     - 0
   * - Synthesized netlist against the RTL
     - proven
     - proven from reset in 1,523 s on 8 threads after the layout stages,
       with the rule on pulses at clocks and clears off (see below)
   * - Routed netlist against the synthesized netlist
     - proven
     - proven, in 156 s
   * - Clock pins of flip-flops and RAM macros, both netlists
     - every one from ``clk_i`` through buffers and inverters
     - 100,088 of 100,088
   * - Clear and preset pins, both netlists
     - every one from the reset control or a tie, through buffers and
       inverters
     - 19,224 from ``warm_second_q``, 131 from ``por_sync_q``, 3 from
       ``por_rst_ni``, 19,358 tied inactive, none from another gate
   * - ``gates_mem_basic``
     - passes
     - passes, in 92.2 s
   * - ``gates_x_start``
     - passes
     - passes, in 17.4 s

On the results of an earlier run on commit ``31de79e``, whose functional
reset was formed by a gate, the check of clock and clear pins misses in both
netlists (19,221 clear pins behind a ``NOR2x1``).

Each stage took, in seconds: synthesis 249, reading the netlist 12, floorplan
155, placement 293, clock tree 354, routing 330 and the final stage 403,
about 30 minutes in all, then the proof against the RTL 1,523, the proof of
the routed netlist 156 and the gate-level runs 93, slower than in a run on
commit ``80189b2`` (372, 22 and 19 s) because the test jobs and the synthesis
ran beside them. Memory was not measured per
step. In an earlier run on commit ``5cc258d``, with the proof against the RTL
beside the layout stages on 2 threads, the stages took about 21 minutes, the
proof 1,057 s, and the machine had as little as 1.9 GB of its 24 GB free
while routing ran beside the proof. A run of the layout stages on commit
``31de79e``, with the reset control whose functional reset was an AND of two
flops and without the proof beside it, took about 13 minutes and met every
figure as well (WC setup 147.1 ps, BC hold 3.3 ps).

In the runs before the APB read data was registered, the worst setup path at
the slow corner was that read (``paddr_i`` through the register read
multiplexer to ``prdata_o``), and hold repair put most of its buffers on the
inputs, because a port's minimum delay of 20 ps is less than the 50 ps clock
uncertainty plus the hold time of the flip-flops it reaches. In this run the
worst setup path runs from ``m_axi_bvalid_i`` to ``m_axi_bready_o`` through
the port budgets, and the worst recovery path is the functional reset from
``u_rst_ctrl.warm_second_q`` (571.5 ps, to ``u_ide_key.powers_q``). The clear
of ``warm_second_q`` from ``por_sync_q`` is the worst removal path of the
final report, with 59.9 ps.

Equivalence
~~~~~~~~~~~

The routed netlist is proved equal to the synthesized one register by
register, and the synthesized netlist is proved equal to the RTL of the
layout build from the state after reset. For the second proof, synthesis keeps
every register under its RTL name and drops only those that are constant or
that nothing reads (in the run of `Results`_, synthesis reports 4,425 register
bits as constant, and the unread bits were not counted), and it writes the record of each
register and its inner stages as hints. Two earlier proofs of netlists
synthesized without these settings found no relation between the registers
within an hour.

The proof against the RTL runs with the checker's rule on pulses at clocks and
clears turned off. The rule wants every flip-flop that drives a clock or a
clear to hold the same value as its register in the RTL. The only ASAP7
flip-flop with an asynchronous clear has an inverted output and holds the
complement of its data input, so each flop of the reset control holds the
complement of its RTL register, although its output carries the register's
value. With the rule on, the checker therefore stopped at ``warm_second_q`` of the
reset control, the flop that the functional reset comes from, and reported that
it has no partner of its own in the RTL (in a run on the reset control before
``warm_second_q`` was cleared by ``por_sync_q``, when the functional reset was
the AND of the two). A small design with the same
reset control gives the same report (at ``por_sync_q``), and its proof passes
with the rule on only when those flops are replaced in the netlist by flops
that hold the value itself, which the library does not have.

The checker accepts a flop that holds the complement only when it pairs every
register with one of the RTL and every clear comes from one input or from one
synchronizer that is released once after reset. The functional reset comes
from neither, because the warm reset stages follow ``rst_ni`` in both
directions. The proof of the layout build in that form was refused at the
first register that the functional reset clears (with the earlier reset
control). Naming the synchronizers to the checker leaves the
report with the rule on as it is, on the layout build as well. On the small
design a functional reset taken from ``warm_second_q`` alone is refused as well.
That form could end the functional reset before the sticky fields leave reset
(see :ref:`errors-and-resets`), and neither it nor any other change that was
tried there changes the report with the rule on. These include keeping the reset
control's flops from being joined or rebuilt in synthesis, and
``tools/README.rst`` lists them all.

The proof therefore does not show that the netlist adds no pulse on a clock or
a clear. In the RTL the clock comes from ``clk_i`` alone, the power-on reset
from ``por_sync_q`` and the functional reset from ``warm_second_q``, each a
flop output with no gate after it. The report of ``make pnr`` checks that the
synthesized and the routed netlist keep this structure. It follows every clock
pin of the flip-flops and RAM macros, and every clear and preset pin
(``RESETN`` and ``SETN`` of ``DFFASRHQNx1_ASAP7_75t_R``, the only cell of the
libraries with such pins), back through buffers and inverters. A clock pin
must reach ``clk_i`` and see its rising edge. A clear or preset pin must reach
exactly one of ``por_rst_ni``, ``u_rst_ctrl.por_sync_q``,
``u_rst_ctrl.warm_second_q`` or a tie cell that holds it inactive. The report
gives the number of pins from each source, and it fails on a pin behind any
other gate or source, on a netlist that it cannot read and on a netlist
without flip-flops. The routed netlist is also proved equal to the synthesized
one with the rule on. The known issues list the gap in the proof.
