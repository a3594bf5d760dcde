Verification
============

The top-level testbench connects ``jy_c2c`` in the device role, back to back
through a lane model, to a second ``jy_c2c_link`` in the host role. A C
reference model, called over DPI, drives the host end's five class ports as
the host agent and predicts every transfer that the device end must make at
its AXI4 and cache ports. Flit monitors decode the lane words of both
transmitters. The expected values come from the model, which was written from
this specification without reference to the RTL. Where the two disagree, the
specification decides.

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
       register controls are tied to the register defaults: credits of 32,
       64, 64, 128 and 128 (0 for the cache classes when ``CACHE_EN`` is 0),
       Ack Force Threshold 0x10 and flush timer 0x20.
   * - ``tb_lane_channel``
     - One direction of the lanes: a 40-cycle wire, a skew of 0 to 6 cycles
       per lane, a bit offset per lane, lane reversal, dead lanes, lost lock
       and bit errors (one at a time, or at a random rate).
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
   * - ``tb_host_agent``
     - Passes messages between the host end's class ports and the model.
   * - ``dv/model/jy_host.c``
     - Host agent. It issues memory reads, full, 32-byte and partial writes
       and ``MEM_INV`` with 8-bit tags, never two requests to one line in
       flight, and keeps the expected contents of accelerator memory. As
       home agent for host lines it answers the cache's requests with GO and
       data, or ``GO_I`` and ``GO_WRITEPULL`` for evictions, under the
       snoop-conflict rule, with completion IDs, and sends snoops.
   * - ``dv/model/jy_device.c``
     - Transaction-level model of the device end. From each host message it
       predicts the AXI transfer (address, ID, strobes, data, user bits) or
       the cache-port transfer, and from each AXI response and cache-port
       input it predicts the message that must reach the host.
   * - ``dv/model/jy_lanes.c``
     - Flit monitors on the lanes of both transmitters. Each one follows the
       training words, descrambles the data words, runs the gearbox and
       decodes every flit.
   * - ``dv/model/jy_measure.c``
     - Latency and bandwidth figures, each printed with its target and a
       pass or fail.

You run one test, or every test whose name matches a pattern, through the
test runner, for example::

   make test TESTS='^c2c_mix$'

The runner takes the simulator command from ``tools/tools.mk`` and keeps each
log under ``build/tests``.

``make test`` runs every line of ``dv/tests/tests.txt``. The same sources
build with Verilator 5.052 (``--binary --timing --assert`` with the C files
and ``-Wno-TIMESCALEMOD``), which is used for coverage. ``dv/tb/tb_nocache.f``
and ``dv/tb/tb_nospare.f`` build the testbench with ``CACHE_EN`` at 0 and
``SPARE_LANES`` at 0.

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
   * - ``+event=NAME``, ``+event_at=C``, ``+event_lane=L``
     - One event C cycles after link up: ``rst``, ``por``, ``far`` (reset of
       the host end), ``ll_reset``, ``retrain``, ``kill_lane`` or
       ``lock_drop``
   * - ``+expect_corr=MASK``, ``+expect_err=V``, ``+proto_allowed=MASK``
     - Bits that CORR_STATUS must show at the end, the expected ERR_STATUS,
       and PROTO_STATUS bits that may be set
   * - ``+first_access``
     - Check the value of the APB read that completes at the first rising
       edge after the functional reset ends
   * - ``+measure=1``, ``+measure=2``, ``+measure=3``
     - Fail the test on a missed bandwidth, latency or replay target
   * - ``+max_cycles=N``
     - Watchdog bound, 400,000 cycles by default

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
     - An uncorrectable event at the host end fails the test, except a fresh
       far link layer after a reset of the device.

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
     - As ``c2c_mix`` with the lanes reversed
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
       (degraded to x8)
     - Repair, degrade
   * - ``c2c_lane_kill``, ``c2c_nospare_kill``
     - A lane dies in mid-traffic, in the default build and without spares
     - Retrain with repair or degrade, no message lost
   * - ``c2c_lock_drop``, ``c2c_retrain``
     - A lane loses lock for 20 cycles, and software requests a retrain
     - Retrain with the link layer kept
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
   * - ``c2c_ll_reset``
     - LL_Reset in mid-traffic with reads and snoops outstanding
     - DR9, DR10

