// Replay buffer proof harness

module jy_llr_formal
  import jy_pkg::*;
#(
  parameter int unsigned LlrbDepth = 8,
  parameter int unsigned CheckBits = 8,
  parameter bit CheckReplay = 1'b1,
  parameter bit Flit256 = 1'b0
) (
  input logic                     clk_i,
  input logic                     rst_ni,
  input logic                     ll_clear_i,
  input logic                     ll_clear_far_i,
  input logic                     phy_up_i,
  input logic                     wr_valid_i,
  input logic                     wr_commit_i,
  input logic [    FlitWidth-1:0] wr_flit_i,
  input logic                     replay_take_i,
  input logic                     retry_take_i,
  input logic                     rx_retryable_good_i,
  input logic                     rx_crc_error_i,
  input logic                     rx_retry_valid_i,
  input logic [    SlotWidth-1:0] rx_retry_slot_i,
  input logic                     rx_wrap_valid_i,
  input logic [     SeqWidth-1:0] rx_wrap_i,
  input logic                     ack_rcvd_valid_i,
  input logic [     AckWidth-1:0] ack_rcvd_count_i,
  input logic [SeqCountWidth-1:0] ack_owed_i
);

  logic          [  SeqCountWidth-1:0] free;
  logic                                replay_valid;
  logic          [      FlitWidth-1:0] replay_flit;
  logic                                retry_send;
  logic          [      SlotWidth-1:0] retry_slot;
  logic                                rx_discard;
  logic                                normal;
  logic                                phy_reinit_req;
  logic          [RetryCountWidth-1:0] num_retry_rcvd;
  logic          [RetryCountWidth-1:0] num_phy_reinit_rcvd;
  logic          [       SeqWidth-1:0] wr_ptr_rcvd;
  logic          [       SeqWidth-1:0] echo_eseq_rcvd;
  logic          [       SeqWidth-1:0] num_free_buf_rcvd;
  logic          [       SeqWidth-1:0] consumed;
  corr_events_t                        corr_events;
  uncorr_event_t                       uncorr_event;
  logic          [  SeqCountWidth-1:0] ack_room;
  logic          [  SeqCountWidth-1:0] ack_room_q;
  logic                                room_valid_q;
  logic                                first_q = 1'b1;

  // Start in reset
  always_ff @(posedge clk_i) first_q <= 1'b0;
  always_comb if (first_q) assume (!rst_ni);

  // Write with the empty entry and this flit's entry free. The receive decode passes on only an
  // acknowledgment within the room shown in the cycle its flit arrived, one cycle earlier. A
  // 256-byte flit commits with its fourth row, and only its commit needs the free entry, so its
  // rows may go into the empty entry.
  always_comb if (Flit256 ? wr_commit_i : wr_valid_i) assume (free >= SeqCountWidth'(2));
  always_comb
    if (wr_commit_i) assume (Flit256 && wr_valid_i && u_dut.wr_beat_q == BeatIndexWidth'(3));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ack_room_q   <= '0;
      room_valid_q <= 1'b0;
    end else begin
      ack_room_q   <= ack_room;
      room_valid_q <= !ll_clear_i;
    end
  end

  always_comb
    if (ack_rcvd_valid_i) assume (room_valid_q && SeqCountWidth'(ack_rcvd_count_i) <= ack_room_q);

  // Take only what is offered, one source at a time, and receive one event per cycle. A new
  // flit is written only when no retry or replay flit waits, or when the packer committed it in
  // the cycle before they appeared, and never while a replay runs.
  logic quiet_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) quiet_q <= 1'b1;
    else quiet_q <= !retry_send && !replay_valid;
  end

  always_comb if (wr_valid_i) assume ((!retry_send && !replay_valid) || quiet_q);
  always_comb if (replay_take_i) assume (replay_valid);
  always_comb if (retry_take_i) assume (retry_send);
  always_comb assume (!(retry_take_i && replay_take_i));
  always_comb
    if (wr_valid_i) assume (!retry_take_i && !replay_take_i && !u_dut.u_remote.replaying_q);
  always_comb assume (32'(rx_retryable_good_i) + 32'(rx_crc_error_i) + 32'(rx_retry_valid_i) <= 1);

  jy_llr #(
    .LlrbDepth(LlrbDepth)
  ) u_dut (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .ll_clear_i           (ll_clear_i),
    .ll_clear_far_i       (ll_clear_far_i),
    .phy_up_i             (phy_up_i),
    .flit256_i            (Flit256),
    .wr_valid_i           (wr_valid_i),
    .wr_commit_i          (wr_commit_i),
    .wr_flit_i            (wr_flit_i),
    .free_o               (free),
    .replay_valid_o       (replay_valid),
    .replay_flit_o        (replay_flit),
    .replay_take_i        (replay_take_i),
    .retry_send_o         (retry_send),
    .retry_slot_o         (retry_slot),
    .retry_take_i         (retry_take_i),
    .rx_retryable_good_i  (rx_retryable_good_i),
    .rx_crc_error_i       (rx_crc_error_i),
    .rx_retry_valid_i     (rx_retry_valid_i),
    .rx_retry_slot_i      (rx_retry_slot_i),
    .rx_discard_o         (rx_discard),
    .rx_wrap_valid_i      (rx_wrap_valid_i),
    .rx_wrap_i            (rx_wrap_i),
    .ack_rcvd_valid_i     (ack_rcvd_valid_i),
    .ack_rcvd_count_i     (ack_rcvd_count_i),
    .ack_owed_i           (ack_owed_i),
    .ack_room_o           (ack_room),
    .normal_o             (normal),
    .phy_reinit_req_o     (phy_reinit_req),
    .num_retry_rcvd_o     (num_retry_rcvd),
    .num_phy_reinit_rcvd_o(num_phy_reinit_rcvd),
    .wr_ptr_rcvd_o        (wr_ptr_rcvd),
    .echo_eseq_rcvd_o     (echo_eseq_rcvd),
    .num_free_buf_rcvd_o  (num_free_buf_rcvd),
    .consumed_o           (consumed),
    .corr_events_o        (corr_events),
    .uncorr_event_o       (uncorr_event)
  );

  // Read the write pointer and the replay state inside the buffer
  jy_llr_props #(
    .LlrbDepth  (LlrbDepth),
    .CheckBits  (CheckBits),
    .CheckReplay(CheckReplay)
  ) u_props (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .ll_clear_i      (ll_clear_i),
    .ll_clear_far_i  (ll_clear_far_i),
    .phy_up_i        (phy_up_i),
    .flit256_i       (Flit256),
    .wr_valid_i      (wr_valid_i),
    .wr_commit_i     (wr_commit_i),
    .free_o          (free),
    .ack_rcvd_valid_i(ack_rcvd_valid_i),
    .ack_rcvd_count_i(ack_rcvd_count_i),
    .consumed_o      (consumed),
    .wr_flit_i       (wr_flit_i),
    .replay_valid_o  (replay_valid),
    .replay_flit_o   (replay_flit),
    .replay_take_i   (replay_take_i),
    .wr_ptr_q        (u_dut.wr_ptr_q),
    .replaying_q     (u_dut.u_remote.replaying_q),
    .req_valid       (u_dut.req_valid),
    .req_in_range    (u_dut.req_in_range),
    .rx_req          (u_dut.rx_req),
    .retrain_start   (u_dut.retrain_start),
    .req_sent        (u_dut.req_sent),
    .ack_taken       (u_dut.ack_taken),
    .request         (u_dut.request)
  );

  // Keep the receive counts of a cycle with a refused Retry.Ack
  localparam int unsigned SnapWidth = 4 * SeqWidth + SeqCountWidth + 2 * RetryCountWidth;
  localparam logic [SeqCountWidth-1:0] SpanLimit = SeqCountWidth'(1 << SeqWidth);
  logic                 refused_q;
  logic [SnapWidth-1:0] snapshot_q;
  logic [SnapWidth-1:0] snapshot;

  assign snapshot = {
    u_dut.u_local.discard_q,
    u_dut.u_local.eseq_q,
    u_dut.u_local.span_q,
    echo_eseq_rcvd,
    num_free_buf_rcvd,
    u_dut.u_local.num_retry_q,
    u_dut.u_local.num_reinit_q
  };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refused_q  <= 1'b0;
      snapshot_q <= '0;
    end else begin
      refused_q  <= u_dut.u_local.ack_valid && u_dut.u_local.ack_bad && !ll_clear_i;
      snapshot_q <= snapshot;
    end
  end

`ifdef FORMAL
  always @(posedge clk_i) if (rst_ni) assert (!refused_q || snapshot == snapshot_q);
  always @(posedge clk_i)
    if (rst_ni)
      assert (SeqCountWidth'(u_dut.u_local.discard_q) <= u_dut.u_local.span_q);
  always @(posedge clk_i)
    if (rst_ni && u_dut.u_local.ack_taken)
      assert (SeqCountWidth'(u_dut.u_local.ack_discard) >= u_dut.u_local.req_span_q &&
              SeqCountWidth'(u_dut.u_local.ack_discard) <= u_dut.u_local.span_q);
  always @(posedge clk_i)
    if (rst_ni)
      assert (u_dut.u_local.span_q <= SpanLimit && u_dut.u_local.req_span_q <= SpanLimit);
`endif

endmodule
