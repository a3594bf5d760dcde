// Remote retry state machine

`include "jy_assert.svh"

module jy_llr_remote
  import jy_pkg::*;
  import jy_llr_pkg::*;
(
  input  logic                       clk_i,
  input  logic                       rst_ni,
  input  logic                       ll_clear_i,
  input  logic                       flit256_i,
  input  logic [       SeqWidth-1:0] last_seq_i,
  input  logic                       wr_valid_i,
  input  logic [       SeqWidth-1:0] wr_ptr_i,
  input  logic                       req_valid_i,
  input  logic                       req_in_range_i,
  input  logic [       SeqWidth-1:0] req_eseq_i,
  input  logic [RetryCountWidth-1:0] req_num_retry_i,
  input  logic                       ack_sent_i,
  input  logic                       replay_take_i,
  output logic                       ack_due_o,
  output logic [       SeqWidth-1:0] echo_o,
  output logic [RetryCountWidth-1:0] echo_retry_o,
  output logic                       read_now_o,
  output logic [       SeqWidth-1:0] rd_ptr_o,
  output logic [ BeatIndexWidth-1:0] rd_beat_o,
  output logic                       replaying_o,
  output logic                       replay_valid_o
);

  // Remote retry state
  logic                       ack_due_d;
  logic                       ack_due_q;
  logic [       SeqWidth-1:0] echo_d;
  logic [       SeqWidth-1:0] echo_q;
  logic [RetryCountWidth-1:0] echo_retry_d;
  logic [RetryCountWidth-1:0] echo_retry_q;
  logic                       replaying_d;
  logic                       replaying_q;
  logic [       SeqWidth-1:0] rd_ptr_d;
  logic [       SeqWidth-1:0] rd_ptr_q;
  logic [ BeatIndexWidth-1:0] rd_beat_d;
  logic [ BeatIndexWidth-1:0] rd_beat_q;
  logic [ BeatIndexWidth-1:0] take_beat_q;
  logic                       mid_flit;
  logic                       restart_d;
  logic                       restart_q;
  logic [       SeqWidth-1:0] restart_seq_d;
  logic [       SeqWidth-1:0] restart_seq_q;
  logic                       rdata_valid_d;
  logic                       rdata_valid_q;
  logic                       read_now;

  // Read ahead for the replay, never beside a write
  // A Retry.Req that meets a 256-byte replay flit from the take of its first row waits for the
  // flit's last row, because the transmitter always finishes a flit it has begun.
  assign mid_flit = flit256_i && ((take_beat_q != '0) || replay_take_i);
  assign read_now = (ack_due_q || replaying_q) && !(req_valid_i && !mid_flit) && !wr_valid_i &&
                    (rd_ptr_q != wr_ptr_i) && (!rdata_valid_q || replay_take_i);

  always_comb begin
    ack_due_d = ack_due_q;
    echo_d = echo_q;
    echo_retry_d = echo_retry_q;
    replaying_d = replaying_q;
    rd_ptr_d = rd_ptr_q;
    rd_beat_d = rd_beat_q;
    restart_d = restart_q;
    restart_seq_d = restart_seq_q;
    rdata_valid_d = rdata_valid_q;

    // Start the replay after Retry.Ack
    if (ack_sent_i) begin
      ack_due_d   = 1'b0;
      replaying_d = rdata_valid_q || read_now || (rd_ptr_q != wr_ptr_i);
    end
    if (read_now) begin
      rd_beat_d = flit256_i ? rd_beat_q + 1'b1 : '0;
      if (!flit256_i || rd_beat_q == '1) rd_ptr_d = seq_next(rd_ptr_q, last_seq_i);
      rdata_valid_d = 1'b1;
    end else if (replay_take_i) begin
      rdata_valid_d = 1'b0;
      replaying_d   = 1'b0;
    end

    // Answer a Retry.Req in range
    if (req_valid_i && req_in_range_i) begin
      ack_due_d = 1'b1;
      echo_d = req_eseq_i;
      echo_retry_d = req_num_retry_i;
      if (mid_flit) begin
        restart_d = 1'b1;
        restart_seq_d = req_eseq_i;
      end else begin
        replaying_d = 1'b0;
        rd_ptr_d = req_eseq_i;
        rd_beat_d = '0;
        rdata_valid_d = 1'b0;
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
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ack_due_q <= 1'b0;
      echo_q <= '0;
      echo_retry_q <= '0;
      replaying_q <= 1'b0;
      rd_ptr_q <= '0;
      rd_beat_q <= '0;
      take_beat_q <= '0;
      restart_q <= 1'b0;
      restart_seq_q <= '0;
      rdata_valid_q <= 1'b0;
    end else if (ll_clear_i) begin
      ack_due_q <= 1'b0;
      echo_q <= '0;
      echo_retry_q <= '0;
      replaying_q <= 1'b0;
      rd_ptr_q <= '0;
      rd_beat_q <= '0;
      take_beat_q <= '0;
      restart_q <= 1'b0;
      restart_seq_q <= '0;
      rdata_valid_q <= 1'b0;
    end else begin
      ack_due_q <= ack_due_d;
      echo_q <= echo_d;
      echo_retry_q <= echo_retry_d;
      replaying_q <= replaying_d;
      rd_ptr_q <= rd_ptr_d;
      rd_beat_q <= rd_beat_d;
      restart_q <= restart_d;
      restart_seq_q <= restart_seq_d;
      if (flit256_i && replay_take_i) take_beat_q <= take_beat_q + 1'b1;
      rdata_valid_q <= rdata_valid_d;
    end
  end

  assign ack_due_o = ack_due_q;
  assign echo_o = echo_q;
  assign echo_retry_o = echo_retry_q;
  assign read_now_o = read_now;
  assign rd_ptr_o = rd_ptr_q;
  assign rd_beat_o = rd_beat_q;
  assign replaying_o = replaying_q;
  assign replay_valid_o = replaying_q && rdata_valid_q;

  // Replay order
  `JY_ASSERT(no_write_in_replay_a, wr_valid_i |-> !replaying_q)
  `JY_ASSERT(replay_before_write_a, replaying_q |-> (rd_ptr_q != wr_ptr_i) || rdata_valid_q)

  // Rows of 256-byte flits
  `JY_ASSERT(replay_rows_follow_a, mid_flit |-> replay_valid_o)
  `JY_ASSERT(
    replay_flit_start_a,
    (flit256_i && replay_valid_o && take_beat_q == '0) |-> (rd_beat_q == BeatIndexWidth'(1)))

endmodule
