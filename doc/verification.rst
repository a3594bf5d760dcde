.. _verification:

Verification
============

The top-level testbench connects ``jy_c2c`` through a lane model to the host
end of the link, which is a C reference model called over DPI once per clock.
The host end works on lane words. Its PHY trains over the lanes and the
sideband, its link layer builds, checks and replays flits, and its host agent
issues memory requests and serves the accelerator cache as home agent. The
same model predicts every transfer that the device must make at its AXI4 and
cache ports, and flit monitors decode the lane words of both transmitters.

The host end is written from this specification and shares no code with the
RTL. A fault in a slot format, the CRC bit order, a credit or acknowledgment
rule, a retry step or a training step would be hidden if the device only met
a second copy of its own link layer, and here it shows up as a disagreement
between the two ends. The expected values come from the model, which was
written from this specification without reference to the RTL. Where the two
disagree, the specification decides.

The host-role ``jy_c2c_link`` instance, with ``tb_host_agent`` on its class
ports, can still be the far end. The file list ``dv/tb/tb_far_rtl.f`` defines
``JY_FAR_RTL`` and selects it, and three tests keep it: mixed traffic,
single bit errors with their replays, and a retrain.

Testbench
---------

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Part
     - Function
   * - ``tb`` (``dv/tb/tb_c2c.sv``)
     - Clock (2.5 ns), ``por_rst_ni`` and ``rst_ni`` of the device, the
       reset of the host end, the 40-cycle sideband wires, the APB driver,
       register checks, the watchdog and the test sequence. The host end's
       link layer controls default to the register defaults: credits of 32,
       64, 64, 128 and 128 (0 for the cache classes when ``CACHE_EN`` is 0),
       Ack Force Threshold 0x10 and flush timer 0x20. They are passed to the
       C host end as model settings (``far_credits_0`` to ``far_credits_4``,
       ``far_cache_en``, ``far_ack_force_threshold``, ``far_flush_timer``
       and ``far_llrb_depth``) and to the RTL far end as its register
       controls.
   * - ``tb_hend``
     - Pins of the C host end. On every rising edge it passes the received
       lane words, lane locks and sideband level to ``jy_hend_tick`` and
       registers the lane words and sideband level that come back. While
       its reset is low it holds the host end in reset and shows the link
       down. With ``+far_hold`` it keeps the host end in reset for longer
       after the first release, and with ``+far_hold_checks`` it reads the
       device's training registers over the testbench's APB tasks meanwhile.
   * - ``tb_lane_channel``
     - One direction of the lanes: a 40-cycle wire, a skew of 0 to 6 cycles
       per lane, a bit offset per lane, lane reversal, dead lanes, lost lock
       and bit errors (one at a time, or at a random rate). A bit of any
       word still on the wire can be flipped, which the planned faults use.
       With ``+cut_at`` every lane of both directions loses its lock and
       carries zeros for a while.
   * - ``tb_axi_mem``
     - AXI4 subordinate with a backing store. It has a settable latency,
       completes reads and writes out of order, stalls every channel at
       random, answers SLVERR when the model asks for it, and answers a read
       of a poisoned line with SLVERR. It is reset with the device.
   * - ``tb_cache``
     - Accelerator cache. It issues ``RD_SHARED``, ``RD_OWN``,
       ``CLEAN_EVICT`` and ``DIRTY_EVICT`` over a small set of host lines,
       one request per line, answers every snoop from its present state,
       accepts every completion, answers ``CK_PULL`` with the line and runs
       the flush handshake. It is reset with the device.
   * - ``tb_sideband_faults``
     - One per sideband wire. It follows the frames of the sender, reads
       the training state in each, and inverts the line for one bit time
       on the frame bits that a test plans. It also checks the framing and
       CRC of every frame and counts the whole frames that show the fresh
       flag at 0 and the rises of the flag. It follows the sender's reset,
       numbers the frames started after a reset and after the first
       INIT.Param, and logs each with its fresh flag and the errors made on
       it.
   * - ``tb_host_agent``
     - Passes messages between the RTL far end's class ports and the model
       (``tb_far_rtl.f`` only).
   * - ``dv/model/jy_hphy.c``
     - PHY of the host end: sideband frames, training, lane judgment and
       maps, deskew, scrambler, striping and both gearboxes. It checks the
       device's training words and frames against the training sequence,
       and both lanes-good reports against the dead lanes that the
       testbench gives it. It sends the fresh flag at 0 in its first four
       frames after its reset and in three frames after the flag falls, as
       the device does.
   * - ``dv/model/jy_hlink.c``
     - Link layer of the host end: INIT.Param, the packer, credits,
       acknowledgments and LLCRD, the replay buffer and both retry state
       machines. Its receive side checks every flit that the device sends.
   * - ``dv/model/jy_hend.c``
     - Starts, resets and ticks the PHY, the link layer and the host agent,
       and gives the testbench its entry points.
   * - ``dv/model/jy_host.c``
     - Host agent. It issues memory reads, full, 32-byte and partial writes
       and ``MEM_INV`` with 8-bit tags, never two requests to one line in
       flight, and keeps the expected contents of accelerator memory. As
       home agent for host lines it answers the cache's requests with GO and
       data, or ``GO_I`` and ``GO_WRITEPULL`` for evictions, under the
       snoop-conflict rule, with completion IDs, and sends snoops. It keeps
       a directory of the lines that the device cache holds and sinks every
       response at once.
   * - ``dv/model/jy_device.c``
     - Transaction-level model of the device end. From each host message it
       predicts the AXI transfer (address, ID, strobes, data, user bits) or
       the cache-port transfer, and from each AXI response and cache-port
       input it predicts the message that must reach the host.
   * - ``dv/model/jy_lanes.c``
     - Flit monitors on the lanes of both transmitters. Each one follows the
       training words, descrambles the data words, runs the gearbox and
       decodes every flit. The monitors also run the planned faults: when
       the chosen flit of one kind leaves a transmitter, they flip a CRC
       bit of it, make it malformed or set one of its fields with a
       corrected CRC, or kill a lane. They fail the test when the host end
       sends a ``MEM_WR`` in a flit whose ``be`` is 1 or a ``MEM_WR_PTL`` in
       one whose ``be`` is 0, and they count the cover points that the tests
       below ask for. In a session of 256-byte flits they cut the data words
       into flits of four beats, check the CRC-64 and the check bytes of
       every flit, and place the bursts and error patterns of
       `256-byte flit tests`_ on the lanes, each booked against the flit
       bytes it hits, so that they know which flits the far receiver must
       correct and which it must retry.
   * - ``dv/model/jy_measure.c``
     - Latency and bandwidth figures, each printed with its target and a
       pass or fail.

Random streams
~~~~~~~~~~~~~~

Every part of the testbench that draws random numbers has a generator of its
own (``tb_random_pkg``, xorshift64*), seeded from a hash of its instance name
and the test's seed. The runners pass the seed of ``tests.txt`` to the
testbench as ``+seed=N``, beside the simulator's own seed option. The C model
keeps one stream for each testbench process that draws through it (the host
agent, the host's Cache Req stall, the cache's request pacing, the memory
responses and the flit monitors), each seeded from its name and the same
seed. A process added to the testbench therefore leaves the stimulus of every
other part unchanged, and the simulator of ``make test`` and Verilator draw
the same numbers. Where the two simulators order the processes of one clock
edge differently, the traffic can still differ.

You run one test, or every test whose name matches a pattern, through the
test runner, for example::

   make test TESTS='^c2c_mix$'

The runner takes the simulator command from ``tools/tools.mk`` and keeps each
log under ``build/tests``. Below each test's result it prints, with the test's
name, every figure that the test checked against its target, each ending in
PASS or FAIL. Each result line also gives the test's wall-clock and CPU time,
and the last lines give the totals.

The C files of a test are compiled once per run for every test with the same
set of files, at ``-O2`` into a shared library under ``build/tests/.models``,
which the simulator then loads in place of compiling them itself. A library
that does not build fails every test that needs it. Up to ``JOBS`` tests run
at once (``nproc`` by default). The runner starts the tests that took longest
in the last run in the same build folder first. Without such a record it
starts the tests that ``SLOW_TESTS`` in the Makefile names, then the other
top-level tests and then the unit tests, so that a long test does not start
last.

``make test`` runs every line of ``dv/tests/tests.txt``. The same sources
build with Verilator 5.052 (``--binary --timing --assert`` with the C files
and ``-Wno-TIMESCALEMOD``), which is used for coverage. Verilator compiles the
C files as C++, so the model is kept valid in both languages. Further file lists
build the testbench with other parameters:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - File list
     - Build
   * - ``dv/tb/tb_far_rtl.f``
     - The host-role ``jy_c2c_link`` instance as the far end, in place of
       the C host end
   * - ``dv/tb/tb_nocache.f``
     - ``CACHE_EN`` at 0 at both ends
   * - ``dv/tb/tb_nocache_far.f``
     - ``CACHE_EN`` at 0 at the device, with the cache classes kept at the
       host end, which advertises and returns cache credits
   * - ``dv/tb/tb_nospare.f``
     - ``SPARE_LANES`` at 0
   * - ``dv/tb/tb_layout.f``
     - The layout build: ``LLRB_DEPTH`` 64, ``MEM_TRACKERS`` 32 and
       ``CACHE_TRACKERS`` 32, with 64 replay entries at the host end too
   * - ``dv/tb/tb_llrb64.f``
     - ``LLRB_DEPTH`` 64 at both ends, trackers at their defaults
   * - ``dv/tb/tb_longwire.f``
     - A 270-cycle wire each way, so the round trip exceeds the 512-cycle
       retry timeout

