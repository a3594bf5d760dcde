.. _design-review:

Design review
=============

The architecture plan was reviewed by working concrete cases through it. Each
row gives a failing case that a review showed, the fix now in the design, and
the test or run that covers it.

.. list-table::
   :header-rows: 1
   :widths: 5 30 7 30 20 8

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
     - Status
   * - DR1
     - One host flit can complete four memory requests, or the end of one line
       and a whole 32-byte write. A receive queue that takes one write per
       cycle loses three of them, because the receive path cannot stall.
     - high
     - Each receive queue takes all the messages one flit can complete in a
       cycle. Header queues are banked by entry index, and data queues gather
       chunks in a line register and write two banks by entry parity.
     - Top-level test with flits packed full of one class, and a 32-byte
       write stream
     - Passed in ``make test``: c2c_pack_reads, c2c_pack_write32, unpack_s1, unpack_s2
   * - DR2
     - With three replay entries free, a flit with a data header and three
       chunks leaves one chunk owed. The flit that would finish it is refused
       for lack of space, and LLCRD cannot go out while data is owed. With
       both ends in this state neither can acknowledge, and the link
       deadlocks.
     - high
     - A protocol flit is sent only while the free entries cover the empty
       entry, the two LLCRD entries, the flit itself and every flit needed to
       finish the data owed after it. Flits that only finish owed data may
       use that reserve.
     - Retry model in rumur, SVA on the reservation, two-way data test with
       64 replay entries
     - Passed in ``make model`` (retry model) and ``make test``: c2c_llrb64_twoway, llctl_data_owed_reserve
   * - DR3
     - With all W + 1 entries unacknowledged, the write pointer equals the
       requested sequence number, so a Retry.Req replays nothing and W + 1
       flits are lost. Full_Ack also cannot count W + 1.
     - high
     - At most W flits are unacknowledged, so one entry is always empty, and
       the counters hold W + 1.
     - Retry model in rumur, SVA, tests that fill the buffer of either end
       while the other end's Retry.Req is lost
     - Passed in ``make formal`` (jy_llr) and ``make test``:
       c2c_llrb64_lost_req, c2c_llrb64_lost_host_req. Passed in
       ``make model`` (retry model), which at the sizes that finish does not
       catch the removal of the rule (known issues)
   * - DR4
     - A Retry.Frame corrupted while the receiver waits for Retry.Ack causes a
       second Retry.Req. The second replay of the same flits is taken as new
       data, so messages are delivered twice. A Retry.Ack that arrives late,
       after a timeout, does the same.
     - high
     - Retry.Req is sent when the receiver leaves the normal state and again
       only on timeout, and errors are ignored while it waits. Each
       Retry.Ack makes the receiver discard (Eseq − Echo_Eseq) mod (W + 1)
       flits. A Retry.Req outside the unacknowledged range is uncorrectable.
     - Retry model in rumur, directed tests with a corrupted Retry.Frame, a
       corrupted Retry.Ack and a late Retry.Ack
     - Passed in ``make model`` (retry model) and ``make test``:
       c2c_frame_wait, c2c_frame_last, c2c_ack_crc, c2c_late_ack,
       llctl_late_retry_ack
   * - DR5
     - Decoding the kind of flit N + 1 needs the data still owed after flit N,
       which slot decode produced a cycle too late. An all-data flit was then
       read as a header and could look like an LLCRD or INIT.Param.
     - high
     - ``jy_llctl`` computes the next owed count from the flit header in the
       CRC cycle and registers it.
     - Write stream with every fifth flit all-data, random traffic with mixed
       Sz and BE
     - Passed in ``make test``: c2c_alldata, c2c_mix
   * - DR6
     - The packer cycle chained eligibility, four dependent slot picks, the
       reserve test, the 128-bit slot muxes and the header encode, about
       3.4 ns against the 2.5 ns clock.
     - high
     - Cycle 1 assigns slots from registered age order, credit flags and a
       registered reserve flag. The slot muxes and header encode move to
       cycle 2 with the CRC.
     - Synthesis and timing of the full-size design
     - Met in ``make synth``: two runs of the release tree give worst slack
       +42.2 ps and no negative slack. The packer loop now assigns slots from
       registered ready flags and credit flags, and its worst path has 167.0
       ps or more (:ref:`timing-closure`).Run in ``make pnr``: the layout build meets 400 MHz after
       routing, at the slow and fast corners (:ref:`layout`)
   * - DR7
     - A snoop takes a line whose DirtyEvict is still held on REQ because
       all tracker entries are in use. The eviction is not marked, so the
       later GO_WRITEPULL pulls stale data from the cache without Bogus and
       overwrites a newer write by another agent.
     - high
     - A request is pending from the cycle its valid rises. Snoop responses
       that give a line away are compared with pending evictions, with an
       entry allocated in the same cycle and with a DirtyEvict held on REQ,
       and the mark is carried into the entry.
     - Snoop model in rumur, directed test with a full tracker and a held
       DirtyEvict
     - Passed in ``make model`` (snoop and snoop pipeline models), ``make formal`` (jy_cachetrk) and ``make test``: c2c_layout_held_evict, cachetrk_held_dirty_evict
   * - DR8
     - ``rst_ni`` alone in mid-traffic with AXI reads outstanding. After the
       reset a new read reuses an ID and receives the old read's data, and
       the cache waits forever for a request the block has forgotten.
     - high
     - Both resets cover the AXI4 and cache interfaces, and the subordinate
       and the cache are reset with the block.
     - Reset tests in mid-traffic for each reset alone, with an access in the
       first cycle after it
     - Passed in ``make test``: c2c_reset_rst, c2c_reset_por, c2c_reset_rst_cache, c2c_reset_por_cache, c2c_first_access
   * - DR9
     - A reset of the device alone looks like a retrain to the host. The
       device's new INIT.Param is a second INIT.Param there, and a Retry.Req
       from the host reads stale replay buffer contents.
     - medium
     - After a reset or LL_Reset the sideband announces a fresh link layer,
       in enough frames that one sideband bit error cannot hide it, and the
       far end clears its own link layer and reinitializes instead of
       retraining with its state kept.
     - Device reset and LL_Reset tests in mid-traffic, and resets and
       LL_Reset soon after INIT.Param with sideband bit errors
     - Passed in ``make test``: c2c_reset_rst, c2c_reset_por,
       c2c_reset_far, c2c_ll_reset, the c2c_rst_fresh_sb_error,
       c2c_host_reset_fresh_sb_error, c2c_ll_reset_fresh_sb_error and
       c2c_host_ll_reset_fresh_sb_error tests,
       train_fresh_sideband_errors, and LL_Reset in the cycle of INIT.Param,
       before INIT.Param and in the training states in both roles and both
       modes (the c2c_ll_reset_at_init, c2c_ll_reset_before_init,
       c2c_ll_reset_in_training, c2c_host_ll_reset_at_init,
       c2c_host_ll_reset_before_init, c2c_host_ll_reset_in_training tests,
       their c2c256 forms and the far RTL forms), llctl_init_ll_reset,
       llctl_early_ll_reset and train_ll_reset_states
   * - DR10
     - During link down the cache holds a snoop response and the subordinate
       holds an R beat because ready is low. After LL_Reset both are taken
       into the new session and answer a reused tag.
     - medium
     - During link down R, B, snoop responses and their data stay ready and
       are dropped, and nothing new reaches AXI or the host. The link comes
       up only after AXI and the snoop table have drained.
     - Link-down test with snoops and reads outstanding, then LL_Reset
     - Passed in ``make test``: c2c_error_ll_reset
   * - DR11
     - The memory tracker's table needed two reads (R and B) and two writes
       (AR and AW) per cycle from a 1R1W array, and a synchronous tag read
       added a cycle to the read data path.
     - medium
     - The host's 8-bit tag is the AXI ID, so R and B need no table read.
     - Read and write mix at full rate, transmit latency of read data
     - Passed in ``make test``: memtrk_s1 (one AR, AW with W, R and B per cycle), c2c_latency
   * - DR12
     - The replay budget left out the deskew. At 6 cycles of skew a replay
       takes 107 + 2F cycles, which is over the bound when F is 8.
     - medium
     - The round trip counts each receiver's deskew, and F is small enough
       for both Frame sequences, the buffer read and the gearbox holds to fit
       in the 20-cycle margin.
     - Replay latency test at maximum skew with the gearbox phase swept
     - Passed in ``make test``: c2c_replay_sweep (all 33 gearbox phases at 6 cycles of skew)
   * - SR1
     - A cache tracker entry is reused before the host has received the old
       transaction's last message. Late write-back data or a late CompAck is
       then matched to the new transaction, which is for another line.
     - high
     - GO and GO_WRITEPULL carry a host completion ID, which CompAck and
       write-back data return. The host reuses an ID only after it has
       received them. The snoop model has two lines and tag reuse.
     - Snoop model with two lines, directed tag-reuse test
     - Passed in ``make model`` (two lines) and ``make test``: c2c_layout_index_reuse, cachetrk_tag_reuse
   * - SR2
     - The accelerator cache keeps host lines across a link restart. After
       the host's directory was reset, the cache hits on stale data.
     - high
     - The flush handshake (``cache_flush_req_o``, ``cache_flush_ack_i``)
       holds the link down until the cache has invalidated every host line.
       Requests held on REQ during link down are accepted and completed with
       an error.
     - Link-restart test that checks the cache was flushed and no stale line
       survives
     - Passed in ``make test``: c2c_ll_reset_flush, c2c_error_ll_reset
   * - SR3
     - During an outage in both directions, LLCRDs that carry only credits
       use up the replay reserve at both ends. Neither end can then send the
       acknowledgments that would free it.
     - high
     - The two reserved entries are used only by an LLCRD with a nonzero
       Full_Ack. An LLCRD that carries only credits obeys the same limit as a
       protocol flit. The retry model includes such LLCRDs and outages in
       both directions.
     - Retry model with credit-only LLCRDs and two-way outages, directed test
     - Passed in ``make test``: c2c_llrb64_outage, which reaches
       credit-only LLCRDs from the device only. Passed in ``make model``
       (retry model), which carries credit-only LLCRDs but at the sizes that
       finish does not catch the removal of the rule (known issues)
   * - SR4
     - 64 Mem Data credits over a credit loop of about 102 to 114 cycles carry
       only 0.56 to 0.63 lines per cycle, below the 0.684 target.
     - medium
     - The Mem Data receive queues are 128 deep at both ends, and
       :ref:`interface` states the host credits that the read target needs.
     - Bandwidth test with the host at its default credits and full skew
     - Passed in ``make test``: c2c_bw_read (0.776 lines per cycle at the default host credits and 6 cycles of skew)
   * - SR5
     - ``rst_ni`` asserted asynchronously can make a sticky error log capture
       a false or metastable value.
     - medium
     - ``rst_ni`` passes through two flops before it resets the functional
       logic, and sticky fields stop taking hardware and APB writes one cycle
       earlier. ``por_rst_ni`` stays fully asynchronous.
     - Reset test that asserts ``rst_ni`` during error traffic and checks the
       sticky log, and an SVA that sticky fields take no write while sticky
       writes are disabled
     - Passed in ``make test``: c2c_error_rst, c2c_reset_rst_errors, csr
   * - DR13
     - A bit error in a lock word during training ends a working lane's
       alignment, and the lane is judged bad at the end of LOCK. With
       ``c2c_mix`` traffic on seed 302 at 100,000 ppm and a retrain, the
       device reported host transmit lane 0 bad at bring-up and lane 2 after
       the retrain, so a wire error cost a repair or a degrade.
     - high
     - An aligned lane checks its own offset only, and only 16 misses in a
       row end its alignment. Every entry to HELLO restarts the search. The
       C host end follows the same rule and checks both lanes-good reports
       with bit errors on the lanes.
     - Unit tests of the alignment and the judgment under bit errors, stuck
       and dead lanes; the seed 302 case and a seed sweep at the same rate,
       which must end at x16 with no repair or degrade
     - Passed in ``make test``: lphy_rx_align_s1, lphy_rx_align_s2,
       train_lane_errors_s1, train_lane_errors_s2, c2c_align_errors,
       c2c_align_errors_s303 to c2c_align_errors_s306,
       c2c_reports_bit_errors, c2c_reports_reset_errors,
       c2c_reports_retrain_errors, c2c_outage_reports
   * - DR14
     - A far end that is not running, or that starts late, leaves this end in
       HELLO with no time limit, and FAILED is left only on a retrain
       request. A far end held in reset during training so needs a register
       write before the link comes up.
     - high
     - Every training state that waits on the far end has a time limit
       (HELLO, LOCK, REPORT, DESKEW, DESKEWED, ACTIVE until the far start of
       data, and FAILED). On expiry training starts again from HELLO by
       itself, and the restart is counted (CNT_TRAIN_RESTART), logged
       (CORR_STATUS.TRAIN_RESTART, LINK_STATUS.TIMEOUT_STATE) and can raise
       the interrupt.
     - Unit test of every limit; top-level tests with the far end held in
       reset past the HELLO limit, a far end that never starts, all lanes
       cut in training, and stale frames sent on purpose
     - Passed in ``make test``: train_limits, train_s1, train_s2,
       c2c_train_far_late, c2c_train_far_absent, c2c_train_cut,
       c2c_train_stale
   * - DR15
     - Two bit errors in one 48-bit sideband frame, one in the idle bits that
       starts the receiver up to 8 cycles early and one on the last
       separator, pass the framing checks and leave the frame to the CRC
       alone. About one message value in 2,000 is then taken wrongly.
     - high
     - A 61-bit frame with two start bits and a mark and a separator after
       every byte, a receiver armed only after 136 high cycles, and a frame
       dropped when the line moves within two cycles of a sample. Every
       error of one or two bits is caught for every message value, without
       relying on the CRC for a frame read out of step.
     - Sideband unit test over every one-bit error and every pair of error
       positions at several cycle offsets and frame values; top-level
       sideband fault tests
     - Passed in ``make test``: sideband_errors, sideband_errors_p1 to
       sideband_errors_p10, c2c_sb_frame_bits,
       c2c_sb_train, c2c_sb_burst, c2c_sb_retry, c2c_sb_traffic,
       train_sideband
   * - DR16
     - A snoop with an opcode of 2 to 15 reaches the cache port unchanged,
       and a Cache Data message with an opcode other than DATA is taken as
       DATA. Nonzero unused message fields pass unchecked.
     - high
     - The link layer refuses a flit that holds an unassigned snoop, GO or
       Cache Data opcode or a nonzero unused field, as ``UE_MSG_FIELD``
       (cause 13) with the message's low 32 bits in ERR_INFO, and the link
       goes down. Memory opcodes and tags stay with the memory tracker,
       with the reasons given in :ref:`link-layer`.
     - Unit test of every opcode and field of every class; one top-level
       test per class with a lane fault that rewrites the opcode with the
       CRC kept good
     - Passed in ``make test``: llctl_fields, llctl_fields_nocache,
       llctl_fields_host, c2c_wire_opcode_cache_req,
       c2c_wire_opcode_cache_rsp, c2c_wire_opcode_cache_data,
       c2c_wire_opcode_mem_req, c2c_wire_opcode_mem_data,
       c2c_wire_field_mem_req_id, c2c_wire_field_cache_rsp_addr,
       c2c_wire_field_mem_data_flag
   * - DR17
     - The span that bounds a Retry.Ack's discard count saturates at 255, so
       after 255 accepted flits the Echo_Eseq check accepts every value.
     - medium
     - The span is 9 bits and stops at 256, and a second count, the flits
       accepted since the last Retry.Req, bounds the discard count from
       below. A Retry.Ack outside the two is ``UE_RETRY_ACK``.
     - Unit test with a stale Retry.Ack; top-level test that passes 255
       accepted flits before a Retry.Ack with an out-of-range Echo_Eseq;
       the replay buffer proofs
     - Passed in ``make test``: llctl_retry_ack_stale, c2c_wire_echo_span,
       c2c_wire_echo; passed in ``make formal`` (jy_llr)
   * - DR18
     - A ``MEM_WR`` in a flit with a byte-enable chunk, or a ``MEM_WR_PTL``
       in a flit without one, is written with the byte enables that the flit
       gives, whatever its opcode says, and nothing is logged.
     - high
     - The link layer refuses the flit as ``UE_MSG_FIELD`` (cause 13) with
       the message's low 32 bits in ERR_INFO, and the link goes down, so no
       such write reaches AXI4.
     - Unit test of both write opcodes against both ``be`` values at every
       message position and size; one top-level test per case with a lane
       fault that rewrites the opcode with the CRC kept good
     - Passed in ``make test``: llctl_fields, llctl_fields_nocache,
       c2c_wire_be_mem_wr, c2c_wire_be_mem_wr_ptl

