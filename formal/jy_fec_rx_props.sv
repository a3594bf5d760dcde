// Receive FEC release properties

module jy_fec_rx_props
  import jy_pkg::*;
(
  input logic                            clk_i,
  input logic                            rst_ni,
  input logic                            clear_i,
  input logic                            beat_valid_i,
  input logic       [BeatIndexWidth-1:0] beat_i,
  input logic                            out_valid_o,
  input logic       [BeatIndexWidth-1:0] out_beat_o,
  input logic                            out_last_o,
  input logic                            bad_o,
  input fec_event_t                      fec_event_o,
  input logic                            corrected_o
);

  localparam logic [BeatIndexWidth-1:0] LastBeat = BeatIndexWidth'(BeatsPerFlit256 - 1);
  // Two complete flits and the one being received
  localparam int unsigned MostFlits = 3;
  // A corrected flit that completes as the flit ahead of it finishes keeps the oldest flit
  // waiting longest
  localparam int unsigned LongestWait = 5;

  logic                      partial_q;
  logic [BeatIndexWidth-1:0] next_beat_q;
  logic                      complete;
  logic                      finish;
  logic [               2:0] held_q;
  logic                      in_flit_q;
  logic [BeatIndexWidth-1:0] release_beat_q;
  logic [               3:0] waiting_q;
  logic [               2:0] occupancy;
  logic                      held_bound;
  logic                      finish_held;
  logic                      one_outcome;
  logic                      last_released;
  logic                      beat_order;
  logic                      first_beat;
  logic                      event_placed;
  logic                      progress;

  // Count the flits that complete at the input, by the rule for cut and out-of-sequence beats
  assign complete = beat_valid_i && !clear_i && (beat_i == LastBeat) && partial_q &&
    (next_beat_q == LastBeat);
  assign finish = out_last_o || bad_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      partial_q   <= 1'b0;
      next_beat_q <= '0;
    end else if (clear_i || complete) begin
      partial_q   <= 1'b0;
      next_beat_q <= '0;
    end else if (beat_valid_i) begin
      if (beat_i == '0 || (partial_q && beat_i == next_beat_q)) begin
        partial_q   <= 1'b1;
        next_beat_q <= beat_i + 1'b1;
      end else begin
        partial_q <= 1'b0;
      end
    end
  end

  // Follow the flits held and the release of each
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
      in_flit_q <= 1'b0;
      release_beat_q <= '0;
      waiting_q <= '0;
    end else if (clear_i) begin
      held_q <= '0;
      in_flit_q <= 1'b0;
      release_beat_q <= '0;
      waiting_q <= '0;
    end else begin
      held_q <= held_q + 3'(complete) - 3'(finish);
      in_flit_q <= out_valid_o && !out_last_o;
      release_beat_q <= out_beat_o + 1'b1;
      waiting_q <= (finish || held_q == '0) ? '0 : waiting_q + 1'b1;
    end
  end

  // Count the flit being received as well
  assign occupancy = held_q + 3'(partial_q);
  assign held_bound = (occupancy <= 3'(MostFlits));
  assign finish_held = !finish || (held_q != '0);
  assign one_outcome = !(out_valid_o && bad_o) && (!out_last_o || out_valid_o);
  assign last_released = !in_flit_q || (out_valid_o && out_beat_o == release_beat_q && !bad_o);
  assign first_beat = in_flit_q || !out_valid_o || (out_beat_o == '0) ||
    (out_beat_o == LastBeat && out_last_o);
  assign event_placed = (!corrected_o || (out_valid_o && !in_flit_q)) &&
    (!fec_event_o.valid || (out_valid_o && !in_flit_q) || bad_o);
  assign progress = (waiting_q <= 4'(LongestWait));

`ifdef FORMAL
  always @(posedge clk_i) if (rst_ni) assert (held_bound);
  always @(posedge clk_i) if (rst_ni) assert (finish_held);
  always @(posedge clk_i) if (rst_ni) assert (one_outcome);
  always @(posedge clk_i) if (rst_ni) assert (last_released);
  always @(posedge clk_i) if (rst_ni) assert (first_beat);
  always @(posedge clk_i) if (rst_ni) assert (event_placed);
  always @(posedge clk_i) if (rst_ni) assert (progress);
`else
  held_bound_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) held_bound)
  else $error("assertion %m failed");
  finish_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) finish_held)
  else $error("assertion %m failed");
  one_outcome_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) one_outcome)
  else $error("assertion %m failed");
  last_released_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) last_released)
  else $error("assertion %m failed");
  first_beat_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) first_beat)
  else $error("assertion %m failed");
  event_placed_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) event_placed)
  else $error("assertion %m failed");
  progress_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) progress)
  else $error("assertion %m failed");
  hold_full_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) occupancy == 3'(MostFlits));
  longest_wait_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) waiting_q == 4'(LongestWait));
`endif

endmodule

`ifndef FORMAL
bind jy_fec_rx jy_fec_rx_props u_props (.*);
`endif
