// Link layer retry

`include "jy_assert.svh"

module jy_llr
  import jy_pkg::*;
  import jy_llr_pkg::*;
#(
  parameter int unsigned LlrbDepth = 256
) (
  input  logic                                clk_i,
  input  logic                                rst_ni,
  input  logic                                ll_clear_i,
  input  logic                                ll_clear_far_i,
  input  logic                                phy_up_i,
  input  logic                                flit256_i,
  input  logic                                wr_valid_i,
  input  logic                                wr_commit_i,
  input  logic          [      FlitWidth-1:0] wr_flit_i,
  output logic          [  SeqCountWidth-1:0] free_o,
  output logic                                replay_valid_o,
  output logic          [      FlitWidth-1:0] replay_flit_o,
  input  logic                                replay_take_i,
  output logic                                retry_send_o,
  output logic          [      SlotWidth-1:0] retry_slot_o,
  input  logic                                retry_take_i,
  input  logic                                rx_retryable_good_i,
  input  logic                                rx_crc_error_i,
  input  logic                                rx_retry_valid_i,
  input  logic          [      SlotWidth-1:0] rx_retry_slot_i,
  output logic                                rx_discard_o,
  input  logic                                rx_wrap_valid_i,
  input  logic          [       SeqWidth-1:0] rx_wrap_i,
  input  logic                                ack_rcvd_valid_i,
  input  logic          [       AckWidth-1:0] ack_rcvd_count_i,
  input  logic          [  SeqCountWidth-1:0] ack_owed_i,
  output logic          [  SeqCountWidth-1:0] ack_room_o,
  output logic                                normal_o,
  output logic                                phy_reinit_req_o,
  output logic          [RetryCountWidth-1:0] num_retry_rcvd_o,
  output logic          [RetryCountWidth-1:0] num_phy_reinit_rcvd_o,
  output logic          [       SeqWidth-1:0] wr_ptr_rcvd_o,
  output logic          [       SeqWidth-1:0] echo_eseq_rcvd_o,
  output logic          [       SeqWidth-1:0] num_free_buf_rcvd_o,
  output logic          [       SeqWidth-1:0] consumed_o,
  output corr_events_t                        corr_events_o,
  output uncorr_event_t                       uncorr_event_o
);

  localparam int unsigned AddrWidth = (LlrbDepth > 1) ? $clog2(LlrbDepth) : 1;
  localparam logic [SeqWidth-1:0] LastSeq = SeqWidth'(LlrbDepth - 1);
  localparam logic [SeqCountWidth-1:0] Entries = SeqCountWidth'(LlrbDepth);
  // A 256-byte flit takes one row per beat, and its wrap value never passes Flit256Wrap
  localparam int unsigned FlitRows = BeatsPerFlit256;
  localparam int unsigned Entries256Value = (LlrbDepth / FlitRows > Flit256Wrap + 1) ?
      Flit256Wrap + 1 : ((LlrbDepth / FlitRows > 0) ? LlrbDepth / FlitRows : 1);
  localparam logic [SeqWidth-1:0] LastSeq256 = SeqWidth'(Entries256Value - 1);
  localparam logic [SeqCountWidth-1:0] Entries256 = SeqCountWidth'(Entries256Value);
  localparam int unsigned FrameCountWidth = $clog2(RetryFrames + 1);
  localparam logic [FrameCountWidth-1:0] LastFrame = FrameCountWidth'(RetryFrames);

  typedef enum logic [1:0] {
    OWNER_NONE   = 2'd0,
    OWNER_LOCAL  = 2'd1,
    OWNER_REMOTE = 2'd2
  } retry_owner_e;

  // Transmit side state
  logic            [       SeqWidth-1:0] wr_ptr_d;
  logic            [       SeqWidth-1:0] wr_ptr_q;
  logic            [  SeqCountWidth-1:0] unacked_d;
  logic            [  SeqCountWidth-1:0] unacked_q;
  logic            [  SeqCountWidth-1:0] free_q;
  logic            [       SeqWidth-1:0] oldest;
  logic            [       SeqWidth-1:0] last_seq;
  logic            [  SeqCountWidth-1:0] entries;
  logic                                  commit;
  logic            [ BeatIndexWidth-1:0] wr_beat_q;
  logic            [      AddrWidth-1:0] wr_row;
  logic            [      AddrWidth-1:0] rd_row;

  // Remote retry state
  logic                                  ack_due;
  logic            [       SeqWidth-1:0] echo;
  logic            [RetryCountWidth-1:0] echo_retry;
  logic                                  read_now;
  logic            [       SeqWidth-1:0] rd_ptr;
  logic            [ BeatIndexWidth-1:0] rd_beat;
  logic                                  replaying;
  logic            [      FlitWidth-1:0] ram_rdata;

  // Local retry state
  logic                                  normal;
  logic                                  request;
  logic                                  ack_taken;
  logic            [       SeqWidth-1:0] eseq;
  logic            [RetryCountWidth-1:0] num_retry;
  logic            [RetryCountWidth-1:0] num_reinit;
  logic                                  after_frame_d;
  logic                                  after_frame_q;
  logic                                  phy_up_q;

  // Retry flit sequencer
  retry_owner_e                          owner_d;
  retry_owner_e                          owner_q;
  retry_owner_e                          owner;
  logic            [FrameCountWidth-1:0] frame_count_d;
  logic            [FrameCountWidth-1:0] frame_count_q;

  // Received values for the registers
  logic            [RetryCountWidth-1:0] num_retry_rcvd_d;
  logic            [RetryCountWidth-1:0] num_retry_rcvd_q;
  logic            [RetryCountWidth-1:0] num_reinit_rcvd_d;
  logic            [RetryCountWidth-1:0] num_reinit_rcvd_q;

  // Fixed bits of received retry flits were checked by the receive decode
  /* verilator lint_off UNUSEDSIGNAL */
  retry_req_slot_t                       rx_req;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                  req_valid;
  logic                                  req_in_range;
  logic                                  retrain_start;
  logic                                  req_sent;
  logic                                  ack_sent;
  corr_events_t                          corr_d;
  uncorr_event_t                         uncorr_d;

  assign rx_req = retry_req_slot_t'(rx_retry_slot_i);
  assign req_valid = rx_retry_valid_i && after_frame_q && (rx_req.subtype == RT_REQ);
  assign retrain_start = phy_up_q && !phy_up_i;

  // Count in flits of the session's mode
  assign last_seq = flit256_i ? LastSeq256 : LastSeq;
  assign entries = flit256_i ? Entries256 : Entries;
  assign commit = flit256_i ? wr_commit_i : wr_valid_i;

  // Place a 256-byte flit's beats in four rows after its sequence number
  assign wr_row = flit256_i ? AddrWidth'({wr_ptr_q, wr_beat_q}) : wr_ptr_q[AddrWidth-1:0];
  assign rd_row = flit256_i ? AddrWidth'({rd_ptr, rd_beat}) : rd_ptr[AddrWidth-1:0];

  // Replay buffer
  jy_ram_1p #(
    .Depth(LlrbDepth),
    .Width(FlitWidth)
  ) u_buffer (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .req_i  (wr_valid_i || read_now),
    .we_i   (wr_valid_i),
    .addr_i (wr_valid_i ? wr_row : rd_row),
    .wdata_i(wr_flit_i),
    .rdata_o(ram_rdata)
  );

  // Pick the sequence that owns the retry flits
  always_comb begin
    owner = owner_q;
    if (owner_q == OWNER_NONE) begin
      if (request) owner = OWNER_LOCAL;
      else if (ack_due) owner = OWNER_REMOTE;
    end
  end

  // Build the retry flit slot
  always_comb begin
    retry_req_slot_t req_slot;
    retry_ack_slot_t ack_slot;
    req_slot = '0;
    req_slot.marker = CtlMarker;
    req_slot.ctype = CT_RETRY;
    req_slot.ftype = 1'b1;
    req_slot.subtype = RT_FRAME;
    ack_slot = retry_ack_slot_t'(req_slot);
    if (frame_count_q == LastFrame && owner == OWNER_LOCAL) begin
      req_slot.subtype = RT_REQ;
      req_slot.eseq = eseq;
      req_slot.num_retry = num_retry;
      req_slot.num_phy_reinit = num_reinit;
    end
    if (frame_count_q == LastFrame && owner == OWNER_REMOTE) begin
      ack_slot.subtype = RT_ACK;
      ack_slot.wr_ptr = wr_ptr_q;
      ack_slot.echo_eseq = echo;
      ack_slot.num_free_buf = last_seq - unacked_q[SeqWidth-1:0];
      ack_slot.num_retry = echo_retry;
    end
    retry_slot_o = (owner == OWNER_REMOTE) ? SlotWidth'(ack_slot) : SlotWidth'(req_slot);
  end

  assign retry_send_o = (owner != OWNER_NONE);
  assign req_sent = retry_take_i && (owner == OWNER_LOCAL) && (frame_count_q == LastFrame);
  assign ack_sent = retry_take_i && (owner == OWNER_REMOTE) && (frame_count_q == LastFrame);

  // Check a Retry.Req against the unacknowledged range
  assign oldest = seq_dist(wr_ptr_q, unacked_q[SeqWidth-1:0], last_seq);
  assign req_in_range = ({1'b0, seq_dist(
    rx_req.eseq, oldest, last_seq
  )} <= unacked_q) && (SeqCountWidth'(rx_req.eseq) < entries);

  // Answer Retry.Req and replay
  jy_llr_remote u_remote (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .ll_clear_i     (ll_clear_i),
    .flit256_i      (flit256_i),
    .last_seq_i     (last_seq),
    .wr_valid_i     (wr_valid_i),
    .wr_ptr_i       (wr_ptr_q),
    .req_valid_i    (req_valid),
    .req_in_range_i (req_in_range),
    .req_eseq_i     (rx_req.eseq),
    .req_num_retry_i(rx_req.num_retry),
    .ack_sent_i     (ack_sent),
    .replay_take_i  (replay_take_i),
    .ack_due_o      (ack_due),
    .echo_o         (echo),
    .echo_retry_o   (echo_retry),
    .read_now_o     (read_now),
    .rd_ptr_o       (rd_ptr),
    .rd_beat_o      (rd_beat),
    .replaying_o    (replaying),
    .replay_valid_o (replay_valid_o)
  );

  always_comb begin
    wr_ptr_d = wr_ptr_q;
    unacked_d = unacked_q;
    after_frame_d = after_frame_q;
    owner_d = owner;
    frame_count_d = frame_count_q;
    num_retry_rcvd_d = num_retry_rcvd_q;
    num_reinit_rcvd_d = num_reinit_rcvd_q;
    corr_d = '0;
    uncorr_d = '0;

    // Write and free entries
    if (commit) wr_ptr_d = seq_next(wr_ptr_q, last_seq);
    unacked_d = unacked_q + SeqCountWidth'(commit) -
                (ack_rcvd_valid_i ? SeqCountWidth'(ack_rcvd_count_i) : '0);

    // Step the retry flit sequence
    if (retry_take_i) begin
      if (frame_count_q == LastFrame) begin
        owner_d = OWNER_NONE;
        frame_count_d = '0;
      end else begin
        frame_count_d = frame_count_q + 1'b1;
      end
    end

    // Note a Retry.Req and refuse one out of range
    if (req_valid) begin
      corr_d.retry_req_rcvd = 1'b1;
      num_retry_rcvd_d = rx_req.num_retry;
      num_reinit_rcvd_d = rx_req.num_phy_reinit;
      if (!req_in_range) begin
        uncorr_d.valid = 1'b1;
        uncorr_d.cause = UE_REQ_RANGE;
        uncorr_d.info  = {8'd0, rx_req.eseq, wr_ptr_q, unacked_q[SeqWidth-1:0]};
      end
    end

    // Track the flit before a Retry.Req or Retry.Ack
    if (rx_retry_valid_i || rx_crc_error_i || rx_retryable_good_i) begin
      after_frame_d = rx_retry_valid_i && (rx_req.subtype == RT_FRAME);
    end

    // Drop a Retry.Req still in its frames once Retry.Ack returns to normal
    if (ack_taken && !normal && owner_q == OWNER_LOCAL && !req_sent) begin
      owner_d = OWNER_NONE;
      frame_count_d = '0;
    end

    // Start over after a retrain, since flits in flight are lost
    if (retrain_start) begin
      after_frame_d = 1'b0;
      if (owner_q != OWNER_NONE) begin
        owner_d = OWNER_NONE;
        frame_count_d = '0;
      end
    end
  end

  // Ask for a replay
  jy_llr_local u_local (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .ll_clear_i         (ll_clear_i),
    .ll_clear_far_i     (ll_clear_far_i),
    .phy_up_i           (phy_up_i),
    .retrain_i          (retrain_start),
    .rx_retryable_good_i(rx_retryable_good_i),
    .rx_crc_error_i     (rx_crc_error_i),
    .rx_retry_valid_i   (rx_retry_valid_i),
    .rx_retry_slot_i    (rx_retry_slot_i),
    .after_frame_i      (after_frame_q),
    .rx_wrap_valid_i    (rx_wrap_valid_i),
    .rx_wrap_i          (rx_wrap_i),
    .ack_owed_i         (ack_owed_i),
    .req_sent_i         (req_sent),
    .corr_events_i      (corr_d),
    .uncorr_event_i     (uncorr_d),
    .rx_discard_o       (rx_discard_o),
    .normal_o           (normal),
    .request_o          (request),
    .ack_taken_o        (ack_taken),
    .eseq_o             (eseq),
    .num_retry_o        (num_retry),
    .num_phy_reinit_o   (num_reinit),
    .phy_reinit_req_o   (phy_reinit_req_o),
    .wr_ptr_rcvd_o      (wr_ptr_rcvd_o),
    .echo_eseq_rcvd_o   (echo_eseq_rcvd_o),
    .num_free_buf_rcvd_o(num_free_buf_rcvd_o),
    .corr_events_o      (corr_events_o),
    .uncorr_event_o     (uncorr_event_o)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      unacked_q <= '0;
      free_q <= Entries;
      wr_beat_q <= '0;
      after_frame_q <= 1'b0;
      phy_up_q <= 1'b0;
      owner_q <= OWNER_NONE;
      frame_count_q <= '0;
      num_retry_rcvd_q <= '0;
      num_reinit_rcvd_q <= '0;
    end else if (ll_clear_i) begin
      wr_ptr_q <= '0;
      unacked_q <= '0;
      free_q <= entries;
      wr_beat_q <= '0;
      after_frame_q <= 1'b0;
      phy_up_q <= phy_up_i;
      owner_q <= OWNER_NONE;
      frame_count_q <= '0;
      num_retry_rcvd_q <= '0;
      num_reinit_rcvd_q <= '0;
    end else begin
      wr_ptr_q <= wr_ptr_d;
      unacked_q <= unacked_d;
      free_q <= entries - unacked_d;
      if (flit256_i && wr_valid_i) wr_beat_q <= wr_beat_q + 1'b1;
      after_frame_q <= after_frame_d;
      phy_up_q <= phy_up_i;
      owner_q <= owner_d;
      frame_count_q <= frame_count_d;
      num_retry_rcvd_q <= num_retry_rcvd_d;
      num_reinit_rcvd_q <= num_reinit_rcvd_d;
    end
  end

  assign free_o = free_q;
  assign replay_flit_o = ram_rdata;
  assign normal_o = normal;
  assign num_retry_rcvd_o = num_retry_rcvd_q;
  assign num_phy_reinit_rcvd_o = num_reinit_rcvd_q;
  assign consumed_o = unacked_q[SeqWidth-1:0];
  assign ack_room_o = unacked_q - (ack_rcvd_valid_i ? SeqCountWidth'(ack_rcvd_count_i) : '0);

  // Buffer bounds
  `JY_ASSERT(one_entry_empty_a, unacked_q <= SeqCountWidth'(last_seq))
  `JY_ASSERT(no_overwrite_a, commit |-> (unacked_q < SeqCountWidth'(last_seq)))
  // The free count follows a change of mode one cycle later
  logic mode_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) mode_q <= 1'b0;
    else mode_q <= flit256_i;
  end
  `JY_ASSERT(free_matches_a, (mode_q == flit256_i) |-> (free_q == entries - unacked_q))
  `JY_ASSERT(ack_in_range_a, ack_rcvd_valid_i |-> (SeqCountWidth'(ack_rcvd_count_i) <= unacked_q))
  `JY_ASSERT(ram_one_port_a, !(wr_valid_i && read_now))

  // Rows of 256-byte flits
  `JY_ASSERT(commit_in_mode_a, wr_commit_i |-> flit256_i)
  `JY_ASSERT(commit_last_row_a, (flit256_i && wr_commit_i) |-> wr_valid_i && (wr_beat_q == '1))
  `JY_ASSERT(wrap_in_mode_a,
             (flit256_i && rx_wrap_valid_i) |-> (rx_wrap_i <= SeqWidth'(Flit256Wrap)))
  `JY_ASSERT(mode_stable_in_use_a, (mode_q != flit256_i) |-> (unacked_q == '0) && !replaying)

  // Handshakes with the transmit mux
  `JY_ASSERT(retry_take_valid_a, retry_take_i |-> retry_send_o)
  `JY_ASSERT(replay_take_valid_a, replay_take_i |-> replay_valid_o)
  `JY_ASSERT(take_one_source_a, !(retry_take_i && replay_take_i))
  `JY_ASSERT(write_not_beside_take_a, !(wr_valid_i && (retry_take_i || replay_take_i)))

  // Receive events are exclusive
  `JY_ASSERT(rx_one_event_a, $onehot0({rx_retryable_good_i, rx_crc_error_i, rx_retry_valid_i}))
  `JY_ASSERT_KNOWN(free_known_a, free_o)
  `JY_ASSERT_KNOWN(retry_send_known_a, retry_send_o)
  `JY_ASSERT_KNOWN(replay_valid_known_a, replay_valid_o)

endmodule
