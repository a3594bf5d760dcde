// Link training

`include "jy_assert.svh"

module jy_train
  import jy_pkg::*;
  import jy_reg_pkg::*;
  import jy_phy_pkg::*;
#(
    parameter  int unsigned SpareLanes = 2,
    parameter  bit          Flit256Cap = 1'b1,
    localparam int unsigned PhyLanes   = Lanes + SpareLanes
) (
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    input  logic                                             sb_rx_i,
    output logic                                             sb_tx_o,
    input  logic          [   PhyLanes-1:0]                  lane_lock_i,
    input  logic          [   PhyLanes-1:0]                  lane_aligned_i,
    input  logic          [   PhyLanes-1:0][LaneIdWidth-1:0] lane_id_i,
    input  logic                                             deskew_done_i,
    input  logic                                             deskew_fail_i,
    input  logic                                             sod_i,
    output logic                                             align_enable_o,
    output logic          [      Lanes-1:0][LaneIdWidth-1:0] rx_lane_map_o,
    output logic                                             deskew_start_o,
    output logic                                             width_x8_o,
    output tx_pattern_e                                      tx_pattern_o,
    output logic          [   PhyLanes-1:0][LaneIdWidth-1:0] tx_lane_select_o,
    input  logic                                             phy_reinit_req_i,
    input  logic                                             ll_fresh_i,
    output logic                                             far_fresh_o,
    input  logic                                             flit256_en_i,
    output logic                                             flit256_o,
    output logic                                             phy_up_o,
    input  logic                                             retrain_request_i,
    input  logic          [MaxPhyLanes-1:0]                  lane_disable_i,
    output phy_status_t                                      phy_status_o,
    output corr_events_t                                     corr_events_o,
    output uncorr_event_t                                    uncorr_event_o
);

  localparam int unsigned TimerWidth = 15;
  localparam int unsigned LockSettle = 64;

  // Time limits in 488-cycle frame times
  localparam int unsigned FrameTime = 488;
  localparam int unsigned StateLimit = 32 * FrameTime;
  localparam int unsigned SodLimit = 11 * FrameTime;
  localparam int unsigned FailedWait = 16 * FrameTime;
  localparam int unsigned TrainAttempts = 4;
  localparam int unsigned AttemptWidth = $clog2(TrainAttempts + 1);
  localparam int unsigned CountWidth = $clog2(PhyLanes + 1);
  localparam int unsigned FreshResetOwed = 4;
  localparam int unsigned FreshFallOwed = 3;
  localparam int unsigned FreshOwedWidth = $clog2(FreshResetOwed + 1);

  // Sideband
  sb_body_t tx_msg;
  logic tx_load;
  logic rx_valid;
  logic rx_error;
  sb_body_t rx_msg;
  train_state_e frame_state_q;
  logic announced_q;

  // Far end as last heard
  train_state_e far_state_q;
  localparam int unsigned PhyIndexWidth = $clog2(PhyLanes);

  logic [PhyLanes-1:0] far_good_q;
  logic far_x8_q;
  logic far_fresh_seen_q;
  logic far_fresh_q;
  logic fresh_last_q;
  logic [FreshOwedWidth-1:0] fresh_owed_q;
  logic [FreshOwedWidth-1:0] fresh_owed_d;
  logic [FreshOwedWidth-1:0] fresh_fall_owed;
  logic far_consistent;
  logic far_restarted;

  // Flit mode bits of HELLO and LOCK frames
  logic mode_frame;
  logic far_mode_frame;
  logic own_enabled;
  logic sent_enabled_q;
  logic far_capable_q;
  logic far_enabled_q;
  logic far_mode_heard_q;
  logic mode_known;
  logic flit256_q;

  // State
  train_state_e state_q;
  train_state_e state_d;
  logic [TimerWidth-1:0] timer_q;
  logic enter;
  logic limited;
  logic expired_q;
  logic time_out;
  train_state_e timeout_state_q;
  logic [AttemptWidth-1:0] attempts_q;
  logic deskew_started_q;
  logic rx_up_q;
  logic failure;
  logic retrain;
  logic lane_lost;
  logic map_complete;

  // Lanes
  logic [PhyLanes-1:0] rx_phy_good;
  logic [PhyLanes-1:0] rx_id_good;
  logic [PhyLanes-1:0][LaneIdWidth-1:0] rx_lane_of;
  logic [PhyLanes-1:0] rx_phy_good_q;
  logic [PhyLanes-1:0] rx_good_q;
  logic [PhyLanes-1:0][LaneIdWidth-1:0] rx_lane_of_q;
  logic [PhyLanes-1:0] last_rx_good_q;
  logic [PhyLanes-1:0] last_far_good_q;
  logic [CountWidth-1:0] own_count;
  logic [CountWidth-1:0] far_count;
  logic [LaneIdWidth-1:0] map_index_q;
  logic [PhyIndexWidth-1:0] map_slot;
  logic [LaneIdWidth-1:0] tx_next_q;
  logic [LaneIdWidth-1:0] rx_next_q;
  logic [LaneIdWidth-1:0] width_lanes;
  logic x8_q;
  logic width_x8_q;
  logic [Lanes-1:0][LaneIdWidth-1:0] rx_map_q;
  logic [PhyLanes-1:0][LaneIdWidth-1:0] tx_select_q;

  // Outputs
  tx_pattern_e pattern_d;
  tx_pattern_e pattern_q;
  logic align_enable_q;
  logic deskew_start_q;
  logic phy_up_q;
  logic far_fresh_pulse_q;
  corr_events_t corr_q;
  uncorr_event_t uncorr_q;

  // Rank progress, FAILED as none
  function automatic int unsigned rank(train_state_e state);
    return (state == TS_FAILED) ? 0 : int'(state);
  endfunction

  // Far state each state needs
  function automatic int unsigned prerequisite(train_state_e state);
    unique case (state)
      TS_REPORT: return int'(TS_LOCK);
      TS_MAP, TS_DESKEW: return int'(TS_REPORT);
      TS_DESKEWED: return int'(TS_DESKEW);
      TS_ACTIVE: return int'(TS_DESKEWED);
      default: return 0;
    endcase
  endfunction

  // Time limit of a state
  function automatic logic [TimerWidth-1:0] time_limit(train_state_e state);
    unique case (state)
      TS_ACTIVE: return TimerWidth'(SodLimit);
      TS_FAILED: return TimerWidth'(FailedWait);
      default: return TimerWidth'(StateLimit);
    endcase
  endfunction

  function automatic logic [CountWidth-1:0] count_ones(logic [PhyLanes-1:0] lanes);
    logic [CountWidth-1:0] count;
    count = '0;
    for (int lane = 0; lane < PhyLanes; lane++) count = count + CountWidth'(lanes[lane]);
    return count;
  endfunction

  // Count the frames still owed with the fresh flag at 0. One sideband bit error costs the far
  // receiver at most two frames, so enough frames carry the flag at 0 that the far end still takes
  // one of them. A fallen flag is owed in three frames before it rises again, counting a frame
  // loaded in the cycle of the fall, so a link layer reset within a frame of INIT.Param still
  // reaches the far end as a rise. Reset leaves four owed, because the far receiver may still be
  // reading a frame cut by the reset and then misses the first frame while it arms again.
  always_comb begin
    fresh_owed_d = fresh_owed_q;
    if (tx_load && fresh_owed_q != '0) fresh_owed_d = fresh_owed_q - 1'b1;
    fresh_fall_owed = FreshOwedWidth'(FreshFallOwed) - FreshOwedWidth'(tx_load);
    if (fresh_last_q && !ll_fresh_i && fresh_owed_d < fresh_fall_owed) begin
      fresh_owed_d = fresh_fall_owed;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fresh_last_q <= 1'b1;
      fresh_owed_q <= FreshOwedWidth'(FreshResetOwed);
    end else begin
      fresh_last_q <= ll_fresh_i;
      fresh_owed_q <= fresh_owed_d;
    end
  end

  // Exchange status frames over the sideband. HELLO and LOCK frames carry the flit mode bits in
  // place of the lanes good report.
  assign mode_frame  = (state_q inside {TS_HELLO, TS_LOCK});
  assign own_enabled = Flit256Cap && flit256_en_i;

  always_comb begin
    tx_msg = '0;
    tx_msg.state = state_q;
    tx_msg.fresh = ll_fresh_i && (fresh_owed_q == '0);
    tx_msg.x8 = x8_q;
    if (mode_frame) begin
      tx_msg.lanes_good[SbCapableBit] = Flit256Cap;
      tx_msg.lanes_good[SbEnabledBit] = own_enabled;
    end else begin
      tx_msg.lanes_good = MaxPhyLanes'(rx_good_q);
    end
  end


  jy_sideband u_sideband (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .tx_body_i (tx_msg),
      .tx_load_o (tx_load),
      .sb_tx_o   (sb_tx_o),
      .sb_rx_i   (sb_rx_i),
      .rx_valid_o(rx_valid),
      .rx_error_o(rx_error),
      .rx_body_o (rx_msg)
  );

  // Track the far end
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      far_state_q <= TS_RESET;
      far_good_q <= '0;
      far_x8_q <= 1'b0;
      far_fresh_seen_q <= 1'b1;
      far_fresh_q <= 1'b0;
    end else begin
      far_fresh_q <= 1'b0;
      if (rx_valid) begin
        far_state_q <= rx_msg.state;
        far_x8_q <= rx_msg.x8;
        if (rank(rx_msg.state) >= int'(TS_REPORT)) far_good_q <= rx_msg.lanes_good[PhyLanes-1:0];
        far_fresh_seen_q <= rx_msg.fresh;
        far_fresh_q <= rx_msg.fresh && !far_fresh_seen_q;
      end
    end
  end

  // Note the mode bits last sent and last heard. A HELLO or LOCK frame heard since this end entered
  // HELLO lets it leave LOCK with the mode enabled.
  assign far_mode_frame = rx_valid && (rx_msg.state inside {TS_HELLO, TS_LOCK});
  assign mode_known = !sent_enabled_q || far_mode_heard_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_enabled_q <= 1'b0;
      far_capable_q <= 1'b0;
      far_enabled_q <= 1'b0;
      far_mode_heard_q <= 1'b0;
    end else begin
      if (tx_load && mode_frame) sent_enabled_q <= own_enabled;
      if (far_mode_frame) begin
        far_capable_q <= rx_msg.lanes_good[SbCapableBit];
        far_enabled_q <= rx_msg.lanes_good[SbEnabledBit];
      end
      if (state_d == TS_HELLO && enter) begin
        far_mode_heard_q <= 1'b0;
      end else if (far_mode_frame) begin
        far_mode_heard_q <= 1'b1;
      end
    end
  end

  // Spot stale far states and far restarts
  assign far_consistent = prerequisite(far_state_q) <= rank(state_q);
  assign far_restarted  = rx_valid && (rank(rx_msg.state) < prerequisite(state_q));

  // Register the lane locks. They come from the SerDes at the chip port and feed deep training
  // decisions.
  logic [PhyLanes-1:0] lock_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lock_q <= '0;
    end else begin
      lock_q <= lane_lock_i;
    end
  end

  // Judge lanes by far lane number
  always_comb begin
    for (int phy = 0; phy < PhyLanes; phy++) begin
      rx_phy_good[phy] = lane_aligned_i[phy] && lock_q[phy] && !lane_disable_i[phy];
    end
    for (int id = 0; id < PhyLanes; id++) begin
      rx_id_good[id] = 1'b0;
      rx_lane_of[id] = LaneNone;
      for (int phy = PhyLanes - 1; phy >= 0; phy--) begin
        if (rx_phy_good[phy] && lane_id_i[phy] == LaneIdWidth'(id)) begin
          rx_id_good[id] = 1'b1;
          rx_lane_of[id] = LaneIdWidth'(phy);
        end
      end
    end
  end

  // Index lane tables by slot
  assign map_slot = map_index_q[PhyIndexWidth-1:0];

  // Widen lane tables to every slot. A slot past the lanes reads as a bad lane.
  localparam int unsigned SlotCount = 2 ** PhyIndexWidth;

  logic [SlotCount-1:0] far_good_slots;
  logic [SlotCount-1:0] rx_good_slots;
  logic [SlotCount-1:0][LaneIdWidth-1:0] rx_lane_of_slots;

  assign far_good_slots = SlotCount'(far_good_q);
  assign rx_good_slots  = SlotCount'(rx_good_q);
  for (genvar slot = 0; slot < SlotCount; slot++) begin : gen_slot
    if (slot < PhyLanes) begin : g_lane
      assign rx_lane_of_slots[slot] = rx_lane_of_q[slot];
    end else begin : g_none
      assign rx_lane_of_slots[slot] = LaneNone;
    end
  end

  assign own_count   = count_ones(rx_good_q);
  assign far_count   = count_ones(far_good_q);
  assign width_lanes = x8_q ? LaneIdWidth'(LanesX8) : LaneIdWidth'(Lanes);

  // Watch the mapped receive lanes for lost lock
  always_comb begin
    lane_lost = 1'b0;
    for (int lane = 0; lane < Lanes; lane++) begin
      for (int phy = 0; phy < PhyLanes; phy++) begin
        if (rx_map_q[lane] == LaneIdWidth'(phy) && !lock_q[phy]) lane_lost = 1'b1;
      end
    end
  end

  // Sequence the training
  always_comb begin
    state_d = state_q;
    failure = 1'b0;
    retrain = 1'b0;
    time_out = 1'b0;
    unique case (state_q)
      TS_RESET: state_d = TS_HELLO;
      TS_HELLO: if (announced_q && rx_valid) state_d = TS_LOCK;
      TS_LOCK: begin
        if (announced_q && far_consistent && rank(
                far_state_q
            ) >= int'(TS_LOCK) && timer_q >= TimerWidth'(LockSettle) && mode_known) begin
          state_d = TS_REPORT;
        end
      end
      TS_REPORT: begin
        if (announced_q && far_consistent && rank(far_state_q) >= int'(TS_REPORT)) begin
          if (own_count < CountWidth'(LanesX8) || far_count < CountWidth'(LanesX8)) begin
            state_d = TS_FAILED;
          end else begin
            state_d = TS_MAP;
          end
        end
      end
      TS_MAP: if (announced_q && map_index_q == LaneIdWidth'(PhyLanes)) state_d = TS_DESKEW;
      TS_DESKEW: begin
        if (deskew_started_q && deskew_fail_i) begin
          failure = 1'b1;
        end else if (announced_q && deskew_started_q && deskew_done_i) begin
          state_d = TS_DESKEWED;
        end
      end
      TS_DESKEWED: begin
        if (announced_q && far_consistent && rank(far_state_q) >= int'(TS_DESKEWED)) begin
          state_d = TS_ACTIVE;
        end
      end
      TS_ACTIVE: if (phy_reinit_req_i || retrain_request_i || lane_lost) retrain = 1'b1;
      TS_FAILED: if (phy_reinit_req_i || retrain_request_i) state_d = TS_HELLO;
      default: state_d = TS_RESET;
    endcase

    // Fail on a width mismatch, restart on a far restart
    if (state_q inside {TS_DESKEW, TS_DESKEWED} && far_consistent && rank(
            far_state_q
        ) >= int'(TS_MAP) && far_x8_q != x8_q) begin
      failure = 1'b1;
    end
    if (far_restarted && state_q == TS_ACTIVE) retrain = 1'b1;
    if (far_restarted && state_q != TS_ACTIVE) state_d = TS_HELLO;
    if (retrain) state_d = TS_HELLO;

    // Expire a time limit unless the state is left anyway
    if (expired_q && !failure && state_d == state_q) begin
      time_out = 1'b1;
      if (state_q inside {TS_HELLO, TS_FAILED}) begin
        state_d = TS_HELLO;
      end else begin
        failure = 1'b1;
      end
    end
    if (failure) begin
      state_d = (int'(attempts_q) == TrainAttempts - 1) ? TS_FAILED : TS_HELLO;
    end

    // Restart on a PHY reinitialization request in any state. The request overrides every other
    // move, so that LL_Reset while the lanes train still gives the far end a whole training to
    // hear the fresh link layer in. Outside ACTIVE it is neither a retrain nor a failed attempt.
    if (phy_reinit_req_i) begin
      failure  = 1'b0;
      time_out = 1'b0;
      state_d  = TS_HELLO;
    end
  end

  // Enter a state, or HELLO again
  assign enter = (state_d != state_q) || time_out || phy_reinit_req_i;

  // Spell out the move from MAP to DESKEW for the width register. Lost lock, failures and time
  // limits never end MAP, so this term leaves the lane watch off the width register's path.
  assign map_complete = (state_q == TS_MAP) && announced_q &&
      (map_index_q == LaneIdWidth'(PhyLanes)) && !far_restarted && !phy_reinit_req_i;

  // Compare the timer one cycle early, so the limit reaches the sequencer from a register
  assign limited = (state_q inside {TS_HELLO, TS_LOCK, TS_REPORT, TS_DESKEW, TS_DESKEWED,
      TS_FAILED}) || (state_q == TS_ACTIVE && !rx_up_q && !sod_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expired_q <= 1'b0;
      timeout_state_q <= TS_RESET;
    end else begin
      expired_q <= !enter && limited && (timer_q == time_limit(state_q) - 1'b1);
      if (time_out) timeout_state_q <= state_q;
    end
  end

  // Track the announcing frame
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_state_q <= TS_RESET;
      announced_q   <= 1'b0;
    end else begin
      if (tx_load) frame_state_q <= state_q;
      if (enter) begin
        announced_q <= 1'b0;
      end else if (tx_load && frame_state_q == state_q) begin
        announced_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= TS_RESET;
      timer_q <= '0;
      attempts_q <= '0;
      deskew_started_q <= 1'b0;
      rx_up_q <= 1'b0;
    end else begin
      state_q <= state_d;
      if (enter) begin
        timer_q <= '0;
      end else if (timer_q != '1) begin
        timer_q <= timer_q + 1'b1;
      end
      if (state_d == TS_ACTIVE || state_d == TS_FAILED) begin
        attempts_q <= '0;
      end else if (failure) begin
        attempts_q <= attempts_q + 1'b1;
      end
      deskew_started_q <= (state_q == TS_DESKEW) && (deskew_started_q || deskew_start_q);
      if (!(state_d inside {TS_DESKEWED, TS_ACTIVE})) begin
        rx_up_q <= 1'b0;
      end else if (sod_i) begin
        rx_up_q <= 1'b1;
      end
    end
  end

  // Snapshot the good lanes and walk them into lane maps
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_phy_good_q <= '0;
      rx_good_q <= '0;
      rx_lane_of_q <= '1;
      last_rx_good_q <= '1;
      last_far_good_q <= '1;
      map_index_q <= '0;
      tx_next_q <= '0;
      rx_next_q <= '0;
      x8_q <= 1'b0;
      rx_map_q <= '1;
      tx_select_q <= '1;
    end else begin
      if (state_q == TS_LOCK && state_d == TS_REPORT) begin
        rx_phy_good_q <= rx_phy_good;
        rx_good_q <= rx_id_good;
        rx_lane_of_q <= rx_lane_of;
      end
      if (state_q == TS_REPORT && state_d == TS_MAP) begin
        x8_q <= (own_count < CountWidth'(Lanes)) || (far_count < CountWidth'(Lanes));
        map_index_q <= '0;
        tx_next_q <= '0;
        rx_next_q <= '0;
        rx_map_q <= '1;
      end
      if (state_q == TS_MAP && map_index_q != LaneIdWidth'(PhyLanes)) begin
        map_index_q <= map_index_q + 1'b1;
        if (far_good_slots[map_slot] && tx_next_q < width_lanes) begin
          tx_select_q[map_slot] <= tx_next_q;
          tx_next_q <= tx_next_q + 1'b1;
        end else begin
          tx_select_q[map_slot] <= LaneNone;
        end
        if (rx_good_slots[map_slot] && rx_next_q < width_lanes) begin
          rx_map_q[rx_next_q[LaneIdWidth-2:0]] <= rx_lane_of_slots[map_slot];
          rx_next_q <= rx_next_q + 1'b1;
        end
      end
      if (state_q == TS_MAP && state_d == TS_DESKEW) begin
        last_rx_good_q  <= rx_good_q;
        last_far_good_q <= far_good_q;
      end
    end
  end

  // Drive the lanes and the receive path
  always_comb begin
    unique case (state_d)
      TS_HELLO, TS_LOCK, TS_REPORT, TS_MAP: pattern_d = TP_LOCK;
      TS_DESKEW, TS_DESKEWED: pattern_d = TP_DESKEW;
      TS_ACTIVE: pattern_d = (state_q == TS_ACTIVE) ? TP_DATA : TP_SOD;
      default: pattern_d = TP_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pattern_q <= TP_IDLE;
      align_enable_q <= 1'b0;
      deskew_start_q <= 1'b0;
      phy_up_q <= 1'b0;
      far_fresh_pulse_q <= 1'b0;
      corr_q <= '0;
      uncorr_q <= '0;
    end else begin
      pattern_q <= pattern_d;
      align_enable_q <= (state_d inside {TS_HELLO, TS_LOCK}) && !(state_d == TS_HELLO && enter);
      deskew_start_q <= (state_q == TS_DESKEW) && !deskew_started_q && !deskew_start_q &&
          far_consistent && (rank(
          far_state_q
      ) >= int'(TS_DESKEW));
      phy_up_q <= (pattern_d == TP_DATA);
      far_fresh_pulse_q <= far_fresh_q;

      corr_q <= '0;
      corr_q.retrain <= retrain;
      corr_q.train_restart <= time_out && (state_d == TS_HELLO);
      if (state_q == TS_MAP && state_d == TS_DESKEW) begin
        corr_q.degrade <= x8_q && !width_x8_o;
        corr_q.repair <= !x8_q && (own_count != CountWidth'(PhyLanes) ||
            far_count != CountWidth'(PhyLanes)) &&
            (rx_good_q != last_rx_good_q || far_good_q != last_far_good_q);
      end

      uncorr_q <= '0;
      if (state_d == TS_FAILED && state_q != TS_FAILED) begin
        uncorr_q.valid <= 1'b1;
        uncorr_q.cause <= UE_TRAIN_FAIL;
        uncorr_q.info  <= 32'({state_q, far_count, own_count});
      end
    end
  end

  // Choose the flit mode on entry to DESKEWED with a fresh link layer, and keep it otherwise
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flit256_q <= 1'b0;
    end else if (state_q == TS_DESKEW && state_d == TS_DESKEWED && ll_fresh_i) begin
      flit256_q <= sent_enabled_q && far_enabled_q;
    end
  end

  // Switch width as the map completes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      width_x8_q <= 1'b0;
    end else if (map_complete) begin
      width_x8_q <= x8_q;
    end
  end

  assign tx_pattern_o = pattern_q;
  assign align_enable_o = align_enable_q;
  assign deskew_start_o = deskew_start_q;
  assign phy_up_o = phy_up_q;
  assign far_fresh_o = far_fresh_pulse_q;
  assign flit256_o = flit256_q;
  assign width_x8_o = width_x8_q;
  assign rx_lane_map_o = rx_map_q;
  assign tx_lane_select_o = tx_select_q;
  assign corr_events_o = corr_q;
  assign uncorr_event_o = uncorr_q;

  always_comb begin
    phy_status_o = '0;
    phy_status_o.train_state = state_q;
    phy_status_o.timeout_state = timeout_state_q;
    phy_status_o.width_x8 = width_x8_q;
    phy_status_o.train_failed = (state_q == TS_FAILED);
    phy_status_o.lanes_locked = MaxPhyLanes'(lock_q);
    phy_status_o.lanes_good = MaxPhyLanes'(rx_phy_good_q);
    phy_status_o.lane_map = rx_map_q;
    phy_status_o.flit256_cap = Flit256Cap;
    phy_status_o.far_flit256_cap = far_capable_q;
    phy_status_o.far_flit256_en = far_enabled_q;
    phy_status_o.flit256 = flit256_q;
  end

  // Assertions
  // Waive SYNCASYNCNET, because disable iff in the assertion macros reads rst_ni as a plain signal
  /* verilator lint_off SYNCASYNCNET */
  `JY_ASSERT_KNOWN(state_known_a, state_q)
  `JY_ASSERT(fresh_owed_a, (fresh_owed_q != '0) |-> !tx_msg.fresh)
  `JY_ASSERT(fresh_fall_a, (fresh_last_q && !ll_fresh_i) |->
                           !tx_msg.fresh ##1 (fresh_owed_q >= FreshOwedWidth'(FreshFallOwed - 1)))
  `JY_ASSERT(fresh_fall_whole_a, (fresh_last_q && !ll_fresh_i && !tx_load) |=>
                                 (fresh_owed_q >= FreshOwedWidth'(FreshFallOwed)))
  `JY_ASSERT(fresh_owed_range_a, fresh_owed_q <= FreshOwedWidth'(FreshResetOwed))
  `JY_ASSERT(fresh_reset_a, (tx_load && frame_state_q == TS_RESET) |->
                            !tx_msg.fresh ##FrameTime (tx_load && !tx_msg.fresh)
                            ##FrameTime (tx_load && !tx_msg.fresh)
                            ##FrameTime (tx_load && !tx_msg.fresh))
  `JY_ASSERT_KNOWN(pattern_known_a, tx_pattern_o)
  `JY_ASSERT(up_only_data_a, phy_up_o == (tx_pattern_o == TP_DATA))
  `JY_ASSERT(sod_then_data_a, (tx_pattern_o == TP_SOD) |=> (tx_pattern_o == TP_DATA))
  `JY_ASSERT(map_complete_a, map_complete == (state_q == TS_MAP && state_d == TS_DESKEW))
  `JY_ASSERT(width_frozen_a, (tx_pattern_o == TP_DATA) |-> $stable(width_x8_o))
  `JY_ASSERT(map_frozen_a, !(state_q inside {TS_REPORT, TS_MAP}) |=> $stable(rx_lane_map_o))
  `JY_ASSERT(attempts_range_a, int'(attempts_q) < TrainAttempts)
  `JY_ASSERT(deskew_pulse_a, deskew_start_o |=> !deskew_start_o)
  `JY_ASSERT(map_slot_range_a, (state_q == TS_MAP) |-> (32'(map_index_q) <= PhyLanes))
  `JY_ASSERT(limit_reached_a, time_out |-> (timer_q == time_limit(state_q)))
  `JY_ASSERT(limit_bound_a,
             (state_q inside {TS_HELLO, TS_LOCK, TS_REPORT, TS_DESKEW, TS_DESKEWED, TS_FAILED}) |->
             (timer_q <= time_limit(state_q)))
  `JY_ASSERT(timeout_loaded_a, time_out |=> (timeout_state_q == $past(state_q)))
  `JY_ASSERT(timeout_held_a, !time_out |=> $stable(timeout_state_q))
  `JY_ASSERT(restart_hello_a, corr_events_o.train_restart |-> (state_q == TS_HELLO))
  `JY_ASSERT(restart_pulse_a, corr_events_o.train_restart |=> !corr_events_o.train_restart)
  `JY_ASSERT(restart_cause_a, corr_events_o.train_restart |-> $past(time_out))
  `JY_ASSERT(failed_leaves_a, (state_q == TS_FAILED && time_out) |-> (state_d == TS_HELLO))
  `JY_ASSERT(reinit_hello_a, phy_reinit_req_i |=> (state_q == TS_HELLO) && !phy_up_o)
  `JY_ASSERT(reinit_quiet_a, (phy_reinit_req_i && state_q != TS_ACTIVE) |=>
                             !corr_events_o.retrain && !corr_events_o.train_restart &&
                             !uncorr_event_o.valid && $stable(attempts_q))
  `JY_ASSERT(hello_search_a, (state_d == TS_HELLO && enter) |=> !align_enable_o)
  `JY_ASSERT(mode_up_stable_a, (state_q == TS_ACTIVE) |-> $stable(flit256_o))
  `JY_ASSERT(mode_fresh_only_a, $changed(flit256_o) |-> $past(ll_fresh_i) &&
                                ($past(state_q) == TS_DESKEW) && (state_q == TS_DESKEWED))
  `JY_ASSERT(mode_bits_zero_a, mode_frame |-> (tx_msg.lanes_good[MaxPhyLanes-1:SbEnabledBit+1] == '0))
  `JY_ASSERT(mode_lock_heard_a, (state_q == TS_LOCK && state_d == TS_REPORT && sent_enabled_q) |->
                                far_mode_heard_q)
  `JY_COVER(mode_chosen_c, $rose(flit256_o))
  `JY_COVER(mode_mismatch_c, state_q == TS_DESKEW && state_d == TS_DESKEWED && ll_fresh_i &&
                             sent_enabled_q != far_enabled_q)
  `JY_COVER(frame_error_c, rx_error)
  `JY_COVER(hello_limit_c, time_out && state_q == TS_HELLO)
  `JY_COVER(failed_limit_c, time_out && state_q == TS_FAILED)
  `JY_COVER(sod_limit_c, time_out && state_q == TS_ACTIVE)

  for (genvar phy = 0; phy < PhyLanes; phy++) begin : gen_select_check
    `JY_ASSERT(select_tidy_a,
               !(state_q inside {TS_REPORT, TS_MAP}) |->
               (tx_select_q[phy] < width_lanes || tx_select_q[phy] == LaneNone))
  end

endmodule
