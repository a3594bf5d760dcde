.. _timing-closure:

Timing closure
==============

The full-size design is synthesized and timed with ``make synth`` at the
ASAP7 RVT slow corner, with the constraints in ``syn/jy_c2c.sdc``: one clock of
2500 ps (400 MHz) with 50 ps uncertainty, and 40 % of the cycle (1000 ps)
outside the block at every data port. The clock and the port budgets are
unchanged. The slacks are the synthesis estimate before layout, with ideal
clocks and wires by fan-out alone. The tool that runs each step is named in
``tools/README.rst``.

The "before" figures are the ``make synth`` run that closed the previous round
of fixes, and the "after" figures the run on the RTL after the packer, credit,
cache tracker, register and receive queue changes were merged. The receive
deskew change that followed has its own two runs, in `Receive deskew path`_,
and so has the change to the completion pick of ``jy_cachetrk``, in
`Cache tracker completion pick`_.

Result
------

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Measure
     - Before
     - After
   * - Worst negative slack
     - -169.0 ps
     - -121.6 ps
   * - Total negative slack
     - -7370 ps
     - -4245 ps
   * - Failing endpoints
     - 124
     - 74
   * - Area (``area.rpt``)
     - 49964.2
     - 50778.6 (+1.6 %)
   * - Cells / registers
     - 249378 / 41306
     - 256532 / 41578

Timing is **not closed**. Every group of the previous run now meets timing:
the loop from the packer's takes to its queue state and the credit counters
by 190 ps or more, the packer as a whole by 147 ps, and the Mem Data receive
queue (``jy_rxq`` of ``jy_unpack``), which missed by up to -157 ps in runs of
the changed packer, by 129 ps. The failing endpoints left lie in the cache
tracker's data RAM read address and in the receive deskew of ``jy_lphy_rx``,
which met timing in the runs before. Later changes fixed the receive deskew
group (see `Receive deskew path`_) and the cache tracker group (see
`Cache tracker completion pick`_).

An earlier run of the merged design, whose RTL differed only in how the
packer's slot layout indexes its sequence positions (the same logic), gave a
worst slack of -43.1 ps over 39 endpoints, with ``jy_rxq`` met and the misses
in ``jy_cachetrk`` (``cmp_request_q`` to the data RAM read address, -43.1 ps,
24 ends, and to ``out_state_q``, -3.2 ps) and in the read row select of the
Mem Data queue RAMs (``rst_ni`` to ``read_row_q``, -30.3 ps, 14 ends). That is
the best figure measured. The estimate of a path outside the changed units
moves by 100 ps or more from one run to the next, because synthesis draws its
cell choices anew on any change of the text, so a group with less margin than
that can fail on an unrelated change.

Worst paths after
-----------------

.. list-table::
   :header-rows: 1
   :widths: 12 8 80

   * - Slack
     - Ends
     - Path
   * - -121.6
     - 48
     - ``jy_cachetrk`` ``cmp_request_q`` through the completion pick to the
       read address of the data RAM
   * - -88.6
     - 26
     - ``jy_lphy_rx`` ``u_align.shift_q`` to the deskew delay line
       (``u_deskew.delay_q``)

Fixes
-----

Worst slack of each group of endpoints, before and after, from the full
endpoint lists of the two runs. A group that does not appear among the
endpoints with less than 300 ps of slack is shown as "> 300".

