// Lane deskew

`include "jy_assert.svh"

module jy_lphy_deskew
  import jy_pkg::*;
  import jy_phy_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            clear_i,
    input  logic                            start_i,
    input  logic [Lanes-1:0]                active_i,
    input  logic [Lanes-1:0][LaneWidth-1:0] words_i,
    output logic [Lanes-1:0][LaneWidth-1:0] words_o,
    output logic                            done_o,
    output logic                            fail_o
);

  localparam int unsigned DelayWidth = $clog2(DeskewDepth + 1);
  localparam int unsigned TapCount = 2 ** DelayWidth;
  localparam int unsigned ArriveWidth = $clog2(DeskewWindow);
  localparam int unsigned CountWidth = $clog2(DeskewSeekLimit + 1);
  localparam int unsigned SeqLsb = LaneWidth - 16 - MarkSeqWidth;

  typedef enum logic [2:0] {
    DS_IDLE    = 3'd0,
    DS_SEEK    = 3'd1,
    DS_MEASURE = 3'd2,
    DS_SPREAD  = 3'd3,
    DS_SET     = 3'd4,
    DS_DONE    = 3'd5,
    DS_FAIL    = 3'd6
  } deskew_state_e;

  deskew_state_e state_q;
  deskew_state_e state_d;
  logic [CountWidth-1:0] count_q;
  logic [CountWidth-1:0] count_d;
  logic [Lanes-1:0] marker;
  logic [Lanes-1:0] on_target;
  logic [Lanes-1:0] lane_ok;
  logic [MarkSeqWidth-1:0] first_seq;
  logic [MarkSeqWidth-1:0] target_q;
  logic [Lanes-1:0] captured_q;
  logic [Lanes-1:0] captured_d;
  logic mismatch_q;
  logic mismatch_d;
  logic [Lanes-1:0][ArriveWidth-1:0] arrive_q;
  logic [ArriveWidth-1:0] latest_q;
  logic [ArriveWidth-1:0] earliest_q;
  logic [Lanes-1:0] arriving;
  logic set_fail;
  logic set_delays;
  logic [Lanes-1:0][DelayWidth-1:0] delay_q;
  logic [Lanes-1:0][DeskewDepth-1:0][LaneWidth-1:0] history_q;

  // Find markers before the delay lines
  for (genvar lane = 0; lane < Lanes; lane++) begin : gen_marker
    assign marker[lane] = active_i[lane] && is_deskew(words_i[lane]);
    assign on_target[lane] = marker[lane] && (words_i[lane][SeqLsb+:MarkSeqWidth] == target_q);
    assign lane_ok[lane] = (words_i[lane][LaneIdWidth-1:0] == LaneIdWidth'(lane));
  end

  // Take the sequence number of the lowest lane that shows a marker
  always_comb begin
    first_seq = '0;
    for (int lane = Lanes - 1; lane >= 0; lane--) begin
      if (marker[lane]) first_seq = words_i[lane][SeqLsb+:MarkSeqWidth];
    end
  end

  // Track the arrival spread. The count only rises while measuring, so the first and last arrivals
  // need no search over the lanes.
  assign arriving = on_target & ~captured_q;

  // Arrival extremes, for the check only
  function automatic logic [ArriveWidth-1:0] arrive_max(
      logic [Lanes-1:0] active, logic [Lanes-1:0][ArriveWidth-1:0] arrive);
    logic [ArriveWidth-1:0] result;
    result = '0;
    for (int lane = 0; lane < Lanes; lane++) begin
      if (active[lane] && arrive[lane] > result) result = arrive[lane];
    end
    return result;
  endfunction

  function automatic logic [ArriveWidth-1:0] arrive_min(
      logic [Lanes-1:0] active, logic [Lanes-1:0][ArriveWidth-1:0] arrive);
    logic [ArriveWidth-1:0] result;
    result = '1;
    for (int lane = 0; lane < Lanes; lane++) begin
      if (active[lane] && arrive[lane] < result) result = arrive[lane];
    end
    return result;
  endfunction

  // Judge the spread from registers. This stays apart from state_d, so the wide delay update does
  // not wait on the marker search of the incoming words.
  assign set_fail   = mismatch_q || (int'(latest_q) - int'(earliest_q) > DeskewDepth);
  assign set_delays = (state_q == DS_SET) && !set_fail && !clear_i && !start_i;

  // Sequence the measurement
  always_comb begin
    state_d = state_q;
    count_d = count_q + 1'b1;
    captured_d = captured_q;
    mismatch_d = mismatch_q;
    unique case (state_q)
      DS_SEEK: begin
        if (marker != '0) begin
          state_d = DS_MEASURE;
          count_d = '0;
        end else if (count_q == CountWidth'(DeskewSeekLimit)) begin
          state_d = DS_FAIL;
        end
      end
      DS_MEASURE: begin
        captured_d = captured_q | on_target;
        if ((on_target & ~captured_q & ~lane_ok) != '0) mismatch_d = 1'b1;
        if ((captured_d & active_i) == active_i) begin
          state_d = DS_SPREAD;
        end else if (count_q == CountWidth'(DeskewWindow - 1)) begin
          state_d = DS_FAIL;
        end
      end
      DS_SPREAD: state_d = DS_SET;
      DS_SET: begin
        if (set_fail) begin
          state_d = DS_FAIL;
        end else begin
          state_d = DS_DONE;
        end
      end
      DS_IDLE, DS_DONE, DS_FAIL: count_d = '0;
      default: state_d = DS_IDLE;
    endcase
    if (clear_i) begin
      state_d = DS_IDLE;
    end else if (start_i) begin
      state_d = DS_SEEK;
      count_d = '0;
      captured_d = '0;
      mismatch_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= DS_IDLE;
      count_q <= '0;
      captured_q <= '0;
      mismatch_q <= 1'b0;
      target_q <= '0;
      latest_q <= '0;
      earliest_q <= '0;
    end else begin
      state_q <= state_d;
      count_q <= count_d;
      captured_q <= captured_d;
      mismatch_q <= mismatch_d;
      if (state_q == DS_SEEK) target_q <= first_seq + 1'b1;
      if (state_q == DS_MEASURE && arriving != '0) begin
        latest_q <= count_q[ArriveWidth-1:0];
        if (captured_q == '0) earliest_q <= count_q[ArriveWidth-1:0];
      end
    end
  end

  // Record arrivals and set each lane's delay
  for (genvar lane = 0; lane < Lanes; lane++) begin : gen_lane
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        arrive_q[lane] <= '0;
        delay_q[lane]  <= '0;
      end else begin
        if (state_q == DS_MEASURE && arriving[lane]) begin
          arrive_q[lane] <= count_q[ArriveWidth-1:0];
        end
        if (set_delays) begin
          delay_q[lane] <= active_i[lane] ? DelayWidth'(latest_q - arrive_q[lane]) : '0;
        end
      end
    end

    // Shift the delay line
    always_ff @(posedge clk_i) begin
      history_q[lane][0] <= words_i[lane];
      for (int stage = 1; stage < DeskewDepth; stage++) begin
        history_q[lane][stage] <= history_q[lane][stage-1];
      end
    end

    // Pick the tap by the delay. Taps past the line repeat its last stage, so every delay value
    // selects a defined word.
    logic [TapCount-1:0][LaneWidth-1:0] taps;

    assign taps[0] = words_i[lane];
    for (genvar tap = 1; tap < TapCount; tap++) begin : gen_tap
      assign taps[tap] = history_q[lane][(tap <= DeskewDepth) ? tap - 1 : DeskewDepth - 1];
    end

    assign words_o[lane] = taps[delay_q[lane]];
  end

  assign done_o = (state_q == DS_DONE);
  assign fail_o = (state_q == DS_FAIL);

  // Assertions
  // Waive SYNCASYNCNET, because disable iff in the assertion macros reads rst_ni as a plain signal
  /* verilator lint_off SYNCASYNCNET */
  `JY_ASSERT_KNOWN(state_known_a, state_q)
  `JY_ASSERT(spread_order_a, done_o |-> (latest_q >= earliest_q))
  `JY_ASSERT(spread_match_a, (state_q == DS_SET) |-> (latest_q == arrive_max(active_i, arrive_q))
                             && (earliest_q == arrive_min(active_i, arrive_q)))
  `JY_ASSERT(done_fail_excl_a, !(done_o && fail_o))
  `JY_ASSERT(measure_bound_a, (state_q == DS_MEASURE) |-> (count_q < CountWidth'(DeskewWindow)))
  `JY_ASSERT(delays_stable_a, (state_q != DS_SET) |=> $stable(delay_q))
  `JY_ASSERT(set_delays_a, set_delays == ((state_q == DS_SET) && (state_d == DS_DONE)))

endmodule