256-byte flit mode
------------------

The plan of the 256-byte flit mode was reviewed in the same way before its RTL
was written, by working cases through the new section with only the
requirements and the plan at hand.

.. list-table::
   :header-rows: 1
   :widths: 5 30 7 30 20 8

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
     - Status
   * - FR1
     - A lane loses lock after beat 1 of a flit whose messages and credits
       were already taken. Resuming at beat 2 puts the two ends' flit
       boundaries two beats apart, and restarting at beat 0 reuses the
       flit's sequence number and rows, so its messages are lost.
     - high
     - A begun flit is always finished. The remaining beats are built as
       usual (owed chunks included), the trailer is formed, the rows are
       written and the flit is committed if it is retryable, while the lane
       transmitter drops those beats. The Retry.Req after the retrain replays
       the flit. The receiver drops only a partial flit that has not reached
       the check.
     - Retrain and degrade at each beat position of a flit in traffic; link
       layer unit tests stopped after each beat at x16 and x8; a retrain
       that cuts a replayed flit, INIT.Param, a Retry flit and a flit that
       owes chunks, and a degrade that cuts a replayed flit and a flit that
       owes chunks; an error at each beat, in Retry flits and in a replay;
       LL_Reset as a retry timeout or a Retry.Req falls; the rumur model of
       the mode's retry rules with a retrain in mid-flit
     - Passed in ``make model`` (retry256_retrain,
       retry256_returns_retrain); passed in ``make test``:
       c2c256_retrain_beat0 to 3,
       c2c256_degrade_beat0 to 3, c2c256_ll_reset_beat0 to 3,
       llctl256_stop_beat, llctl256_stop_beat_x8, llctl256_stop_owed,
       llctl256_late_req_replay, c2c256_cut_replay_beat1
       to 3, c2c256_cut_init, c2c256_cut_retry_frame, c2c256_cut_retry_req,
       c2c256_cut_retry_ack, c2c256_cut_owed_beat2 and 3,
       c2c256_cut_replay_degrade, c2c256_cut_owed_degrade,
       c2c256_cut_error_beat0 to 3, c2c256_cut_error_retry,
       c2c256_cut_error_replay, c2c256_cut_window_timeout,
       c2c256_cut_window_req
   * - FR2
     - With three codewords, a 16-bit burst that starts mid-byte covers three
       lane bytes, and no byte order keeps consecutive lane bytes in
       different codewords at both x16 and x8.
     - high
     - Four codewords, byte ``b`` in codeword ``b mod 4``, so each 32-bit lane
       word holds one byte of each at both widths, and every burst of up to 25
       bits on one lane is corrected.
     - Burst sweeps over every bit offset of every lane at x16 and x8, at the
       FEC units and at the top level; the proof that each codeword's decoder
       corrects every single-byte error
     - Passed in ``make test``: fec_burst_x16, fec_burst_x8,
       c2c256_fec_bursts_x16, c2c256_fec_bursts_x8; passed in ``make formal``
       (jy_fec_decode)
   * - FR3
     - A beat of four generic slots can carry eight memory reads, but the
       header receive queue has one bank per header that a 528-bit flit can
       carry, and the receive path cannot stall, so a read is lost with its
       tag and credit.
     - high
     - A beat carries at most four messages of one class, as a 528-bit flit
       does, and slot decode takes eight message positions per beat.
     - Packer and unpacker unit tests with beats full of one class and of two
       classes; top-level tests of both
     - Passed in ``make test``: pack256_s1 to s3, unpack256_s1,
       unpack256_s2, c2c256_pack_reads, c2c256_pack_two_classes
   * - FR4
     - The far end stops acknowledging. The device fills the replay buffer to
       the reserve, and flits that carry only credit returns keep being
       committed until the always-empty entry is used and a Retry.Req replays
       nothing.
     - medium
     - A flit whose only content is an acknowledgment or credit return takes
       an LLCRD entry of the reserve and is retryable only while one is free.
       Otherwise it goes out as Retry.Idle, with both left pending.
     - Link layer unit test and top-level test with the far end's
       acknowledgments held back; the rumur model of the mode's retry rules
       with acknowledgment-only and credit-only flits
     - Passed in ``make model`` (retry256_returns,
       retry256_returns_retrain); passed in ``make test``: llctl256_fr4,
       c2c256_full_ack_hold
   * - FR5
     - Every Retry flit takes four cycles, so with F near 7 the replay after
       one uncorrectable flit takes about 110 + 2s + 8F cycles, over the bound
       of 156 + 2s.
     - medium
     - F is at most 5 in this mode. The design sends four Retry.Frames, as in
       the 528-bit mode.
     - Replay latency test in this mode at 6 cycles of skew, with the corrupted
       beat and codeword swept
     - Passed in ``make test``: c2c256_replay_skew (148 cycles, bound
       168)

