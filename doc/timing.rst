.. _timing-closure:

Timing closure
==============

The full-size design is synthesized and timed with ``make synth`` at the
ASAP7 RVT slow corner, with the constraints in ``syn/jy_c2c.sdc``: one clock of
2500 ps (400 MHz) with 50 ps uncertainty, and 40 % of the cycle (1000 ps)
outside the block at every data port. The slacks are the synthesis estimate
before layout, with ideal clocks and wires by fan-out alone. The tool that runs
each step is named in ``tools/README.rst``.

Synthesis builds against its own estimate of the layout (wires, clock tree and
the buffers that the flow puts at the ports) and spends every picosecond that
this estimate leaves on area. The report that ``make synth`` prints times the
same netlist with ideal clocks and wires by fan-out alone, before any repair,
and there a path whose nets were left to layout can be several hundred
picoseconds later. Without a margin, the slack of one group in that report
therefore lands anywhere within about 300 ps of zero from one run to the next,
whenever the RTL changes anywhere. Two measures keep it repeatable:

* Synthesis aims at a 10 % late derate on its own estimate (``SYNTH_DERATE`` in
  the Makefile, 0.10 by default), so it builds every register-to-register path
  for 2250 ps of logic. The derate only tightens the estimate that synthesis
  builds for. The clock, the uncertainty and the port budgets in
  ``syn/jy_c2c.sdc`` are unchanged, and the report still times the netlist
  against them. Synthesis notes that it misses the derated aim by a few
  percent, which is expected and is not a timing miss.
* The groups that moved most were made structurally shorter in the RTL (see
  `Packer loop and the groups that moved`_).

You should still treat a group below 100 ps in a run of ``make synth`` as
fragile and fix it in the RTL. The clock, the uncertainty and the port budgets
are never relaxed for this.

Release tree
------------

``make synth`` ran twice on the release tree (commit ``33f1bd0``), each at the
default seed and with the default derate, and both runs meet 400 MHz. The two
runs gave the same netlist and reports, since synthesis is repeatable for the
same inputs at any number of threads.

.. list-table::
   :header-rows: 1
   :widths: 34 22 22 22

   * - Measure
     - Before (``68e5171``)
     - Release, run 1
     - Release, run 2
   * - Worst slack
     - -294.5 ps (``u_credit.tx_ge_q`` from ``u_pack.avail_q``)
     - +42.2 ps (``u_cachetrk.u_entries.cmp_request_q`` from ``cache_req_i``)
     - +42.2 ps (the same path)
   * - Total negative slack
     - -4515.9 ps
     - 0
     - 0
   * - Area (``area.rpt``)
     - 51137.4
     - 51862.2
     - 51862.2
   * - Cells / registers
     - 258826 / 42373
     - 264034 / 42642
     - 264034 / 42642

The "before" run is the tree before this round, without the derate. In the
release runs every one of the 20 worst paths runs from the cache request port
(``cache_req_i``, with 1000 ps of the cycle spent outside the block) through
the compare of the request's line address with all 128 tracker entries to the
state and completion request of the allocated entry
(``u_entries.state_q`` +73.8 ps, ``cmp_request_q`` +42.2 ps). That group is
below 100 ps and is listed as a weakness. The worst
endpoint of every other group, read from a third run of the same synthesis
script with a report of the 3000 worst endpoints added, which gave the same
netlist:

.. list-table::
   :header-rows: 1
   :widths: 60 20

   * - Group (endpoint, from)
     - Slack, ps
   * - ``u_entries.cmp_request_q``, ``state_q`` from ``cache_req_i``
     - 42.2, 73.8
   * - ``u_pack.owed_q`` from ``u_pack.starve_q``
     - 167.0
   * - ``u_pack.ahead_q``, ``avail_q``, ``used_q``, ``ready_q`` from
       ``cache_req_i``
     - 221.5 to 252.7
   * - ``u_entries.err_q`` from ``cache_req_i``
     - 238.7
   * - ``m_axi_bready_o``, ``cache_dat_ready_o``, ``cache_srsp_ready_o``
       from their valid inputs
     - 241.6 to 249.3
   * - Word alignment (``u_align.shift_q``, ``lane_id_q``)
     - 248.1, 252.8
   * - ``prdata_o`` from ``penable_i``
     - 267.3
   * - Header receive queues from ``rst_ni`` (``wr_addr_q``, ``total_q``)
     - 273.6, 300.5
   * - ``u_credit.tx_ge_q`` from ``u_llctl.u_rx.uncorr_valid_q``
     - 332.6
   * - ``u_llctl.tx_flit_q`` from ``u_llctl.flush_count_q``
     - 340.9
   * - ``u_credit.pending_q`` from ``u_llctl.state_q``
     - 377.8
   * - ``u_llr.span_q`` from ``u_llr.eseq_q``
     - 402.9
   * - Every other endpoint
     - 412 or more

The tables of earlier runs name every register where it was at the time. The
link layer units have since been split, so later reports name the same
registers one level down: the transmit build of ``jy_llctl`` under
``u_llctl.u_build`` (``u_llctl.u_build.tx_flit_q``), the two retry state
machines of ``jy_llr`` under ``u_llr.u_local`` (``span_q`` and ``eseq_q``) and
``u_llr.u_remote``, and the class queues of ``jy_pack`` under
``u_pack.u_queue``.

