// Word alignment of one lane

`include "jy_assert.svh"

module jy_lphy_align
  import jy_pkg::*;
  import jy_phy_pkg::*;
#(
    parameter int unsigned PhyLanes = Lanes + 2
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic [  LaneWidth-1:0] lane_data_i,
    input  logic                   lane_lock_i,
    input  logic                   align_enable_i,
    output logic [  LaneWidth-1:0] word_o,
    output logic                   aligned_o,
    output logic [LaneIdWidth-1:0] lane_id_o
);

  localparam int unsigned ShiftWidth = $clog2(LaneWidth);
  localparam int unsigned WindowWidth = 2 * LaneWidth - 1;
  localparam int unsigned ConfirmWidth = $clog2(LockConfirm + 1);
  localparam int unsigned MissWidth = $clog2(LockLoss);

  logic [LaneWidth-1:0] current_q;
  logic [LaneWidth-1:1] previous_q;
  logic [LaneWidth-1:0] word_q;
  logic [WindowWidth-1:0] window;
  logic [LaneWidth-1:0] match;
  logic found;
  logic [ShiftWidth-1:0] found_shift;
  logic [LaneIdWidth-1:0] found_id;
  logic enable_q;
  logic start;
  logic hit;
  logic [ShiftWidth-1:0] shift_q;
  logic [ConfirmWidth-1:0] confirm_q;
  logic [MissWidth-1:0] miss_q;
  logic aligned_q;
  logic [LaneIdWidth-1:0] lane_id_q;

  // Register the lane input
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      current_q  <= '0;
      previous_q <= '0;
    end else begin
      current_q  <= lane_data_i;
      previous_q <= current_q[LaneWidth-1:1];
    end
  end

  // Join the current and previous words
  assign window = {current_q, previous_q};

  // Shift the incoming words ahead of the word register. This keeps the shift select off the
  // deskew and gearbox paths behind it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_q <= '0;
    end else begin
      word_q <= LaneWidth'({lane_data_i, current_q[LaneWidth-1:1]} >> shift_q);
    end
  end

  assign word_o = word_q;

  // Search every shift for the lock word
  for (genvar shift = 0; shift < LaneWidth; shift++) begin : gen_search
    logic [LaneWidth-1:0] candidate;
    assign candidate = window[shift+:LaneWidth];
    assign match[shift] = is_lock(
        candidate
    ) && (candidate[LaneIdWidth-1:0] < LaneIdWidth'(PhyLanes));
  end

  always_comb begin
    found = 1'b0;
    found_shift = '0;
    for (int shift = LaneWidth - 1; shift >= 0; shift--) begin
      if (match[shift]) begin
        found = 1'b1;
        found_shift = ShiftWidth'(shift);
      end
    end
    found_id = LaneIdWidth'(window >> found_shift);
  end

  // Check an aligned lane at its offset. The word register equals the window there, because the
  // offset has not moved since the search confirmed it.
  assign hit = (word_q == lock_word(lane_id_q));

  // Restart the search on enable
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q <= 1'b0;
    end else begin
      enable_q <= align_enable_i;
    end
  end

  assign start = align_enable_i && !enable_q;

  // Confirm the shift, then count misses
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shift_q   <= '0;
      confirm_q <= '0;
      miss_q    <= '0;
      aligned_q <= 1'b0;
      lane_id_q <= LaneNone;
    end else if (align_enable_i) begin
      if (aligned_q && !start) begin
        if (hit) begin
          miss_q <= '0;
        end else if (miss_q == MissWidth'(LockLoss - 1)) begin
          miss_q    <= '0;
          aligned_q <= 1'b0;
          confirm_q <= '0;
        end else begin
          miss_q <= miss_q + 1'b1;
        end
      end else begin
        miss_q    <= '0;
        aligned_q <= 1'b0;
        if (!found) begin
          confirm_q <= '0;
        end else if (!start && found_shift == shift_q && found_id == lane_id_q) begin
          confirm_q <= confirm_q + 1'b1;
          if (confirm_q == ConfirmWidth'(LockConfirm - 1)) aligned_q <= 1'b1;
        end else begin
          shift_q   <= found_shift;
          lane_id_q <= found_id;
          confirm_q <= ConfirmWidth'(1);
        end
      end
    end
  end

  assign aligned_o = aligned_q && lane_lock_i;
  assign lane_id_o = lane_id_q;

  // Assertions
  // Waive SYNCASYNCNET, because disable iff in the assertion macros reads rst_ni as a plain signal
  /* verilator lint_off SYNCASYNCNET */
  `JY_ASSERT_KNOWN(aligned_known_a, aligned_o)
  `JY_ASSERT(confirm_range_a, confirm_q <= ConfirmWidth'(LockConfirm))
  `JY_ASSERT(aligned_confirmed_a, aligned_q |-> (confirm_q == ConfirmWidth'(LockConfirm)))
  `JY_ASSERT(miss_idle_a, !aligned_q |-> (miss_q == '0))
  `JY_ASSERT(frozen_a, !align_enable_i |=> $stable(shift_q) && $stable(aligned_q))
  `JY_ASSERT(aligned_shift_a, (aligned_q && !start) |=> $stable(shift_q) && $stable(lane_id_q))
  `JY_ASSERT(rise_clears_a, start |=> !aligned_q && (miss_q == '0))
  `JY_ASSERT(gain_after_confirm_a,
             $rose(aligned_q) |-> $past(confirm_q == ConfirmWidth'(LockConfirm - 1)))
  `JY_ASSERT(loss_after_misses_a,
             ($fell(aligned_q) && $past(!start)) |->
             $past(align_enable_i && miss_q == MissWidth'(LockLoss - 1) && !hit))
  `JY_ASSERT(word_match_a, $stable(shift_q) |-> (word_o === LaneWidth'(window >> shift_q)))
  `JY_ASSERT(id_range_a, (confirm_q != '0) |-> (lane_id_q < LaneIdWidth'(PhyLanes)))

endmodule