.. list-table::
   :header-rows: 1
   :widths: 20 44 18 18

   * - Unit
     - Path, cause and fix
     - Before
     - After
   * - ``jy_pack_assign``
     - Slot assignment. The takes waited for a walk over the seven message
       positions and the three generic slots, with a running owed count, and
       for a subtraction from the walk's message count. The positions a flit
       opens now follow in closed form from the owed count at flit start, the
       position of the first data message and whether the group's messages
       have two chunks. Only header classes can come before the first data
       class, so that position is an early sum of their caps. The class
       starts are summed in thermometer form, in pairs, for either data class
       in the lead, and the lead only picks. The message reserve
       (``header_ok``) gates the takes at the end. Each take is given
       one-hot (``take_hot_o``) as well as binary. The owed count after the
       flit is formed for every count of data messages and picked by the takes.
     - -169.0 (``older_q``, 20 ends)
     - 200.1 (``older_q``), 147.0 on the slot layout (``asg_pos_entry_q``)
   * - ``jy_pack``
     - State moved by the takes: ``head_q``, ``avail_q``, the head order
       (``older_q``) and the head sizes (``head_full_q``, ``head_be_en_q``).
       Each is formed for every take and picked by the one-hot take, the head
       order by the take of one class and then by that of the other.
       ``freed_q`` and the owed stream follow from the closed forms above. The starving set is a register (``starve_q``) set a cycle
       ahead, so the class order no longer waits for a compare of
       ``pass_q``. The late push of a message from the port only picks
       between the counts with and without it, and only enables the last gate
       of the head order.
     - -85.6 (``freed_q``), -84.4 (``head_full_q``), -59.5 (``avail_q``),
       -29.1 (owed stream)
     - > 300, > 300, > 300, 193.8
   * - ``jy_credit``
     - The packer's take to ``tx_ge_q`` and ``tx_count_q``. The counter logic
       is unchanged, and the take now arrives early.
     - -140.3 (``tx_ge_q``), -92.1 (``tx_count_q``)
     - 194.6, > 300
   * - ``jy_rst_ctrl``
     - The port enable read ``por_sync_q``, whose net also drives the reset
       pins of some 110 registers. Synthesis times that net with all its
       loads (over 800 ps on one inverter), which put -220 ps on the
       receive queues and the packer in runs of the changed design. The
       enable leaves ``por_sync_q`` out, since ``warm_second_q`` is set only
       once ``por_sync_q`` is, which an assertion checks.
     - met
     - met
   * - ``jy_cachetrk``
     - Completion round robin: a registered request vector
       (``cmp_request_q``) and a pick.
     - -102.1 (``cmp_mask_q``), -38.0 (``out_index_q``)
     - 84.2, > 300, data RAM address 71.9
   * - ``jy_csr``
     - Event counters: the byte strobes pick a carry per byte and feed no
       adder.
     - -29.7 (``counters_q``)
     - > 300
   * - ``jy_rxq`` (Mem Data)
     - The decoder's late message count reached the count update through
       the admit check, the bypass and RAM split and a ripple-carry sum. The
       whole next state (counters, bank pointers, write addresses and one-hot
       selects of each bank's write data and each output slot) is now formed
       for every value of the count, with and without a pop, and the late
       count and the consumer's ready only pick. The wide data passes an
       AND-OR on the picked select.
     - -141.7 (``ram_count_q``), -57.8 (``out_q``), -22.7 (``wr_addr_q``),
       -18.6 (RAM write pins), in the run of the changed packer
     - 254.2, 139.4, 268.5, 129.3

Receive deskew path
-------------------

In ``jy_lphy_rx`` the offset register of each lane's word alignment
(``u_align.shift_q``, 37 loads) drove the 32-to-1 shift of the aligned word.
The lane map, the deskew marker search and the next state of the deskew
sequencer followed it in one cycle, and the delays (``u_deskew.delay_q``, 48
registers) loaded on a compare of that next state. Two changes take this path
apart, and neither adds a cycle:

* The shift now sits in front of the aligned word register (``word_q``). It
  takes the incoming lane word and the last one, so the register holds the
  word that the shift after the input register gave before. The offset is
  frozen in data mode, and an assertion checks the two words are equal
  whenever the offset has not just changed. The lane inputs pass the shift
  before their first register, with over 1100 ps of slack left after the
  1000 ps spent outside the block.
* The delays load on a condition formed from registers and the two control
  inputs only (``set_delays``), which an assertion checks against the
  sequencer's next state.

The receive latency is unchanged. ``c2c_latency`` and ``c2c_latency_skew``
(``make test``) measure 5 and 11 cycles, as before, against 6 cycles plus the
deskew (12 at 6 cycles of skew).

The cost is one 32-bit register per physical lane (576 at 18 lanes). Both
columns are ``make synth`` runs with two threads, on the RTL before and after
the change, with nothing else changed. The after run was repeated once the
port budgets of the constraints counted from the clock at the flip-flops, and
gave the same figures, since the clocks are ideal here. The endpoint slacks of ``jy_lphy_rx``
below the worst 20 paths of the run come from timing each run's written
netlist again for the unit's registers only, which gives the run's own
figure for its worst path (-54.4 ps before).

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Measure
     - Before
     - After
   * - Worst negative slack
     - -54.4 ps
     - met, worst slack 30.4 ps (``prdata_o`` of ``jy_csr``)
   * - Total negative slack
     - -264.8 ps
     - 0
   * - Failing endpoints
     - 24, every one ``u_deskew.delay_q``
     - 0
   * - Worst slack in ``jy_lphy_rx``
     - -54.4 ps
     - 307.4 ps
   * - Area (``area.rpt``)
     - 50781.5
     - 50965.0 (+0.4 %)
   * - Cells / registers
     - 255852 / 41622
     - 256526 / 42198

The before run missed by less than the -88.6 ps over 26 endpoints of the
earlier run in `Worst paths after`_, with the same path. The worst paths left
in ``jy_lphy_rx`` after the change are these:

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Slack
     - Path
   * - 307.4
     - Lock word search of lane 17: ``current_q`` through the 32 compares and
       the offset pick to ``shift_q``. This logic is unchanged (339.8 ps in
       the before run).
   * - 317.7
     - ``lfsr_q`` through the descrambler and the gearbox shift to
       ``flit_q``.
   * - 768.8
     - ``rx_map_q`` of ``jy_train`` through the lane map and the marker
       search to ``u_deskew.target_q``.
   * - 1039.3
     - ``u_deskew.latest_q`` to ``u_deskew.delay_q``.
   * - 1127.9
     - ``lane_rx_data_i`` through the offset shift to ``word_q``.

Cache tracker completion pick
-----------------------------

The worst group of the run above ran from ``cmp_request_q`` of ``jy_cachetrk``
through the completion pick to the read address of the data RAM. Synthesis
built the prefix ORs of the one-hot round-robin grant as a chain of about 30
gates, the address was encoded from that grant, and the address net then drove
the eight RAM macros. The output fields (``out_state_q`` and the others) were
gathered by the same grant. The pick is now built as follows.

* Pick trees give the index of the granted entry and its completion fields
  (kind, state, err and poison) directly. Each node of a tree keeps its lower
  half when that half has a requester. As in the round robin before, one tree
  covers the requests above the last grant and one covers all of them. The
  index is the RAM read address, and the fields load the output stage, with no
  one-hot grant on the way.
* The index is registered in two halves, as one-hot codes of the entry
  (``out_low_q``, ``out_high_q``) and as thermometer codes of the entries
  above and below it (``next_*_q``). The entry in the output stage and the
  mask of the next round are decoded from these registers in the next cycle.
  The line address at the cache port is gathered by the decoded entry in that
  cycle, which replaces ``out_addr_q``.
* The pick fires late in the cycle, because it waits for
  ``cache_cmp_ready_i``, so it now loads only the output stage and one flag
  (``cmp_picked_q``). A picked entry moves from E_CMP to E_OUT in its first
  cycle in the output stage. The mask of its own pick is not yet in
  ``cmp_mask_q`` in that cycle, so two more trees then take the requests above
  and below the picked entry from the registered codes, which also leaves the
  picked entry out.

Both runs are ``make synth`` at the slow corner with two threads, on the RTL
before and after the change, with nothing else changed. The before run is the
same as that of `Receive deskew path`_.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Measure
     - Before
     - After
   * - Worst negative slack
     - -54.4 ps (``jy_lphy_rx`` deskew)
     - none, worst slack 46.0 ps (Mem Data ``jy_rxq``)
   * - Total negative slack
     - -264.8 ps
     - 0
   * - Failing endpoints
     - 24
     - 0
   * - Area (``area.rpt``)
     - 50781.5
     - 50853.1 (+0.1 %)
   * - Cells / registers
     - 255852 / 41622
     - 256945 / 41532

Worst slack of the cache tracker's groups in the same two runs, in ps. The
read address group was at -121.6 ps (48 ends) and -43.1 ps in the earlier runs
named above, so the before run shows how far one group moves between runs.

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Group
     - Before
     - After
   * - Pick to the RAM read address (56 ends)
     - 87.6
     - 506.0
   * - Pick to ``out_state_q``, ``out_kind_q``, ``out_poison_q`` and
       ``out_err_q``
     - 134.8, 145.7, 151.5, 183.6
     - 362.9, 312.0, > 800, > 800
   * - Pick to the round's mask (``cmp_mask_q``, now ``next_*_q``)
     - 157.4
     - 325.9
   * - Pick to the output stage's entry (``out_addr_q``, now ``out_high_q``
       and ``out_low_q``)
     - 260.1
     - 281.5
   * - Output stage to ``cache_cmp_o``
     - > 400
     - 526.6
   * - ``cache_req_i`` to ``cmp_request_q`` and ``state_q`` (allocation,
       unchanged)
     - 220.9, 212.6
     - 245.6, 271.5

