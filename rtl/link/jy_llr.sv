// Link layer retry

`include "jy_assert.svh"

module jy_llr
  import jy_pkg::*;
#(
  parameter int unsigned LlrbDepth = 256
) (
  input  logic                                clk_i,
  input  logic                                rst_ni,
  input  logic                                ll_clear_i,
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
  // Spans stop at 256, above any wrap value, which keeps their compares exact
  localparam int unsigned SeqLimit = 1 << SeqWidth;
  localparam logic [SeqCountWidth-1:0] SpanLimit = SeqCountWidth'(1 << SeqWidth);
  localparam int unsigned FrameCountWidth = $clog2(RetryFrames + 1);
  localparam logic [FrameCountWidth-1:0] LastFrame = FrameCountWidth'(RetryFrames);
  localparam int unsigned TimerWidth = $clog2(RetryTimeout);
  localparam logic [TimerWidth-1:0] TimerLast = TimerWidth'(RetryTimeout - 1);
  localparam logic [RetryCountWidth-1:0] RetryMax = RetryCountWidth'(RetryLimit);
  localparam logic [RetryCountWidth-1:0] ReinitMax = RetryCountWidth'(PhyReinitLimit);

  // Signed bounds wide enough for a sum of three sequence numbers
  typedef logic signed [SeqWidth+2:0] ack_bound_t;

  typedef enum logic [1:0] {
    LOCAL_NORMAL = 2'd0,
    LOCAL_REQ    = 2'd1,
    LOCAL_WAIT   = 2'd2
  } local_state_e;

  typedef enum logic [1:0] {
    OWNER_NONE   = 2'd0,
    OWNER_LOCAL  = 2'd1,
    OWNER_REMOTE = 2'd2
  } retry_owner_e;

  // Step a sequence number with wrap
  function automatic logic [SeqWidth-1:0] seq_next(logic [SeqWidth-1:0] seq,
                                                   logic [SeqWidth-1:0] wrap);
    return (seq == wrap) ? '0 : seq + 1'b1;
  endfunction

  // Distance from b forward to a, modulo wrap + 1
  function automatic logic [SeqWidth-1:0] seq_dist(logic [SeqWidth-1:0] a, logic [SeqWidth-1:0] b,
                                                   logic [SeqWidth-1:0] wrap);
    logic [SeqCountWidth-1:0] diff;
    diff = {1'b0, a} - {1'b0, b};
    if (a < b) diff = diff + {1'b0, wrap} + 1'b1;
    return diff[SeqWidth-1:0];
  endfunction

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
  logic                                  ack_due_d;
  logic                                  ack_due_q;
  logic            [       SeqWidth-1:0] echo_d;
  logic            [       SeqWidth-1:0] echo_q;
  logic            [RetryCountWidth-1:0] echo_retry_d;
  logic            [RetryCountWidth-1:0] echo_retry_q;
  logic                                  replaying_d;
  logic                                  replaying_q;
  logic            [       SeqWidth-1:0] rd_ptr_d;
  logic            [       SeqWidth-1:0] rd_ptr_q;
  logic            [ BeatIndexWidth-1:0] rd_beat_d;
  logic            [ BeatIndexWidth-1:0] rd_beat_q;
  logic            [ BeatIndexWidth-1:0] take_beat_q;
  logic                                  mid_flit;
  logic                                  restart_d;
  logic                                  restart_q;
  logic            [       SeqWidth-1:0] restart_seq_d;
  logic            [       SeqWidth-1:0] restart_seq_q;
  logic                                  rdata_valid_d;
  logic                                  rdata_valid_q;
  logic                                  read_now;
  logic            [      FlitWidth-1:0] ram_rdata;

  // Local retry state
  local_state_e                          local_d;
  local_state_e                          local_q;
  logic            [       SeqWidth-1:0] eseq_d;
  logic            [       SeqWidth-1:0] eseq_q;
  logic            [       SeqWidth-1:0] rx_wrap_d;
  logic            [       SeqWidth-1:0] rx_wrap_q;
  logic                                  wrap_known_d;
  logic                                  wrap_known_q;
  logic            [  SeqCountWidth-1:0] span_d;
  logic            [  SeqCountWidth-1:0] span_q;
  logic            [  SeqCountWidth-1:0] req_span_d;
  logic            [  SeqCountWidth-1:0] req_span_q;
  logic            [       SeqWidth-1:0] discard_d;
  logic            [       SeqWidth-1:0] discard_q;
  logic            [     TimerWidth-1:0] timer_d;
  logic            [     TimerWidth-1:0] timer_q;
  logic            [RetryCountWidth-1:0] num_retry_d;
  logic            [RetryCountWidth-1:0] num_retry_q;
  logic            [RetryCountWidth-1:0] num_reinit_d;
  logic            [RetryCountWidth-1:0] num_reinit_q;
  logic                                  after_frame_d;
  logic                                  after_frame_q;
  logic                                  reinit_req_d;
  logic                                  reinit_req_q;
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
  logic                                  ack_took_q;
  logic            [       SeqWidth-1:0] ack_wr_ptr_q;
  logic            [       SeqWidth-1:0] ack_echo_q;
  logic            [       SeqWidth-1:0] ack_free_buf_q;
  logic            [       SeqWidth-1:0] wr_ptr_rcvd;
  logic            [       SeqWidth-1:0] wr_ptr_rcvd_q;
  logic            [       SeqWidth-1:0] echo_rcvd;
  logic            [       SeqWidth-1:0] echo_rcvd_q;
  logic            [       SeqWidth-1:0] free_buf_rcvd;
  logic            [       SeqWidth-1:0] free_buf_rcvd_q;

  // Fixed bits of received retry flits were checked by the receive decode
  /* verilator lint_off UNUSEDSIGNAL */
  retry_req_slot_t                       rx_req;
  retry_ack_slot_t                       rx_ack;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                  req_valid;
  logic                                  ack_valid;
  logic                                  req_in_range;
  logic            [       SeqWidth-1:0] ack_discard;
  logic            [       SeqWidth-1:0] ack_ahead;
  logic                                  ack_bad;
  ack_bound_t                            echo_over_low;
  ack_bound_t                            echo_over_high;
  ack_bound_t                            echo_under_low;
  ack_bound_t                            echo_under_high;
  ack_bound_t                            fill_over_low;
  ack_bound_t                            fill_over_high;
  ack_bound_t                            fill_over_wrapped;
  ack_bound_t                            ptr_wrap_low;
  logic                                  ack_taken;
  logic                                  timeout;
  logic                                  escalate;
  logic                                  retrain_start;
  logic                                  req_sent;
  logic                                  ack_sent;
  corr_events_t                          corr_d;
  corr_events_t                          corr_q;
  uncorr_event_t                         uncorr_d;
  uncorr_event_t                         uncorr_q;

  assign rx_req = retry_req_slot_t'(rx_retry_slot_i);
  assign rx_ack = retry_ack_slot_t'(rx_retry_slot_i);
  assign req_valid = rx_retry_valid_i && after_frame_q && (rx_req.subtype == RT_REQ);
  assign ack_valid = rx_retry_valid_i && after_frame_q && (rx_ack.subtype == RT_ACK);
  assign retrain_start = phy_up_q && !phy_up_i;

  // Count in flits of the session's mode
  assign last_seq = flit256_i ? LastSeq256 : LastSeq;
  assign entries = flit256_i ? Entries256 : Entries;
  assign commit = flit256_i ? wr_commit_i : wr_valid_i;

  // Place a 256-byte flit's beats in four rows after its sequence number
  assign wr_row = flit256_i ? AddrWidth'({wr_ptr_q, wr_beat_q}) : wr_ptr_q[AddrWidth-1:0];
  assign rd_row = flit256_i ? AddrWidth'({rd_ptr_q, rd_beat_q}) : rd_ptr_q[AddrWidth-1:0];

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
      if (local_q == LOCAL_REQ) owner = OWNER_LOCAL;
      else if (ack_due_q) owner = OWNER_REMOTE;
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
      req_slot.eseq = eseq_q;
      req_slot.num_retry = num_retry_q;
      req_slot.num_phy_reinit = num_reinit_q;
    end
    if (frame_count_q == LastFrame && owner == OWNER_REMOTE) begin
      ack_slot.subtype = RT_ACK;
      ack_slot.wr_ptr = wr_ptr_q;
      ack_slot.echo_eseq = echo_q;
      ack_slot.num_free_buf = last_seq - unacked_q[SeqWidth-1:0];
      ack_slot.num_retry = echo_retry_q;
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

  // Check a Retry.Ack
  assign ack_discard = seq_dist(eseq_q, rx_ack.echo_eseq, rx_wrap_q);
  assign ack_ahead = seq_dist(rx_ack.wr_ptr, eseq_q, rx_wrap_q);

  // Move the Retry.Ack bounds onto the received fields
  // The span and fill limits are turned into bounds on Echo_Eseq and on Num_Free_Buf + Wr_Ptr,
  // formed from registers alone, so the flit only meets one compare per bound. Both branches of
  // the wrap are bounded and the order of the field against Eseq picks one. The sums are exact
  // whenever the field is within the wrap, and a field beyond it is refused either way. A Wr_Ptr
  // far below an Eseq beyond the wrap has its distance taken modulo 256, as in seq_dist.
  always_comb begin
    ack_bound_t eseq;
    ack_bound_t wrap;
    ack_bound_t owed;
    eseq = ack_bound_t'(eseq_q);
    wrap = ack_bound_t'(rx_wrap_q);
    owed = ack_bound_t'(ack_owed_i);
    echo_over_low = eseq - ack_bound_t'(span_q);
    echo_over_high = eseq + wrap + 1'b1 - ack_bound_t'(span_q);
    echo_under_low = eseq - ack_bound_t'(req_span_q);
    echo_under_high = eseq + wrap + 1'b1 - ack_bound_t'(req_span_q);
    ptr_wrap_low = eseq - wrap - 1'b1;
    fill_over_low = wrap + eseq - owed;
    fill_over_high = eseq - owed - 1'b1;
    fill_over_wrapped = eseq - owed - ack_bound_t'(SeqLimit + 1);
  end

  // Sign of a three-term sum, with the terms reduced to two first so one carry chain is left
  // One bit is added so that no bound can overflow the sum.
  function automatic logic sum_negative(ack_bound_t a, ack_bound_t b, ack_bound_t c);
    logic signed [SeqWidth+3:0] wide_a;
    logic signed [SeqWidth+3:0] wide_b;
    logic signed [SeqWidth+3:0] wide_c;
    logic signed [SeqWidth+3:0] sum;
    logic signed [SeqWidth+3:0] carry;
    wide_a = (SeqWidth + 4)'(a);
    wide_b = (SeqWidth + 4)'(b);
    wide_c = (SeqWidth + 4)'(c);
    sum = wide_a ^ wide_b ^ wide_c;
    carry = ((wide_a & wide_b) | (wide_a & wide_c) | (wide_b & wide_c)) <<< 1;
    sum = sum + carry;
    return sum[SeqWidth+3];
  endfunction

  // Compare the fields with the bounds
  // Every bound is compared in parallel and the order of the field against Eseq only picks a
  // result. Written as a select of bounds, synthesis shared one comparator behind the order. The
  // fill test Num_Free_Buf + Wr_Ptr > bound is taken as the sign of Num_Free_Buf + Wr_Ptr + ~bound,
  // so the sum of the two fields needs no carry chain of its own.
  always_comb begin
    ack_bound_t echo;
    ack_bound_t free;
    ack_bound_t ptr;
    logic echo_low;
    logic ptr_low;
    logic ptr_wrapped;
    logic echo_out_low;
    logic echo_out_high;
    logic fill_out_low;
    logic fill_out_high;
    logic fill_out_wrapped;
    echo = ack_bound_t'(rx_ack.echo_eseq);
    free = ack_bound_t'(rx_ack.num_free_buf);
    ptr = ack_bound_t'(rx_ack.wr_ptr);
    echo_low = (rx_ack.echo_eseq <= eseq_q);
    ptr_low = (rx_ack.wr_ptr < eseq_q);
    ptr_wrapped = (ack_bound_t'(rx_ack.wr_ptr) < ptr_wrap_low);
    echo_out_low = (echo < echo_over_low) || (echo > echo_under_low);
    echo_out_high = (echo < echo_over_high) || (echo > echo_under_high);
    fill_out_low = !sum_negative(free, ptr, ~fill_over_low);
    fill_out_high = !sum_negative(free, ptr, ~fill_over_high);
    fill_out_wrapped = !sum_negative(free, ptr, ~fill_over_wrapped);
    ack_bad = (rx_ack.echo_eseq > rx_wrap_q) || (echo_low && echo_out_low) ||
              (!echo_low && echo_out_high);
    ack_bad = ack_bad || (wrap_known_q && (rx_ack.wr_ptr > rx_wrap_q)) ||
              (wrap_known_q && ptr_wrapped && fill_out_wrapped) ||
              (wrap_known_q && !ptr_wrapped && ptr_low && fill_out_high) ||
              (wrap_known_q && !ptr_wrapped && !ptr_low && fill_out_low);
  end
  assign ack_taken = ack_valid && !ack_bad;

  // Check a Retry.Ack directly for the assertions
  logic ack_bad_direct;
  always_comb begin
    logic [SeqCountWidth:0] held;
    held = (SeqCountWidth + 1)'(rx_ack.num_free_buf) + (SeqCountWidth + 1)'(ack_ahead) +
           (SeqCountWidth + 1)'(ack_owed_i);
    ack_bad_direct = (rx_ack.echo_eseq > rx_wrap_q) || (SeqCountWidth'(ack_discard) > span_q) ||
                     (SeqCountWidth'(ack_discard) < req_span_q);
    if (wrap_known_q) begin
      ack_bad_direct = ack_bad_direct || (rx_ack.wr_ptr > rx_wrap_q) ||
                       (held > (SeqCountWidth + 1)'(rx_wrap_q));
    end
  end

  // Form the next spans ahead of the flit
  // Each candidate is built without the CRC, which then only picks one. A span never passes the
  // limit, so its top bit alone marks it full.
  always_comb begin
    logic [SeqCountWidth-1:0] span_step;
    logic [SeqCountWidth-1:0] span_ack;
    logic [SeqCountWidth-1:0] req_span_step;
    logic [SeqCountWidth-1:0] req_span_hold;
    span_step = span_q[SeqWidth] ? span_q : span_q + 1'b1;
    span_ack = (after_frame_q && (rx_ack.subtype == RT_ACK) && !ack_bad) ?
               SeqCountWidth'(ack_discard) : span_q;
    req_span_step = req_span_q[SeqWidth] ? req_span_q : req_span_q + 1'b1;
    req_span_hold = req_span_q;
    if (req_sent) begin
      req_span_step = '0;
      req_span_hold = '0;
    end

    // Pick by the received flit
    span_d = span_q;
    req_span_d = req_span_hold;
    if (rx_retryable_good_i && !rx_discard_o) begin
      span_d = span_step;
      req_span_d = req_span_step;
    end else if (rx_retry_valid_i) begin
      span_d = span_ack;
    end
  end

  // Read ahead for the replay, never beside a write
  // A Retry.Req that meets a 256-byte replay flit from the take of its first row waits for the
  // flit's last row, because the transmitter always finishes a flit it has begun.
  assign mid_flit = flit256_i && ((take_beat_q != '0) || replay_take_i);
  assign read_now = (ack_due_q || replaying_q) && !(req_valid && !mid_flit) && !wr_valid_i &&
                    (rd_ptr_q != wr_ptr_q) && (!rdata_valid_q || replay_take_i);

  assign timeout = (local_q == LOCAL_WAIT) && phy_up_i && (timer_q == TimerLast) && !ack_valid;
  assign escalate = timeout && (num_retry_q == RetryMax);

  always_comb begin
    wr_ptr_d = wr_ptr_q;
    unacked_d = unacked_q;
    ack_due_d = ack_due_q;
    echo_d = echo_q;
    echo_retry_d = echo_retry_q;
    replaying_d = replaying_q;
    rd_ptr_d = rd_ptr_q;
    rd_beat_d = rd_beat_q;
    restart_d = restart_q;
    restart_seq_d = restart_seq_q;
    rdata_valid_d = rdata_valid_q;
    local_d = local_q;
    eseq_d = eseq_q;
    rx_wrap_d = rx_wrap_q;
    wrap_known_d = wrap_known_q;
    discard_d = discard_q;
    timer_d = timer_q;
    num_retry_d = num_retry_q;
    num_reinit_d = num_reinit_q;
    after_frame_d = after_frame_q;
    reinit_req_d = reinit_req_q && phy_up_i;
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

    // Start the replay after Retry.Ack
    if (ack_sent) begin
      ack_due_d   = 1'b0;
      replaying_d = rdata_valid_q || read_now || (rd_ptr_q != wr_ptr_q);
    end
    if (read_now) begin
      rd_beat_d = flit256_i ? rd_beat_q + 1'b1 : '0;
      if (!flit256_i || rd_beat_q == '1) rd_ptr_d = seq_next(rd_ptr_q, last_seq);
      rdata_valid_d = 1'b1;
    end else if (replay_take_i) begin
      rdata_valid_d = 1'b0;
      replaying_d   = 1'b0;
    end

    // Answer a Retry.Req
    if (req_valid) begin
      corr_d.retry_req_rcvd = 1'b1;
      num_retry_rcvd_d = rx_req.num_retry;
      num_reinit_rcvd_d = rx_req.num_phy_reinit;
      if (req_in_range) begin
        ack_due_d = 1'b1;
        echo_d = rx_req.eseq;
        echo_retry_d = rx_req.num_retry;
        if (mid_flit) begin
          restart_d = 1'b1;
          restart_seq_d = rx_req.eseq;
        end else begin
          replaying_d = 1'b0;
          rd_ptr_d = rx_req.eseq;
          rd_beat_d = '0;
          rdata_valid_d = 1'b0;
        end
      end else begin
        uncorr_d.valid = 1'b1;
        uncorr_d.cause = UE_REQ_RANGE;
        uncorr_d.info  = {8'd0, rx_req.eseq, wr_ptr_q, unacked_q[SeqWidth-1:0]};
      end
    end

    // Restart the replay once its flit is out
    if (restart_d && replay_take_i && take_beat_q == '1) begin
      restart_d = 1'b0;
      replaying_d = 1'b0;
      rd_ptr_d = restart_seq_d;
      rd_beat_d = '0;
      rdata_valid_d = 1'b0;
    end

    // Accept or discard retryable flits
    if (rx_retryable_good_i && !rx_discard_o) eseq_d = seq_next(eseq_q, rx_wrap_q);
    if (rx_retryable_good_i && local_q == LOCAL_NORMAL && discard_q != '0) begin
      discard_d = discard_q - 1'b1;
    end
    if (rx_wrap_valid_i) begin
      rx_wrap_d = rx_wrap_i;
      wrap_known_d = 1'b1;
    end

    // Track the flit before a Retry.Req or Retry.Ack
    if (rx_retry_valid_i || rx_crc_error_i || rx_retryable_good_i) begin
      after_frame_d = rx_retry_valid_i && (rx_req.subtype == RT_FRAME);
    end

    // Leave the normal state on a CRC error
    if (rx_crc_error_i && local_q == LOCAL_NORMAL) local_d = LOCAL_REQ;

    // Wait for Retry.Ack once Retry.Req is out
    if (req_sent) begin
      local_d = LOCAL_WAIT;
      timer_d = '0;
      corr_d.retry_req_sent = 1'b1;
    end
    if (local_q == LOCAL_WAIT && phy_up_i) timer_d = timer_q + 1'b1;

    // Resend on timeout, then ask for PHY reinitialization
    if (timeout) begin
      corr_d.retry_timeout = 1'b1;
      local_d = LOCAL_REQ;
      num_retry_d = num_retry_q + 1'b1;
      if (escalate) begin
        num_retry_d = '0;
        if (num_reinit_q == ReinitMax) begin
          uncorr_d.valid = 1'b1;
          uncorr_d.cause = UE_REINIT_LIMIT;
          uncorr_d.info  = 32'(num_reinit_q);
        end else begin
          num_reinit_d = num_reinit_q + 1'b1;
          reinit_req_d = 1'b1;
          corr_d.phy_reinit = 1'b1;
          // Wait for the retrain, which moves to REQ, and keep the timer in case it never comes
          local_d = LOCAL_WAIT;
          timer_d = '0;
        end
      end
    end

    // Refuse a Retry.Ack out of range and change nothing
    if (ack_valid && ack_bad) begin
      uncorr_d.valid = 1'b1;
      uncorr_d.cause = UE_RETRY_ACK;
      uncorr_d.info  = {rx_ack.num_free_buf, rx_ack.echo_eseq, rx_ack.wr_ptr, eseq_q};
    end

    // Return to normal on Retry.Ack and skip what was already taken
    if (ack_taken) begin
      discard_d = ack_discard;
      if (local_q != LOCAL_NORMAL) begin
        local_d = LOCAL_NORMAL;
        num_retry_d = '0;
        num_reinit_d = '0;
        if (owner_q == OWNER_LOCAL && !req_sent) begin
          owner_d = OWNER_NONE;
          frame_count_d = '0;
        end
      end
    end

    // Request again after a retrain, since flits in flight are lost
    if (retrain_start) begin
      local_d = LOCAL_REQ;
      after_frame_d = 1'b0;
      if (owner_q != OWNER_NONE) begin
        owner_d = OWNER_NONE;
        frame_count_d = '0;
      end
    end
  end

  assign rx_discard_o = (local_q != LOCAL_NORMAL) || (discard_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      unacked_q <= '0;
      free_q <= Entries;
      ack_due_q <= 1'b0;
      echo_q <= '0;
      echo_retry_q <= '0;
      replaying_q <= 1'b0;
      rd_ptr_q <= '0;
      rd_beat_q <= '0;
      take_beat_q <= '0;
      wr_beat_q <= '0;
      restart_q <= 1'b0;
      restart_seq_q <= '0;
      rdata_valid_q <= 1'b0;
      local_q <= LOCAL_NORMAL;
      eseq_q <= '0;
      rx_wrap_q <= SeqWidth'(DefaultWrap);
      wrap_known_q <= 1'b0;
      span_q <= '0;
      req_span_q <= SpanLimit;
      discard_q <= '0;
      timer_q <= '0;
      num_retry_q <= '0;
      num_reinit_q <= '0;
      after_frame_q <= 1'b0;
      reinit_req_q <= 1'b0;
      phy_up_q <= 1'b0;
      owner_q <= OWNER_NONE;
      frame_count_q <= '0;
      num_retry_rcvd_q <= '0;
      num_reinit_rcvd_q <= '0;
      corr_q <= '0;
      uncorr_q <= '0;
    end else if (ll_clear_i) begin
      wr_ptr_q <= '0;
      unacked_q <= '0;
      free_q <= entries;
      ack_due_q <= 1'b0;
      echo_q <= '0;
      echo_retry_q <= '0;
      replaying_q <= 1'b0;
      rd_ptr_q <= '0;
      rd_beat_q <= '0;
      take_beat_q <= '0;
      wr_beat_q <= '0;
      restart_q <= 1'b0;
      restart_seq_q <= '0;
      rdata_valid_q <= 1'b0;
      local_q <= LOCAL_NORMAL;
      eseq_q <= '0;
      rx_wrap_q <= SeqWidth'(DefaultWrap);
      wrap_known_q <= 1'b0;
      span_q <= '0;
      req_span_q <= SpanLimit;
      discard_q <= '0;
      timer_q <= '0;
      num_retry_q <= '0;
      num_reinit_q <= '0;
      after_frame_q <= 1'b0;
      reinit_req_q <= 1'b0;
      phy_up_q <= phy_up_i;
      owner_q <= OWNER_NONE;
      frame_count_q <= '0;
      corr_q <= '0;
      uncorr_q <= '0;
    end else begin
      wr_ptr_q <= wr_ptr_d;
      unacked_q <= unacked_d;
      free_q <= entries - unacked_d;
      ack_due_q <= ack_due_d;
      echo_q <= echo_d;
      echo_retry_q <= echo_retry_d;
      replaying_q <= replaying_d;
      rd_ptr_q <= rd_ptr_d;
      rd_beat_q <= rd_beat_d;
      restart_q <= restart_d;
      restart_seq_q <= restart_seq_d;
      if (flit256_i && wr_valid_i) wr_beat_q <= wr_beat_q + 1'b1;
      if (flit256_i && replay_take_i) take_beat_q <= take_beat_q + 1'b1;
      rdata_valid_q <= rdata_valid_d;
      local_q <= local_d;
      eseq_q <= eseq_d;
      rx_wrap_q <= rx_wrap_d;
      wrap_known_q <= wrap_known_d;
      span_q <= span_d;
      req_span_q <= req_span_d;
      discard_q <= discard_d;
      timer_q <= timer_d;
      num_retry_q <= num_retry_d;
      num_reinit_q <= num_reinit_d;
      after_frame_q <= after_frame_d;
      reinit_req_q <= reinit_req_d;
      phy_up_q <= phy_up_i;
      owner_q <= owner_d;
      frame_count_q <= frame_count_d;
      num_retry_rcvd_q <= num_retry_rcvd_d;
      num_reinit_rcvd_q <= num_reinit_rcvd_d;
      corr_q <= corr_d;
      uncorr_q <= uncorr_d;
    end
  end

  // Hold the received Retry.Ack values
  // The fields of every flit are registered beside a taken bit and picked after the register, so
  // the Retry.Ack check drives one register bit instead of the enables of 24.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ack_took_q <= 1'b0;
      ack_wr_ptr_q <= '0;
      ack_echo_q <= '0;
      ack_free_buf_q <= '0;
      wr_ptr_rcvd_q <= '0;
      echo_rcvd_q <= '0;
      free_buf_rcvd_q <= '0;
    end else begin
      ack_took_q <= ack_taken && !ll_clear_i;
      ack_wr_ptr_q <= rx_ack.wr_ptr;
      ack_echo_q <= rx_ack.echo_eseq;
      ack_free_buf_q <= rx_ack.num_free_buf;
      wr_ptr_rcvd_q <= wr_ptr_rcvd;
      echo_rcvd_q <= echo_rcvd;
      free_buf_rcvd_q <= free_buf_rcvd;
    end
  end

  assign wr_ptr_rcvd = ack_took_q ? ack_wr_ptr_q : wr_ptr_rcvd_q;
  assign echo_rcvd = ack_took_q ? ack_echo_q : echo_rcvd_q;
  assign free_buf_rcvd = ack_took_q ? ack_free_buf_q : free_buf_rcvd_q;

  assign free_o = free_q;
  assign replay_valid_o = replaying_q && rdata_valid_q;
  assign replay_flit_o = ram_rdata;
  assign normal_o = (local_q == LOCAL_NORMAL);
  assign phy_reinit_req_o = reinit_req_q;
  assign num_retry_rcvd_o = num_retry_rcvd_q;
  assign num_phy_reinit_rcvd_o = num_reinit_rcvd_q;
  assign wr_ptr_rcvd_o = wr_ptr_rcvd;
  assign echo_eseq_rcvd_o = echo_rcvd;
  assign num_free_buf_rcvd_o = free_buf_rcvd;
  assign consumed_o = unacked_q[SeqWidth-1:0];
  assign ack_room_o = unacked_q - (ack_rcvd_valid_i ? SeqCountWidth'(ack_rcvd_count_i) : '0);
  assign corr_events_o = corr_q;
  assign uncorr_event_o = uncorr_q;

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
  `JY_ASSERT(no_write_in_replay_a, wr_valid_i |-> !replaying_q)
  `JY_ASSERT(replay_before_write_a, replaying_q |-> (rd_ptr_q != wr_ptr_q) || rdata_valid_q)

  // Rows of 256-byte flits
  `JY_ASSERT(commit_in_mode_a, wr_commit_i |-> flit256_i)
  `JY_ASSERT(commit_last_row_a, (flit256_i && wr_commit_i) |-> wr_valid_i && (wr_beat_q == '1))
  `JY_ASSERT(replay_rows_follow_a, mid_flit |-> replay_valid_o)
  `JY_ASSERT(
    replay_flit_start_a,
    (flit256_i && replay_valid_o && take_beat_q == '0) |-> (rd_beat_q == BeatIndexWidth'(1)))
  `JY_ASSERT(wrap_in_mode_a,
             (flit256_i && rx_wrap_valid_i) |-> (rx_wrap_i <= SeqWidth'(Flit256Wrap)))
  `JY_ASSERT(mode_stable_in_use_a, (mode_q != flit256_i) |-> (unacked_q == '0) && !replaying_q)

  // Handshakes with the transmit mux
  `JY_ASSERT(retry_take_valid_a, retry_take_i |-> retry_send_o)
  `JY_ASSERT(replay_take_valid_a, replay_take_i |-> replay_valid_o)
  `JY_ASSERT(take_one_source_a, !(retry_take_i && replay_take_i))
  `JY_ASSERT(write_not_beside_take_a, !(wr_valid_i && (retry_take_i || replay_take_i)))

  // Receive events are exclusive
  `JY_ASSERT(rx_one_event_a, $onehot0({rx_retryable_good_i, rx_crc_error_i, rx_retry_valid_i}))
  `JY_ASSERT(local_state_legal_a, local_q inside {LOCAL_NORMAL, LOCAL_REQ, LOCAL_WAIT})
  `JY_ASSERT(discard_in_range_a, discard_q <= rx_wrap_q)
  `JY_ASSERT(discard_within_span_a, SeqCountWidth'(discard_q) <= span_q)
  `JY_ASSERT(
    ack_between_spans_a,
    ack_taken |-> (SeqCountWidth'(ack_discard) >= req_span_q) && (SeqCountWidth'(ack_discard) <= span_q))
  `JY_ASSERT(ack_bad_as_before_a, ack_valid |-> (ack_bad == ack_bad_direct))
  `JY_ASSERT(span_bound_a, (span_q <= SpanLimit) && (req_span_q <= SpanLimit))
  `JY_ASSERT(bad_ack_changes_nothing_a, (ack_valid && ack_bad && !ll_clear_i) |=> $stable
                                        ({discard_q, eseq_q, span_q, num_retry_q, num_reinit_q,
                                          wr_ptr_rcvd, echo_rcvd, free_buf_rcvd}))
  // Check the received Retry.Ack values against their direct form
  logic [3*SeqWidth-1:0] ack_rcvd;
  logic [3*SeqWidth-1:0] ack_rcvd_direct;
  assign ack_rcvd = {wr_ptr_rcvd, echo_rcvd, free_buf_rcvd};
  assign ack_rcvd_direct = (ack_taken && !ll_clear_i) ?
      {rx_ack.wr_ptr, rx_ack.echo_eseq, rx_ack.num_free_buf} : ack_rcvd;
  `JY_ASSERT(ack_rcvd_as_before_a, 1'b1 |=> (ack_rcvd == $past(ack_rcvd_direct)))
  `JY_ASSERT_KNOWN(free_known_a, free_o)
  `JY_ASSERT_KNOWN(retry_send_known_a, retry_send_o)
  `JY_ASSERT_KNOWN(replay_valid_known_a, replay_valid_o)

endmodule