Plusargs
~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Plusarg
     - Effect
   * - ``+test=NAME``
     - Traffic of the model: ``mem_directed``, ``mem_random``,
       ``cache_random``, ``mix``, ``pack_reads``, ``pack_write32``,
       ``alldata``, ``bw_read`` or ``latency``
   * - ``+case=NAME``
     - Directed steps from ``dv/tests/cases/NAME.txt``
   * - ``+requests=N``, ``+cache_requests=N``
     - Number of memory requests and of cache requests
   * - ``+read_percent``, ``+write32_percent``, ``+partial_percent``,
       ``+inv_percent``, ``+poison_percent``
     - Memory request mix in percent; the rest are full-line writes
   * - ``+slverr_permille=N``
     - AXI responses answered with SLVERR
   * - ``+host_lines=N``, ``+snoop_percent=N``
     - Host lines that the cache uses, and the snoop rate per cycle
   * - ``+latency=N``
     - Memory latency in cycles (80 cycles is 200 ns)
   * - ``+axi_stall=P``, ``+axi_gap=P``, ``+in_order=1``
     - AXI ready stalls, gaps before R and B, and in-order completion
   * - ``+snoop_stall=P``, ``+rx_stall_percent=P``
     - Stalls of the cache's snoop ready and of the host's Cache Req ready
   * - ``+skew=N``, ``+bit_offset=1``, ``+reverse=1``
     - Lane skew of up to N cycles (lane 0 at 0 and lane 15 at N), random bit
       offsets and lane reversal
   * - ``+error_ppm=N``, ``+flips=N``, ``+flip_at=C``
     - Random bit errors, or N single bit errors from C cycles after link up,
       about 1,500 cycles apart and alternating in direction
   * - ``+dead_lanes=MASK``
     - Physical lanes dead in both directions from the start
   * - ``+dead_to_dev=MASK``, ``+dead_to_far=MASK``
     - Further lanes dead from the start toward the device or toward the
       host end only, by transmit lane
   * - ``+lane_disable=MASK``
     - TRAIN_CTRL.LANE_DISABLE written with MASK while training is still in
       HELLO, so the first judgment leaves those device receive lanes out
   * - ``+check_lanes``
     - Read the lane registers after bring-up, after each event and at the
       end of traffic, as the Lane registers check describes
   * - ``+flip_spacing=N``
     - Space the single bit errors at least N cycles apart, and place each
       one on a gearbox phase of its direction from which no replay has
       been timed yet, after the replay of the previous one
   * - ``+even_mix=1``
     - Spread the kinds of memory request evenly over the host's stream
       instead of drawing each one, so that reads and writes keep both
       directions loaded together
   * - ``+event=NAME``, ``+event_at=C``, ``+event_lane=L``
     - One event C cycles after link up: ``rst``, ``por``, ``far`` (reset of
       the host end), ``ll_reset``, ``retrain``, ``kill_lane``,
       ``lock_drop``, ``outage``, ``error_ll_reset`` (a malformed flit with
       a good CRC to the device, 300 cycles of link down, then LL_Reset) or
       ``error_rst`` (the same flit, then ``rst_ni`` as soon as the error
       interrupt rises). A test whose traffic ends before its event fails
   * - ``+reset_cycles=N``
     - Cycles that ``rst`` and ``far`` hold their reset low, 4 by default
   * - ``+reset_after_init=C``
     - Run ``rst``, ``far`` or ``ll_reset`` at bring-up, C cycles after the
       INIT.Param of the end that is reset, and check that no whole sideband
       frame of that end showed the fresh flag at 0 between the two. After
       the reset the other end must see whole frames with the flag at 0 and
       then 1, the rise within five frame times (2,440 cycles) of the end of
       a reset or in a frame that starts within four frame times (1,952
       cycles) of LL_Reset, and the link must be back within the far end's
       notice of the restart (1,018 cycles), the training bound (6,144
       cycles), 976 cycles for each planned sideband error and 500 cycles
       for INIT.Param, counted from the end of the reset. After a device
       reset or LL_Reset the C host end must have cleared its link layer
   * - ``+reset_into_frame=C``
     - As ``+reset_after_init``, but C cycles into the first sideband frame
       that the end starts after its INIT.Param
   * - ``+init_stall``
     - LL_CTRL is written 0x2 (LL_Init_Stall) after reset, before the first
       training
   * - ``+event=stall_at_init``, ``+stall_wait=C``, ``+stall_gap=G``,
       ``+init_lag=L``
     - With ``+init_stall``, C cycles after the far end's INIT.Param has
       reached the device (LL_CAP), one write of LL_CTRL = 0x1, or with
       ``+stall_gap`` a write of 0x0 and then of 0x1 G cycles later. With
       ``+init_lag`` the device's INIT.Param must reach the lanes exactly L
       cycles after the LL_Reset write, which shows that the write landed in
       the cycle that sends it. The device's fresh flag must then fall and
       rise in whole frames, the rise within four frame times, the C host
       end must clear its link layer, and ERR_STATUS must read 0 once the
       link is back with the INIT.Param of the new session
   * - ``+event=stall_before_init``, ``+stall_hold=H``
     - With ``+init_stall``, C cycles (``+stall_wait``) after the far end's
       INIT.Param has reached the device, LL_CTRL = 0x3, and LL_CTRL = 0x0 H
       cycles after LL_Reset reads 0. No device INIT.Param may leave before
       the release, and ERR_STATUS must read 0 once the link is back
   * - ``+event=train_ll_reset``, ``+train_state=S``, ``+train_offset=C``,
       ``+train_mode_change``
     - TRAIN_CTRL = 0x1 with the link up, LINK_STATUS polled until
       TRAIN_STATE reads S, then LL_CTRL = 0x1 C cycles later. TRAIN_STATE
       must read HELLO before ACTIVE, the C host end must see HELLO again,
       the fresh flag must rise and the far end must clear its link layer.
       With ``+train_mode_change`` FLIT_MODE.FLIT256_EN is flipped at both
       ends before the LL_Reset, and the link must come back in the new mode
   * - ``+event=far_stall_at_init``, ``+far_init_stall``,
       ``+event=far_train_ll_reset``
     - The same two cases with LL_Reset, LL_Init_Stall and the retrain
       request at the far RTL end (``tb_far_rtl.f``). LL_Reset is held there
       until its busy flag has risen and fallen
   * - ``+drain_check``
     - With ``ll_reset`` or ``error_ll_reset``, the cache holds
       ``cache_flush_ack_i`` low. LINK_STATUS.DRAIN_BUSY must read 1 20 and
       420 cycles after ``cache_flush_req_o`` rises, and 0 20 cycles after
       the request falls once the acknowledgment is given
   * - ``+ll_cap_check``
     - With ``ll_reset`` or ``far``, LL_CAP must show version 1, the far
       end's wrap value and the fields of a Retry.Ack before the event, the
       reset values once the link layer is cleared (LL_CTRL.LL_Reset read
       back 0, or ``UE_FAR_RESET`` logged) and before the far end's next
       INIT.Param arrives, and the new INIT.Param's version and wrap value
       with every Retry field 0 once the link layer is active again
   * - ``+error_plan=PLAN``, ``+error_restart``
     - The planned faults of ``error_ll_reset`` in place of the malformed
       flit, in the form of ``+faults``. With ``+error_restart`` the device
       first takes LL_Reset and the faults are planned once the host end's
       link layer is down, so they fall in the new session. With
       ``+error_plan`` the testbench also checks, once the error interrupt
       rises, that LINK_STATUS.LL_ACTIVE is clear and that LL_CAP reads its
       reset value, because the error cleared the link layer
   * - ``+expect_info=V``, ``+expect_info_mask=MASK``
     - ERR_INFO bits that must read V once the ``error_ll_reset`` error is
       logged
   * - ``+expect_from_model``
     - Take the expected UE_CAUSE, all of ERR_INFO and the PROTO_STATUS bits
       that must be set from the model's prediction for a planned message or
       ``toack`` fault, in place of ``+expect_err`` and ``+expect_info``
   * - ``+min_span=N``
     - With ``toack``, at least N host flits must have been sent since the
       host end's last Retry.Ack, or since its INIT.Param
   * - ``+check_reports``
     - Check both lanes-good reports in every training also with bit errors
       on the lanes
   * - ``+outage_cycles=N``, ``+outage_ppm=N``
     - Length and bit error rate of the ``outage`` event, in both
       directions
   * - ``+faults=S.KIND.N[.ACTION],...``
     - Planned faults. When the Nth flit of KIND leaves transmitter S (0 the
       device, 1 the host end), counted from the start, ACTION is taken:
       ``flip`` (default) flips a CRC bit, ``malformed`` sets a reserved
       flit header bit and corrects the CRC, ``kill`` kills lane
       ``event_lane`` both ways and ``mark`` only checks that the flit was
       sent. ACTION ``FIELD=V`` sets a field of the flit to V and corrects
       the CRC: ``ak`` of a ``proto`` flit, ``fullack`` of an ``llcrd``,
       ``wrptr``, ``echo`` or ``freebuf`` of an ``ack`` (Retry.Ack),
       ``wrap`` of an ``init`` and ``ctltype`` (the control type) of an
       ``llcrd``. ACTION ``retryidle`` turns slot 0 of an ``llcrd`` or
       ``init`` into a Retry.Idle control slot and keeps the plain CRC.
       Kinds are ``init``, ``proto``, ``alldata``, ``llcrd``,
       ``frame``, ``req``, ``ack``, ``idle``, ``replay`` (a replayed flit),
       ``full`` (a protocol flit sent with at most 4 entries beyond the
       empty one free), ``wrap`` (the first flit of a sequence lap after the
       first) and ``wrapack`` (an LLCRD of at least 16 acknowledgments that
       covers the far end's sequence number W). A fault that never fires
       fails the test.
       On the host end's flits, the kinds ``cachereq``, ``cachersp``,
       ``cachedata``, ``memreq`` and ``memdata`` are new protocol flits that
       carry a message of that class, and ``opcode``, ``tag``, ``id``,
       ``poison``, ``flag`` and ``addr`` (address bits 6 to 0) set that field
       of the first such message that the value changes. A flit without one
       is not counted, so ``memdata`` with ``opcode=0`` finds a
       ``MEM_WR_PTL`` and with ``opcode=1`` a ``MEM_WR``. ``toack=D`` turns
       a ``req`` into a Retry.Ack with Wr_Ptr at the host end's next sequence
       number, Num_Free_Buf and Num_Retry 0, and Echo_Eseq D flits back, so
       that the device's discard count is D.
   * - ``+far_credits_C=N``
     - Credits that the host end advertises for class index C
   * - ``+ack_timer=V``, ``+far_ack_timer=V``
     - ACK_TIMER value written at the device before link up, and the same
       fields at the host end
   * - ``+seed=N``
     - Seed of the test, from which every random stream is seeded. The
       runners add it
   * - ``+model_seed=N``
     - Seed of the C model instead of the test's seed
   * - ``+expect_corr=MASK``, ``+expect_err=V``, ``+proto_allowed=MASK``
     - Bits that CORR_STATUS must show at the end, the expected ERR_STATUS,
       and PROTO_STATUS bits that may be set
   * - ``+expect_err_mask=MASK``, ``+forbid_corr=MASK``
     - ERR_STATUS bits compared with ``+expect_err``, and CORR_STATUS bits
       that must be clear at the end
   * - ``+first_cache_request``
     - The cache presents a read in its first cycle out of every reset,
       which must be accepted and completed with ``err`` while the link is
       down
   * - ``+expect_flush``
     - The cache must see a flush between an event's link down and the next
       link up
   * - ``+expect_full=1``, ``+expect_wrap_ack=1``, ``+expect_credit_llcrd=1``,
       ``+expect_cache_credits=1``, ``+expect_reuse=1``, ``+expect_phases=N``,
       ``+expect_held_snoop``, ``+expect_host_reinit=N``
     - Cover points that must be reached, as the Cover points section
       describes. ``+expect_wrap_ack`` and ``+expect_held_snoop`` also
       turn on the stimulus that places their case, as the tests below
       describe
   * - ``+first_access``
     - Check the value of the APB read that completes at the first rising
       edge after the functional reset ends
   * - ``+measure=1``, ``+measure=2``, ``+measure=3``
     - Fail the test on a missed bandwidth, latency or replay target
   * - ``+max_cycles=N``
     - Watchdog bound, 400,000 cycles by default
   * - ``+sb_faults=S.STATE.N.BIT[.FRAMES[.STEP]],...``
     - Sideband bit errors. From the Nth frame that side S sends in STATE
       (``hello``, ``lock``, ``report``, ``deskew``, ``deskewed`` or
       ``active``), the line is inverted for one bit time on frame bit BIT
       (6 to 60, where 0 and 1 are the start bits and 42 the stop bit) of
       that frame and of the FRAMES - 1 frames after it. The bit moves on by
       STEP in each frame. A planned error that is never made fails the
       test. STATE may also be ``reset``, for the Nth frame that side S
       starts after its reset, or ``init``, for the Nth frame that it starts
       after its first INIT.Param (frame B is 1). With either, the test
       fails at its end unless it reached its case: after a reset, the reset
       cut a frame and frame 1 started before that frame's stop bit, so the
       far receiver misses frame 1; after INIT.Param, the frame before B was
       whole with the flag at 1 and the flag was 1 again by frame 4. Each
       error must fall on its frame and bit, and the frames after the reset
       or INIT.Param must carry the fresh flag at 0 as Lane PHY, Fresh link
       layer says
   * - ``+far_hold=N``, ``+far_hold_checks=K``
     - The host end stays in reset for N cycles after its first release.
       With K checks, the device's CNT_TRAIN_RESTART, LINK_STATUS (HELLO in
       TRAIN_STATE and TIMEOUT_STATE, LINK_UP and TRAIN_FAILED clear) and
       CORR_STATUS are read half a HELLO time limit after each of the first
       K restarts. With K above 1 the checks also raise ``irq_o`` through
       IRQ_ENABLE.CORR, clear CORR_STATUS and see ``irq_o`` fall each time
   * - ``+hend_stale_frames=N``
     - The first time the host end restarts after the device, it sends N
       more frames in its old state before its HELLO frames
   * - ``+cut_at=C``, ``+cut_cycles=N``
     - Every lane of both directions loses lock and carries zeros from
       cycle C for N cycles. The host end does not check lanes-good reports
       judged during the cut or just after it
   * - ``+expect_restarts=N``
     - Training must restart exactly N times before the link is first up.
       Each time the device enters ACTIVE before that, the time since reset
       must be within the training bound of the PHY specification (6,144
       cycles), plus 976 cycles for each sideband bit error made so far,
       plus the start-of-data time limit (5,368 cycles), 1,018 cycles and
       another 6,144 for each restart
   * - ``+flit256=1``, ``+far_flit256=V``
     - Enable 256-byte flits at the device (FLIT_MODE.FLIT256_EN written
       right after reset and again after ``rst`` and ``por``) and at the far
       end (model setting ``flit256``, or the RTL far end's
       ``csr_ctrl_i.flit256_en``). The far end follows ``+flit256`` unless
       ``+far_flit256`` is given. With either one, FLIT_MODE is checked each
       time the link comes up, and the FEC registers are read at the end
   * - ``+check_fec``
     - CNT_FEC_CORR, CNT_FEC_UNCORR, CNT_CRC, FEC_LOG, CORR_STATUS bit 9
       and IRQ_STATUS bit 4 must show exactly the correctable and
       uncorrectable flits that the lane model placed toward the device
   * - ``+bursts=S.LANE.L.O.WHEN,...``
     - Bursts of L bits (1 to 32) from bit O of the lane's bit stream, in
       which bit ``i`` of the lane word of cycle ``t`` is bit ``32t + i``.
       S is the transmitter (0 the device, 1 the far end), LANE is ``l``
       or ``p`` with a logical or physical lane number, and WHEN is
       ``cycle.N`` (N cycles after that transmitter's first start of data)
       or ``KIND.N`` (bit 0 is the first bit of the Nth flit of KIND on
       that lane)
   * - ``+sweeps=S.TYPE.N.GAP[.LANE],...``
     - N error patterns, each on the first new protocol flit of side S at
       least GAP cycles after the previous one (S 2 alternates from the far
       end's flits). TYPE ``bytes`` places a single-bit error on byte
       ``k mod 256`` of the kth flit for the first 256 and a random byte
       value after that. ``bursts`` places a burst on logical lane LANE at
       offset ``k`` modulo the lane's bits in a flit, 25 bits long on the
       first pass and 1 to 25 bits with random inner bits after that.
       ``double`` places two bad bytes in one codeword, stepping over the
       codewords and the beat of the first byte. ``spread`` places a
       single-bit error on byte ``37k mod 256``, which moves through every
       beat and codeword. ``trailer`` places one bad
       byte in bytes 224 to 255, and ``trailer2`` two bad bytes of one
       codeword there. Patterns that the FEC cannot correct wait until no
       replay is pending
   * - ``+expect_no_retry=1``, ``+expect_retried=1``, ``+expect_fec=1``
     - No Retry.Req at either end; every uncorrectable flit answered by a
       Retry.Req and every retryable one replayed and timed; at least one
       flit met a planned error
   * - ``+far_first_access``
     - With ``+event=far``, an APB read of BUILD_CONFIG in the first cycle
       after the far end's reset ends
   * - ``+event_beat=P``, ``+event_beat_side=S``
     - Hold the event until transmitter S sends beat P of a flit
   * - ``+event_replay=N``, ``+event_frames=N``, ``+event_owed=N``
     - Hold the event further until transmitter S has at least N replayed
       flits to send, has just sent N Retry.Frame flits in a row, or owes at
       least N chunks after its last flit, as the flit monitor knows them
   * - ``+event_init=C``
     - Run the event C cycles after the far end starts data at bring-up, so
       that it meets the device's first flits
   * - ``+event_req=S``, ``+event_req_delay=C``
     - Run the event C cycles after transmitter S sends a Retry.Req. The
       correctable status is cleared when the Retry.Req is seen, and the
       first interrupt after it is reported
   * - ``+expect_cut=MASK``, ``+expect_cut_beat=P``, ``+expect_cut_frames=N``
     - Cover points of cut flits on the device's lanes (bit 0 a stop in a
       replay, 1 a Retry flit, 2 INIT.Param, 3 chunks owed in the beats
       dropped, 4 a cut flit sent again, 5 a Retry.Frame run ended early in
       a Retry.Idle, 6 a replayed flit in progress at an error), at beat P,
       and for a Retry flit after N Retry.Frame flits
   * - ``+expect_error_beat=P``, ``+expect_error_flit=1``
     - With ``error_ll_reset``, the error interrupt must come at beat P of
       the device's flit on the lanes, and a protocol flit must be in
       progress then
   * - ``+expect_window=1``
     - With ``+event_req``, the device may send no Retry.Frame from the
       event until its link layer restarts
   * - ``+mode_after=V``
     - With ``+event=mode_ll_reset`` both ends take enable V, and the device
       takes LL_Reset
   * - ``+ack_hold_at=C``, ``+ack_hold_idles=N``
     - From C cycles after the far end's first start of data, the lane model
       sets the acknowledgment of every far-end flit to zero and keeps the
       count. It gives the count back in later flits once the device has
       sent N Retry.Idle flits (16 by default) with its replay buffer within
       3 flits of the wrap value. The test fails unless at least one of
       them was sent while the device owed the far end acknowledgments
   * - ``+expect_beat_full=1``, ``+expect_beat_full=2``, ``+expect_beats=1``,
       ``+expect_late_reads=1``
     - Cover points of the 256-byte mode: a far-end beat with four messages
       of one class, or of each of two classes, which the device's receive
       queues must take; reads carried in both the first and the last beat;
       reads in a corrected flit or behind one

Link layer of the host end
~~~~~~~~~~~~~~~~~~~~~~~~~~

The link layer of the C host end (``dv/model/jy_hlink.c``) is written from
flit.rst and link_layer.rst. It packs host-to-device flits, unpacks
device-to-host flits, and runs INIT.Param, acknowledgments, LLCRD, credits, a
replay buffer and both retry state machines. Its replay buffer has
``LLRB_DEPTH`` entries of the build, and it advertises the credits of the
``tb`` row above. It takes a message from the host agent only when it holds a
credit for it, and it delivers every device message to the host agent once
and in order within its class. Its stages are timed to the budgets of the
device, so the round trip that the replay target counts is the one the
targets assume.

.. list-table:: Host end pipeline
   :header-rows: 1
   :widths: 40 60

   * - Step
     - Cycle
   * - Message taken from the host agent
     - 0
   * - Slot assignment, then payload, header fields and CRC
     - 1 and 2
   * - Flit taken by the gearbox into the lane register
     - 3 at the earliest
   * - Flit out of the receive gearbox
     - 0
   * - CRC check, sequence number, acknowledgments and credits
     - 1
   * - Slot decode, then the port register, message delivered
     - 2 to 4

The host end fails the test with the rule it names when the device sends a
message for which it had no credit, acknowledges more flits than the host end
has outstanding, returns more credits than it advertised plus the messages it
received, or returns cache credits from a build without the cache classes. It
refuses the values that :ref:`values-from-far-end` does not allow, with the
outcome given there, and also checks that every Retry.Ack echoes the Eseq and
Num_Retry of a Retry.Req that it sent, that INIT.Param carries link version 1
and the device's own wrap value, and that a replayed flit that it discards
equals the copy it accepted first.

``+host_faults=KIND.N.ACTION[=VALUE],...`` plans faults on the Nth flit of a
kind that the host end sends, counted from the start. The kinds are those of
``+faults`` from ``init`` to ``replay``, ``due`` (the moment INIT.Param
becomes due) and the host end's entries into the training states ``hello``,
``lock``, ``report``, ``map``, ``deskew``, ``deskewed`` and ``active``.

.. list-table:: Host end faults
   :header-rows: 1
   :widths: 22 22 56

   * - Action
     - Kinds
     - Effect
   * - ``crc``
     - any
     - The same as the ``+faults`` entry ``1.KIND.N``: a CRC bit is flipped
       on the wire.
   * - ``ack=V``
     - ``llcrd``
     - Full_Ack is V, whatever is pending.
   * - ``echo=V``, ``freebuf=V``, ``wrptr=V``
     - ``ack``
     - Echo_Eseq, Num_Free_Buf or Wr_Ptr is V.
   * - ``wrap=V``
     - ``init``
     - INIT.Param carries the wrap value V, while the host end keeps its own.
   * - ``drop``
     - ``frame``, ``req``, ``ack``, ``idle``
     - A Retry.Idle is sent in place of the flit.
   * - ``reset=V``
     - ``init``
     - The host end's link layer is reset V cycles after that INIT.Param. It
       then stays down for 4500 cycles and drops the device's flits unseen.
       The lanes do not retrain.
   * - ``llreset=V``
     - ``init``, ``due``, ``hello`` to ``active``
     - LL_Reset of the host end V cycles after the moment: the link layer
       goes down, the lanes retrain from HELLO once the flit in flight has
       left whole, and DOWN lasts until the PHY has gone down and come up
       again. The run fails if the reset missed its case (on ``init`` with
       V = 0 outside the INIT.Param flit, on ``due`` with INIT.Param already
       sent or the device's not yet received, on a training state outside
       that state).
   * - ``hold=V``
     - ``due``
     - INIT.Param is held back until V cycles after it became due, as
       LL_Init_Stall does, also across a planned ``llreset``.
   * - ``retrain=V``
     - ``hello`` to ``active``
     - The host end asks its PHY to retrain V cycles after it entered that
       state.

Host end model in the 256-byte flit mode
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The C host end can also run the mode of :ref:`flit256`, written from that
chapter alone. Its CRC-64 and Reed-Solomon code (``dv/model/jy_fec.c``) share
nothing with the RTL or with the reference functions of ``jy_fec_pkg``. The
encoder solves the two syndrome equations of each codeword for its check
bytes, and the decoder forms the syndromes, corrects one byte per codeword and
then checks the CRC of the result, so a flit is clean, corrected or
uncorrectable as the chapter defines.

The PHY puts the capable and enabled bits into every HELLO and LOCK frame,
reading the model options as it loads each frame. With the mode enabled it
leaves LOCK only after a HELLO or LOCK frame from the device has arrived since
it entered HELLO. As training enters DESKEWED with a fresh link layer it
chooses the mode from the enabled bit of its own last HELLO or LOCK frame and
that of the device's, and it keeps the mode through retrains, repairs and
degrades. In the mode the gearbox is bypassed. Beats are counted from the start
of data, one per cycle at x16 and one per two cycles at x8 (the low half on
lanes 0 to 7, then the high half), and until the link layer is up the filler is
a Retry.Idle flit, beat by beat.

The link layer chooses each flit's source at beat 0 in the order of the
528-bit mode. A flit that the packer fills is built beat by beat, four slots at
a time and two in the last beat, two messages to a slot, at most four messages
of one class per beat, under replay thresholds of 2, 4 and 5 free flit entries.
Its kind is decided at beat 3 from the table of the chapter, and the trailer
takes every acknowledgment owed (up to 255) and every pending credit return (up
to 1023 per class). A Retry.Idle takes no sequence number and no replay entry,
and no LLCRD is sent. The host end advertises a wrap value of
``LLRB_DEPTH / 4 - 1``, at most 63, and expects the same from the device. A
flit begun before the PHY goes down is finished at once, with its remaining
beats filled under the usual packing rules, and it is committed if it is
retryable. New messages join it only when the session goes on, not when the
link layer goes down. The host end's PHY goes down as soon as the device
leaves data mode, while its own lanes stay in data mode until training
restarts, so the remaining beats of the finished flit still go out whole and
the Retry.Idle filler starts at the next beat 0. They are dropped when the
lanes leave data mode, and the next start of data begins with beat 0 of a new
flit. On receive, the host end runs the FEC decode and then the CRC check on each whole
flit, drops a partial flit that a retrain cut off, applies every check of
:ref:`flits-and-messages` to the trailer and the 14 slots (the message limits
per beat), and fails the test if the device sends an LLCRD or a retryable flit
with nothing to carry.

.. list-table:: Host end pipeline in the mode
   :header-rows: 1
   :widths: 50 50

   * - Step
     - Cycle
   * - Message taken from the host agent
     - 0
   * - Beat built and taken into the lane register
     - 3 at the earliest, the trailer with beat 3
   * - Last beat of a flit out of the receive PHY
     - 0
   * - FEC decode, CRC check, acknowledgments and credits
     - 2, or 4 for a corrected flit, and never before the flit ahead has
       released its beats (four cycles for a protocol flit, one for a
       control flit)
   * - Messages of beat ``b`` delivered
     - 3 + ``b`` after the check

.. list-table:: Model options of the mode
   :header-rows: 1
   :widths: 22 78

   * - Option
     - Meaning
   * - ``flit256``
     - The host end's FLIT256_EN. It is read as each HELLO or LOCK frame is
       loaded, so you can set it at any time with ``jy_model_set``. The
       default is 0.
   * - ``flit256_cap``
     - The host end's capable bit. It defaults to 1 once ``flit256`` has been
       set to any value and to 0 before, so a test that never sets either
       sends the frames of the 528-bit mode. It is forced to 0 when
       ``far_llrb_depth / 4 - 1`` is below 22.

Only with the host end capable does it check that bits 23:8 of the device's
HELLO and LOCK frames are zero, because the 528-bit mode left them undefined
and the device sends its lanes-good report there after a retrain.

.. list-table:: Status names of the mode (``jy_hend_get``)
   :header-rows: 1
   :widths: 34 66

   * - Name
     - Value
   * - ``flit256``, ``phy.flit256``
     - The mode in use at the link layer and at the PHY, 1 for 256-byte flits
   * - ``phy.flit256_cap``, ``phy.flit256_en``
     - The bits of the host end's last HELLO or LOCK frame
   * - ``phy.far_flit256_cap``, ``phy.far_flit256_en``
     - The bits of the device's last HELLO or LOCK frame
   * - ``phy.mode_choices``
     - Trainings that chose the mode, one per fresh link layer
   * - ``phy.tx_beats``, ``phy.rx_beats``
     - Beats passed by the link layer in each direction
   * - ``link.fec_corrected``
     - Device flits that the FEC corrected
   * - ``link.fec_uncorrectable``
     - Device flits that the FEC could not correct or whose CRC failed after
       correction. They also count in ``link.crc_errors``.
   * - ``link.wrap``
     - The host end's own wrap value in the current mode
   * - ``link.partial_dropped``, ``link.finished_early``
     - Partial flits dropped on receive, and flits finished at once when the
       PHY went down
   * - ``link.ack_only_sent``, ``link.idle_unsent``
     - Retryable flits that carried only acknowledgments or credits, and
       packer flits sent as Retry.Idle

``jy_model.h`` declares ``hend_flit256()``, the mode in use at the host end, for
the flit monitors, and ``jy_fec.h`` gives them the layout constants, the CRC,
the seal and the decode of a flit, and ``flit256_bit_lane``, which names the
lane word that carries a flit bit at x16 or x8. Every test that links
``jy_hlink.c`` or ``jy_hphy.c`` must also link ``dv/model/jy_fec.c``.

``tb_fec_model`` (``dv/unit/fec_model``) checks the model without the device.
It compares 300 sealed random flits and the Retry.Idle filler with
``jy_fec_pkg``, corrects one byte of each of the package's flits, and calls
four DPI functions:

.. list-table:: Checks of the model in the mode
   :header-rows: 1
   :widths: 26 74

   * - DPI function
     - What it runs
   * - ``jy_fec_selftest()``
     - Every error value at every byte of one flit and a random value at every
       byte of eight more, one bad byte in every codeword at once, bursts of 1
       to 25 bits at every bit of every lane at x16 and x8 (all must be
       corrected), and 20,192 patterns of two bad bytes in one codeword or 26-bit
       bursts (none may pass with wrong contents). It returns the number of
       failures.
   * - ``jy_fec_seal(flit, retry, sealed)``, ``jy_fec_decode(flit, corrected,
       codeword_errors, log_byte)``
     - Seal or decode one 2048-bit flit. ``jy_fec_decode`` returns 0 for a
       clean, 1 for a corrected and 2 for an uncorrectable flit, and gives the
       codewords with syndromes and the byte that FEC_LOG would show.
   * - ``jy_hlink_loopback(seed)``
     - Two host-end link layers in the mode over a 48-cycle wire for 60,000
       cycles, with random traffic both ways, one bad byte in about 5% of
       beats and two bad bytes of one codeword in about 1%, five retrains and
       one end quiet a third of the time. Every message must arrive once and
       in order, and each end must have corrected, retried, replayed and
       finished a flit early.
   * - ``jy_hend_pair(seed, scenario)``
     - Two whole host ends, PHY and link layer, trained over 18 lanes with a
       40-cycle wire, up to 6 cycles of skew and the sideband. Scenario 0
       enables the mode at both ends and sends bursts of up to 25 bits on one
       lane at x16, a retrain in traffic, and more bursts at x8 after three
       lanes die. Every burst must be corrected with no CRC error, and the
       mode must be chosen once. Scenario 1 enables it at one end only, and the
       link must come up and stay in the 528-bit mode.

.. list-table:: Results of ``tb_fec_model``, seed 1
   :header-rows: 1
   :widths: 60 40

   * - Measurement
     - Result
   * - Flits sealed by the model and the package that differ
     - 0 of 300
   * - Self-check failures
     - 0
   * - Loopback messages delivered, each way
     - 13,959 and 10,547, flits corrected 1,980 and 1,947,
       uncorrectable 450 and 470
   * - Paired ends with the mode at both, messages each way
     - 52,982 and 52,719, 536 flits corrected, no CRC error, x8 after the
       lanes died
   * - Paired ends with the mode at one end
     - 528-bit mode, 713 CRC errors retried

The host end has not yet run in the mode against the device, because the RTL
does not have the mode yet. With both options unset, c2c_mix, c2c_latency,
c2c_replay_skew, c2c_retrain, c2c_degrade, c2c_bw_read, c2c_ll_reset and
c2c_sb_frame_bits give the same logs as before the mode was added, apart from
one note per training on the mode chosen.

Checks
------

Every check fails the test with ``$error``, and every test ends with the
model's final check that nothing is left outstanding.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Check
     - How
   * - Memory requests
     - Each ``MEM_RD`` must produce one AR with its tag as ID and its line
       address, and each write one AW and one W with the expected strobes,
       the data under them and the poison in AWUSER and WUSER. AW and W are
       paired in handshake order. AR and AW of different tags may come in any
       order.
   * - Memory completions
     - Each R must return to the host as ``RD_DATA`` with the same tag and
       data, poisoned exactly when the response was SLVERR. Each B must
       return as ``CMP``, with the error flag exactly when the response was
       SLVERR, and each ``MEM_INV`` as ``CMP_INV``. Completions of different
       tags may arrive in any order. The host also compares read data with
       the data it wrote.
   * - Cache requests
     - Each request accepted on REQ must reach the host in order with its
       opcode and address. Each read must complete with one ``CK_READ`` with
       the state and data that the host sent, and CompAck must reach the
       host only after the cache accepted the completion. Each eviction must
       end with exactly one ``CK_EVICT``, after ``CK_PULL`` and the cache's
       data when the host pulls the data, and without ``CK_PULL`` when a
       snoop response gave the line away, in which case the write-back is
       bogus.
   * - Snoops
     - Each snoop must reach the cache in order, with its tag, opcode and
       line. Each snoop response and its data must reach the host in order
       and unchanged.
   * - Flits
     - Every flit at either transmitter must carry the right CRC, or the
       Retry CRC for a Retry flit, and follow every slot format and
       data-owed rule. No protocol flit precedes INIT.Param, and LLCRD and
       INIT.Param go out only where no data is owed.
   * - Host end receive side
     - The C host end's link layer checks every device flit, as the link
       layer section above describes. With the model's ordered expectations,
       every message must arrive once and in order within its class across
       replays and retrains.
   * - Training
     - The C host end checks the device's sideband frames (framing, CRC, and
       every state passed in order with a whole frame sent in it) and the
       training words on its lanes. When the device restarts and the host
       end restarts after it, the frames that the host end sent before its
       own restart are stale to the device. The device may leave HELLO on
       them, but it must not leave LOCK before a LOCK frame that the host end
       sent after its restart can have reached it.
   * - Lanes-good reports
     - The testbench gives the C host end the transmit lanes that are dead
       in each direction (model settings ``lanes_dead_to_far`` and
       ``lanes_dead_to_dev``), at the start and whenever a lane dies. A host
       transmit lane that reaches a disabled device receive lane counts as
       dead toward the device. In every training the host end's own report
       must hold exactly its live receive lanes, and the report that the
       device sends over the sideband exactly the host end's live transmit
       lanes. The check is off in tests with bit errors on the lanes
       (``+error_ppm`` and the ``outage`` event) unless the test gives
       ``+check_reports``, because the Word alignment section does not say
       whether a bit error in a lock word ends the alignment.
   * - Lane registers
     - With ``+check_lanes`` the testbench works out, from the dead,
       disabled and reversed lanes it set, what the device must show once
       its link is up: TRAIN_CTRL with the lanes disabled, LINK_STATUS with
       LINK_UP, LL_ACTIVE, TRAIN_STATE ACTIVE and WIDTH_X8 set when either
       direction has fewer than 16 live lanes, LANE_STATUS and LANE_GOOD by
       device receive lane, and LANE_MAP0 to LANE_MAP2 with logical lane
       ``n`` on the receive lane that carries the ``n``-th live host
       transmit lane, 31 for the logical lanes above the width, and the
       unused bits at 0. It also checks that the host end's transmit lane
       select (``phy.tx_select_P``) gives each live lane the logical lane
       that LANE_MAP maps back to it, and that CNT_REPAIR and CNT_DEGRADE
       equal the host end's counts of the same trainings. The flit monitors
       read each transmitter's lane select from the deskew markers it sends
       before its start of data, and the testbench compares the host end's
       with the rule and with LANE_MAP. Against the host-role RTL it also
       compares the device's select with the far end's own receive map,
       good receive lanes and width on its ``phy_status_o`` port.
   * - Home agent
     - The host agent never sends a snoop of a line whose GO still waits for
       its CompAck or write-back data, and never sends a GO for a line while
       a snoop of that line waits for its response. Both rules are checked
       as each message leaves the host agent, with either far end.
   * - Credits
     - Counted from the decoded flits of one link-layer session: neither end
       sends more messages of a class than the other end has returned
       credits, and neither end returns more credits than it received
       messages plus its advertised credits. The host end's transmit
       counters and the device's TX_CRD register never exceed the credits
       advertised to them.
   * - Replay buffer
     - Retryable flits sent minus acknowledgments returned by the far end
       never exceed the wrap value W.
   * - Handshakes
     - Valid held and payload stable until ready on AR, AW, W, SNP, CMP and
       the host end's receive ports. No unknown control output after reset.
       AR and AW are one aligned 64-byte beat, W has WLAST, and no AXI ID is
       issued while it is outstanding.
   * - Cache obligations
     - The cache model flags a completion without a pending request, a read
       granted in state M, and a ``CK_PULL`` for a line that a snoop
       response gave away. The build without cache channels must never
       present a snoop or completion.
   * - Resets and registers
     - Outputs hold their reset values during ``por_rst_ni``. BUILD_CONFIG,
       LL_CAP, RX_CRD_CTRL, ACK_TIMER, DEFEATURE and ERR_STATUS read their
       reset values, and offsets without a register are refused. LINK_STATUS
       shows the link up, and at the end ERR_STATUS, PROTO_STATUS,
       CORR_STATUS and INIT_State hold what the test expects.
   * - Link errors
     - An uncorrectable event at the host end fails the test, and so does a
       fresh device link layer, except after a reset of the device.
   * - Rewritten messages
     - For a planned message fault the model applies the rules of
       :ref:`values-from-far-end` to the message as rewritten. Where the
       flit must be refused, every message of that flit, every message still
       owed chunks, and every later message of the host end up to its next
       INIT.Param loses its expectations, so an AR, AW, snoop or completion
       without ``err`` that one of them causes fails the test. Where a
       memory opcode is left to the tracker, the request ends at the host
       without a completion and with memory unchanged.

