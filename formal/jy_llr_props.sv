// Replay buffer accounting properties

module jy_llr_props
  import jy_pkg::*;
#(
  parameter int unsigned LlrbDepth = 256,
  parameter int unsigned CheckBits = FlitWidth,
  parameter bit CheckReplay = 1'b1
) (
  input logic                                clk_i,
  input logic                                rst_ni,
  input logic                                ll_clear_i,
  input logic                                ll_clear_far_i,
  input logic                                phy_up_i,
  input logic                                flit256_i,
  input logic                                wr_valid_i,
  input logic                                wr_commit_i,
  input logic            [SeqCountWidth-1:0] free_o,
  input logic                                ack_rcvd_valid_i,
  input logic            [     AckWidth-1:0] ack_rcvd_count_i,
  input logic            [     SeqWidth-1:0] consumed_o,
  input logic            [    FlitWidth-1:0] wr_flit_i,
  input logic                                replay_valid_o,
  input logic            [    FlitWidth-1:0] replay_flit_o,
  input logic                                replay_take_i,
  input logic            [     SeqWidth-1:0] wr_ptr_q,
  input logic                                replaying_q,
  input logic                                req_valid,
  input logic                                req_in_range,
  input retry_req_slot_t                     rx_req,
  input logic                                retrain_start,
  input logic                                req_sent,
  input logic                                ack_taken,
  input logic                                request
);

  localparam int unsigned AddrWidth = (LlrbDepth > 1) ? $clog2(LlrbDepth) : 1;
  localparam int unsigned Flits256 = (LlrbDepth / BeatsPerFlit256 > Flit256Wrap + 1) ?
      Flit256Wrap + 1 : ((LlrbDepth / BeatsPerFlit256 > 0) ? LlrbDepth / BeatsPerFlit256 : 1);

  // A 256-byte flit counts once, at its commit
  logic [SeqCountWidth-1:0] entries;
  logic [SeqCountWidth-1:0] last_seq;
  logic                     commit;
  assign entries = flit256_i ? SeqCountWidth'(Flits256) : SeqCountWidth'(LlrbDepth);
  assign last_seq = entries - 1'b1;
  assign commit = flit256_i ? wr_commit_i : wr_valid_i;

  function automatic logic [AddrWidth-1:0] advance(logic [AddrWidth-1:0] addr,
                                                   logic [SeqCountWidth-1:0] steps,
                                                   logic [SeqCountWidth-1:0] limit);
    logic [SeqCountWidth:0] sum;
    sum = (SeqCountWidth + 1)'(addr) + (SeqCountWidth + 1)'(steps);
    if (sum >= (SeqCountWidth + 1)'(limit)) sum = sum - (SeqCountWidth + 1)'(limit);
    return AddrWidth'(sum);
  endfunction

  logic [    LlrbDepth-1:0] held_q;
  logic [    LlrbDepth-1:0] freed;
  logic [    AddrWidth-1:0] write_q;
  logic [    AddrWidth-1:0] oldest_q;
  logic [SeqCountWidth-1:0] acked;
  logic [SeqCountWidth-1:0] held_count;
  logic [    AddrWidth-1:0] write_addr;

  assign acked = ack_rcvd_valid_i ? SeqCountWidth'(ack_rcvd_count_i) : '0;
  assign write_addr = wr_ptr_q[AddrWidth-1:0];

  // Count the entries that hold unacknowledged flits and find those acknowledged now
  always_comb begin
    held_count = '0;
    for (int i = 0; i < LlrbDepth; i++) begin
      logic [SeqCountWidth-1:0] offset;
      held_count = held_count + SeqCountWidth'(held_q[i]);
      offset = (i >= int'(oldest_q)) ? SeqCountWidth'(i - int'(oldest_q)) :
                                       SeqCountWidth'(i + int'(entries) - int'(oldest_q));
      freed[i] = (offset < acked);
    end
  end

  // Mark written entries and free the oldest ones on each acknowledgment
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q   <= '0;
      write_q  <= '0;
      oldest_q <= '0;
    end else if (ll_clear_i) begin
      held_q   <= '0;
      write_q  <= '0;
      oldest_q <= '0;
    end else begin
      for (int i = 0; i < LlrbDepth; i++) begin
        if (freed[i]) held_q[i] <= 1'b0;
      end
      if (commit) held_q[write_q] <= 1'b1;
      if (commit) write_q <= advance(write_q, SeqCountWidth'(1), entries);
      oldest_q <= advance(oldest_q, acked, entries);
    end
  end

  // Keep a copy of each written flit and follow the replay from the requested sequence number
  logic [LlrbDepth-1:0][CheckBits-1:0] copy_q;
  logic [AddrWidth-1:0]                replay_q;
  logic                                restart;
  logic                                replay_match;
  logic                                replay_ran_q;
  logic                                replay_done;
  logic                                abandon;
  logic                                lost_q;

  // A Retry.Req outside the unacknowledged range is uncorrectable and ends the session
  assign restart = req_valid && req_in_range;
  assign abandon = req_valid && !req_in_range;
  // The replay of 256-byte flits is checked end to end by the unit test, not here
  assign replay_match = !CheckReplay || flit256_i || lost_q ||
                        (replay_flit_o[CheckBits-1:0] == copy_q[replay_q]);
  assign replay_done = !CheckReplay || flit256_i || !replay_ran_q || replaying_q || (replay_q == write_addr);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      replay_q <= '0;
      replay_ran_q <= 1'b0;
      lost_q <= 1'b0;
    end else if (ll_clear_i) begin
      replay_q <= '0;
      replay_ran_q <= 1'b0;
      lost_q <= 1'b0;
    end else begin
      if (abandon) lost_q <= 1'b1;
      if (restart) replay_q <= rx_req.eseq[AddrWidth-1:0];
      else if (replay_valid_o && replay_take_i) replay_q <= advance(replay_q, SeqCountWidth'(1), entries);
      replay_ran_q <= replaying_q && !restart && !abandon && !lost_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (wr_valid_i) copy_q[write_q] <= wr_flit_i[CheckBits-1:0];
  end

  // Follow a change of mode, which the free count takes one cycle later
  logic mode_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) mode_q <= 1'b0;
    else mode_q <= flit256_i;
  end

  // Owe a Retry.Req from each retrain until it goes out or a Retry.Ack ends the retry. A clear
  // after a far restart drops it, and so does any other clear while the PHY is up.
  logic owed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) owed_q <= 1'b0;
    else if (ll_clear_i) owed_q <= !ll_clear_far_i && (retrain_start || (owed_q && !phy_up_i));
    else owed_q <= retrain_start || (owed_q && !req_sent && !ack_taken);
  end

`ifdef FORMAL
  always @(posedge clk_i) if (rst_ni) assert (!owed_q || request);
  always @(posedge clk_i) if (rst_ni) cover (owed_q && ll_clear_i && !phy_up_i);
  always @(posedge clk_i) if (rst_ni) assert (!replay_valid_o || replay_match);
  always @(posedge clk_i) if (rst_ni) assert (replay_done);
  always @(posedge clk_i) if (rst_ni) assert (free_o >= SeqCountWidth'(1));
  always @(posedge clk_i) if (rst_ni) assert (!wr_valid_i || !held_q[write_addr]);
  always @(posedge clk_i)
    if (rst_ni)
      assert (write_addr == write_q && SeqCountWidth'(wr_ptr_q) < entries);
  always @(posedge clk_i) if (rst_ni && mode_q == flit256_i) assert (free_o == entries - held_count);
  always @(posedge clk_i) if (rst_ni) assert (SeqCountWidth'(consumed_o) == held_count);
  always @(posedge clk_i)
    if (rst_ni)
      cover (wr_valid_i && ack_rcvd_valid_i && held_count == last_seq - 1);
  always @(posedge clk_i) if (rst_ni) cover (replay_ran_q && !replaying_q && held_count == last_seq);
`else
  request_owed_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) owed_q |-> request)
  else $error("assertion %m failed");
  replay_order_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) replay_valid_o |-> replay_match)
  else $error("assertion %m failed");
  replay_complete_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (replaying_q && !restart && !abandon && !lost_q && !ll_clear_i) ##1 !replaying_q |-> (replay_q == write_addr) ||
      !CheckReplay || flit256_i)
  else $error("assertion %m failed");
  one_entry_empty_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) free_o >= SeqCountWidth'(1))
  else $error("assertion %m failed");
  write_on_free_entry_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_valid_i |-> !held_q[write_addr])
  else $error("assertion %m failed");
  write_pointer_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (write_addr == write_q) && (SeqCountWidth'(wr_ptr_q) < entries))
  else $error("assertion %m failed");
  free_count_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (mode_q == flit256_i) |-> (free_o == entries - held_count))
  else $error("assertion %m failed");
  consumed_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) SeqCountWidth'(consumed_o) == held_count)
  else $error("assertion %m failed");
`endif

endmodule

`ifndef FORMAL
bind jy_llr jy_llr_props #(
  .LlrbDepth(LlrbDepth)
) u_props (
  .*,
  .replaying_q(replaying)
);
`endif