Link encryption and integrity
-----------------------------

The plan of link encryption and integrity was reviewed in the same way before
its RTL was written. Rows ER6 to ER8 were found while it was built. The test
results are from ``make test`` on the tree with the feature integrated.

.. list-table::
   :header-rows: 1
   :widths: 5 30 7 30 20 8

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
     - Status
   * - ER1
     - 528-bit mode: a protocol flit leaves four chunks owed, then a retrain
       outlasts the idle-close time. The transmitter closes the epoch without
       the owed chunks. If the IDE.MAC goes next, the receiver takes it for an
       all-data flit and delivers the tag as line data. If the chunks go
       first, the two ends hash different flits and the link goes down with a
       tag mismatch. A replay that outlasts the idle-close time does the same.
     - high
     - The idle-close timer runs only while the link is up, no replay runs
       and no chunks are owed, and an IDE.MAC goes only where no chunks are
       owed.
     - Link encryption model in rumur; ``c2c_ide_retrain_owed``,
       ``c2c256_ide_retrain_owed``, ``c2c_ide_replay_owed``,
       ``c2c256_ide_replay_owed``
     - Passed in ``make model`` (ide model, which fails with the owed
       condition removed). All four tests pass (``c2c_ide_retrain_owed`` and
       ``c2c_ide_replay_owed`` once the receiver kept nine tag masks, ER8)
   * - ER2
     - 528-bit mode: the next epoch reaches the IDE.MAC bound with two chunks
       owed. Protocol flits are held, but only a protocol flit can carry those
       chunks, so nothing is ever owed-free and the IDE.MAC never goes. With
       four or more owed, all-data flits overrun the bound.
     - high
     - The bound is kept like the replay reserve. No new message is placed
       once the flits ahead of the IDE.MAC, the flit itself and the flits
       that finish its owed chunks would pass it, flits that finish owed
       chunks still go, and the IDE.MAC goes at the first point with nothing
       owed. The flit that closes an epoch by length counts as the first flit
       ahead.
     - Link encryption model in rumur; ``c2c_ide_bound_owed``,
       ``c2c256_ide_bound_owed``, ``c2c_ide_bound_close``
     - Passed in ``make model`` (ide model, which deadlocks with the flits
       held and breaks the bound without the owed term), and in
       ``make test``: c2c_ide_bound_owed, c2c256_ide_bound_owed,
       c2c_ide_bound_close, c2c_ide_close_pending
   * - ER3
     - After every burst the idle-close IDE.MAC is sent ahead of protocol
       flits, and a message accepted while it is built waits a whole flit, up
       to about 9 cycles in the 256-byte mode, and 6 in the 528-bit mode when
       the gearbox hold falls there.
     - medium (missed target)
     - An IDE.MAC yields to protocol flits until its bound. In the 528-bit
       mode it takes a flit slot that the packer leaves empty, and in the
       256-byte mode it replaces a Retry.Idle at the last beat of a flit with
       nothing to carry.
     - ``c2c_ide_idle_latency``, ``c2c256_ide_idle_latency``
     - Failed: c2c_ide_idle_latency and c2c256_ide_idle_latency place no
       read at the offsets around an IDE.MAC, and their plain transmit
       latency is 6 cycles (528-bit) and 9 cycles (256-byte) against 5, so
       the target with encryption on is missed (known issues)
   * - ER4
     - An attacker flips ciphertext bits in a write's data and fixes the CRC,
       so the write reaches AXI4. Then it corrupts the next flit or every copy
       of the IDE.MAC until the link goes down. The pending tag is cleared with
       the link layer and only an ordinary link error is logged.
     - high (security)
     - IDE_LOG.UNVERIFIED (sticky) is set when the link layer is cleared
       while an epoch with released messages is unverified, and software
       treats it as a tag mismatch.
     - ``c2c_ide_attack_down``, ``c2c256_ide_attack_down``
     - c2c_ide_attack_mac passes (UE_IDE_MAC at the IDE.MAC). The
       attack-down tests and c2c256_ide_attack_mac fail in the testbench's
       lane monitor before UNVERIFIED is checked (known issues)
   * - ER5
     - Firmware reloads the same key value after a forced LL_Reset, or
       alternates two stored keys. The slot freshness check passes, the index
       restarts at zero and every keystream block and tag mask repeats. The
       counter block of direction 0, keystream kind and index 0 was also the
       zero block, so the first slot was masked with the hash key itself.
     - high (security)
     - The specification requires a never-used key value for every IDE.Start
       and no longer claims that the registers enforce it. The fresh bit only
       catches a slot that was not written again. Every counter block carries
       the constant ``0xA5`` in byte 0.
     - ``ide_counter_nonzero``, ``ide_key_stale_start``
     - ide_counter_nonzero passes, and the proof of jy_ide_stream shows no
       counter block twice and none zero. ide_key_stale_start fails at the
       top level (known issue), while the unit tests of jy_ide_tx and
       jy_ide_key refuse such a start
   * - ER6
     - 256-byte mode, found while the C host end was written: an end sends a
       flit of returns alone, which opened an epoch. The idle-close timer
       closed it and an IDE.MAC followed, so the far end owed two
       acknowledgments and its flush sent another flit of returns alone, which
       opened the next epoch. An idle link never fell silent (47 IDE.MAC flits
       in 5,000 idle cycles in the model's loopback).
     - medium
     - A 256-byte protocol flit whose slots are all empty is sent in clear
       like LLCRD: no indices, no epoch, no hash, no bound. Both ends tell it
       by its clear format codes.
     - ``ide_model_s1`` (idle link in the 256-byte mode goes silent),
       ``c2c256_ide_idle_close``
     - ide_model_s1 and ide_model_s2 pass (an idle link falls silent in both
       modes). c2c256_ide_idle_close fails because its traffic closes epochs
       by length (known issue)
   * - ER7
     - Found while the link layer was built: between IDE.Start and its last
       IDE.Idle no LLCRD and no flit of returns alone may go, and each
       IDE.Idle needs four free replay entries. If both ends start with
       nearly full replay buffers, each waits for acknowledgments that the
       other holds until its own gap ends.
     - high (hang)
     - Between IDE.Start and the last IDE.Idle an end sends an LLCRD with
       Full_Ack above 0 (528-bit mode) or a flit of returns alone with
       acknowledgments (256-byte mode) while its IDE.Idle lacks room. The
       receiver takes such a flit in the gap without counting it. The
       2-entry reserve for acknowledgments then drains both buffers.
     - ``model/ide_gap.m`` (runs ide_gap and ide_gap_8), llctl_ide_gap,
       llctl256_ide_gap, ide_rx_gap, ide_rx256_gap; the top-level case of
       both ends starting at once comes with the C host end
     - The model deadlocks with LLCRD kept out of the gap and passes with the
       rule. The four unit tests pass and fail on the old transmit and
       receive logic
   * - ER8
     - Found in the receive control's tests: a replay of one-flit epochs
       closes an epoch every two cycles in the 528-bit mode, faster than the
       keystream unit forms tag masks, so the eight compare records fill.
     - medium
     - The receive keystream unit keeps nine tag masks, one per two cycles
       of a mask's 17-cycle round trip, so it delivers a mask every two
       cycles. The receiver still refuses an epoch that finds every record
       taken as UE_IDE_BOUND, so no tag goes unchecked.
     - ide_rx_close_burst, ide_rx256_close_burst, ide_stream_rx_masks,
       c2c_ide_short_epochs
     - Pass: 1000 single-flit epochs in each mode, every tag checked, at
       most three records in use