Across a link down the model drops what was in flight. Requests that the
device had already taken may still reach AXI and the cache, and completions
with ``err`` set are accepted, but nothing from the old session may reach the
host after the link is up again.

Tests
-----

Every test is one line of ``dv/tests/tests.txt`` with a fixed seed.

.. list-table::
   :header-rows: 1
   :widths: 20 46 34

   * - Test
     - What it checks
     - Covers
   * - ``c2c_mem_basic``
     - Directed full, 32-byte and partial writes read back, two halves
       merged into one line, ``MEM_INV``, and back-to-back requests of every
       kind (``mem_basic``)
     - Memory path end to end
   * - ``c2c_mem_errors``
     - Poisoned writes, SLVERR on reads and writes among good traffic
       (``mem_errors``)
     - Poison and SLVERR rules
   * - ``c2c_mem_random``
     - 2,000 random memory requests with AXI stalls on every channel, lane
       skew up to 3 cycles and random bit offsets
     - Memory path under backpressure
   * - ``c2c_mem_slverr``
     - Random requests with one response in ten SLVERR, many poisoned
       writes, in-order AXI completion
     - Poison and SLVERR rules
   * - ``c2c_cache_random``
     - 2,000 cache requests with snoops and stalled snoop ready
     - Cache requests, evictions, snoops
   * - ``c2c_cache_conflict``
     - Cache requests and snoops over four lines, so snoops meet pending
       reads and evictions
     - Snoop-conflict rule, DR7
   * - ``c2c_mix``
     - All five classes in both directions with random backpressure, full
       skew and bit offsets
     - Invariants, DR5 (mixed Sz and BE)
   * - ``c2c_mix_reversed``
     - As ``c2c_mix`` with the lanes reversed, and the lane registers
       checked
     - Lane reversal
   * - ``c2c_pack_reads``
     - Stream of reads against a stalling AR channel, so the host's credits
       run out and return in batches, and flits carry four reads
     - DR1
   * - ``c2c_pack_write32``
     - Stream of 32-byte writes, so flits complete two writes
     - DR1
   * - ``c2c_alldata``
     - Stream of full writes with and without byte enables, so all-data
       flits recur
     - DR5
   * - ``c2c_nocache``
     - ``c2c_mix`` traffic in the build with ``CACHE_EN`` at 0
     - Omitted cache classes
   * - ``c2c_nospare``
     - ``c2c_mix`` traffic in the build with ``SPARE_LANES`` at 0
     - Omitted spare lanes
   * - ``c2c_latency``
     - Reads spaced out on an idle link, without skew. Transmit latency
       from the R handshake to the first lane word of the flit that carries
       the read data, and receive latency from the last lane word of the
       flit that carries ``MEM_RD`` to the AR
     - Idle transmit target (5 cycles), receive target (6 cycles)
   * - ``c2c_latency_skew``
     - As ``c2c_latency`` at 6 cycles of skew
     - Receive target plus the deskew
   * - ``c2c_bw_read``
     - 6,000 reads of 64-byte lines from a memory with 80 cycles (200 ns) of
       latency, host credits at their defaults, 6 cycles of skew. Read data
       per cycle at the host over the middle 80 % of the stream
     - Read bandwidth target, DR11
   * - ``c2c_replay``, ``c2c_replay_skew``
     - Eight single bit errors in mixed traffic, alternating in direction,
       at different gearbox phases, without skew and at 6 cycles of skew.
       Replay latency from the corrupted flit's last lane word to the
       replayed flit's last lane word, both where they reach the receiver
     - Replay target (round trip plus 20 cycles), DR12
   * - ``c2c_bit_errors``
     - Mixed traffic with random bit errors in both directions
     - Delivery once and in order across replays
   * - ``c2c_dead_lane``, ``c2c_degrade``
     - One lane dead from the start (repaired with a spare), and three dead
       (degraded to x8), with the lane registers checked
     - Repair, degrade
   * - ``c2c_lane_kill``, ``c2c_nospare_kill``
     - A lane dies in mid-traffic, in the default build and without spares,
       with the lane registers checked
     - Retrain with repair or degrade, no message lost
   * - ``c2c_lock_drop``, ``c2c_retrain``
     - A lane loses lock for 20 cycles (lane registers checked), and
       software requests a retrain
     - Retrain with the link layer kept
   * - ``c2c_lane_regs_bringup``
     - Mixed traffic with full skew and bit offsets and every lane alive.
       The lane registers must show x16 on lanes 0 to 15 with both spares
       good and unused
     - Lane registers after bring-up
   * - ``c2c_lane_regs_repair``
     - Lane 2 dead from the start, then lane 9 dies in mid-traffic, so
       both spares end up in use
     - Lane registers after two repairs
   * - ``c2c_lane_regs_degrade``
     - Lanes 1 and 2 dead from the start (x16 on both spares), then lane 9
       dies, so the link drops to x8
     - Lane registers after a degrade from x16
   * - ``c2c_lane_regs_x8``
     - Lanes 3 to 5 dead from the start, so training ends at x8
     - Lane registers at x8 after reset
   * - ``c2c_lane_regs_reversed``
     - Reversed lanes with full skew and bit offsets, so the spares arrive
       on device receive lanes 0 and 1
     - Lane map under reversal
   * - ``c2c_lane_regs_reversed_repair``
     - Reversed lanes with lane 0 dead from the start, then lane 12 dies
     - Lane map under reversal and repair
   * - ``c2c_lane_regs_reversed_x8``
     - Reversed lanes with lanes 4, 5 and 17 dead, so training ends at x8
     - Lane map under reversal at x8
   * - ``c2c_lane_regs_one_way``
     - Host transmit lanes 4 and 5 dead toward the device, device transmit
       lanes 8 and 17 dead toward the host end, so the two reports differ
     - Reports and maps of each direction
   * - ``c2c_lane_regs_nospare``
     - Build without spares, lane 0 dies in mid-traffic, so the link drops
       to x8
     - Lane registers without spares
   * - ``c2c_lane_regs_disable``
     - Reversed lanes with device receive lanes 4 and 17 disabled through
       TRAIN_CTRL before the first judgment, so host transmit lanes 13 and
       0 are left out and both spares are used
     - LANE_DISABLE, lane registers
   * - ``c2c_host_reinit``
     - Every bit in both directions is corrupted for 7,000 cycles, so the
       host end's retry reaches its limit and asks its PHY to retrain
       (``+expect_host_reinit=1``)
     - Retrain started by the host end, link layer kept, no message lost
   * - ``c2c_first_access``
     - The APB read that completes at the first rising edge after the
       functional reset ends
     - Access in the first cycle after reset
   * - ``c2c_reset_rst``, ``c2c_reset_por``
     - ``rst_ni`` alone, then ``por_rst_ni`` alone, in mid-traffic, with an
       APB read in the first cycle after each, and traffic afterwards
     - DR8, DR9
   * - ``c2c_reset_far``
     - The host end alone reset in mid-traffic. The device must log
       ``UE_FAR_RESET`` and restart by itself
     - DR9
   * - ``c2c_rst_after_init``
     - ``rst_ni`` held low for 6 cycles 300 cycles after the device's
       INIT.Param at bring-up, before a whole sideband frame has shown its
       fresh flag fallen (``+reset_after_init``). The host end must see the
       flag at 0 and then 1, clear its link layer, and the link must come
       back by itself within its bound. Traffic follows
     - Fresh link layer after a reset
   * - ``c2c_host_reset_after_init``, ``c2c_far_rtl_host_reset_after_init``
     - The far end reset as a whole 50 cycles after its own INIT.Param at
       bring-up, the C host end and the host-role RTL. The device must see
       the fresh flag at 0 and then 1, log ``UE_FAR_RESET``, clear its
       session and come back within the bound
     - Fresh link layer after a reset
   * - ``c2c_rst_fresh_sb_error_f2``, ``c2c_rst_fresh_sb_error_f23``,
       ``c2c_rst_fresh_sb_error_f34``
     - ``rst_ni`` held low for 6 cycles 150 cycles into the first sideband
       frame that the device starts after its INIT.Param
       (``+reset_into_frame``), so the host end misses the first frame
       after the reset, and bit errors on the fresh flag of frame 2, of
       frames 2 and 3, and of frames 3 and 4 after the reset. The host end
       must take a frame with the flag at 0, clear its link layer, and the
       link must come back within its bound
     - Fresh link layer after a reset, with one sideband error
   * - ``c2c_host_reset_fresh_sb_error``,
       ``c2c_host_reset_fresh_sb_error_f23``
     - The same for a reset of the host end, with errors on its frame 2 and
       its frames 2 and 3. The device must log ``UE_FAR_RESET`` and come
       back
     - Fresh link layer after a reset, with one sideband error
   * - ``c2c_ll_reset_fresh_sb_error_b``, ``c2c_ll_reset_fresh_sb_error_bc``,
       ``c2c_ll_reset_fresh_sb_error_ef``
     - LL_Reset written at once after the device's INIT.Param
       (``+reset_after_init=0``), about 50 cycles into the sideband frame in
       which the fresh flag fell, and bit errors on the fresh flag of frame
       B (the next frame), of B and C, and of E and F, the first two frames
       that may carry the flag at 1 again. The host end must see the rise,
       clear its link layer, and the link must come back
     - Fresh link layer after LL_Reset, with one sideband error
   * - ``c2c_host_ll_reset_fresh_sb_error``,
       ``c2c_host_ll_reset_fresh_sb_error_bc``,
       ``c2c_host_ll_reset_fresh_sb_error_ef``
     - The host end's link layer reset 20 cycles after its INIT.Param
       (``+host_faults=init.1.reset=20``), with the same errors on its
       frames. The device must log ``UE_FAR_RESET`` and come back
     - Fresh link layer after LL_Reset, with one sideband error
   * - ``c2c_ll_reset_at_init_w300`` to ``c2c_ll_reset_at_init_w800`` (nine
       tests), ``c2c256_ll_reset_at_init_w300``, ``_w433``, ``_w566``,
       ``_w700``
     - LL_Reset in the cycle in which the device sends INIT.Param
       (``+event=stall_at_init``), 300 to 800 cycles after the far end's
       INIT.Param arrived, in the 256-byte mode in the cycle of the last
       beat of its flit. The host end must see a fall and a rise of the flag,
       clear its link layer, and the link must come back
     - Fresh link layer after LL_Reset at INIT.Param
   * - ``c2c256_ll_reset_at_init_clear0``, ``_clear3``, ``_clear4``
     - LL_Reset 0, 3 and 4 cycles after the release of LL_Init_Stall in the
       256-byte mode, so the INIT.Param flit is cut and never sent whole
     - LL_Reset before INIT.Param
   * - ``c2c256_ll_reset_before_init_h500`` to ``_h8500`` (five tests),
       ``c2c256_ll_reset_before_init_clear5``,
       ``c2c_ll_reset_before_init_h500``, ``c2c_ll_reset_before_init_h8500``
     - LL_Reset after the far end's INIT.Param arrived and before the device
       sent its own, with LL_Init_Stall kept and released 500 to 8,500
       cycles later (``+event=stall_before_init``), or LL_Reset 5 cycles
       after the release. The far end keeps its session, the device must ask
       for its INIT.Param again with Retry.Req, and the link must come back
       with no uncorrectable error
     - LL_Reset before INIT.Param
   * - ``c2c_ll_reset_in_training_s6_o0``, ``_s6_o50``, ``_s6_o100``,
       ``_s5_o0``, ``_s5_o100``, ``_s4_o0``, ``_s3_o50``, and
       ``c2c256_ll_reset_in_training_s6_o0``, ``_s6_o100``, ``_s5_o50``,
       ``_s4_o0``
     - LL_Reset 0 to 100 cycles after TRAIN_STATE read DESKEWED, DESKEW,
       MAP or REPORT in a retrain (``+event=train_ll_reset``). Training must
       start again from HELLO, the host end must clear its link layer on the
       rise, and the link must come back with no uncorrectable error at the
       device
     - LL_Reset while the lanes train
   * - ``c2c_ll_reset_in_training_mode``,
       ``c2c256_ll_reset_in_training_mode``
     - As above in DESKEWED and DESKEW with FLIT256_EN flipped at both ends
       before the LL_Reset. The link must come back in the new mode
     - LL_Reset while the lanes train, mode change
   * - ``c2c_far_rtl_host_ll_reset_at_init``,
       ``c2c_far_rtl_host_ll_reset_in_training``
     - LL_Reset at the far RTL end in the cycle in which it sends INIT.Param,
       and in DESKEWED of a retrain. The device must log ``UE_FAR_RESET`` and
       come back
     - LL_Reset in the host role
   * - ``c2c_host_ll_reset_at_init``, ``c2c256_host_ll_reset_at_init``,
       ``c2c256_host_ll_reset_at_init_last``
     - LL_Reset of the C host end in the tick in which it sends INIT.Param
       (``+host_faults=init.1.llreset=0``), at beat 3 of the flit in the
       last test. The device must see a fall and a rise, log
       ``UE_FAR_RESET`` and come back
     - LL_Reset in the host role
   * - ``c2c_host_ll_reset_before_init``, ``c2c256_host_ll_reset_before_init``
       and their ``_short`` forms
     - LL_Reset of the C host end 400 cycles after its INIT.Param became due,
       with INIT.Param held 9,000 cycles (3,000 in the ``_short`` forms, so
       the hold ends during the retrain). The host end must ask for the
       device's INIT.Param again, and neither end may log an uncorrectable
       error
     - LL_Reset in the host role
   * - ``c2c_host_ll_reset_in_training``, ``c2c256_host_ll_reset_in_training``,
       ``c2c256_host_ll_reset_in_deskew``
     - LL_Reset of the C host end 600 cycles into DESKEWED (300 into DESKEW)
       of a retrain that the device or the host end started. The device must
       log ``UE_FAR_RESET`` and come back
     - LL_Reset in the host role
   * - ``c2c_ll_reset``
     - LL_Reset in mid-traffic with reads and snoops outstanding
     - DR9, DR10
   * - ``c2c_ll_reset_seed2``, ``c2c_ll_reset_seed3``
     - As ``c2c_ll_reset`` on two more seeds
     - DR9, DR10
   * - ``c2c_init_corrupt``
     - The first INIT.Param of each end is corrupted and must be replayed
       before any protocol flit
     - Corrupted INIT.Param
   * - ``c2c_ack_crc``
     - A host flit is corrupted, then the Retry.Ack that answers the device
       is corrupted. The device must time out, ask again and take the
       second Retry.Ack (CORR_STATUS shows CRC error, Retry.Req sent and
       timeout)
     - CRC error on a Retry.Ack, DR4
   * - ``c2c_frame_last``
     - The Retry.Frame just before the Retry.Ack is corrupted, so the
       Retry.Ack must be ignored and the device must time out and retry
     - DR4
   * - ``c2c_frame_wait``
     - The second Retry.Frame before the Retry.Ack is corrupted while the
       device waits. The error must be ignored, with no timeout
     - DR4
   * - ``c2c_late_ack``
     - With a 270-cycle wire every Retry.Ack arrives after the 512-cycle
       timeout, so a second Retry.Req goes out, the first Retry.Ack is
       taken late and the second reaches a receiver already back in the
       normal state
     - Late Retry.Ack, DR4
   * - ``c2c_wrap_ack``
     - With 64 replay entries, the first device flit of the third sequence
       lap is corrupted, and so is the first host LLCRD at the Ack Force
       Threshold that acknowledges the device's sequence number W. The host
       offers no message while it receives the last 20 and the first 16
       flits of a lap (at most 600 cycles a lap), until two such LLCRDs
       have been sent, so that it acknowledges the wrap by LLCRD
     - Sequence wrap as the Ack Force Threshold fires
   * - ``c2c_replay_lane_die``
     - A host flit is corrupted, and a lane dies in both directions at the
       eighth replayed flit. The link must retrain with the spare and
       finish the replay, and the lane registers must show the spare in use
     - Lane dying mid-replay
   * - ``c2c_nocache_credits``
     - Device without the cache classes against a host end that advertises
       and returns cache credits. The device's TX_CRD must never show them,
       and no protocol error may be logged
     - Credits for an omitted class
   * - ``c2c_llrb64_twoway``
     - Reads and full writes, spread evenly, at full rate with 64 replay
       entries at both ends and slow acknowledgments (ACK_TIMER 0x10030),
       until both buffers are within 4 entries of their limit at the same
       time
     - DR2
   * - ``c2c_llrb64_lost_req``
     - With 64 replay entries, a host flit sent with the host buffer
       within 4 entries of its limit is corrupted and the device's
       Retry.Req is lost. The device must time out and recover
     - DR3
   * - ``c2c_llrb64_lost_host_req``
     - The same case the other way round. A device flit sent with the
       device buffer within 4 entries of its limit is corrupted and the host
       end's Retry.Req is lost, so the device must take the second Retry.Req
       and replay from its nearly full buffer
     - DR3
   * - ``c2c_replay_sweep``
     - 70 single bit errors at least 304 cycles apart at 6 cycles of skew,
       alternating in direction. Each one is placed on a gearbox phase of
       its direction from which no replay has been timed yet, so each
       direction sees bit errors at all 33 phases. Every replay is timed
       against the round trip plus 20 cycles
     - DR12
   * - ``c2c_layout_held_evict``
     - Layout build with 40 host lines, the host's Cache Req port stalled
       95 % of the time and many snoops, so the 32 tracker entries fill.
       With every entry busy the cache writes a line it holds in E or M and
       offers its DirtyEvict, and the host holds back its completions and
       Cache Req receipt for four wire delays plus 100 cycles, then snoops
       the line of the DirtyEvict held on REQ. The snoop must take the line,
       and the write-back of such a line must be bogus
     - DR7
   * - ``c2c_error_ll_reset``
     - A malformed flit takes the link down with reads (200-cycle memory)
       and snoops (cache stalling SNP) outstanding, then LL_Reset after 300
       cycles. ERR_STATUS must keep the malformed flit, the cache must be
       flushed before the link comes up, and traffic must resume
     - DR10, SR2
   * - ``c2c_ll_reset_flush``
     - LL_Reset in mid-traffic with reads and snoops outstanding. The cache
       must be flushed before the link comes up, and no read granted before
       the flush may complete without an error after it
     - SR2
   * - ``c2c_drain_busy_error``
     - Traffic, then the host's next LLCRD carries control type 5
       (``UE_UNKNOWN_CTL``) while the cache holds ``cache_flush_ack_i`` low
       (``+drain_check``). LINK_STATUS.DRAIN_BUSY must read 1 while the
       flush waits and 0 once it is acknowledged, then LL_Reset brings the
       link back
     - Drain status after an error
   * - ``c2c_drain_busy_ll_reset``
     - The same drain status check after LL_Reset is written in mid-traffic
     - Drain status after LL_Reset
   * - ``c2c_layout_index_reuse``
     - Layout build with the host advertising 2 Cache Data credits, so
       write-backs wait while their tracker index is taken for another
       line. The host matches write-back data by completion ID
     - SR1
   * - ``c2c_llrb64_outage``
     - 1,500 cycles of bit errors on 30 % of the cycles in both directions,
       with 64 replay entries and a device that frees Mem Req_Rsp entries
       slowly, so it sends credit-only LLCRDs during the outage
     - SR3
   * - ``c2c_error_rst``
     - A malformed flit is logged amid random bit errors, and ``rst_ni``
       falls as the error interrupt rises. ERR_STATUS must show the
       malformed flit in the first cycle after the reset and at the end
     - SR5
   * - ``c2c_reset_rst_errors``
     - ``rst_ni`` in mid-traffic amid random bit errors. No uncorrectable
       error may be logged
     - SR5, DR8
   * - ``c2c_far_rtl_mix``, ``c2c_far_rtl_replay``, ``c2c_far_rtl_retrain``
     - Shorter forms of ``c2c_mix``, ``c2c_replay`` (two single bit errors,
       each replay timed) and ``c2c_retrain``, with 1,500 memory and 600
       cache requests, against the host-role RTL instance (``tb_far_rtl.f``)
     - Back-to-back path, replay and retrain between two RTL ends
   * - ``c2c_train_sequence``, ``c2c_train_sequence_retrain``
     - The directed steps of ``c2c_mem_basic`` on another seed, and mixed
       traffic with a retrain. The host end checks that the device announces
       every training state in a whole sideband frame, at start and on the
       retrain
     - Training sequence
   * - ``c2c_reset_rst_cache``, ``c2c_reset_por_cache``
     - ``rst_ni`` alone, then ``por_rst_ni`` alone, in mid-traffic, with a
       cache read presented in the cache's first cycle out of each reset. It
       is accepted at the first rising edge after the functional reset ends
       and completed with ``err``
     - DR8, access in the first cycle after each reset
   * - ``c2c_wire_full_ack``
     - After 2,000 cycles of traffic the lane monitor sets the Full_Ack of
       the next host LLCRD to 255 and keeps its CRC good. The device must log
       ``UE_ACK_RANGE`` with that Full_Ack in ERR_INFO and leave the active
       state with the received values of LL_CAP cleared, and traffic must
       resume after LL_Reset
     - Acknowledgment beyond the unacknowledged flits
   * - ``c2c_wire_ak``
     - LL_Reset in mid-traffic, then the monitor sets Ak in the first host
       protocol flit of the new session, while the device has fewer than 8
       flits unacknowledged. Checked as ``c2c_wire_full_ack``
     - Acknowledgment beyond the unacknowledged flits
   * - ``c2c_wire_echo``
     - LL_Reset in mid-traffic, then the fifth host protocol flit of the new
       session is corrupted and the monitor sets the Echo_Eseq of the host's
       Retry.Ack to 200, further back than the flits the device has accepted.
       The device must log ``UE_RETRY_ACK`` with the received values of
       LL_CAP cleared
     - Retry.Ack out of range
   * - ``c2c_wire_free_buf``
     - A host flit is corrupted in mid-traffic and the monitor sets the
       Num_Free_Buf of the host's Retry.Ack to 255. Checked as
       ``c2c_wire_echo``
     - Retry.Ack out of range
   * - ``c2c_wire_wrap``
     - LL_Reset in mid-traffic, then the monitor sets the wrap value of the
       host's new INIT.Param to 9. The device must log ``UE_WRAP_VALUE`` and
       show no received wrap value in LL_CAP
     - INIT.Param wrap value
   * - ``c2c_ll_cap_clear``
     - One replay asked by each end, then LL_Reset (``+ll_cap_check``).
       LL_CAP must show version 1, the host end's wrap value and the
       Retry.Ack fields before, the reset values once the link layer is
       cleared, and the new INIT.Param's values with the Retry fields 0 in
       the next session
     - LL_CAP follows the link layer
   * - ``c2c_ll_cap_far_restart``
     - As ``c2c_ll_cap_clear`` with the host end reset in place of
       LL_Reset, so the device's link layer is cleared by the fresh far end
     - LL_CAP follows the link layer
   * - ``c2c_wire_retry_plain_crc``
     - The host's next LLCRD is rewritten into a Retry.Idle control slot with
       the plain CRC kept. The device must log ``UE_MALFORMED`` with the
       slot's low word (``0x00000011``) in ERR_INFO
     - Retry type with the plain CRC
   * - ``c2c_wire_opcode_cache_req``, ``c2c_wire_opcode_cache_rsp``,
       ``c2c_wire_opcode_cache_data``
     - 300 cycles after link up the monitor sets the opcode of the first
       snoop, GO or Cache Data message of the next host flit that carries
       one to 5, 9 or 3, with the CRC kept good. The device must log
       ``UE_MSG_FIELD`` with the rewritten message in ERR_INFO, and no
       message of that flit or after it may reach AXI or the cache port.
       Traffic resumes after LL_Reset
     - Unassigned cache opcodes
   * - ``c2c_wire_opcode_mem_req``, ``c2c_wire_opcode_mem_data``
     - The monitor sets the opcode of the first Mem Req_Rsp or Mem Data
       message of the 20th host flit that carries one to 9 or 6. The memory
       tracker must drop it with no AXI transfer and set
       MEM_UNKNOWN_OPCODE, and the link must stay up
     - Unassigned memory opcodes
   * - ``c2c_wire_field_mem_req_id``, ``c2c_wire_field_cache_rsp_addr``,
       ``c2c_wire_field_mem_data_flag``
     - As ``c2c_wire_opcode_cache_req``, with the unused ``id`` of a
       Mem Req_Rsp message set to 90, address bits 6 to 0 of a GO set to 5,
       and the ``flag`` of a Mem Data message set in a flit whose ``sz`` is
       1 (no 32-byte writes in the traffic)
     - Unused fields that must be zero
   * - ``c2c_wire_be_mem_wr``, ``c2c_wire_be_mem_wr_ptl``
     - As ``c2c_wire_opcode_cache_req``, with the opcode of the first
       ``MEM_WR_PTL`` of the next host flit that carries one set to
       ``MEM_WR``, so that ``be`` stays 1, and the opcode of the first
       ``MEM_WR`` of the second host flit that carries one set to
       ``MEM_WR_PTL`` in a flit whose ``be`` is 0. The write's AXI write is
       withdrawn from the model as the flit is sent, so an AW of its tag
       fails the test
     - Write opcode against the flit's ``be``
   * - ``c2c_wire_echo_span``
     - After 3,000 cycles of traffic, with no retry in the session, a device
       flit is corrupted and the monitor turns the host end's Retry.Req into
       a Retry.Ack whose discard count is 100. More than 300 host flits have
       passed since link up and the device has sent no Retry.Req, so the
       device must log ``UE_RETRY_ACK`` with the Retry.Ack's fields and its
       Eseq in ERR_INFO
     - Retry.Ack after the span saturates
   * - ``c2c_far_rtl_lanes_bringup``, ``c2c_far_rtl_lanes_repair``,
       ``c2c_far_rtl_lanes_degrade``
     - As ``c2c_lane_regs_reversed``, ``c2c_lane_regs_repair`` and
       ``c2c_lane_regs_degrade`` against the host-role RTL. The device's
       LANE_MAP must carry each logical lane from the far end's transmit lane
       that its deskew markers name, and the far end's receive map must do
       the same for the device's lanes
     - Lane maps between two RTL ends
   * - ``c2c_reports_bit_errors``, ``c2c_reports_reset_errors``,
       ``c2c_reports_retrain_errors``
     - ``c2c_bit_errors`` with the lane registers read, and
       ``c2c_reset_rst_errors``, with both lanes-good reports checked
       (``+check_reports``), and on seed 302 a retrain 1,000 cycles after
       link up with a bit error on one cycle in ten
     - Lane judgment through wire errors
   * - ``c2c_sb_train``
     - One sideband bit error in a frame of each training state from
       HELLO to DESKEWED on each wire during bring-up, on message bits,
       separators, the start and stop bits and idle bits. Training must
       complete without a restart within its bound, and traffic follows
     - Sideband errors in training
   * - ``c2c_sb_burst``
     - Six host frames in a row lost from the host's first LOCK frame, and
       ten device frames in a row from the device's first DESKEWED frame,
       while the host waits for them. Training must complete without a
       restart within its bound
     - Sideband error bursts in training
   * - ``c2c_sb_retry``
     - Fourteen device frames in a row lost from the device's first
       DESKEWED frame, so the device times out in ACTIVE. Training must
       restart exactly once and complete within its bound
     - Training retry after lost frames
   * - ``c2c_sb_traffic``
     - During mixed traffic, one bit error on every frame bit in turn on
       each wire (61 frames each), then eight frames in a row on each wire.
       The link must stay up with no retrain, and every message arrives
       once
     - Sideband errors while active
   * - ``c2c_sb_frame_bits``
     - During mixed traffic, eight frames in a row on each wire with one bit
       error each, stepping over the separators, the marks, the second start
       bit, the stop bit and idle bits, then four stop bits in a row on each
       wire. The link must stay up with no retrain
     - Sideband framing checks
   * - ``c2c_align_errors``, ``c2c_align_errors_s303`` to
       ``c2c_align_errors_s306``
     - Mixed traffic at ``+error_ppm=100000`` with a retrain 1,000 cycles
       after link up, on seed 302 and four more. Both lanes-good reports must
       hold every lane at each training, and the lane registers must show
       x16 with every lane good, CNT_REPAIR and CNT_DEGRADE at 0 and neither
       REPAIR nor DEGRADE in CORR_STATUS
     - Lane alignment through wire errors
   * - ``c2c_outage_reports``
     - The outage of ``c2c_host_reinit`` (7,000 cycles of a bit error in
       every cycle), with both lanes-good reports and the lane registers
       checked at every training
     - Lane judgment through an outage
   * - ``c2c_train_stale``
     - A retrain requested at the device, after which the host end sends
       two more frames in ACTIVE before its HELLO frames. The device must not
       leave LOCK on them
     - Stale frames (second rule of the training sequence)
   * - ``c2c_train_far_late``
     - The host end is held in reset for 25,000 cycles, past the HELLO time
       limit. Half a limit after the device's first restart, CNT_TRAIN_RESTART
       must read 1, LINK_STATUS must show HELLO in TRAIN_STATE and
       TIMEOUT_STATE and CORR_STATUS must show TRAIN_RESTART. The link must
       then come up with no register write
     - HELLO time limit, late far end
   * - ``c2c_train_far_absent``
     - The host end is held in reset for 56,000 cycles. After each of the
       device's first three restarts CNT_TRAIN_RESTART must have counted it,
       TRAIN_FAILED must stay clear, and IRQ_ENABLE.CORR must raise
       ``irq_o``, which falls when CORR_STATUS is cleared. The link comes up
       after the release
     - Far end not running, no hang, interrupt and APB access
   * - ``c2c_train_cut``
     - Every lane of both directions is cut for 500 cycles during the first
       training. The link must come up at x16 with both lanes-good reports
       and the lane registers right
     - Training through a lane outage