With 256-byte flits
-------------------

``make synth`` ran on the tree with the 256-byte flit mode in (commit
``4d6c70d``, default seed and derate), where the mode is a register that
training sets, so every path of both modes is timed. It meets 400 MHz.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Measure
     - Release tree (``33f1bd0``)
     - With 256-byte flits (``4d6c70d``)
   * - Worst slack
     - +42.2 ps
     - +67.4 ps (``u_pack.asg_pos_entry_q[6]`` from ``u_pack.starve_q``)
   * - Total negative slack
     - 0
     - 0
   * - Area (``area.rpt``)
     - 51862.2
     - 63117.9
   * - Cells / registers
     - 264034 / 42642
     - 347799 / 47294

All 20 worst paths end in the packer's beat assignment (``asg_pos_entry_q``,
``asg_pos_class_q``, ``asg_fmt_q``, ``owed_q``), and only the two worst keep
less than 100 ps (+67.4 and +88.9 ps). The packer takes the mode through a
flop of its own. Before that change the same group started at training's mode
register, whose fanout covers the whole link stack, and kept +24.5 ps. No path
of the FEC units or of the receive decode is among the 20 worst. The area grows
by 22 %, mostly in the receive FEC's hold of two flits, its CRC and remainder
logic, the transmit FEC and the receive decode of 14 slots.


After the link layer split
--------------------------

``make synth`` ran again after ``jy_llctl``, ``jy_llctl_rx``, ``jy_llr`` and
``jy_pack`` were split into smaller units (commit ``b4bd428``, default seed and
derate). The split moves no register and changes no logic, which the
equivalence checker showed for each of the four units against its RTL before
the split. The register count is the same, and the design meets 400 MHz.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Measure
     - Before the split (``4d6c70d``)
     - After the split (``b4bd428``)
   * - Worst slack
     - +67.4 ps (``u_pack.asg_pos_entry_q[6]`` from ``u_pack.starve_q``)
     - +168.4 ps (``u_pack.asg_pos_entry_q[6]`` from ``u_llctl.state_q``)
   * - Total negative slack
     - 0
     - 0
   * - Area (``area.rpt``)
     - 63117.9
     - 63096.8
   * - Cells / registers
     - 347799 / 47294
     - 347524 / 47294

The packer's beat assignment still holds the worst groups (+168.4 and +170.0
ps), followed by the receive queue write and the 256-byte receive decode, and
every one of the 20 worst endpoints keeps 168 ps or more. The same logic gave
+67.4 ps before the split, so you should read a move of about 100 ps in these
groups as the spread of synthesis, not as a change of the design.


With link encryption
--------------------

``make synth`` ran on the RTL of commit ``e29bf5d``, which holds the key unit
and the transmit and receive control with their keystream and GHASH units in
both directions (default seed and derate). The design still meets 400 MHz as
the report times it, but the worst group is now in the receive keystream FIFO
and keeps less than 100 ps.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Measure
     - Before (``b4bd428``)
     - With link encryption (``e29bf5d``)
   * - Worst slack
     - +168.4 ps (``u_pack.asg_pos_entry_q[6]``)
     - +59.1 ps (``u_link.u_ide_rx.u_stream.fifo_q[9780]`` from
       ``u_link.u_ide_rx.switch_q[0]``)
   * - Total negative slack
     - 0
     - 0
   * - Area (``area.rpt``)
     - 63096.8
     - 170199.0
   * - Cells / registers
     - 347524 / 47294
     - 1159620 / 112594

The 20 worst endpoints are all bits of that FIFO, which moves every entry at
each take, so its take enable fans out to about 13,800 flip-flops. Synthesis
reported that its own layout estimate misses the derated aim by 209 ps (8.3 %
of the period), with its latest path from ``cache_dat_valid_i`` to
``cache_dat_ready_o``. The known-issues list gives both as a weakness. The layout build
was not run with link encryption.

Input drive
-----------

The constraints drive every input except the clock from a
``BUFx2_ASAP7_75t_R`` output, so an input reaches its first gates with the
slew and delay of that cell into its own load instead of an ideal edge. The
cell stands for the output buffer of a neighbour's flop. A driving cell was
chosen over a fixed input transition because its slew grows with the load
behind the port, and the thin input groups are those whose ports fan out
widely. The same change takes ``por_rst_ni`` and ``rst_ni`` as asynchronous
into the reset control (see `Timing exceptions`_).

``make synth`` on the current RTL and constraints (commit ``7df19ef``, default
seed and derate, four threads) meets 400 MHz with a worst slack of +103.8 ps
at a bit of the receive keystream FIFO (``u_ide_rx.u_stream.fifo_q[3383]``),
no negative slack, 1,154,609 cells, 113,283 registers and area 170084.7. All
20 worst endpoints of its report are bits of that FIFO. Synthesis's own
estimate misses the derated aim by 86 ps, on the path from
``cache_dat_valid_i`` to ``cache_dat_ready_o``. The group slacks of that run
were not read out. The run before it, on commit ``80189b2``, whose RTL differs
in the link layer's fresh flag and retry request and in the restart of
training on LL_Reset, gave +41.4 ps at a bit of the packer's beat assignment
(``u_pack.asg_pos_entry_q[7]``), 1,161,132 cells and area 170628.5.