Every group of the unit has at least 245 ps of margin in the after run, and
the worst one left is the allocation path, which the change does not touch.

``make synth`` on the merged tree, with the receive deskew change and the port
budgets counted from the clock at the flip-flops, misses by -74.6 ps over 99
endpoints, all in the header receive queues of ``jy_unpack``
(``u_llctl.state_q`` to ``g_header.u_rxq`` ``wdata_q``), outside this unit
(area 51220.3, 260029 cells, 42108 registers). In that run the RAM read
address has 407.7 ps, ``out_state_q`` 371.9 ps and ``out_kind_q`` 391.1 ps.
The tightest registers of the pick are ``out_high_q`` at 150.7 ps and
``next_high_below_q`` at 162.4 ps (281.5 and 347.2 ps in the after run), and
the late enable from ``rst_ni`` reaches ``cmp_request_q`` with 180.0 ps.

The change costs no cycle. A completion still reaches the cache port in the
cycle after its entry becomes ready, and the order of completions is the same
round robin. The previous RTL was run beside the new one in the cache tracker
testbench (``tb_cachetrk``) with every output compared in every cycle: the
five unit test settings and seeds 11 to 13 at 128 entries, and seeds 1 to 3 at
2, 4, 8, 32 and 64 entries, 23 runs in all, gave no difference. Counted in
the seed 1 runs at 128, 4 and 2 entries, a pick fired in the first cycle of an
entry in the output stage 436, 107 and 32 times, and took the requests below
that entry 47, 46 and 17 times. New assertions check the trees against the
prefix-OR grant and the gathered fields, the registered codes against the
last grant, and the move from E_CMP to E_OUT.

