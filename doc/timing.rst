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

The "before" figures are the first ``make synth`` run of the complete design,
and the "after" figures the run on the RTL as committed with this document.

Result
------

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Measure
     - Before
     - After
   * - Worst negative slack
     - -409.8 ps
     - -169.0 ps
   * - Total negative slack
     - -18620 ps
     - -7370 ps
   * - Failing endpoints
     - 327
     - 124
   * - Area (``area.rpt``)
     - 49351.3
     - 49964.2 (+1.2 %)
   * - Cells / registers
     - 244700 / 40508
     - 249378 / 41306

Timing is **not closed**. The failing endpoints left lie in the transmit packer
(``jy_pack`` with ``jy_pack_assign``) and the credit counters it feeds
(``jy_credit``), in the completion round robin of ``jy_cachetrk``, and in three
bits of the ``jy_csr`` event counters.

Worst paths after
-----------------

The five worst endpoints all end in the packer's head order bits:

.. list-table::
   :header-rows: 1
   :widths: 12 44 44

   * - Slack
     - Startpoint
     - Endpoint
   * - -169.0
     - ``u_link.u_pack.pass_q[11]``
     - ``u_link.u_pack.older_q[1]``
   * - -159.9
     - ``u_link.u_pack.pass_q[11]``
     - ``u_link.u_pack.older_q[15]``
   * - -152.1
     - ``u_link.u_pack.pass_q[11]``
     - ``u_link.u_pack.older_q[8]``
   * - -146.6
     - ``u_link.u_pack.pass_q[11]``
     - ``u_link.u_pack.older_q[3]``
   * - -140.9
     - ``u_link.u_pack.pass_q[11]``
     - ``u_link.u_pack.older_q[13]``

The worst endpoint of each remaining group:

.. list-table::
   :header-rows: 1
   :widths: 12 8 80

   * - Slack
     - Ends
     - Path
   * - -169.0
     - 20
     - ``jy_pack``: the starvation counts (``pass_q``) through the slot
       assignment and the takes to ``older_q``
   * - -140.3
     - 16
     - ``jy_pack`` takes to ``jy_credit.tx_ge_q``
   * - -102.1
     - 13
     - ``jy_cachetrk``: ``state_q`` through the completion round robin to
       ``cmp_mask_q``
   * - -92.1
     - 40
     - ``jy_pack`` takes to ``jy_credit.tx_count_q``
   * - -85.6
     - 2
     - ``jy_pack`` takes to ``freed_q``
   * - -84.4
     - 4
     - ``jy_pack`` takes to ``head_full_q``
   * - -59.5
     - 8
     - ``jy_pack`` takes to ``avail_q``
   * - -38.0
     - 2
     - ``jy_cachetrk``: ``state_q`` to ``out_index_q``
   * - -29.7
     - 3
     - ``jy_csr``: ``pstrb_i`` through the byte merge and the increment to
       ``counters_q``
   * - -29.1
     - 16
     - ``jy_pack`` takes to the owed stream (``owed_*_q``), ``head_be_en_q``
       and ``pass_q``

Fixes
-----

Worst slack of each group of endpoints, before and after, from the full
endpoint lists of the two runs.

.. list-table::
   :header-rows: 1
   :widths: 20 44 18 18

   * - Unit
     - Path, cause and fix
     - Before
     - After
   * - ``jy_rxq``
     - Read pointer to itself. The pointer drove the read address pins of
       all 56 register-file macros of the data queue and its own increment,
       so the increment waited for the heavily loaded net. Each bank now
       keeps its own write and read address register (``wr_addr_q``,
       ``rd_addr_q``) that drives the macro pins directly; a bank number
       (``wr_bank_q``, ``rd_bank_q``) replaces the low pointer bits.
     - -409.8 (6 ends)
     - met
   * - ``jy_rxq``
     - Macro write address and enable. The write index was a sum of the
       pointer and the bank offset, and the enable came from the late
       message count of the decoder. The address is now a register (above).
       The macros take a write into the bank's next slot in every cycle
       that may bring messages (``in_hint_i``) while that slot is free, so
       the late count only moves the pointers; a slot no message took is
       written again before it is read. The flop-built banks of the header
       queues (``jy_ram_1r1w`` ``g_flops``) now land a write a cycle late
       from a register and forward it to a read of the same address, so the
       late write data loads one register and not every row. The pointer and
       count updates are formed with and without a pop and picked by the
       consumer's late ready.
     - -10.4 (28 ends)
     - met
   * - ``jy_unpack_decode``
     - Header gather: a walk over the seven positions with a running count
       per class, in series with the queue logic. Each position now finds
       its place from a tree count of earlier positions of its class.
     - met (failed at -140 ps in some runs of the changed design)
     - met
   * - ``jy_cachetrk``
     - ``cache_dat_i`` to ``cache_dat_ready_o``, an input-to-output path
       through the 128-entry address match. Ready no longer waits for the
       match: write-back data without its eviction (a protocol error) is
       taken and dropped when cache data could pass, not at once. Ready now
       depends on state and, only while a bogus write-back waits for its
       turn, on ``cache_dat_valid_i``. The write-back id is gathered by the
       match itself, not by an index into ``id_q``.
     - -325.5
     - met
   * - ``jy_cachetrk``
     - ``cache_dat_i`` and the entry table to ``state_q`` and the entry
       fields. GO and read data are decoded for each entry from its own state
       (no indexed read of ``state_q`` followed by a broadcast); the lowest
       free entry and the next completion are one-hot grants by a prefix OR,
       with the completion fields gathered by AND-OR; the round-robin mask
       is a register; the completion stage loads whenever it frees, so its
       enable no longer waits for the pick.
     - -88.4 (46 ends); out stage -81.0
     - met; round robin -102.1 (15 ends)
   * - ``jy_lphy_deskew``
     - ``arrive_q`` to ``earliest_q`` and ``latest_q``: a 16-lane
       minimum and maximum in series. The count only rises while measuring,
       so the first arrivals give the earliest value and the last ones the
       latest; both load as the markers arrive.
     - -195.0
     - met
   * - ``jy_lphy_rx``
     - Gearbox: the decision on training words drove the clear of all 512
       residue bits and the load of the 528-bit flit register. Only units
       below the fill count are read now, so a clear resets the fill count
       alone, and the residue and flit register load by the fill count.
     - met (failed at -278 ps in one run of the changed design)
     - met
   * - ``jy_csr``
     - ``paddr_i`` to the event counters through the read multiplexer and
       the byte merge. A counter write merges into the counter's own value,
       the written and the held value are counted side by side, and the
       address only picks.
     - -138.8 (75 ends, from ``paddr_i``)
     - -29.7 (3 ends, from ``pstrb_i`` through the increment)
   * - ``jy_train``
     - ``lane_lock_i`` (a chip port) into the training decisions. The lock
       status passes through a register first.
     - met (failed at -97 ps in some runs of the changed design)
     - met
   * - ``jy_credit``
     - The packer's take to ``tx_count_q`` and ``tx_ge_q``: a subtraction,
       saturation and four compares after the late take. The counts and
       compares are formed for every take value and the take picks one. The
       receive queue's free likewise only picks between two pending sums.
     - -143.0 (70 ends)
     - -140.3 (56 ends)
   * - ``jy_pack``
     - Slot assignment to the queue state. Which class heads are older than
       each head is kept in registers (``older_q``), and the data sizes in
       head order (``head_full_q``, ``head_be_en_q``); they load from the
       next state at the next heads, so the assignment reads registers and
       not a pick by the head pointers. The age counters of the other
       entries take a cycle's takes off one cycle later (``sent_q``), so the
       late take reaches only the head copies. The free entry at the write
       pointer takes the offered message in every cycle with room, so the
       late valid of cache data only moves the pointers.
     - -63.0 (86 ends)
     - -169.0 (50 ends)