The input drive was measured on commit ``eabf39e`` (default seed and derate,
two threads), which holds the input drive and the reset control of the time,
whose functional reset was formed by a gate. The group slacks come from the same synthesis
script with path reports added, run once with the constraints as committed,
which gave the same netlist byte for byte, and once with the
``set_driving_cell`` line taken out. Both runs meet 400 MHz as the report
times them.

.. list-table::
   :header-rows: 1
   :widths: 34 22 22 22

   * - Measure
     - With link encryption (``e29bf5d``)
     - ``eabf39e`` without input drive
     - ``eabf39e`` (``make synth``)
   * - Worst slack
     - +59.1 ps
     - +118.0 ps
     - +46.3 ps
   * - Total negative slack
     - 0
     - 0
     - 0
   * - Area (``area.rpt``)
     - 170199.0
     - 170207.8
     - 170088.2
   * - Cells / registers
     - 1159620 / 112594
     - 1158035 / 112594
     - 1157892 / 112594
   * - Miss of synthesis's own estimate against the derated aim
     - 209 ps
     - 174 ps
     - 217 ps
   * - Latest path of that estimate
     - ``cache_dat_valid_i`` to ``cache_dat_ready_o``
     - ``rst_ni`` to ``m_axi_bready_o``
     - ``cache_srsp_valid_i`` to ``cache_srsp_ready_o``

The worst endpoints are still the bits of the receive keystream FIFO
(``u_link.u_ide_rx.u_stream.fifo_q``), all 3000 worst endpoints in the run with
input drive (+46.3 to +120.6 ps). Their spread between the two runs (+46.3
against +118.0 ps) comes from synthesis, not from the ports, because these
paths start at flops. The groups that start at inputs, worst endpoint of each,
in ps:

.. list-table::
   :header-rows: 1
   :widths: 52 24 24

   * - Group (from, to)
     - Without input drive
     - With input drive
   * - ``cache_req_i`` to the tracker compare (``u_entries.cmp_request_q``)
     - 203.8
     - 311.8
   * - ``cache_dat_valid_i`` to ``cache_dat_ready_o``
     - 217.1
     - 165.1
   * - ``cache_srsp_valid_i`` to ``cache_srsp_ready_o``
     - 211.5
     - 145.5
   * - ``m_axi_bvalid_i`` to ``m_axi_bready_o``
     - 174.4
     - 165.3
   * - ``rst_ni`` through the port enables (``cache_dat_ready_o``,
       ``wr_addr_q`` of a header receive queue without drive)
     - 175.1
     - 148.5
   * - ``penable_i`` to ``prdata_o``
     - 300.9
     - 286.1
   * - ``paddr_i`` to the register block (``u_csr.rx_credits_q``)
     - 324.1
     - 383.6

``prdata_o`` no longer has a path from ``paddr_i``, because the read value is
registered in the setup cycle. With the drive, ``cache_dat_valid_i`` shows
17.8 ps of drive delay and a 36.5 ps slew at the port, where the run without
it shows none. Every input group keeps more than 100 ps. The valid-to-ready
groups lose 52 to 66 ps. The cache request compare gains 108 ps, which the
drive cannot give, so that figure shows the spread of synthesis between two
netlists.

The layout build was synthesized by ``make pnr`` on commit ``7df19ef``. It
meets 400 MHz as the report times it, with +120.9 ps worst slack, no negative
slack, 1,020,023 cells, 105 RAM macros among them, 99,887 registers and area
146650.7, and its layout meets setup and hold at both corners (see
:ref:`layout`).

Packer loop and the groups that moved
-------------------------------------

The packer loop missed by 294.5 ps. Once it was shortened, other groups took
its place in turn, each within about 200 ps of zero. Every change below keeps
the ports cycle for cycle as they were, and adds assertions that compare each
new registered or picked form with the direct form in every simulation.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Unit
     - Change
   * - ``jy_pack``, ``jy_pack_assign``, ``jy_pack_owed``
     - A registered thermometer code per class (``ready_q``) says how many
       unsent messages the next flit may take, with the replay reserve and
       the class's presence applied. It is formed for every take, with and
       without the arriving message, and picked by the take and the port
       valid. The caps are one AND of ``ready_q`` and the credit flags. The
       message slot count, the data placement and every class's takes are
       formed for both lead data classes, and the lead only picks the
       finished takes, so its fan-out no longer sits in the middle of the
       path. The owed count and entries are formed for every count of new
       data messages and picked by the takes. The owed stream update moved
       to ``jy_pack_owed``.
   * - ``jy_pack_build``
     - Each entry finds its own chunk from its size and half, and the entry
       select comes last.
   * - ``jy_credit``
     - The pending credit-return count is formed for each return kind (none,
       header, LLCRD), with and without a freed entry, and the late takes
       only pick.
   * - ``jy_llctl``
     - The owed acknowledgment count is formed with and without the receive
       accept, and the accept only picks.
   * - ``jy_llctl_rx``, ``jy_llctl_rx_slots``
     - INIT.Param is checked and taken on its control fields alone. The slots
       are checked side by side from the format codes and a closed-form count
       of the chunks owed ahead of each one, and headers are counted per
       class from the format codes. The upward payload, kind and owed fields
       load on every valid flit instead of on the late accept.
   * - ``jy_llr``
     - Every Retry.Ack bound is compared in parallel and the late order only
       picks a result. The received Wr_Ptr, Echo_Eseq and Num_Free_Buf are
       registered and picked after the register, and the fill test is the
       sign of a carry-save sum.
   * - ``jy_unpack``, ``jy_unpack_decode``
     - The slot decode runs as if the flit were valid, and the valid only
       gates the message counts at its outputs and enables the pending line
       registers. A registered count of chunks still owed per pending line
       replaces the subtraction from its size. New data headers, finished
       messages and waiting lines are picked by rank with one-hot selects.
   * - ``jy_cachetrk_cmp``
     - The completion pick takes the lowest entry within each group of eight
       and then the lowest group, and the next masks above and below the pick
       are registered whole (256 flops more).