Timing exceptions
-----------------

One exception is set, in ``syn/jy_c2c.sdc``:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Exception
     - Reason
   * - ``set_false_path -from [get_ports sb_rx_i]``
     - The sideband receive wire is asynchronous to ``clk_i`` and enters
       through the two-flop synchronizer, so no clock relation exists to time.

No multicycle path is set.

Cost and behaviour
------------------

* Latencies and bandwidth are unchanged, measured by the top-level tests:

  .. list-table::
     :header-rows: 1
     :widths: 40 20 20 20

     * - Measure (test)
       - Target
       - Before
       - After
     * - Transmit latency (``c2c_latency``, ``c2c_latency_skew``)
       - 5
       - 4, 5
       - 4, 5 (5, 5 with the merged testbench, which measures 5 without
         skew on the unchanged packer too)
     * - Receive latency (``c2c_latency``, ``c2c_latency_skew``)
       - 6 + deskew
       - 5, 11
       - 5, 11
     * - 64-byte reads (``c2c_bw_read``), lines per cycle
       - 0.684
       - 0.776
       - 0.776

* The packer's flits are unchanged cycle for cycle: the slot assignment was
  run beside the previous one on the inputs of the packer unit testbench
  (``tb_pack``, seeds 1 to 6, about 30,000 cycles each) and gave the same
  outputs in every cycle. The flit still leaves in the cycle it has something
  to carry, and the header slot and starvation rules are those of the
  specification (Flits and messages, Slot assignment and Starvation bound).
* Area grows by 1.6 %, mostly the take-indexed copies of the packer state, the
  thermometer sums and the count-indexed next states of the receive queues.
* New invariants have assertions: the starving set equals ``pass_q`` at the
  bound, each picked state equals the state its take stands for, the takes
  are one-hot and equal the clamped run of each class below the open
  positions, the thermometer starts equal the binary sums, the class order
  is total among eligible classes, ``warm_second_q`` implies
  ``por_sync_q``, and each receive queue state picked by the message count
  equals the one the count gives.

Checks
------

On the committed tree, ``make lint`` and ``make elab`` are clean, the unit
tests of the packer and the link layer control (``TESTS='^(pack_|llctl_)'``,
26 tests) pass, the three tasks of ``formal/jy_credit.sby`` pass, and
``make mutants`` kills the packer and credit rows, with M011 still
equivalent. Every top-level test (``TESTS='^c2c_'``, 66 tests) passes. After
the receive queue change, ``make lint`` and ``make elab`` are clean, the three
tasks of ``formal/jy_rxq.sby`` pass (the four-port task in about eight
minutes), the unpack unit tests and the packing, bandwidth, latency, mix and
replay top-level tests pass, and mutant M026 is killed. The whole of CI
(``.ci/run``) was then run on the merged tree.

After the completion pick change, and again on the merged tree, ``make lint``
and ``make elab`` are clean, the cache tracker unit tests
(``TESTS='^cachetrk_'``, 5 tests) and every top-level test
(``TESTS='^c2c_'``, 67 tests before the merge and 77 after) pass, the three
tasks of ``formal/jy_cachetrk.sby`` pass, and ``make mutants`` kills the
three rows of the unit (M004, M015 and M017). ``make coverage`` and the rest
of CI were not run for this change.

Next steps
----------

* ``jy_ram_1r1w``: keep the read row select off the port enable, for example
  by a registered read request, since ``rst_ni`` arrives with 1000 ps of the
  cycle spent outside the block.
* ``jy_rxq`` header queues: ``u_llctl.state_q`` to the RAM write data
  register (``wdata_q``) missed by -74.6 ps in the run of the merged tree.
* ``jy_cachetrk``: ``out_high_q`` and ``next_high_below_q`` kept about 150 ps
  in the run of the merged tree. Loading ``out_high_q`` without the final
  valid, and gating the decoded entry with ``out_valid_q`` instead, would take
  one gate off that path.
* Give every group at least 150 ps of margin in the estimate, so that the
  run-to-run movement cannot make it fail.