The packer is slower after than before in this run, though its logic after
the take is shorter and the late valid of cache data no longer enables its
storage. The slot assignment itself, from the head state through the eligible
classes, the precedence, the sequence starts and the slot walk to the takes,
takes about 2300 ps on its own, and the estimate of the packer paths moved
between -43 ps and -300 ps from one run to the next as unrelated logic
changed: the tool draws its cell choices anew on any change of the text. A
balanced-tree form of the sequence sums and a take formed for every count of
placed messages did not improve it measurably and were left out; keeping the
packer as its own hierarchy (``keep_hierarchy``) made it worse (-420 ps).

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
       - 4, 5
     * - Receive latency (``c2c_latency``, ``c2c_latency_skew``)
       - 6 + deskew
       - 5, 11
       - 5, 11
     * - Replay (``c2c_replay``, ``c2c_replay_skew``)
       - round trip + 20
       - 104, 118
       - 104, 118
     * - 64-byte reads (``c2c_bw_read``), lines per cycle
       - 0.684
       - 0.776
       - 0.776

* Cycle changes off the measured paths: lane lock is seen one cycle later by
  the training; a write-back without its eviction waits for the link side
  before it is dropped.
* Power: the receive-queue macros and the packer's free entries are written in
  cycles that bring no message. The written slots are free, so no data is
  lost.
* Area grows by 1.2 %, mostly the write registers of the flop-built banks.
* New invariants have assertions: per-bank address steps (``jy_rxq``),
  covering write enables, head copies equal to the entries at the heads
  (``jy_pack``), one-hot grants equal to the round robin (``jy_cachetrk``),
  the arrival extremes (``jy_lphy_deskew``), the counter write value
  (``jy_csr``) and the count picked by the take (``jy_credit``).

Checks
------

On the changed tree: ``make lint`` and ``make elab`` are clean; the unit tests
(``make test TESTS='^(memtrk|cachetrk|pack|unpack|lphy_rx|train|llctl|csr)'``,
38 tests) and all 52 top-level tests (``TESTS='^c2c_'``) pass; the formal
proofs of ``formal/jy_rxq.sby`` (both bank counts) and ``formal/jy_credit.sby``
pass.

Next steps
----------

* ``jy_pack_assign``: compute the number of placed messages and the owed
  count from closed forms of the slot walk instead of the walk, and give the
  takes a one-hot form, so that the take reaches the packer and credit state
  some 300 ps earlier. This is the change most likely to close the design with
  a margin that survives the run-to-run variation.
* ``jy_cachetrk``: keep the completion grant one-hot in ``out_index_q`` and
  encode it a cycle later for the CompAck queue; the round-robin mask then
  loads from the registered grant.
* ``jy_csr``: count a write and an event of the same cycle by a carry chosen
  per byte, so ``pstrb_i`` only picks.
* Fan-out: the tool sizes the drivers of large nets poorly (in one run of the
  changed design an ``INVx1`` after ``u_rst_ctrl.por_sync_q`` drove 113 loads,
  for -127 ps into ``jy_credit``). The
  ``dont_touch`` attribute on copies of a register keeps them apart, which
  can split such nets in the RTL where layout repair is not counted.