The table gives the worst slack of each ``make synth`` run on the merged tree
as the changes landed, in ps. Runs without the derate are marked.

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Tree
     - Worst slack
     - Worst group
   * - Before this round (``68e5171``), no derate
     - -294.5
     - packer loop to ``u_credit.tx_ge_q``
   * - Packer changes (``5ca360d``), no derate
     - -5.4
     - cache tracker completion pick (``u_cmp.out_state_q``)
   * - The same RTL with derates of 3 %, 6 % and 10 %
     - +38.8, +61.6, +130.5
     - ``u_llr.span_q``, ``u_llctl.ack_count_q``,
       ``u_entries.cmp_request_q``
   * - The same RTL at the highest effort of synthesis, no derate
     - -247.2
     - receive queue ``ram_count_q``
   * - Receive decode changes (``831b7e8``)
     - +58.2
     - cache tracker completion pick (``u_cmp.out_low_q``)
   * - Received flit check changes (``f1dbf70``)
     - -56.1
     - ``u_entries.cmp_request_q`` from ``cache_req_i``
   * - Credit, completion pick and packer input changes (``33f1bd0``, the
       release tree)
     - +42.2
     - ``u_entries.cmp_request_q`` from ``cache_req_i``

The higher effort of synthesis was tried once as an alternative to the derate
and was not kept.

On the release tree, one run of ``.ci/run`` in a fresh clone passed
``make lint``, ``elab``, ``formal``, ``test`` (173 tests), ``coverage`` and
``mutants``, and ``make pnr`` met every figure of :ref:`layout`. The latencies
and the read bandwidth are unchanged: transmit 5 cycles, receive 5 and 11 at 6
cycles of skew, replay 101, 115 and 119, and reads 0.776 lines per cycle.
Area grows by 1.4 % against the tree before this round (51862.2 against
51137.4), and the register count by 269, mostly the registered next masks of
the completion pick and the received Retry.Ack fields.

Receive queue and reset control
-------------------------------

The "before" column is ``make synth`` on commit ``329fac7``, before the
changes below, and the "after" column ``make synth`` on
commit ``63af322``, which holds them. Both ran with four threads, the after run
on a heavily loaded machine.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Measure
     - Before
     - After
   * - Worst slack
     - 8.8 ps (``prdata_o`` from ``u_rst_ctrl.por_sync_q``)
     - 7.6 ps (``prdata_o`` from ``paddr_i``, ``jy_csr``)
   * - Total negative slack
     - 0
     - 0
   * - Failing endpoints
     - 0
     - 0
   * - Area (``area.rpt``)
     - 51284.9
     - 50930.6 (-0.7 %)
   * - Cells / registers
     - 261142 / 42140
     - 257419 / 42139
   * - Run time
     - 58 s
     - 5 min 26 s

Both runs meet 400 MHz, but the worst group of the after run is below 100 ps
and lies outside the changed units (see `Groups left open`_).

Fixed groups
------------