Latencies are measured in cycles between the rising edges that sample the two
events. The receive latency of each read is checked against 6 cycles plus the
deskew of the lane that carries the flit's last word. Read bandwidth is
reported in lines per cycle and in GB/s at 400 MHz.

Results
-------

The figures below are from the simulator on the seeds of ``tests.txt``. 25 of
the 30 top-level tests pass. The five that fail are in
``dv/tests/known_issues.txt``.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Target
     - Test
     - Measured
     - Result
   * - Idle message to the lanes, at most 5 cycles
     - ``c2c_latency``, ``c2c_latency_skew``
     - 4 and 5 cycles to the first lane word (7 to the last)
     - pass
   * - Last lane word to the on-chip port, at most 6 cycles plus the deskew
     - ``c2c_latency``, ``c2c_latency_skew``
     - 5 cycles without skew, 11 at 6 cycles of skew (bound 12)
     - pass
   * - Replay, at most the round trip plus 20 cycles
     - ``c2c_replay``, ``c2c_replay_skew``
     - 104 cycles (bound 122), 118 at 6 cycles of skew (bound 134)
     - pass
   * - Read bandwidth, at least 0.684 lines per cycle (17.5 GB/s)
     - ``c2c_bw_read``
     - 0.776 lines per cycle (19.9 GB/s)
     - pass

.. list-table:: Failing tests
   :header-rows: 1
   :widths: 22 78

   * - Test
     - Failure
   * - ``c2c_first_access``
     - The APB read of LL_CAP that completes at the first rising edge after
       the functional reset ends returns 0 with ``pslverr_o`` low, not
       0x0000FF01.
   * - ``c2c_reset_por``
     - The same read after ``por_rst_ni`` returns 0.
   * - ``c2c_reset_rst``
     - When ``rst_ni`` falls while an R beat waits, the subordinate, reset
       with the block, drops RVALID, and the handshake assertions of
       ``jy_memtrk`` and ``jy_pack`` fire before the functional reset asserts.
       The APB read in the first cycle after ``rst_ni`` also returns 0.
   * - ``c2c_ll_reset``
     - After LL_Reset the host end receives the device's new INIT.Param
       before the sideband announces the fresh link layer, logs
       ``UE_SECOND_INIT`` and never restarts.
   * - ``c2c_cache_random``
     - A request presented two cycles after the cache accepted the
       ``CK_READ`` of the previous request to the same line is completed
       with ``err`` as a second request and never reaches the host.

Cover points
~~~~~~~~~~~~

The flit monitors count the cases that the design review asked for.

.. list-table::
   :header-rows: 1
   :widths: 50 26 24

   * - Cover point
     - Test
     - Count
   * - Flits with four requests of one class
     - ``c2c_pack_reads``
     - 90
   * - Flits completing two data messages of one class
     - ``c2c_pack_write32``
     - 92
   * - All-data flits in the read stream
     - ``c2c_bw_read``
     - 1,500
   * - All-data flits in the write stream
     - ``c2c_alldata``
     - 1,137

Snoops to lines with a pending request, and snoop responses that give away a
line with a pending eviction, are reached by ``c2c_cache_conflict`` but not yet
counted.

Not run yet
-----------

The following are not run yet, and each counts as failed until it is:

* the coverage run in Verilator (the testbench builds and runs there, but
  line, branch and cover-point figures have not been collected);
* the layout-size build with 64 replay entries and 32 trackers, and the
  two-way data test at 64 entries (DR2);
* a test that fills the replay buffer while a Retry.Req is lost (DR3), and
  directed tests with a corrupted Retry.Frame, a corrupted Retry.Ack and a
  late Retry.Ack (DR4);
* a full cache tracker with a DirtyEvict held on REQ while a snoop takes the
  line (DR7 in its directed form);
* ``GO_ERR`` answers, and a cache request presented during link down;
* the corner cases of a corrupted INIT.Param, a CRC error on a Retry.Ack,
  sequence wrap as the Ack Force Threshold fires, and a lane dying
  mid-replay.