Latencies are measured in cycles between the rising edges that sample the two
events. The receive latency of each read is checked against 6 cycles plus the
deskew of the lane that carries the flit's last word. Read bandwidth is
reported in lines per cycle and in GB/s at 400 MHz.

256-byte flit tests
~~~~~~~~~~~~~~~~~~~

The tests named ``c2c256_*`` run with ``+flit256=1`` unless the table says
otherwise, so both ends enable the mode and the link comes up with 256-byte
flits. Every flit monitor check holds in the mode as well: the CRC-64 and the
check bytes of every flit, the slot formats and owed chunks, credits, the
replay bound, and at most four messages of one class and two completed data
messages of one class per beat. A flit that carries no message or chunk must
carry acknowledgments or credits, and the monitor fails it when its replay
buffer had fewer than 2 free entries (4 for credits alone) before it.

A flit that the end of data cuts short is kept by the monitor with the words
it sent. After the next Retry.Ack the flit with its sequence number must repeat
those words, and a cut flit that held a message and is never sent again fails
the test. Note that the lane transmitter fills with Retry.Idle beats where the
link layer offers none, and the one beat sent before the stop in
``c2c256_cut_replay_beat1`` was such a beat. The monitor therefore counts a cut
flit as sent again, INIT.Param or owing chunks only where the flit sent again
proves it. An INIT.Param cut is proved by a Retry.Ack with Wr_Ptr 1 before any
INIT.Param on the lanes.