The worst slack of each group, in ps, in three kinds of ``make synth`` run:
the earlier runs of the merged tree, the last of which missed 400 MHz, and the
before and after runs above. A group with no endpoint below 300 ps is shown as
"> 300", and a group whose paths no longer exist as "none". A group that a run
does not report is shown as "not given".

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Group
     - Merged tree
     - Before
     - After
   * - ``u_llctl.state_q`` to the header queue write data (``g_header.u_rxq``
       ``wdata_q``)
     - -74.6 (99 ends)
     - 320.4
     - 662.9 (the whole group 328.6, from ``rst_ni`` through the consumer's ready)
   * - ``rst_ni`` to the read row select of the Mem Data queue RAMs
       (``read_row_q``)
     - -30.3 (14 ends, in an earlier run)
     - 223.7
     - none
   * - ``u_llctl.state_q`` to the write data pins of the Mem Data queue RAMs
     - not given
     - 52.0 (3366 ends)
     - 150.5 (from ``pend_sz_q`` through the line assembly)
   * - ``u_rst_ctrl.por_sync_q`` to ``prdata_o``
     - not given
     - 8.8 (32 ends)
     - no path from ``por_sync_q``, 1085.3 from the warm reset flops
   * - ``u_llctl.state_q`` to the pending lines of ``jy_unpack``
       (``pend_line_q``)
     - not given
     - 129.2
     - > 300
   * - ``u_llctl.state_q`` to the Mem Data output stage (``out_q``)
     - not given
     - 212.3
     - 202.1 (from ``pend_sz_q``)

Changes
-------

Each change below leaves every valid message, handshake and count at the ports
as it was, cycle for cycle. Only output stage entries that are not valid may
hold other data. Each change adds assertions that check the new form against
the old one in every simulation.

* **Receive queue data selects** (``jy_rxq``). The late message count from
  the decode, and with it the link layer state behind the flit valid, picked
  the message for each RAM bank and each output stage entry, and that select
  drove several hundred data bits. The selects now come from registers and the
  consumer's ready alone. The RAM part only takes the messages that the output
  stage has no room for, so each bank's message follows from that room. Input
  positions past the count land in entries that stay invalid. The count still
  moves the pointers and counts, which are a few bits each.
* **Registered write enable** (``jy_unpack``). The receive queues take their
  write enable (``in_hint_i``) from a register (``open_q``) loaded with the
  inverse of the link layer's clear, so the enable is formed a cycle ahead. A
  flit reaches the unpacker a cycle after the link layer took it in INIT or
  ACTIVE, so the register is set in every cycle that brings messages. A write
  in a cycle without messages fills a free slot that is written again before
  it is read.
* **Registered read enable** (``jy_rxq``). Each bank reads its oldest entry in
  every cycle in which it holds the head of the RAM part, which depends on
  registers only. The read request, which waits for the consumer's ready and
  so for ``rst_ni`` through the port enable, now moves only the read pointer
  and the in-flight flag, and no longer reaches the RAM pins or ``read_row_q``.
  A read that is not taken changes nothing. It costs read power on one bank
  while the RAM part is not empty.
* **Pending line registers** (``jy_unpack``). The contents of the lines waiting
  for chunks (``pend_hdr_q``, ``pend_line_q``, ``pend_be_q``, about 670 bits)
  load in every cycle. Without a flit the decode passes every waiting line
  through unchanged, so the late flit valid no longer enables them.
* **Reset control** (``jy_rst_ctrl``). The functional reset and the sticky
  write enable leave out ``por_sync_q``, whose net also drives the reset pins
  of the sticky registers and was timed with all of them. The functional reset
  is ``warm_second_q`` itself, which ``por_sync_q`` holds clear, so it never
  ends before the power-on reset (:ref:`errors-and-resets`).

Groups left open
----------------

These groups fell below 100 ps in the runs above and lie outside the receive
queues, the RAM wrappers and the reset control. The first three are closed in
`Register read and received flit paths`_.

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Group
     - Before
     - After
   * - ``paddr_i`` through the register read to ``prdata_o`` (``jy_csr``)
     - 87.8
     - 7.6 (32 ends)
   * - ``paddr_i`` to ``pslverr_o`` (``jy_csr``)
     - 206.0
     - 79.6
   * - ``u_lphy_rx.flit_q`` to ``u_llctl.u_rx.credit_q``
     - 225.9
     - 95.8 (50 ends)
   * - ``u_pack.avail_q`` to the slot layout (``asg_pos_entry_q``,
       ``owed_mem_q``, ``older_q``, ``asg_fmt_q``)
     - 48.6
     - 357.6
   * - ``u_llctl.state_q`` to ``u_credit.pending_q``
     - 58.3
     - 400.7

In the run above the cache tracker's worst group is ``next_high_hot_q`` to
``out_high_q`` with 121.0 ps.

Register read and received flit paths
-------------------------------------

The "before" figures are the ``make synth`` run on commit ``63af322`` above.
The "after" figures are ``make synth`` on commit ``9bb47f5``, which holds the
changes below, with four threads on a loaded machine. The group slacks were
read from the same run repeated with extra path reports, which gave the same
netlist and reports.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Group
     - Before
     - After
   * - ``paddr_i`` to ``prdata_o``
     - 7.6 (32 ends)
     - no path (184.0 from ``psel_i``)
   * - ``paddr_i`` to ``pslverr_o``
     - 79.6
     - no path (382.0 from ``penable_i``)
   * - ``paddr_i`` to any register
     - not given
     - 511.2 (``u_csr.rx_credits_q``)
   * - ``u_lphy_rx.flit_q`` to ``u_llctl.u_rx.credit_q``
     - 95.8 (50 ends)
     - 1875.5
   * - ``u_lphy_rx.flit_q`` to the valid bits and the refusal of
       ``u_llctl.u_rx``
     - not given
     - 289.6 (``uncorr_valid_q``)

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Measure
     - Before
     - After
   * - Worst slack
     - 7.6 ps
     - -132.6 ps (``rst_ni`` to ``u_rxq.ram_count_q``, ``jy_rxq``)
   * - Total negative slack
     - 0
     - -924.9
   * - Failing endpoints
     - 0
     - 33
   * - Area (``area.rpt``)
     - 50930.6
     - 51060.6
   * - Cells / registers
     - 257419 / 42139
     - 258688 / 42356

The changes are these:

* **APB read** (``jy_csr``). The read multiplexer and the address decode are
  registered in the setup phase, which APB4 holds ``paddr_i`` and
  ``pwrite_i`` stable through, so ``prdata_o`` and ``pslverr_o`` come from
  registers gated by the access phase and the resets. ``pready_o`` stays 1. A
  read returns the value that the register held in the setup phase, as the
  register map states. The counter write select is registered the same way,
  which takes ``paddr_i`` off the event counters (92.9 ps in an intermediate
  run). The setup registers have no reset and load in every cycle, also in the
  last cycle of a reset, so an access whose access phase is the first cycle
  after a reset completes as before.
* **Received credit fields** (``jy_llctl_rx``). The credit and
  acknowledgment fields load from every valid flit, and their valid bits are
  set without the refusal and masked by the registered refusal a cycle later.
  The CRC, the slot walk and the received field checks therefore drive a few
  valid bits instead of the enable of 50 credit bits. The fields are read only
  beside their valid bits.
* **Refusal register** (``jy_llctl_rx``). The refusal keeps its valid bit and
  cause in registers and registers the three candidates for its information
  beside them, and the information is picked after the register. This takes
  the cause priority off the 32 information bits, which fell to 85.8 ps and
  -12.9 ps in intermediate runs.

Every outcome of the received value rules is unchanged, and assertions
compare each new register with the form it replaces in every simulation.

Four ``make synth`` runs of this work gave a worst slack of -141.4, -81.0,
68.6 and -132.6 ps, each time on paths that these changes did not touch,
which confirms the spread given above. The groups below 100 ps in the after
run are open:

.. list-table::
   :header-rows: 1
   :widths: 70 30

   * - Group
     - After
   * - ``rst_ni`` to ``ram_count_q`` and ``wr_addr_q`` of the header queues
       (``jy_rxq``)
     - -132.6
   * - ``u_unpack.pend_sz_q`` to the Mem Data queue pointers (``jy_rxq``)
     - -51.3
   * - ``u_lphy_rx.flit_q`` to ``u_llr.span_q``
     - -21.6
   * - ``u_lphy_rx.flit_q`` through the slot walk to ``u_llctl.u_rx.owed_q``
     - -9.4
   * - ``next_high_hot_q`` to ``out_high_q`` (``jy_cachetrk``)
     - 56.5
   * - ``u_train.rx_map_q`` to ``u_train.width_x8_q``
     - 69.9

In an earlier run of this work, the flush timer compare (``u_csr.flush_timer_q``
and ``u_llctl.flush_count_q``) to ``u_credit.pending_q`` fell to -141.4 ps. It
had 176.6 ps in the after run. A registered compare would apply a new flush
time a cycle late, so it was not made.

On commit ``9bb47f5``, ``make lint`` and ``make elab`` are clean, the register
and link layer unit tests (``TESTS='^(csr|llctl_)'``, 29 tests) pass, and all
92 top-level tests (``TESTS='^c2c_'``) pass, among them the ten that the
known-issues list expects to fail. ``make pnr``, ``make coverage``, ``make
formal`` and the mutants were not run for these changes.

Training width and cache completion pick
----------------------------------------

The "before" figures are the ``make synth`` run on commit ``9bb47f5`` above.
The "after" figures are from the command that ``make synth`` runs, with three
threads and extra path reports, on commit ``36b7894``. ``make synth`` on that
commit gave the same netlist byte for byte, and so did the two runs of the
first change alone (the logic of commit ``71c18a8``).

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Group
     - Before
     - ``71c18a8``
     - After
   * - ``u_train.rx_map_q`` to ``u_train.width_x8_q``
     - 69.9
     - not given
     - no path (1723.1 from ``state_q``)
   * - ``next_high_hot_q`` to ``out_high_q`` (``jy_cachetrk``)
     - 56.5
     - 577.6
     - 500.4
   * - ``next_high_hot_q`` to ``next_high_hot_q``
     - not given
     - 20.1
     - over 100
   * - ``next_high_hot_q`` to ``next_low_above_q`` and ``out_low_q``
     - not given
     - over 104
     - 54.2 and 85.0

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Measure
     - Before
     - ``71c18a8``
     - After
   * - Worst slack
     - -132.6 ps
     - -127.9 ps
     - -144.6 ps (``u_lphy_rx.flit_q`` to ``u_llctl.ack_count_q``)
   * - Total negative slack
     - -924.9
     - -915.2
     - -320.4
   * - Failing endpoints
     - 33
     - 24
     - 4
   * - Area (``area.rpt``)
     - 51060.6
     - 51117.3
     - 51217.5

The changes are these:

* **Width register** (``jy_train``). The width register loads on a term that
  spells out the move from MAP to DESKEW (the far state, the frame and the
  last map slot). Lost lock, failures and time limits never end MAP, so the
  lane watch over ``rx_map_q`` no longer reaches the register, and the width
  still changes in the same cycle as before.
* **Completion group code** (``jy_cachetrk_cmp``). ``out_high_q`` and the
  three next group masks load from the lowest requesting group of each tree's
  requests instead of from a decode of the picked index, so the 7-level tree
  is off these paths. The codes differ from the decode only when nothing is
  picked, and they are read only after a pick.

Assertions compare the new load term and the new codes with the forms they
replace in every simulation. The low half of the index still comes from the
tree, and its group (54.2 ps) is open.

On commit ``36b7894``, ``make lint`` and ``make elab`` are clean, the
training and cache tracker unit tests (``TESTS='^(train_|cachetrk_)'``, 11
tests) pass, the three tasks of ``formal/jy_cachetrk.sby`` pass, and these
top-level tests pass: ``c2c_mix``, ``c2c_latency``, ``c2c_latency_skew``,
``c2c_replay``, ``c2c_replay_sweep``, ``c2c_bw_read``, ``c2c_reset_rst``,
``c2c_reset_por``, ``c2c_first_access``, ``c2c_error_ll_reset``,
``c2c_degrade``, ``c2c_lane_regs_repair`` and ``c2c_lane_regs_reversed_x8``.
The logic of commit ``71c18a8`` also passed ``c2c_mix_reversed``,
``c2c_retrain``, ``c2c_train_sequence_retrain``, the ten
``c2c_lane_regs_`` tests and ``c2c_far_rtl_lanes_repair`` and ``_degrade``.
The whole ``TESTS='^c2c_'`` set, ``make pnr``, ``make coverage`` and the
mutants were not run for these changes.

Receive queue step pick
-----------------------

A receive queue (``jy_rxq``) forms its next pointers and counts for every
message count and for a pop or none, from its registers alone, and the late
``in_count_i`` and ``out_ready_i`` then pick one of these steps. Synthesis
had shared the adders of the steps and placed them behind the pick, so the
ready of the Mem Req_Rsp queue, which carries ``rst_ni`` through the port
enable and the memory tracker, and the Mem Data message count, which comes from
``pend_sz_q`` through line assembly, each ran through a carry chain. The pick
is now written as AND-OR terms of a one-hot count and the ready, which keeps
the adders ahead of it. An assertion compares the picked step with the
indexed form in every simulation. The behaviour is unchanged cycle for cycle.

The trackers' readies toward the receive queues still carry ``rst_ni``. An
enable without it was not needed for these groups, and it would add a port to
both trackers.

The "before" figures are the after run of `Register read and received flit
paths`_ (commit ``9bb47f5``). The "after" figures are ``make synth`` on commit
``f59504b`` with three threads, which also holds the merges made since
``9bb47f5``. The group slacks were read from the same run repeated with extra
path reports, which gave the same netlist.

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Measure
     - Before
     - After
   * - ``rst_ni`` to ``ram_count_q`` and ``wr_addr_q`` of the header queues
     - -132.6
     - 291.2 (``wr_addr_q``)
   * - ``pend_sz_q`` to the Mem Data queue pointers
     - -51.3
     - 157.0 (``total_q``)
   * - Worst slack of the design
     - -132.6
     - 58.8 (``u_pack.owed_full_q``)
   * - Total negative slack
     - -924.9
     - 0
   * - Failing endpoints
     - 33
     - 0
   * - Area (``area.rpt``)
     - 51060.6
     - 51211.4
   * - Cells / registers
     - 258688 / 42356
     - 259356 / 42372

The groups below 100 ps in the after run lie outside the receive queues and
are open:

.. list-table::
   :header-rows: 1
   :widths: 70 30

   * - Group
     - After
   * - ``u_pack.starve_q`` to ``owed_full_q``, ``owed_be_en_q`` and
       ``owed_mem_q`` (``jy_pack``)
     - 58.8
   * - ``rst_ni`` through ``cache_cmp_valid_o`` to ``u_cmp.out_valid_q``
       (``jy_cachetrk``)
     - 66.9
   * - ``next_high_hot_q`` to ``out_high_q`` (``jy_cachetrk``)
     - 74.9

On commit ``f59504b``, ``make lint`` and ``make elab`` are clean, the
unpacker unit tests (``TESTS='^unpack_'``) pass, and the receive queue proofs
of ``make formal`` (both port counts and the cover task of ``jy_rxq``) pass.
Ten top-level tests pass: ``c2c_mix``, ``c2c_latency``, ``c2c_latency_skew``,
``c2c_replay``, ``c2c_replay_sweep``, ``c2c_bw_read``, ``c2c_reset_rst``,
``c2c_reset_por``, ``c2c_first_access`` and ``c2c_error_ll_reset``. A run of
all 104 top-level tests (``TESTS='^c2c_'``) was stopped after 99 of them had
passed, with none failed, so five were not run. ``make pnr``, ``make
coverage`` and the mutants were not run for this change.

Retry.Ack spans and owed count
------------------------------

The "before" figures are ``make synth`` on commit ``58507ff`` and the "after"
figures ``make synth`` on commit ``d74ebdc``, which holds the changes below.
Both ran with three threads, and the group slacks were read from the same runs
with extra path reports. The latest run above had -21.6 ps on ``span_q`` and
-9.4 ps on ``owed_q``, and the run on ``58507ff`` gives far more to each group,
which again shows the spread.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Group
     - Before
     - After
   * - ``u_lphy_rx.flit_q`` to ``u_llr.span_q``
     - 274.9
     - 159.3
   * - ``u_lphy_rx.flit_q`` to ``u_llr.req_span_q``
     - 285.1
     - 230.4
   * - ``u_lphy_rx.flit_q`` to ``u_llctl.u_rx.owed_q``
     - 418.4
     - 276.2
   * - Worst slack of the design
     - 44.6 (``u_llctl.tx_flit_q``)
     - 8.0 (``u_cachetrk.u_cmp.out_low_q``)

In both runs the late part of these paths is the received CRC, which reaches
the accept of a retryable flit after about 1.8 ns. The changes make that
accept the last select before each register:

* **Retry.Ack check** (``jy_llr``). The span, request span and fill limits
  are turned into bounds on Echo_Eseq and on Num_Free_Buf plus Wr_Ptr, formed
  from registers alone, so each received field meets one compare per bound
  instead of a distance, a sum and a compare.
* **Spans** (``jy_llr``). The stepped span, stopped at 256 by its top bit, and
  the span taken from an accepted Retry.Ack are formed ahead, and the received
  flit only picks one. The request span is cleared as before when Retry.Req
  goes out.
* **Owed count** (``jy_llctl_rx``). The slot walk and the refusal causes form
  the next owed count without the CRC, and the accept of the flit loads it.

The values and checks are unchanged. Assertions compare the Retry.Ack check,
the refusal and the owed count with their direct forms in every simulation.

Every group stays above 100 ps in the after run, but each is lower than in
the before run. The drop lies within the spread seen on the unchanged RTL
(-21.6 and 274.9 ps on ``span_q``), and one run of each is too few to show a
gain. After the accept the after run still has five gates to ``span_q``, two
of them driving nine or more loads, so a further gain needs the spans to load
without the accept. The area is 51142.8 after and 51086.1 before
(``area.rpt``).

On commit ``d74ebdc``, ``make lint`` and ``make elab`` are clean, the replay
buffer proofs of ``make formal`` pass (depth 8, depth 4 and the cover task),
and the link layer unit tests (``TESTS='^llctl_'``, 27 tests) pass. These ten
top-level tests pass: ``c2c_mix``, ``c2c_latency``, ``c2c_latency_skew``,
``c2c_replay``, ``c2c_replay_sweep``, ``c2c_bw_read``, ``c2c_reset_rst``,
``c2c_reset_por``, ``c2c_first_access`` and ``c2c_error_ll_reset``. The other
top-level tests, ``make pnr``, ``make coverage`` and the mutants were not run
for these changes.

Earlier changes
---------------

Earlier rounds changed these paths, each without a cycle of latency:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Unit
     - Change
   * - ``jy_pack_assign``, ``jy_pack``
     - The slot assignment forms the positions in closed form from the owed
       count at flit start, and the state moved by the takes is formed for
       every take and picked by the one-hot take.
   * - ``jy_credit``
     - The transmit counters are formed for every take value.
   * - ``jy_rst_ctrl``
     - The port enable leaves out ``por_sync_q``.
   * - ``jy_csr``
     - The event counters pick a carry per byte.
   * - ``jy_rxq``
     - The next state of the pointers and counts is formed for every message
       count, with and without a pop, and the count and ready only pick.
   * - ``jy_lphy_rx``
     - The word alignment shift sits in front of the aligned word register, and
       the deskew delays load on a condition of registers and control inputs.
   * - ``jy_cachetrk``
     - The completion pick uses index trees, and the grant is decoded a cycle
       later.

Timing exceptions
-----------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Exception
     - Reason
   * - ``set_false_path -from [get_ports sb_rx_i]``
     - The sideband receive wire is asynchronous to ``clk_i`` and enters
       through the two-flop synchronizer, so no clock relation exists to time.
   * - ``set_false_path -from [get_ports por_rst_ni]``
     - ``por_rst_ni`` is asynchronous and reaches only the clears of three
       flops of the reset control (the fourth is cleared by ``por_sync_q``).
       Its release is synchronized there, and the reset control tolerates its
       first stages resolving a cycle apart.
   * - ``set_false_path -from [get_ports rst_ni]`` to ``u_rst_ctrl.warm_first_q``
     - ``rst_ni`` is asynchronous and enters that flop as data, the first
       stage of its synchronizer. Its paths through the port enables keep the
       port budget.
   * - ``set_false_path -to [all_registers -async_pins]``
     - Synthesis leaves the reset nets unbuffered, so their pins are timed
       after placement, where the floorplan hook of ``syn/config.mk`` takes
       this exception off again.

No multicycle path is set.

Cost and behaviour
------------------

Area falls by 354.3 (0.7 %) against the run before the changes, mostly
because the data selects of the receive queues are no longer formed for every
message count.

The latencies and the read bandwidth are unchanged, as measured by
``make test``:

.. list-table::
   :header-rows: 1
   :widths: 40 20 20

   * - Measure (test)
     - Target
     - Measured
   * - Transmit latency (``c2c_latency``, ``c2c_latency_skew``)
     - 5
     - 5, 5
   * - Receive latency (``c2c_latency``, ``c2c_latency_skew`` at 6 cycles of
       skew)
     - 6 + deskew
     - 5, 11
   * - Replay latency (``c2c_replay``, ``c2c_replay_skew``,
       ``c2c_replay_sweep``)
     - round trip + 20 (122, 134, 134)
     - 101, 115, 118
   * - 64-byte reads (``c2c_bw_read``), lines per cycle
     - 0.684
     - 0.776

Checks
------

On commit ``63af322``, ``make lint`` and ``make elab`` are clean, the unit
tests of the unpacker and the RAM wrappers (``TESTS='^(unpack_|ram_wrappers_)'``,
4 tests) pass, and the three tasks of ``formal/jy_rxq.sby`` pass. Every
top-level test (``TESTS='^c2c_'``, 77 tests) passes on the same RTL before its
last comment change. Mutant M026, whose line moved to line 191 of
``jy_rxq.sv`` with its text unchanged, is killed by ``unpack_s1`` when run at
that line. ``make pnr``, ``make coverage`` and the other mutants were not run
for these changes.