In a latency test the receive latency of a read runs from the flit's last
lane word at the receiver. A read in beat ``m`` of an error-free flit is
checked against 6 + ``m`` cycles plus the largest lane skew, because the
beats leave the check one per cycle, so the first beat has 6 and the last 9.
Reads in a corrected flit, or behind one before a control flit, are kept
apart, and the worst of them in each beat may exceed the worst error-free
read of the same beat in the same run by at most 2 cycles. A test with
such reads fails when a beat that has them has no error-free read to compare
with. A replay is checked against 2 × (40 + 5 + 9 + skew) + 48 cycles.
Single bit errors are corrected in this mode, so a test that needs a CRC
error places two bad bytes in one codeword, which the FEC cannot correct.

Each burst sweep must place a 25-bit burst at every bit offset of its lane
in a flit (128 at x16, 256 at x8) at one width, and the model prints how
many offsets it covered.

.. list-table::
   :header-rows: 1
   :widths: 28 44 28

   * - Test
     - What it checks
     - Target measured
   * - ``c2c256_mix``, ``c2c256_nocache``, ``c2c256_nospare``
     - ``c2c_mix`` traffic in the mode, in the default build and without
       the cache classes or the spare lanes
     - None
   * - ``c2c256_latency``, ``c2c256_latency_skew``
     - Reads spaced out on an idle link, without skew and at 6 cycles, with
       reads landing in the first and in the last beat
     - Idle message to the lanes (5), first beat (6 plus the deskew), last
       beat (9 plus the deskew)
   * - ``c2c256_latency_corrected``
     - As ``c2c256_latency_skew``, with a single-bit error on 32 far-end
       flits that carry reads, spread over the beats and codewords
     - Corrected flit, at most 2 cycles more than the error-free reads of
       the same beat, no retry
   * - ``c2c256_replay_skew``
     - 32 flits with two bad bytes in one codeword, alternating in
       direction, at 6 cycles of skew, the first bad byte in each beat and
       codeword in turn
     - Replay after one uncorrectable flit, every such flit retried
   * - ``c2c256_bw_read``
     - 64-byte reads from an 80-cycle memory at the host end's default
       credits, 6 cycles of skew
     - Read bandwidth (17.5 GB/s)
   * - ``c2c256_bit_errors``
     - Mixed traffic at ``+error_ppm=300``
     - None
   * - ``c2c256_dead_lane``, ``c2c256_degrade``, ``c2c256_lane_kill``,
       ``c2c256_nospare_kill``, ``c2c256_retrain``
     - Repair, degrade, a lane dying in mid-traffic and a requested
       retrain, with the mode kept
     - None
   * - ``c2c256_reset_rst``, ``c2c256_reset_por``,
       ``c2c256_reset_rst_cache``, ``c2c256_reset_por_cache``,
       ``c2c256_reset_far``, ``c2c256_ll_reset``
     - Each reset alone in mid-traffic with an APB read in the first cycle
       after it (and a cache read after the device's resets), and LL_Reset,
       each coming back up in the mode
     - None
   * - ``c2c256_init_corrupt``, ``c2c256_ack_crc``, ``c2c256_wrap_ack``,
       ``c2c256_replay_lane_die``, ``c2c256_nocache_credits``
     - The corner cases of the 528-bit mode: a corrupted INIT.Param
       replayed, a CRC error on a Retry.Ack, sequence wrap at 63 as the Ack
       Force Threshold fires (a trailer that acknowledges at least 16 flits
       across the wrap), a lane dying mid-replay, and credits returned for
       an omitted class. In ``c2c256_wrap_ack`` the host end's flush timer
       is 256 cycles, because at the default of 32 cycles it always fires
       before 16 flits of 4 cycles each have arrived, so no trailer would
       carry 16 acknowledgments
     - None
   * - ``c2c256_fec_bytes``
     - A single-bit error and then a random byte value on each of the 256
       bytes of a flit, toward each end
     - Every byte position of every codeword corrected, no retry
   * - ``c2c256_fec_bursts_x16``, ``c2c256_fec_bursts_x8``
     - Bursts of 25 bits at each of the 128 (x16) or 256 (x8) bit offsets
       of a lane in a flit, then of 1 to 25 bits, toward each end
     - Every burst corrected, no retry, CNT_CRC at 0
   * - ``c2c256_fec_bursts_planned``
     - Bursts planned on logical and physical lanes, by flit and by cycle,
       a spare lane among them
     - Every burst corrected, no retry
   * - ``c2c256_fec_double``, ``c2c256_fec_trailer``,
       ``c2c256_fec_trailer_double``
     - Two bad bytes in one codeword, one bad byte in the trailer and the
       check bytes, and two bad bytes of one codeword there
     - Uncorrectable patterns caught by the CRC and retried
   * - ``c2c256_retrain_beat0`` to ``c2c256_retrain_beat3``,
       ``c2c256_degrade_beat0`` to ``c2c256_degrade_beat3``
     - A retrain requested, and a lane dying into x8, at each beat of a flit
       in traffic (FR1). In the degrade tests two lanes are dead from the
       start and take both spares, and a third dies 1,000 cycles after link
       up, so the link must degrade
     - None
   * - ``c2c256_cut_replay_beat1`` to ``c2c256_cut_replay_beat3``,
       ``c2c256_cut_init``, ``c2c256_cut_retry_frame``,
       ``c2c256_cut_retry_req``, ``c2c256_cut_retry_ack``,
       ``c2c256_cut_owed_beat2``, ``c2c256_cut_owed_beat3``,
       ``c2c256_cut_replay_degrade``, ``c2c256_cut_owed_degrade``
     - A retrain that stops the device's lanes in a replay, in its
       INIT.Param, in its last Retry.Frame, Retry.Req or Retry.Ack, and in a
       flit that owes chunks in the beats it drops (FR1), and a lane dying
       into x8 in a replay and in a flit that owes chunks. The event waits
       until the flit monitor sees the device replay, send Retry.Frame flits
       or owe chunks, and then for a beat. Each test fails when the lanes do
       not show its kind of cut at its beat, and the owed-chunk tests and
       the replay tests at beats 2 and 3 also when the flit cut is not sent
       again. The beat before the stop in ``c2c256_cut_replay_beat1`` was a
       Retry.Idle beat, so that test checks the stop in a replay and the
       recovery
     - None
   * - ``c2c256_cut_error_beat0`` to ``c2c256_cut_error_beat3``
     - A malformed far-end flit takes the device's link layer into error
       with the interrupt at each beat of the device's flit on the lanes,
       placed by the lane skew, with reads in flight, then LL_Reset. The
       flit in progress must carry no new message in the beats sent after
       the interrupt and no acknowledgment or credit, and no protocol flit
       may begin after the interrupt. At beat 0 the flit begun at the error
       carried nothing and went as Retry.Idle, so only the last rule applies
     - None
   * - ``c2c256_cut_error_retry``, ``c2c256_cut_error_replay``
     - As the tests above, with the malformed flit sent just after the far
       end's Retry.Req, so that the error comes while the device sends
       Retry.Frame flits, or 40 cycles later in its replay. The Retry.Frame
       run must end early in a Retry.Idle, and the flit in progress must be
       a replayed flit
     - None
   * - ``c2c256_cut_window_timeout``, ``c2c256_cut_window_req``
     - LL_Reset written a set number of cycles after the device's Retry.Req,
       whose first copy is lost on the wire, or after the far end's
       Retry.Req, so that the device's retry timeout, or the arrival of the
       Retry.Req, falls as its link layer goes down. The test fails unless
       CORR_STATUS shows the timeout, or the Retry.Req received, and the
       device sends no Retry.Frame before its link layer restarts
     - None
   * - ``c2c256_pack_reads``, ``c2c256_pack_two_classes``
     - Far-end beats packed with four messages of one class, and of each of
       two classes, into the device's receive queues (FR3). The two-class
       test runs read bursts beside snoops of 256 host lines at every
       chance. The model prints both counts, and the test fails when its
       count is zero
     - None
   * - ``c2c256_full_ack_hold``
     - The far end's acknowledgments held back until the device has a full
       replay buffer and only acknowledgments and credits pending (FR4). The
       model counts the device's Retry.Idle flits sent with a full buffer
       while it owed acknowledgments, and the test fails when there are none
     - None
   * - ``c2c256_mismatch_far``, ``c2c256_mismatch_dev``
     - Only the device, or only the far end, enables the mode. The link
       must come up with 528-bit flits, and FLIT_MODE must show both
       enables
     - None
   * - ``c2c256_mode_change``, ``c2c256_mode_change_up``
     - Both enables changed in mid-traffic and LL_Reset, from the mode to
       528-bit flits and back
     - None
   * - ``c2c256_far_rtl_mix``
     - ``c2c_far_rtl_mix`` in the mode against the host-role RTL
     - None

Every ``c2c256_*`` test passes on the seeds of ``tests.txt``, and every target
of the mode is met. The figures below are from one run of ``make test`` on the
integrated tree, in which all 270 tests passed.

.. list-table:: Targets of the 256-byte mode, one run
   :header-rows: 1
   :widths: 44 28 28

   * - Target
     - Test
     - Measured
   * - Idle message to the lanes (5)
     - ``c2c256_latency``, ``c2c256_latency_skew``
     - 4 cycles to the first lane word (8 to the last)
   * - First beat, last beat (6 and 9 plus the deskew)
     - ``c2c256_latency``, ``c2c256_latency_skew``
     - 6 and 9 cycles without skew, 12 and 15 at 6 cycles of skew (bounds
       12 and 15)
   * - Corrected flit and the flits behind it (2 more than error-free)
     - ``c2c256_latency_corrected``
     - 2 more in each beat (beat 0: 14 against 12)
   * - Replay after one uncorrectable flit (168 at 6 cycles of skew)
     - ``c2c256_replay_skew``
     - 148 cycles over 32 corrupted flits
   * - 64-byte reads (17.5 GB/s)
     - ``c2c256_bw_read``
     - 0.750 lines per cycle (19.2 GB/s)
   * - One-lane bursts of up to 25 bits corrected, no retry
     - ``c2c256_fec_bursts_x16``, ``c2c256_fec_bursts_x8``
     - All 128 and 256 offsets, 584 and 1,091 corrected flits, no Retry.Req
   * - Uncorrectable patterns caught and retried
     - ``c2c256_fec_double``, ``c2c256_fec_trailer_double``,
       ``c2c256_replay_skew``
     - Every one (16, 16 and 32 flits)

Results
-------

The figures below are from the ``make test`` step of one run of ``.ci/run``
(commit ``c424390``, in a fresh clone with an empty home folder), on the seeds
of ``tests.txt``, with the C host end as the far end. All 294 tests pass, 178
of them top-level tests, 71 of those with 256-byte flits. The targets of the
256-byte mode are in `256-byte flit tests`_.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Target
     - Test
     - Measured
     - Result
   * - Idle message to the lanes, at most 5 cycles
     - ``c2c_latency``, ``c2c_latency_skew``
     - 5 cycles to the first lane word, with and without skew (7 to the
       last)
     - pass
   * - Last lane word to the on-chip port, at most 6 cycles plus the deskew
     - ``c2c_latency``, ``c2c_latency_skew``
     - 5 cycles without skew, 11 at 6 cycles of skew (bound 12)
     - pass
   * - Replay, at most the round trip plus 20 cycles
     - ``c2c_replay``, ``c2c_replay_skew``, ``c2c_replay_sweep``
     - 101 cycles (bound 122), 115 at 6 cycles of skew (bound 134), 119
       at 6 cycles of skew over all 33 gearbox phases (bound 134)
     - pass
   * - Read bandwidth, at least 0.684 lines per cycle (17.5 GB/s)
     - ``c2c_bw_read``
     - 0.776 lines per cycle (19.9 GB/s)
     - pass

Replays run both ways in these tests. In ``c2c_replay_sweep`` the replays
that the device sends reach the host end after at most 118 cycles, and those
that the host end sends reach the device after at most 119. With the
host-role RTL instance as the far end the same tests measured replays of 104,
118 and 122 cycles in an earlier run, which this round did not repeat.

The C host end found three faults of the RTL that the host-role RTL instance
had accepted, because it checks every training state that the device
announces on the sideband. The device left MAP, DESKEW and, on a retrain,
HELLO before a whole frame was sent in them. All three are fixed, and
``c2c_train_sequence`` and ``c2c_train_sequence_retrain`` keep the cases.

Cover points
~~~~~~~~~~~~

The flit monitors count the cases that the design review asked for. The
counts below are from the run of the previous release and were not read again
from the release tree's run, in which every test passed, each of its
``+expect_`` checks included. The counts of the release tree's coverage run are
in `Coverage results`_.

.. list-table::
   :header-rows: 1
   :widths: 50 26 24

   * - Cover point
     - Test
     - Count
   * - Flits with four requests of one class
     - ``c2c_pack_reads``
     - 124
   * - Flits completing two data messages of one class
     - ``c2c_pack_write32``
     - 218
   * - All-data flits in the read stream
     - ``c2c_bw_read``
     - 1,500
   * - All-data flits in the write stream
     - ``c2c_alldata``
     - 1,123
   * - Flits sent while both replay buffers of 64 entries were within 4
       entries of their limit (``+expect_full``)
     - ``c2c_llrb64_twoway``
     - 47
   * - Host LLCRDs at the threshold that acknowledge the device's sequence
       number W (``+expect_wrap_ack``)
     - ``c2c_wrap_ack``
     - 5
   * - Bit error gearbox phases with a timed replay, per direction
       (``+expect_phases``)
     - ``c2c_replay_sweep``
     - 33 and 33
   * - Cache-class credits returned by the host end to a device without
       the cache classes (``+expect_cache_credits``)
     - ``c2c_nocache_credits``
     - 160
   * - Cache tracker indices taken for another line while the old
       write-back was still owed to the host (``+expect_reuse``)
     - ``c2c_layout_index_reuse``
     - 191
   * - Snoops that took the line of a DirtyEvict held on REQ with every
       tracker entry busy (``+expect_held_snoop``)
     - ``c2c_layout_held_evict``
     - 23
   * - Credit-only LLCRDs from the device during the outage
       (``+expect_credit_llcrd``)
     - ``c2c_llrb64_outage``
     - 21, 16 of them during the outage

Snoops to lines with a pending request, and snoop responses that give away a
line with a pending eviction, are reached by ``c2c_cache_conflict`` but not yet
counted.

Not run yet
-----------

The following are not run yet, and each counts as failed until it is:

* ``GO_ERR`` answers, and a cache request presented during link down;
* a transfer on the AXI4 ports in the first cycle after a reset ends,
  which cannot happen because the block issues AXI4 requests only for host
  requests, and the link is down for about 3,000 cycles after a reset;
* an LL_Reset with a cache read presented in the cycle after it completes;
* credit-only LLCRDs from the host end during an outage, which
  ``c2c_llrb64_outage`` does not reach on its seed (the host end answers
  every request it dequeues, and the answer carries the credits);
* the two-way data test at 64 replay entries with 32 trackers, because 32
  memory tags do not load the link enough to fill the replay buffers, so
  ``c2c_llrb64_twoway`` keeps the default trackers.

The read bandwidth at the host's default credits and full skew (SR4) is
measured by ``c2c_bw_read``.

Protocol models
---------------

``make model`` runs the rumur models of :ref:`protocol-models` outside CI: the
retry model of the 528-bit mode (``model/retry.m``), the retry model of the
256-byte flit mode (``model/retry256.m``) in four sizes, the snoop-conflict
model and the snoop compare pipeline model.

Formal proofs
-------------

``make formal`` proves properties of six units with SymbiYosys at small
sizes. Each unit has a harness (``formal/jy_<unit>_formal.sv``) that starts in
reset, leaves every input free except for the rules listed below, and
instantiates the unit and its property module (``formal/jy_<unit>_props.sv``).
The property module holds the shadow state and states every property twice:
as a clocked assertion of one expression for the proof, under the ``FORMAL``
define, and as concurrent SVA for the simulator. The simulation form is bound
into the unit by the same file, which the file list of a unit testbench
includes, so the properties run in ``memtrk`` (``jy_fifo``), ``unpack``
(``jy_rxq``), ``llctl`` (``jy_credit`` and ``jy_llr``) and ``cachetrk``
(``jy_cachetrk`` and ``jy_snoop_table``).

Ordering and loss are proved with a watched entry. The harness picks one
arbitrary message as it enters and counts the messages ahead of it. The
property requires that the message leaves after exactly that many others and
with its own data. Because any message can be the watched one, the output
sequence equals the admitted input sequence, with nothing lost, duplicated or
reordered. In simulation the watched message is drawn at random, and a new
one is taken once it has left.

``make formal`` lists the tasks of every job in ``formal/`` and runs each task
as its own SymbiYosys run, up to ``JOBS`` of them at once, with the receive
queue proofs started first because they take longest. A task passes only when
its run ends with exit code 0 and ``DONE (PASS``, within ``FORMAL_TIMEOUT``
(1,800 s). The logs are kept in ``build/formal/<job>@<task>.log``. You can run
one proof from ``formal/``, for example::

   sby -f --prefix $BUILD_DIR/formal/jy_fifo jy_fifo.sby depth4

Properties
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 14 50 36

   * - Unit
     - Properties
     - Rules on the free inputs
   * - ``jy_fifo``
     - The watched entry leaves in order with its data, and is still held
       while it waits. ``count_o`` follows the handshakes and never exceeds
       the depth. ``out_valid_o`` is high exactly when the count is not
       zero, and ``in_ready_o`` exactly when it is below the depth.
     - None
   * - ``jy_rxq``
     - The watched message, taken from any port of a flit, leaves in order
       with its data. A flit is admitted whole when it fits, and otherwise
       ``overflow_o`` is raised and the flit is dropped. ``out_valid_o`` is
       never high while the queue is empty. ``free_o`` pulses exactly once
       per message taken. A message that reaches an empty queue is valid at
       the output in the next cycle, and a queue holding messages is never
       without a valid output for two cycles in a row.
     - At most ``Ports`` messages per flit, and messages only in a cycle with
       ``in_hint_i``
   * - ``jy_credit``
     - Each transmit counter adds received credits, subtracts takes and
       saturates at 1023. It never exceeds the credits received minus the
       credits taken in the session. The flags ``tx_ge_o`` match the counter.
       The return count adds frees and the grant and subtracts exactly what
       was sent. It never exceeds the frees plus the grant minus the returns,
       so the credits returned never exceed the frees plus the grant. The
       offers are the count capped at 15 and the count itself. With
       ``CacheEn`` at 0 the cache classes count, offer and return nothing.
     - Takes within the counter and at most four, never a header return and
       an LLCRD return in one cycle
   * - ``jy_llr``
     - The harness marks each entry written and clears the oldest entries on
       each acknowledgment. At most W entries are unacknowledged, a write
       never lands on an unacknowledged entry, the write pointer steps by one
       entry per flit, and ``free_o`` and ``consumed_o`` match the marked
       entries. After an accepted Retry.Req, the replay presents the flits
       written from the requested sequence number on, in order and unchanged,
       and ends only at the write pointer. A refused Retry.Ack changes no
       receive count or received value, and the discard count never exceeds
       the span.
     - A write only while ``free_o`` is at least 2, and never during a
       replay. While a retry or replay flit waits, a write only in its first
       cycle, for the flit the packer had already committed. An
       acknowledgment of at most the room that ``ack_room_o`` showed in the
       cycle before, when its flit arrived, and none in the cycle after a
       clear. Takes only of what is offered, one source at a time, and one
       receive event per cycle
   * - ``jy_cachetrk``
     - A request is never presented to the host while a request it sent for
       the same line waits for its ``CK_READ`` or ``CK_EVICT``, and a tracker
       index is never sent while its previous request waits. A snoop at the
       link input is taken whenever the link is up, the snoop table has room
       and the cache port can take it, and it is presented to the cache in
       the next cycle unchanged.
     - None, or in the ``rules`` task a cache that holds REQ until it is
       taken and keeps one request per line pending
   * - ``jy_snoop_table``
     - The harness opens a snoop on allocation and closes it once its
       response and, for a forwarding response, its data have passed. A
       response to an open snoop finds its entry and returns the snoop's
       line address, data for an open snoop finds its entry, the table holds
       exactly one entry per open snoop, and ``empty_o`` and ``full_o`` match
       the open count.
     - Tags below 4, an allocation only with room and a tag not in flight,
       one response per snoop, and data once and only for a forwarding
       response, before or after it

Each unit also has a cover task, which must reach the cases that make the
properties meaningful: a watched entry that enters a nearly full FIFO and
leaves a full one, a flit whose last port is watched, a credit add that
saturates a full counter while four credits are taken, a full LLCRD return, a
write and an acknowledgment in one cycle with the buffer nearly full, a replay
that runs to the write pointer with W flits unacknowledged, a request for a
line whose completion the cache takes in the same cycle, and a full snoop table
that receives a forwarding response and data in one cycle. The cover tasks
search up to 8 to 16 cycles from reset.

Proof results
~~~~~~~~~~~~~

Every task below is a full proof, not a bounded one. ``abc pdr`` proves a
property for every reachable state, and ``smtbmc`` proves it by k-induction
with a depth of 4.
The times are wall-clock seconds from the ``make formal`` step of an earlier
run of ``.ci/run`` on eight cores, in which the tasks of one unit ran in
parallel and the units one after another. The whole step took 844 s, most of
it the four-port receive queue proof.

.. list-table::
   :header-rows: 1
   :widths: 26 30 16 12 16

   * - Task
     - Size
     - Engine
     - Result
     - Time
   * - ``jy_fifo_depth4``
     - Depth 4, width 8
     - ``abc pdr``
     - pass
     - 2 s
   * - ``jy_fifo_depth3``
     - Depth 3, width 8
     - ``abc pdr``
     - pass
     - 1 s
   * - ``jy_rxq_ports4``
     - Depth 8, width 4, 4 ports
     - ``abc pdr``
     - pass
     - 728 s
   * - ``jy_rxq_ports2``
     - Depth 8, width 4, 2 ports
     - ``abc pdr``
     - pass
     - 153 s
   * - ``jy_credit_cache``
     - Full size, ``CacheEn`` 1
     - k-induction, depth 4
     - pass
     - 14 s
   * - ``jy_credit_nocache``
     - Full size, ``CacheEn`` 0
     - k-induction, depth 4
     - pass
     - 6 s
   * - ``jy_llr_depth8``
     - ``LlrbDepth`` 8, accounting
     - ``abc pdr``
     - pass
     - 15 s
   * - ``jy_llr_depth4``
     - ``LlrbDepth`` 4, accounting and replay
     - ``abc pdr``
     - pass
     - 18 s
   * - ``jy_llr_mode16``
     - ``LlrbDepth`` 16 with 256-byte flits (four flits), accounting
     - ``abc pdr``
     - pass
     - 63 s, run alone
   * - ``jy_snoop_table_entries3``
     - 3 entries, 4 tags
     - ``abc pdr``
     - pass
     - 67 s
   * - ``jy_cachetrk_trackers2``
     - ``Trackers`` 2, any cache
     - ``abc pdr``
     - pass
     - 7 s
   * - ``jy_cachetrk_rules``
     - ``Trackers`` 2, cache under its rules
     - ``abc pdr``
     - pass
     - 10 s

The replay buffer RAM macro models are cut out of the ``jy_llr`` proof at
``LlrbDepth`` 8, so their read data is free, and that task proves the
accounting properties only. At ``LlrbDepth`` 4 the buffer is built from flops
and the replay properties are proved as well, on the low 8 bits of each flit.
``jy_llr_mode16`` proves the accounting properties with 256-byte flits, counted
in flits that commit with their fourth row. Its rows may be written into the
empty entry, and only a commit needs 2 free entries. Its replay order is left
to the unit tests. ``jy_llr_mode16_cover`` reaches a full buffer of four flits
at the end of a replay.
A Retry.Req outside the unacknowledged range ends the replay check, because
it is uncorrectable and takes the link down. The snoop table keeps its fixed
32 entries in the ``jy_cachetrk`` proof, and is proved on its own at 3
entries.

``jy_cachetrk_trackers2`` proves all four properties for any cache. It
failed the line property in 5 cycles until the tracker closed a new request
for line X that the cache presents in the cycle it accepts ``CK_PULL`` for X:
such a request is now completed with ``err`` as a second request. The
``rules`` task proves the properties for a cache that keeps its
one-request-per-line rule.

The proofs do not cover the writer's side of the replay buffer rule in
``jy_llctl``, or ``jy_rxq`` and ``jy_snoop_table`` at the sizes of the build. The simulator runs the same properties at full size in
the unit tests.

Mutation testing
----------------

Mutation testing checks that the unit tests notice a wrong line of RTL. A
mutant is one line of a unit with one operator changed, applied to a copy of
``rtl/`` and ``dv/`` in the build folder and run against one test. The
mutants are deliberate test bugs. The design in ``rtl/`` never carries them,
and no build switch turns them on.

The mutants are kept in ``dv/mutants/mutants.tsv``, one row each, with these
columns:

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Column
     - Content
   * - ``id``
     - Name of the mutant (``M001`` onwards), never reused
   * - ``unit``
     - Unit the line belongs to (``memtrk``, ``llr``)
   * - ``file``, ``line``
     - RTL file and line number at the time of the draw
   * - ``kind``
     - ``control`` or ``datapath``
   * - ``operator``
     - Change taken from the operator list
   * - ``old``, ``new``
     - Whole line before and after the change
   * - ``test``
     - Test of ``dv/tests/tests.txt`` that must catch the mutant
   * - ``status``
     - ``not run``, ``killed``, ``survived``, ``no build``, ``line gone``,
       ``equivalent`` or ``waived``
   * - ``note``
     - Reason for a waiver, or the test or proof that settled a survivor

Drawing mutants
~~~~~~~~~~~~~~~

``dv/mutants/draw.py`` reads every file of ``rtl/phy``, ``rtl/link``,
``rtl/track`` and ``rtl/csr`` except the packages. A file belongs to the
unit whose module instantiates it, so ``jy_lphy_deskew.sv`` counts as
``lphy_rx`` and ``jy_rxq.sv`` as ``unpack``. A candidate line holds an
expression that the operator list can change. Comments, declarations, port
lists, instances, assertions, loop headers, generate conditions and reset
branches are left out, and so are whole-signal defaults such as
``x = '0;`` in a combinational block, because most of their faults are
equivalent.

A line is ``control`` when it is the condition of an ``if`` or ``case``,
holds a comparison or a logical operator, or assigns a state, valid, ready,
enable, pointer or counter signal. Every other line is ``datapath``.

The script shuffles the control and the datapath candidates separately with
``shuf``, seeded by ``--seed``, and takes 15 of each. It takes them unit by
unit in the shuffled order, so the mutants are spread evenly over the units
and every unit gets at least one. The change on a line is picked by the same seed from
the operators that apply to it:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Operator
     - Change
   * - ``eq-to-ne``, ``ne-to-eq``
     - ``==`` and ``!=`` swapped
   * - ``lt-to-le``, ``gt-to-ge``, ``le-to-lt``, ``ge-to-gt``
     - Strict and non-strict comparison swapped
   * - ``and-to-or``, ``or-to-and``
     - ``&&`` and ``||`` swapped
   * - ``bitand-to-bitor``, ``bitor-to-bitand``, ``xor-to-or``
     - ``&``, ``|`` and ``^`` between two operands changed
   * - ``redand-to-redor``, ``redor-to-redand``
     - Reduction ``&`` and ``|`` swapped
   * - ``add-to-sub``, ``sub-to-add``
     - ``+`` and ``-`` swapped, outside part-selects
   * - ``shl-to-shr``, ``shr-to-shl``
     - ``<<`` and ``>>`` swapped
   * - ``not-removed``, ``inv-removed``
     - ``!`` or ``~`` removed
   * - ``condition-negated``
     - Condition of an ``if`` negated
   * - ``constant-by-one``
     - Sized constant changed by one, or ``'0`` and ``'1`` swapped
   * - ``bit-select-by-one``
     - Constant bit index changed by one

The test of a row is the first test listed for the unit's own testbench.
Units without one use the unit testbench that instantiates them, so
``lphy_tx`` is checked by ``train_s1`` and ``credit`` by ``llctl_basic``.
The replay buffer (``llr``) is checked by ``llctl_crc_on_ack``, because the
basic scenario never replays. The FEC units are checked by their own
testbench (``fec_seal_s1`` for ``fec_tx``, ``fec_single_s1`` for ``fec_rx``),
and the two files that only 256-byte flits run, ``jy_pack_beat.sv`` and
``jy_llctl_rx256.sv``, by ``pack256_s1`` and ``llctl256_fields``.

The table was drawn once with seed 2026 and committed before its first run.
A later draw only adds rows, with a new seed that the table's header records:

.. code-block:: sh

   python3 dv/mutants/draw.py --seed 2027 --table dv/mutants/mutants.tsv

``--files`` limits a draw to the listed unit files. The rows of the FEC units
and of the two files above were drawn that way (seeds 2032 and 2033), before
their first run.

Running mutants
~~~~~~~~~~~~~~~

``make mutants`` runs the rows of the units listed in
``dv/mutants/units_in_ci.txt``. A unit is added to that list in the change
where its own tests first pass, and its mutants join CI with it. The rows of
other units are reported as not run. You can run a few mutants with
``make mutants MUTANTS=M00[1-5]``, and ``MUTANTS_UPDATE=1`` writes the
outcomes into the status column.

The runner first runs every named test on an unchanged copy. Each mutant
then gets its own copy under ``build/mutants/run/``, in which the line is
checked against the old text and replaced. A line that has moved is found by
its text when it occurs exactly once in the file. The test runs through the
regression runner with the simulator command of ``make test``, which compiles
the test's C files in each run, and up to ``JOBS`` mutants run at once. A run is limited to 20 times its test's time on
the unchanged copy, at least 120 s and at most ``TEST_TIMEOUT``.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Outcome
     - Meaning
   * - killed
     - The test failed with ``$error``, ``$fatal``, a failed assertion or
       the testbench's cycle watchdog
   * - survived
     - The test passed
   * - no build
     - The changed copy does not compile or elaborate
   * - line gone
     - The old text is no longer in the file
   * - ambiguous
     - The line has moved and its old text occurs more than once, so the row
       needs the new line number. The status column is left as it is
   * - timeout
     - The wall-clock limit stopped the run
   * - crash
     - The simulator failed with no message of a failed check
   * - no verdict
     - The run ended with neither a failed check nor ``TEST PASSED``

Only a failed check in a running test is a kill. The run ends with a line
``N killed, N survived, N not run`` and fails if any mutant of a listed unit
survives without a waiver, or if any outcome is other than killed or
survived. It also fails on a table row that does not parse, a missing file
or test, or a test that fails on the unchanged copy.

Survivors and removed rows
~~~~~~~~~~~~~~~~~~~~~~~~~~

A survivor is settled in one of two ways. Either a test that kills it is
added to ``dv/tests/tests.txt`` and named in the row, or the mutant is proved
equivalent to the original unit with the equivalence checker, and the row gets
status ``equivalent`` and notes the proof. A design is never weakened so that
a mutant gets caught. At most two mutants may be waived, each with status
``waived`` and its reason in the note. ``MUTANTS_UPDATE=1`` leaves both
statuses as they are, and the run accepts a surviving mutant that has either.
A row is removed from the table only when it does not build or its line is
gone.

Coverage
--------

``make coverage`` measures line and branch coverage of the RTL with Verilator
and reads the test plan's cover points. It compiles the testbench once for
each file list and top module in ``dv/tests/tests.txt`` (defines come from the
file list), with ``--coverage-line`` and ``--coverage-user`` and without toggle
coverage. It then runs each test of the coverage set on its seed
(``+verilator+seed+N``), merges the data of each build and then of all builds
with ``verilator_coverage``, and counts the files under ``rtl/``. The files in
``rtl/common/macros/`` are left out because they are testbench-side simulation
models of the PDK's RAM macros, not logic that is taped out. Builds and tests
run in parallel on ``JOBS`` processes (``nproc`` by default). Where ``ccache``
is on the path, the builds share the objects that each of them compiles alike
(Verilator's runtime and the C model) through a cache in
``build/coverage/.ccache``. No more builds run at once than half the jobs, or
than the memory holds at 6 GB each, because the C++ compile of a top-level bench
takes up to about 4 GB. ``TESTS``
selects tests by name as for ``make test``, but such a run always fails,
because files, exclusions and cover points that the other tests reach go
unchecked. The figures are written to ``build/coverage/summary.txt``, and the
merged data to ``build/coverage/merged.dat`` and
``build/coverage/coverage.info`` (lcov format, which ``genhtml`` renders).

A line counts as covered when a test reached a Verilator line or branch point
that contains it. Each arm of an ``if``, each ``case`` item and each side of a
conditional operator is one branch. Points are matched across builds and
parameter sets by file, line, kind and their order on the line, so an arm that
only the build without cache channels reaches is counted once. Verilator puts
no points in package functions, so ``jy_pkg``, ``jy_phy_pkg`` and
``jy_ram_pkg`` are not measured. Their functions are exercised through the
modules that call them.

The target is 90 % of the lines and 90 % of the branches of the RTL in total,
and every cover point reached at least once. A missed figure fails
``make coverage`` unless ``dv/tests/known_issues.txt`` has a line for it whose
first word is ``coverage`` (every figure), ``coverage_lines``,
``coverage_branches`` or ``coverage_cover_points``, giving the measured figure.
The run also fails when a build or a test fails, unless the test is listed in
the known issues, when a line of the coverage data, the exclusions or the cover
points cannot be parsed, when an exclusion matches no point or matches a point
that a test reached, and when the log of a cover point's test has no line for
it.

Builds with four or more tests are compiled at ``-O1``, and the others at
``-O0``, which halves their build time. Compiling the coverage set-up
functions (``OPT_SLOW``) at any higher level takes several minutes per build,
so they always use ``-O0``. The C model is compiled with the same levels.
Verilator's statement reordering is turned off (``-fno-reorder``). It took 126
of the 145 s that Verilator spent converting the bench of the receive
encryption unit, on the unrolled loops of the link encryption units, and
without it the conversion of the top-level bench fell from 275 s to 53 s. It
only changes the order of independent statements: ``make coverage-all`` on
``9abc787`` gave the same figures for every file as the run of every test on
``f357bcb`` with the reordering on.

Coverage test set
~~~~~~~~~~~~~~~~~

``make coverage`` runs only the tests named in ``dv/coverage/tests.txt``, and
``make coverage-all`` runs every test of ``dv/tests/tests.txt`` into
``build/coverage-all`` with the same checks. The set is chosen by
``dv/coverage/rank.py`` (``make coverage-rank``) from the data of the last
``make coverage-all`` run. It takes the points of the RTL that each test
reached, matched as above, and leaves out first whole builds, the longest to
build first, and then single tests, the longest first, as long as every point
that any test reached is still reached by a test of the set. The tests of
``dv/coverage/cover_points.txt`` always stay in the set. The script then checks
that the set reaches exactly the points of the whole run and writes the list,
whose header names the commit of the run, with each test's seconds in that run.
``make coverage`` starts the top-level benches first, the bench whose longest
test took longest first, because that test ends the bench's share of the run. ``make coverage`` therefore gives the
same line, branch and cover-property figures as ``make coverage-all`` on that
commit, at a fraction of its cost, and CI runs it. On ``9abc787`` the set
holds 46 of the 424 tests in 17 of the 44 builds. ``make coverage`` on it took
16.0 minutes with six jobs, against 50.3 minutes for ``make coverage-all``
with six jobs, and
gave the same count for every file and the same missed lines and branches.
Both runs shared the machine with other work.

The set is chosen again with ``make coverage-all`` followed by
``make coverage-rank`` after the RTL or the tests change. Between two choices
a new test is not in the set, and a line that only a test outside the set
reaches counts as missed in ``make coverage``, so its figures can fall below
those of ``make coverage-all``, never above. Which of two tests that reach the
same points is kept depends on their run times, so a choice on another machine
can name other tests with the same reach.

Exclusions
~~~~~~~~~~

``dv/coverage/exclusions.txt`` lists every exclusion with its reason. An entry
names the file, the kind, a text that matches exactly one line of the file and
the reason, so it follows its line when code moves. The kinds are ``line:N``
(N lines from the matched one), ``block:N`` (the lines and branches of N
lines), ``branch`` (the branches of the matched line, or only the arm named
after a colon) and ``function`` (everything through ``endfunction``).

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Excluded
     - Reason
   * - ``shift_zero``, ``build_matrix`` and ``build_offset`` in
       ``jy_crc16``, ``credit_defaults`` in ``jy_csr``
     - Evaluated only at elaboration, for localparams
   * - Body of ``max_opcode`` in ``jy_pack_queue`` and ``jy_unpack``, case items of
       ``prerequisite`` in ``jy_train``
     - The function runs, but every arm ends in ``return``, and Verilator
       5.052 places the point of such an arm after the return, so it never
       counts. A small test case of the same form shows the same zero count
   * - Single-port arms in ``jy_rxq`` (conditional operators on
       ``Ports > 1``)
     - Every instance has 2 or 4 ports
   * - Clear arm of ``jy_fifo``
     - Both instances tie ``clear_i`` low
   * - ``default`` arms of the state machines in ``jy_lphy_deskew``,
       ``jy_sideband`` and ``jy_train``
     - The state register is only loaded with enum values, so the arm is
       reached only by an upset

Cover point counts
~~~~~~~~~~~~~~~~~~

The cover properties of the RTL (``JY_COVER``) are read from the
``--coverage-user`` points. The flit monitors' counts are read from each
test's log with the patterns in ``dv/coverage/cover_points.txt``, one per
cover point of the table in the results above. The largest match in the log
is taken.

Coverage results
~~~~~~~~~~~~~~~~

The figures below are from ``make coverage-all`` on commit ``9abc787`` (every
test, 424 in 44 builds, with six jobs). The 406 tests that pass under
Verilator gave coverage data, and the 18 known failures of the link
encryption gave none. ``make coverage`` on the test set chosen from this run
gave the same line and branch figures and reached every cover point, with
smaller counts. The C host end is the far end of every top-level test
except those of ``tb_far_rtl.f``, which with the unit tests reach the
host-role code of ``jy_c2c_link``. The sideband error sweep runs as eleven
parts, ``sideband_errors`` and ``sideband_errors_p1`` to
``sideband_errors_p10`` (:ref:`lane-phy`), each within the test limit of the
coverage build.

.. list-table::
   :header-rows: 1
   :widths: 34 33 33

   * - File
     - Lines
     - Branches
   * - ``jy_fifo.sv``
     - 13 of 13 (100.0 %)
     - 8 of 8 (100.0 %)
   * - ``jy_ram_1p.sv``
     - 12 of 12 (100.0 %)
     - 6 of 6 (100.0 %)
   * - ``jy_ram_1r1w.sv``
     - 20 of 20 (100.0 %)
     - 12 of 12 (100.0 %)
   * - ``jy_sync2.sv``
     - 7 of 7 (100.0 %)
     - 2 of 2 (100.0 %)
   * - ``jy_csr.sv``
     - 289 of 290 (99.7 %)
     - 82 of 82 (100.0 %)
   * - ``jy_csr_ide.sv``
     - 102 of 102 (100.0 %)
     - 24 of 24 (100.0 %)
   * - ``jy_aes.sv``
     - 10 of 10 (100.0 %)
     - 0 of 0 (100.0 %)
   * - ``jy_crypto_pkg.sv``
     - 79 of 79 (100.0 %)
     - 8 of 8 (100.0 %)
   * - ``jy_ghash.sv``
     - 54 of 54 (100.0 %)
     - 14 of 14 (100.0 %)
   * - ``jy_ide_key.sv``
     - 150 of 150 (100.0 %)
     - 50 of 50 (100.0 %)
   * - ``jy_ide_rx.sv``
     - 192 of 192 (100.0 %)
     - 77 of 78 (98.7 %)
   * - ``jy_ide_stream.sv``
     - 95 of 95 (100.0 %)
     - 46 of 46 (100.0 %)
   * - ``jy_ide_tx.sv``
     - 170 of 170 (100.0 %)
     - 60 of 60 (100.0 %)
   * - ``jy_crc16.sv``
     - 3 of 3 (100.0 %)
     - 0 of 0 (100.0 %)
   * - ``jy_credit.sv``
     - 75 of 75 (100.0 %)
     - 18 of 20 (90.0 %)
   * - ``jy_fec_crc64.sv``
     - 5 of 5 (100.0 %)
     - 0 of 0 (100.0 %)
   * - ``jy_fec_locate.sv``
     - 1 of 1 (100.0 %)
     - 2 of 2 (100.0 %)
   * - ``jy_fec_rem.sv``
     - 6 of 6 (100.0 %)
     - 0 of 0 (100.0 %)
   * - ``jy_fec_rx.sv``
     - 203 of 203 (100.0 %)
     - 52 of 52 (100.0 %)
   * - ``jy_fec_tx.sv``
     - 22 of 22 (100.0 %)
     - 8 of 8 (100.0 %)
   * - ``jy_llctl.sv``
     - 107 of 111 (96.4 %)
     - 47 of 48 (97.9 %)
   * - ``jy_llctl_build.sv``
     - 229 of 229 (100.0 %)
     - 103 of 104 (99.0 %)
   * - ``jy_llctl_rx.sv``
     - 179 of 182 (98.4 %)
     - 76 of 76 (100.0 %)
   * - ``jy_llctl_rx256.sv``
     - 161 of 161 (100.0 %)
     - 44 of 44 (100.0 %)
   * - ``jy_llctl_rx_slots.sv``
     - 116 of 116 (100.0 %)
     - 64 of 64 (100.0 %)
   * - ``jy_llr.sv``
     - 103 of 105 (98.1 %)
     - 41 of 42 (97.6 %)
   * - ``jy_llr_local.sv``
     - 195 of 199 (98.0 %)
     - 55 of 56 (98.2 %)
   * - ``jy_llr_remote.sv``
     - 72 of 72 (100.0 %)
     - 16 of 16 (100.0 %)
   * - ``jy_pack.sv``
     - 101 of 101 (100.0 %)
     - 30 of 30 (100.0 %)
   * - ``jy_pack_assign.sv``
     - 210 of 210 (100.0 %)
     - 53 of 54 (98.1 %)
   * - ``jy_pack_beat.sv``
     - 264 of 264 (100.0 %)
     - 91 of 92 (98.9 %)
   * - ``jy_pack_build.sv``
     - 45 of 46 (97.8 %)
     - 16 of 16 (100.0 %)
   * - ``jy_pack_hold.sv``
     - 14 of 14 (100.0 %)
     - 8 of 8 (100.0 %)
   * - ``jy_pack_owed.sv``
     - 89 of 89 (100.0 %)
     - 24 of 24 (100.0 %)
   * - ``jy_pack_queue.sv``
     - 157 of 157 (100.0 %)
     - 26 of 26 (100.0 %)
   * - ``jy_rxq.sv``
     - 152 of 152 (100.0 %)
     - 36 of 37 (97.3 %)
   * - ``jy_unpack.sv``
     - 48 of 48 (100.0 %)
     - 10 of 10 (100.0 %)
   * - ``jy_unpack_decode.sv``
     - 267 of 267 (100.0 %)
     - 59 of 60 (98.3 %)
   * - ``jy_lphy_align.sv``
     - 54 of 54 (100.0 %)
     - 14 of 14 (100.0 %)
   * - ``jy_lphy_deskew.sv``
     - 80 of 81 (98.8 %)
     - 30 of 32 (93.8 %)
   * - ``jy_lphy_rx.sv``
     - 67 of 67 (100.0 %)
     - 28 of 28 (100.0 %)
   * - ``jy_lphy_tx.sv``
     - 104 of 104 (100.0 %)
     - 40 of 40 (100.0 %)
   * - ``jy_sideband.sv``
     - 81 of 81 (100.0 %)
     - 26 of 26 (100.0 %)
   * - ``jy_train.sv``
     - 256 of 261 (98.1 %)
     - 107 of 108 (99.1 %)
   * - ``jy_c2c.sv``
     - 3 of 3 (100.0 %)
     - 0 of 0 (100.0 %)
   * - ``jy_c2c_link.sv``
     - 17 of 17 (100.0 %)
     - 6 of 6 (100.0 %)
   * - ``jy_rst_ctrl.sv``
     - 17 of 17 (100.0 %)
     - 6 of 6 (100.0 %)
   * - ``jy_cachetrk.sv``
     - 17 of 18 (94.4 %)
     - 10 of 10 (100.0 %)
   * - ``jy_cachetrk_cmp.sv``
     - 151 of 151 (100.0 %)
     - 37 of 38 (97.4 %)
   * - ``jy_cachetrk_entries.sv``
     - 161 of 168 (95.8 %)
     - 60 of 60 (100.0 %)
   * - ``jy_cachetrk_pick.svh``
     - 21 of 21 (100.0 %)
     - 8 of 8 (100.0 %)
   * - ``jy_cachetrk_snoop.sv``
     - 99 of 99 (100.0 %)
     - 16 of 16 (100.0 %)
   * - ``jy_memtrk.sv``
     - 81 of 81 (100.0 %)
     - 18 of 18 (100.0 %)
   * - ``jy_snoop_table.sv``
     - 40 of 40 (100.0 %)
     - 14 of 14 (100.0 %)
   * - Total
     - 5,266 of 5,295 (99.5 %)
     - 1,688 of 1,703 (99.1 %)

The same run reached all 24 cover points. The table gives the counts of the
cover properties in the RTL and of the flit monitors.

.. list-table::
   :header-rows: 1
   :widths: 60 25 15

   * - Cover point
     - Test
     - Count
   * - ``beat_x8_last_c`` in ``jy_lphy_rx``
     - all
     - 8,186
   * - ``beat_cut_c`` in ``jy_lphy_rx``
     - all
     - 38
   * - ``filler_sent_c`` in ``jy_lphy_tx``
     - all
     - 14,263
   * - ``beat_filler_c`` in ``jy_lphy_tx``
     - all
     - 1,531
   * - ``beat_x8_c`` in ``jy_lphy_tx``
     - all
     - 8,281
   * - ``mode_chosen_c`` in ``jy_train``
     - all
     - 114
   * - ``mode_mismatch_c`` in ``jy_train``
     - all
     - 10
   * - ``frame_error_c`` in ``jy_train``
     - all
     - 146
   * - ``hello_limit_c`` in ``jy_train``
     - all
     - 6
   * - ``failed_limit_c`` in ``jy_train``
     - all
     - 9
   * - ``sod_limit_c`` in ``jy_train``
     - all
     - 2
   * - Flits with four requests of one class
     - ``c2c_pack_reads``
     - 128
   * - Flits completing two data messages of one class
     - ``c2c_pack_write32``
     - 218
   * - All-data flits in the read stream
     - ``c2c_bw_read``
     - 1,500
   * - All-data flits in the write stream
     - ``c2c_alldata``
     - 1,124
   * - LLCRDs at the Ack Force Threshold across the far end's sequence wrap
     - ``c2c_wrap_ack``
     - 8
   * - Credit-only LLCRDs
     - ``c2c_llrb64_outage``
     - 23
   * - Tracker indices reused while a write-back was owed
     - ``c2c_layout_index_reuse``
     - 153
   * - Gearbox phases at which a replay was timed
     - ``c2c_replay_sweep``
     - 33
   * - Flits sent with both replay buffers nearly full
     - ``c2c_llrb64_twoway``
     - 15
   * - Cache-class credits returned to a device without the cache classes
     - ``c2c_nocache_credits``
     - 160
   * - Snoops that took the line of a DirtyEvict held on REQ with every tracker entry busy
     - ``c2c_layout_held_evict``
     - 12
   * - Sideband frames that failed a check at the device during traffic
     - ``c2c_sb_traffic``
     - 44
   * - Training restarts after lost sideband frames
     - ``c2c_sb_retry``
     - 1

Verilator draws its own random numbers, but every random stream of the
testbench and the C model is seeded from its name and the test seed, and ``c2c_wrap_ack``,
``c2c_replay_sweep`` and ``c2c_layout_held_evict`` place their case by
construction, so all three pass under Verilator and reach their cover points,
as in the simulator of ``make test``.

The lines and branches that no test reaches are listed per file at the end of
``summary.txt``. Most are error paths that need a misbehaving far end or a
failing PHY:

* ``jy_llr``: the PHY reinitialization limit, and a retrain while a local retry is pending;
* ``jy_llctl`` and ``jy_llctl_rx``: a message without a credit, an early
  protocol flit, more than ``MaxHdrPerClass`` headers of one class, and
  INIT_State showing the credit stall;
* ``jy_train`` and ``jy_lphy_deskew``: a failed deskew, state timeouts, a
  width that the far end disagrees with, and a far restart;
* ``jy_csr``: the read of RX_CRD_RET's upper word;
* ``jy_cachetrk``: a GO_ERR for a read, a GO whose opcode is neither GO_S nor
  GO_E, the link going down while a Bogus write-back waits or is being sent,
  and the default arm of the flush state;
* ``jy_credit``: the saturation of a return counter, which only a far end
  that sends without credits reaches.

Link encryption of the host end
-------------------------------

The C host end can encrypt and authenticate its link as the end in the host
role of :ref:`ide`. It encrypts and hashes every protocol and all-data flit
that it builds with direction byte 1, sends IDE.MAC, IDE.Start and IDE.Idle at
their places in the source order of both flit modes, and keeps the packer
within the IDE.MAC bound and the start sequence. A 256-byte flit of returns
alone (all 14 slots empty) goes in clear, takes no keystream index, belongs to
no epoch and still goes while REQUIRED is set before the first IDE.Start. On
receive the host end decrypts and hashes every protected flit that it accepts
from the device (direction byte 0), checks the receiver epoch rules and
compares each tag. It takes a 256-byte flit of returns alone in clear, and a
flit whose slots are all empty raises no ``UE_IDE_CLEAR``. A broken rule is an
uncorrectable event of the host end, which fails the test, and the host end
logs the IDE cause and ERR_INFO as the device would.

Three places where :ref:`ide` leaves the choice open are settled in the model
as follows:

* Between IDE.Start and the last IDE.Idle in the 528-bit mode, an LLCRD waits
  even when the replay buffer has room for an LLCRD (2 entries) but not for an
  IDE.Idle (4 entries). The source order alone would send it, and the far end
  would refuse it in the gap as ``UE_MALFORMED``.
* In the 256-byte mode, while IDE.Start or IDE.Idle is due and the replay
  buffer has fewer than 4 free entries, beat 0 goes to Retry.Idle rather than
  to a packer flit, which could end as a flit of returns alone in the gap.
* The receiver refuses a 256-byte flit of returns alone that has the
  epoch-start bit set while a key is in use, as ``UE_MALFORMED``, because such
  a flit opens no epoch.

The construction is in ``dv/model/jy_ide.c``. It takes the AES-256 block
function and the key schedule from the system's crypto library and computes
GHASH, the counter blocks, the length block and the tag itself. Its
transmitter and receiver are state machines of their own, which the link
layer of ``dv/model/jy_hlink.c`` drives and which a test can also drive
directly. Encryption is off until a test calls ``hlink_ide_enable``. A test
that uses it must add ``c:dv/model/jy_ide.c l:crypto`` to its line in
``dv/tests/tests.txt``. Without them ``hlink_ide_enable`` fails the test,
and every other test runs exactly as before.

Every reset and link layer clear of the host end clears its keys, as it does
at the device, so you load keys once the link layer is active. The settings
below stay across resets.

.. list-table:: Functions of ``jy_hend.h``
   :header-rows: 1
   :widths: 38 62

   * - Function
     - Effect
   * - ``hlink_ide_enable(device_role)``
     - Turns encryption on at the selected link layer, with no keys. A
       second instance in a loopback passes 1 to send as the device role.
   * - ``hlink_ide_key_load(bank, slot, key)``
     - Writes all eight words of a key, bank 0 for a transmit slot and 1 for
       a receive slot, key byte 0 first as FIPS-197 writes it. Returns 0
       where IDE_STATUS.WRITE_REFUSED would be set.
   * - ``hlink_ide_key_write(bank, slot, word, value, strobes)``
     - Writes one key word as the register does, so you can also test a
       write with fewer than four byte strobes.
   * - ``hlink_ide_start(slot)``
     - Asks for a start or switch on a transmit slot. Returns 0 where
       IDE_STATUS.START_REFUSED would be set.
   * - ``hlink_ide_set(name, value)``
     - Sets ``epoch_len``, ``idle_close`` and ``required`` as IDE_CTRL and
       IDE_EPOCH do, clears the status bits with ``clear_status`` (1 write
       refused, 2 start refused, 4 unverified), and arms the hooks below.
   * - ``hlink_ide_get(name)``
     - Status and counts, also reached as ``hlink_get("ide.NAME")`` and
       ``jy_hend_get("ide.NAME")``.

The testbench reaches the same functions over DPI as ``jy_hlink_ide_enable``,
``jy_hlink_ide_key`` (a 256-bit key with key byte 0 in its top bits),
``jy_hlink_ide_start``, ``jy_hlink_ide_set`` and ``jy_hlink_ide_get``.

The second host end of ``fec_model`` (``dv/unit/fec_model/hend_far.c``) builds
the link layer again under other names, and the encryption entry points are
renamed there with the others. ``dv/model/jy_ide.c`` also gives
``ide_returns_alone(flit256, all_data, words)``, which tells a 256-byte flit
of returns alone by its format codes, and ``ide_tx_fixed_due(tx, owed_zero)``,
which tells whether IDE.Start or IDE.Idle is the next IDE flit without
changing the transmitter.

.. list-table:: Status names of ``hlink_ide_get``
   :header-rows: 1
   :widths: 38 62

   * - Name
     - Value
   * - ``tx_active``, ``tx_slot``, ``tx_starting``, ``tx_fresh``,
       ``rx_active``, ``rx_slot``, ``rx_fresh``, ``write_refused``,
       ``start_refused``, ``unverified``
     - The fields of IDE_STATUS and IDE_LOG at the host end (a slot of -1
       before the first start)
   * - ``tx_in_gap``
     - The transmitter has sent IDE.Start and not yet its last IDE.Idle
   * - ``tags``
     - Tags that matched, as CNT_IDE_TAGS counts them
   * - ``tags_checked``, ``mismatches``
     - Tags compared, and those that differed
   * - ``cause``, ``info``
     - IDE cause and ERR_INFO of the first IDE event since the last reset
   * - ``tx_flits``, ``rx_flits``, ``tx_index``, ``rx_index``
     - Protected flits sent and accepted in all, and the keystream flit
       count of the key in use
   * - ``tx_epoch``, ``rx_epoch``, ``tx_open``, ``rx_open``,
       ``tx_pending``, ``rx_pending``
     - Number of the open epoch, its flits, and a tag pending
   * - ``macs``, ``starts``, ``idles``, ``rx_starts``
     - IDE.MAC, IDE.Start and IDE.Idle flits sent, and starts accepted
   * - ``rx_returns``
     - 256-byte flits of returns alone accepted in clear
   * - ``tx_closes_length``, ``tx_closes_idle``, ``tx_closes_start``
     - Epochs that the transmitter closed by length, by the idle-close timer
       and for a start
   * - ``tx_longest``, ``rx_longest``, ``tx_most_ahead``,
       ``rx_most_ahead``
     - Longest epoch, and most protected flits ahead of an IDE.MAC
   * - ``attacks``, ``attack_epoch``, ``attack_flit``
     - Flits that the wire attacker changed, and the epoch and keystream
       flit count of the last one
   * - ``attack_class``, ``attack_tag``, ``attack_chunk``
     - Class index (2 Cache Data, 4 Mem Data), tag and chunk of the line
       (0 to 3) of the message whose chunk the attacker last changed

Test hooks
~~~~~~~~~~

Each hook is off until a test sets it, and stays armed until it has acted.

.. list-table:: Hooks of ``hlink_ide_set``
   :header-rows: 1
   :widths: 20 80

   * - Hook
     - Effect at the host end's transmitter
   * - ``attack`` = N
     - A wire attacker flips bit 0 of the first data chunk of the Nth
       protected flit that carries one, and corrects the CRC (and the check
       bytes of a 256-byte flit). The replay buffer keeps the flit as built,
       so a replay carries it unchanged. The host agent and the device model
       are told, as described below.
   * - ``bad_tag`` = 1
     - The next IDE.MAC carries its tag with bit 0 flipped.
   * - ``empty_mac`` = 1
     - One IDE.MAC goes where no tag is pending and the open epoch is empty.
   * - ``mac_ahead`` = N
     - The next IDE.MAC waits until N protected flits are ahead of it, and
       the packer's bound becomes N. With 9 the device must raise
       ``UE_IDE_BOUND``.
   * - ``hold_mac`` = 1
     - Every IDE.MAC waits until the hook is set to 0.
   * - ``hold_acks`` = 1
     - The host end returns no acknowledgment until the hook is set to 0, so
       the device's replay buffer fills and its IDE.MAC waits for room.
   * - ``gap`` = N
     - The next IDE.Start is followed by N IDE.Idle flits in place of 32 or
       8. With 31 the device must raise ``UE_MALFORMED``.
   * - ``stale_start`` = 1
     - The next start may use a transmit slot that is not fresh, with the
       key it still holds, so the device sees IDE.Start on a stale receive
       slot.

The device releases messages before their epoch's tag is checked, so the
attacked message reaches AXI or the cache port with the flipped bit. When the
attacker flips a bit, the link layer calls ``host_attacked(index, msg, chunk,
bit)`` of the host agent with the message that owns the chunk, the chunk of
the line and the bit within it. The host agent flips that bit in the write's
line image, which becomes its image of accelerator memory when the write
completes, and calls ``device_flip_expected(index, key, chunk, bit)`` of the
device model. That function flips the bit in the expected AXI W data of the
memory write with tag ``key``, or in the expected read completion data of the
host line ``key`` for H2D data. A byte that the write's strobes leave out
stays as it was in the host agent's image, and the device model's W compare
ignores it under WSTRB. A test without the host agent (such as
``tb_ide_model``) can define ``host_attacked`` itself, and one that defines
none links without it.

``hlink_plan`` also takes the kinds ``idestart``, ``ideidle`` and ``idemac``
(for example ``idestart.1.crc``). Like every other CRC fault of the host end,
it is handed to the flit monitors on the lanes, which carry it out once they
know these kinds. A protocol flit in clear to a device with REQUIRED set needs
no hook, because the host end sends in clear until it is started.

Model test
~~~~~~~~~~

``tb_ide_model`` (``dv/unit/ide_model``, tests ``ide_model_s1`` and
``ide_model_s2``) calls the model over DPI and prints its results. Its
expected values are typed in from the documents it cites, or come from the
crypto library.

.. list-table:: Checks of ``ide_model_s1`` and ``ide_model_s2``
   :header-rows: 1
   :widths: 28 72

   * - Check
     - What is compared
   * - Known answers
     - AES-256 of FIPS-197 Appendix C.3. ``H``, ``E_K(Y0)``, the ciphertext,
       ``X1``, GHASH and the tag of "The Galois/Counter Mode of Operation
       (GCM)", Appendix B, test case 14. The counter block example of
       :ref:`ide` and two length blocks.
   * - GHASH against the library
     - The model's GHASH with the length block and the mask, against the
       library's AES-256-GCM tag, in 40 random cases.
   * - Construction
     - The keystream bytes of the third protected flit, slot by slot, and
       the tag of an epoch of three flits from the transmitter, against the
       tables of :ref:`ide` written out again in the test with the library's
       block function and a GHASH taken from the library's AES-256-GCM.
   * - Package
     - ``counter_block``, ``length_block``, ``mac_payload``,
       ``payload_mac``, ``swap_bytes``, ``dir_of_role`` and the constants of
       ``jy_ide_pkg`` against the model and the chapter.
   * - Receive rules
     - Every IDE cause with its ERR_INFO, the gap, the epoch-start rules, the
       bound, the longest epoch, UNVERIFIED at a link layer clear and not at
       a reset, the idle-close timer at exactly IDLE_CLOSE cycles, and the
       refused writes and starts, one case at a time in both modes. A flit
       whose slots are all empty passes in clear with REQUIRED set, and in
       the 256-byte mode a flit of returns alone passes in clear with REQUIRED
       set and with 8 flits ahead of an IDE.MAC without counting, and is
       ``UE_MALFORMED`` with the epoch-start bit. Inside the gap a flit of
       returns alone (256-byte mode) or an LLCRD (528-bit mode) is taken
       without counting as an IDE.Idle, and an LLCRD in the 256-byte mode's
       gap is ``UE_MALFORMED``.
   * - Transmitter into receiver
     - 40,000 cycles per mode of random protocol and all-data flits, flits of
       returns alone in the 256-byte mode, quiet spells, key switches at
       random EPOCH_LEN and IDLE_CLOSE, a link layer clear and, in the
       528-bit mode, an epoch of 257 flits. Every flit must decrypt to the
       flit built, every tag must match, each way of closing an epoch must
       occur, and a flit of returns alone must arrive unchanged and leave the
       keystream index and the epochs of both ends as they were.
   * - Two link layers
     - Two host-end link layers, one in each role, through a 40-cycle wire
       for 60,000 cycles per mode, both directions encrypted with REQUIRED
       set from the start: random messages of every class, CRC errors and
       their replays, retrains, key switches, acknowledgments held until the
       replay buffer fills, and a switch whose IDE.Start, fifth IDE.Idle,
       IDE.MAC and first protected flit after the gap are corrupted. Before
       the starts no message may arrive, but credits must (by LLCRD, or by a
       flit of returns alone). Every message must arrive once, in order and
       with its data, and every tag must match. Once traffic stops and every
       tag has been checked, the link must send no protected flit, IDE.MAC,
       flit of returns alone or LLCRD in 5,000 cycles after 1,000 cycles to
       settle.
   * - Hooks
     - Each hook against the far receiver in both modes: ``bad_tag`` and
       ``attack`` raise ``UE_IDE_MAC``, ``empty_mac`` ``UE_IDE_NO_EPOCH``,
       ``mac_ahead`` 9 ``UE_IDE_BOUND``, one IDE.Idle too few
       ``UE_MALFORMED``, ``stale_start`` ``UE_IDE_STALE_KEY``, a flit in
       clear ``UE_IDE_CLEAR``, and the attacker with the link taken down
       before the IDE.MAC sets UNVERIFIED. The attacker must name the message
       it changed, and the far end must deliver that message with the
       flipped bit before the tag fails.
   * - Gap without room
     - The far end holds its acknowledgments while end 0 switches keys, so
       the IDE.Idle flits of end 0 run out of replay room while it owes
       acknowledgments. Within 1,000 cycles end 0 must send an LLCRD or a
       flit of returns alone with acknowledgments inside its gap, which the
       far end takes inside the gap, and the switch must finish with no
       error once the acknowledgments are let go.
   * - Both gaps without room
     - Both ends hold their acknowledgments until both replay buffers are
       within 20 (528-bit) or 8 (256-byte) entries of full, then both start.
       Once both gaps wait with fewer than 4 free entries, both let their
       acknowledgments go. Each end must send an acknowledgment inside its
       own gap, and both gaps must end with no error.

The figures below come from ``make test``.

.. list-table:: Model test results
   :header-rows: 1
   :widths: 52 24 24

   * - Measurement
     - ``ide_model_s1``
     - ``ide_model_s2``
   * - Tags matched, transmitter into receiver (528-bit, 256-byte)
     - 548, 1,218
     - 790, 1,152
   * - Flits of returns alone, transmitter into receiver (256-byte)
     - 165
     - 185
   * - Tags matched, two link layers (528-bit, 256-byte)
     - 2,819, 647
     - 2,470, 535
   * - Flits replayed, two link layers (528-bit, 256-byte)
     - 8,507, 1,113
     - 8,684, 1,307
   * - Flits of returns alone accepted in clear, two link layers (256-byte)
     - 595
     - 611
   * - Protected flits, IDE.MAC, flits of returns alone and LLCRD sent in
       5,000 idle cycles, two link layers (both modes)
     - 0
     - 0
   * - Acknowledgments that end 1 waits for while the gap of end 0 stalls,
       before and after 1,000 cycles (528-bit, 256-byte)
     - 58 to 255, 17 to 63
     - 64 to 255, 17 to 63
   * - Acknowledgment flits that end 0 sends inside its stalled gap, and
       that ends 0 and 1 send inside their gaps when both stall (both
       modes)
     - 2; 2 and 1
     - 2; 2 and 1

An idle link with encryption on falls silent in both modes. At most one
acknowledgment stays owed at each end, because the flush timer of the link
layer waits for more than one.

The host end forms a tag at once and prepares a key as its last word is
written, where the device takes up to 1,024 cycles. When one accepted
protected flit breaks a link layer rule and an IDE rule, the host end logs
the IDE rule first, except ``UE_IDE_CLEAR``, which it logs after the link
layer checks.

Link encryption tests
---------------------

The top-level testbench runs link encryption on both ends of the link when you
give it ``+ide``. Without ``+ide`` it writes no encryption register, the C
host end keeps encryption off, and every other test runs as before. The tests
with ``+ide`` link ``dv/model/jy_ide.c`` and ``dv/model/jy_lanes_ide.c`` and
the crypto library (``c:dv/model/jy_ide.c c:dv/model/jy_lanes_ide.c
l:crypto`` in ``dv/tests/tests.txt``). The builds with the host-role RTL as
far end (``tb_far_rtl.f``) do not take ``+ide``, because the testbench has no
register interface to that instance's key slots.

Bring-up and checks
~~~~~~~~~~~~~~~~~~~

Once both link layers are active, the testbench starts both directions as the
software rules of :ref:`ide` describe. For the device's transmit direction it
loads a new key into a receive slot of the host end, writes the same key into
the device's transmit slot over APB, waits until IDE_STATUS shows the slot
fresh, and writes IDE_CTRL with TX_SLOT and TX_START. For the host end's
transmit direction it loads the device's receive slot first, waits for its
fresh bit, and then loads and starts the host end. Every key is drawn from a
random stream of its own (``tb.ide``), so no key is used twice. A key switch
loads the other slot only once the transmitter shows no start in progress and
the receiver shows the slot of the last start in use. The same bring-up runs
again after every event that clears the link layer (``rst``, ``por``,
``far``, ``ll_reset`` and the error events). Traffic runs from link up, so
the first messages go in clear unless a test sets REQUIRED.

After the traffic, the testbench waits until both monitors see every epoch
closed and its IDE.MAC sent, and then checks the following:

* CNT_IDE_TAGS, counted from the last bring-up, is above zero and equals the
  tags that the monitor matched on the host end's IDE.MAC flits.
* The tags that the host end matched equal those that the monitor matched on
  the device's IDE.MAC flits, and every IDE.MAC matched.
* The host end logged no encryption error and no tag mismatch.
* IDE_STATUS shows both directions in use on the slots last started, no start
  in progress, no fresh slot and no refused write or start.
* IDE_LOG.UNVERIFIED is clear after a test without an event and after
  ``rst``, ``por``, retrains and lane events, and is as the test states
  otherwise.

At reset the testbench also reads the reset values of IDE_CTRL, IDE_EPOCH
(0x00400020), IDE_STATUS, IDE_LOG and CNT_IDE_TAGS.

Flit monitors
~~~~~~~~~~~~~

The flit monitors decrypt what they decode. Each one follows the IDE.Start
flits of its transmitter and takes the key of the slot that the IDE.Start
names from the testbench, which tells them every key it loads. It keeps the
key and the protected flit index of every sequence number, so a replayed flit
is decrypted with the key and index of its first copy. Each monitor also runs
the receive rules of :ref:`ide` from ``jy_ide.c`` on the flits as sent: the
gap, the epoch-start bit, the bound, the longest epoch and the tag of every
IDE.MAC. They also check the transmit rule of the gap, so an LLCRD or a
256-byte flit of returns alone between IDE.Start and the last IDE.Idle must
carry acknowledgments. A rule that the device breaks on its lanes fails the
test. A rule that the host end breaks fails it too, unless a test hook of the host end
breaks it on purpose, and the first such rule gives the cause and ERR_INFO
that the device must log.

The monitors also know the flit kinds ``idestart``, ``ideidle``, ``idemac``
and ``idefirst`` (the first protected flit after the gap of an IDE.Start) for
``+faults``, and the host end's ``+host_faults`` reach them through its
``crc`` action.

Plusargs of link encryption
~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Plusarg
     - Effect
   * - ``+ide``
     - Link encryption on both ends, started after every link up
   * - ``+ide_epoch_len=N``, ``+ide_idle_close=N``
     - IDE_EPOCH of the device and the same settings at the host end
       (``+ide_far_epoch_len``, ``+ide_far_idle_close`` set the host end
       alone)
   * - ``+ide_required``, ``+ide_far_required``
     - REQUIRED at both ends, or at the host end only. The monitors then fail
       any protocol flit sent in clear
   * - ``+ide_switches=PLAN``
     - Key switches after link up, for example ``d2000,h3000,b5000``: the
       device, the host end or both, that many cycles after link up
   * - ``+ide_switch_owed``
     - Hold each switch of the device until it owes chunks after its last
       flit and an IDE.MAC of it is pending
   * - ``+ide_hold_period=P``, ``+ide_hold_length=L``
     - The host end returns no acknowledgment for L cycles of every P, so the
       device's replay buffer fills and its IDE.MAC waits for room
   * - ``+ide_gap_both=N``, ``+ide_gap_far_wrap=W``
     - Load both directions' keys at link up and start neither. Once the host
       end holds N acknowledgments, request both starts in one cycle (the
       host end's first, then TX_START at the device). W sets the host end's
       wrap value in the mode of the test
   * - ``+ide_far_short_epochs``
     - The host end closes its epochs after 1, 2, 3, 1, ... protected flits
       wherever no chunks are owed, in traffic too, and sends each IDE.MAC as
       its next flit
   * - ``+event=ide_error``, ``+ide_fault=NAME``, ``+ide_attack=N``
     - At the event, a fault that the device must log as an uncorrectable
       error, then 300 cycles and LL_Reset. ``bad_tag``, ``empty_mac``,
       ``bound`` (9 flits ahead of an IDE.MAC), ``gap`` (31 IDE.Idle flits),
       ``stale_start``, ``load_early``, ``clear`` (a session in clear with
       REQUIRED at the device), ``attack_mac`` and ``attack_down`` (the wire
       attacker on the Nth protected flit with a data chunk, then the
       IDE.MAC, or a malformed flit before it)
   * - ``+ide_readback``
     - Write every key word of the four slots and read each one back as zero
   * - ``+ide_first_write``
     - With ``rst``, ``por`` or ``ll_reset``, write a transmit key from the
       first cycle after the reset ends, or from the first access after
       LL_Reset reads 0, and see the slot fresh 1,100 cycles later
   * - ``+ide_expect_unverified=V``, ``+ide_expect_write_refused``
     - IDE_LOG.UNVERIFIED and IDE_STATUS.WRITE_REFUSED at the end
   * - ``+ide_window``, ``+ide_measure_mac``, ``+ide_measure_switch``
     - The measures given below

Cover points of link encryption
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Plusarg
     - The test fails unless
   * - ``+ide_expect_owed_stop=N``
     - the device's lanes left data for a retrain with at least N chunks owed
   * - ``+ide_expect_owed_replay=N``
     - the device began a replay with at least N chunks owed after its last
       new flit
   * - ``+ide_expect_ahead=N``
     - at least N protected flits of the device went ahead of one of its
       IDE.MAC flits (the rules allow 8 at most)
   * - ``+ide_expect_es_data``
     - an epoch of the device closed by length on a flit with a data header
   * - ``+ide_expect_idle_pending``
     - an IDE.MAC of the device was pending while the next epoch sat idle
       past IDLE_CLOSE
   * - ``+ide_expect_closes_idle=N``
     - N epochs of the device closed at an IDE.MAC and none by length
   * - ``+ide_expect_longest=N``
     - an epoch of the host end held N flits
   * - ``+ide_switch_owed``
     - a start was requested with chunks owed and an IDE.MAC pending
   * - ``+ide_gap_both=N``
     - both starts were requested, both gaps were open in one cycle, each
       end sent an acknowledgment inside its gap and both gaps ended

Measures with link encryption
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Measure
     - How it is taken
   * - Idle latency, receive latency, replay, read bandwidth
     - As without encryption (``+measure``), on the decrypted messages. The
       bandwidth comes from the read data that reaches the host, so IDE.MAC
       flits count against it.
   * - Messages around an IDE.MAC (``+ide_measure_mac``)
     - Every read whose AXI R beat falls from 8 cycles before to 2 cycles
       after the first lane word of an IDE.MAC of the device must reach the
       lanes within 5 cycles, and every one of the 11 offsets must occur.
   * - Full-rate stream (``+ide_window``)
     - Between the 10th and the 90th percentile of the device's messages,
       every flit of the device must be a protected flit or an IDE.MAC.
   * - Key switch (``+ide_measure_switch``)
     - Every read whose R beat falls between a switch request of the device
       and the end of its IDE.Idle gap reaches the lanes within 5 cycles of
       the later of the two.

Continuous integration
----------------------

``.ci/run`` installs the Debian packages that the targets use, checks that
the tools are on the path and then runs ``make lint``, ``elab``, ``formal``,
``test``, ``coverage`` and ``mutants`` side by side. The targets share one
make jobserver with a slot for each core that ``nproc`` reports, and the test,
coverage and mutant runners, the lint runs and the formal tasks each take a
slot for every job that they start. Together they therefore never run more
jobs at once than the machine has cores, and a core that one target leaves
idle at the end of its run is taken by another. Note that a simulator run also
keeps a second thread busy with its builds for most of the run, so while many
tests run the machine carries up to twice as many busy threads as cores, as it
does under ``make test`` alone. Each line of output starts with the name
of its target in brackets, the whole output of each target is kept in its own
log, and the run ends with a pass or fail line for every target and the
closing line of the test summary. A target that fails, or that ends without a
status, fails the run.

.. list-table::
   :header-rows: 1
   :widths: 18 22 60

   * - Target
     - Tool
     - Runs
   * - ``lint``
     - Verilator, slang
     - Every shipped build and the extra tops, each as its own run
   * - ``elab``
     - Synthesis lint
     - Every shipped build and the extra tops, one after another
   * - ``formal``
     - SymbiYosys
     - Every task of every job in ``formal/``, each as its own run
   * - ``test``
     - The simulator
     - Every test of ``dv/tests/tests.txt`` once, on its seed
   * - ``coverage``
     - Verilator
     - The tests of the coverage test set (``dv/coverage/tests.txt``) once
       more, on the same seed, in the coverage builds
   * - ``mutants``
     - The simulator
     - The unchanged copy and every mutant of the units in CI, each against
       its test

One run of ``.ci/run`` on commit ``4613b0e``, in a fresh clone with an empty
home folder on an 8-core machine with no other job running, passed with
3,041 s for the six targets side by side, after the packages and the tool
check. Each target's time below counts from the start of the targets, so it
includes the time that it waited for a free slot. A run on commit ``a1ee7cd``,
with 441 tests, took 1,334 s on the same machine, and an earlier run on commit
``c6368ca``, on an 8-core machine shared with other runs (a load of 11 to 17),
took 1,819 s. The cause of the longer run on ``4613b0e`` was not measured
beyond the 60 added tests.

.. list-table::
   :header-rows: 1
   :widths: 25 25 50

   * - Target
     - Finished after
     - What ran
   * - ``elab``
     - 44 s
     - Every shipped build and extra top
   * - ``lint``
     - 554 s
     - Every run clean
   * - ``formal``
     - 1,361 s
     - Every task passes (34 tasks)
   * - ``mutants``
     - 1,842 s
     - 58 rows: 55 killed, 2 equivalent, 1 waived
   * - ``coverage``
     - 1,960 s
     - The 46 tests of the coverage test set in 17 builds, every threshold
       met (99.5 % of lines, 99.1 % of branches, 24 of 24 cover points)
   * - ``test``
     - 3,040 s
     - 501 tests: 482 pass and the 19 known issues fail, 13,723 s of CPU time
       in all

Every test therefore runs in the simulator for its verdict, and the tests of
the coverage set run once more under Verilator for coverage. Neither run can
stand in for the other. The simulator counts no line or branch coverage, and its
Verilator-compatible front end builds the testbench without coverage points.
A Verilator run cannot give the verdict of ``make test`` either, because
Verilator runs in two states and does not check some sequence operators, so
a test can pass there that fails in the simulator (the known issues that name
``coverage:`` tests list the other direction).

You can run several targets side by side in the same way with make's own
``-j``, for example ``make -j8 test coverage JOBS=8``, which runs the tests
and the coverage builds in eight slots in all. Without ``-j`` the targets run
one after another, each with ``JOBS`` jobs.
