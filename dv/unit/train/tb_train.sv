// Training testbench, two ends back to back

`timescale 1ns / 1ps

`define TB_ERROR(args) \
  begin \
    errors++; \
    $error args; \
  end

module tb_train
  import jy_pkg::*;
  import jy_reg_pkg::*;
#(
    parameter bit CapableB = 1'b1
);

  localparam int unsigned SpareLanes = 2;
  localparam int unsigned PhyLanes = Lanes + SpareLanes;
  localparam int unsigned WireCycles = 40;
  localparam int unsigned SidebandDelay = 40;
  localparam int unsigned SlipCycles = 2;
  localparam int unsigned TrainBound = 20_000;
  localparam int unsigned LatencyBound = 1 + 1 + WireCycles + MaxSkew + 1 + 2;
  localparam longint WatchdogCycles = 600_000;
  localparam int unsigned SbBitCycles = jy_phy_pkg::SbBitCycles;
  localparam int unsigned FrameCycles = 48 * SbBitCycles;
  localparam int FrameTime = 61 * SbBitCycles;

  // Time limits of the training states, in frame times of the 61-bit frame
  localparam int unsigned LimitFrame = 488;
  localparam int unsigned StateLimit = 32 * LimitFrame;
  localparam int unsigned SodLimit = 11 * LimitFrame;
  localparam int unsigned FailedWait = 16 * LimitFrame;
  localparam int unsigned LockSettle = 64;

  // Training states as the sideband message numbers them
  localparam int unsigned StateHello = 1;
  localparam int unsigned StateLock = 2;
  localparam int unsigned StateReport = 3;
  localparam int unsigned StateDeskew = 5;
  localparam int unsigned StateDeskewed = 6;
  localparam int unsigned StateActive = 7;
  localparam int unsigned StateFailed = 8;

  logic clk = 1'b0;
  logic rst_a_n = 1'b0;
  logic rst_b_n = 1'b0;
  longint cycle = 0;
  longint watchdog_cycles = WatchdogCycles;
  int unsigned errors = 0;

  logic [PhyLanes-1:0][LaneWidth-1:0] a_to_wire;
  logic [PhyLanes-1:0][LaneWidth-1:0] b_to_wire;
  logic [PhyLanes-1:0][LaneWidth-1:0] wire_to_a;
  logic [PhyLanes-1:0][LaneWidth-1:0] wire_to_b;
  logic [PhyLanes-1:0][LaneWidth-1:0] lanes_to_a;
  logic [PhyLanes-1:0][LaneWidth-1:0] lanes_to_b;
  logic [PhyLanes-1:0] lock_a;
  logic [PhyLanes-1:0] lock_b;
  logic sb_a;
  logic sb_b;
  logic [SidebandDelay-1:0] sb_a_line = '1;
  logic [SidebandDelay-1:0] sb_b_line = '1;
  logic sb_flip_a = 1'b0;
  logic [1:0] sb_burst = '0;
  longint burst_from[2];
  longint burst_until[2];
  logic [1:0] sb_early = '0;
  longint early_from[2];
  longint early_until[2];
  logic sb_to_a;
  logic sb_to_b;
  bit sb_check = 1'b0;
  longint sb_valid_b = 0;

  logic reinit_a = 1'b0;
  logic reinit_b = 1'b0;
  logic retrain_a = 1'b0;
  logic retrain_b = 1'b0;
  logic fresh_a = 1'b1;
  logic fresh_b = 1'b1;
  logic [MaxPhyLanes-1:0] disable_a = '0;
  logic [MaxPhyLanes-1:0] disable_b = '0;
  logic up_a;
  logic up_b;
  logic far_fresh_a;
  logic far_fresh_b;
  logic flit256_en_a = 1'b0;
  logic flit256_en_b = 1'b0;
  logic flit256_a;
  logic flit256_b;
  phy_status_t status_a;
  phy_status_t status_b;
  corr_events_t corr_a;
  corr_events_t corr_b;
  uncorr_event_t uncorr_a;
  uncorr_event_t uncorr_b;

  int unsigned retrains[2];
  int unsigned repairs[2];
  int unsigned degrades[2];
  int unsigned fails[2];
  int unsigned far_freshes[2];
  longint far_fresh_cycle[2];

  // Time limits: restart events, the state each ended, and how long that state lasted
  int unsigned restarts[2];
  int unsigned last_limit_state[2];
  longint last_limit_cycles[2];
  int unsigned seen_state[2];
  longint entered[2];
  longint fail_info[2];

  // Lane faults at the receivers: one bit error a cycle while an end searches, and stuck lanes
  bit lane_errors = 1'b0;
  longint lane_errors_sent = 0;
  logic [PhyLanes-1:0][LaneWidth-1:0] flip_to_a = '0;
  logic [PhyLanes-1:0][LaneWidth-1:0] flip_to_b = '0;
  bit stuck_to_b[PhyLanes];
  logic [LaneWidth-1:0] stuck_word_to_b[PhyLanes];

  // Frames cut on their way, from the state given on (0 for none)
  int unsigned cut_from_b = 0;
  int unsigned cut_from_a = 0;
  logic [SidebandDelay-1:0] cut_b_line = '0;
  logic [SidebandDelay-1:0] cut_a_line = '0;
  bit cut_mode_frames_from_b = 1'b0;
  longint mode_frames_checked = 0;
  longint latency_min = 1000;
  longint latency_max = 0;

  always #1.25 clk = ~clk;

  tb_train_end #(
      .SpareLanes(SpareLanes),
      .Name      ("A")
  ) u_a (
      .clk_i            (clk),
      .rst_ni           (rst_a_n),
      .lane_data_i      (wire_to_a),
      .lane_lock_i      (lock_a),
      .lane_data_o      (a_to_wire),
      .sb_rx_i          (sb_to_a),
      .sb_tx_o          (sb_a),
      .phy_reinit_req_i (reinit_a),
      .retrain_request_i(retrain_a),
      .ll_fresh_i       (fresh_a),
      .flit256_en_i     (flit256_en_a),
      .lane_disable_i   (disable_a),
      .phy_up_o         (up_a),
      .far_fresh_o      (far_fresh_a),
      .flit256_o        (flit256_a),
      .phy_status_o     (status_a),
      .corr_events_o    (corr_a),
      .uncorr_event_o   (uncorr_a)
  );

  tb_train_end #(
      .SpareLanes(SpareLanes),
      .Name      ("B"),
      .Flit256Cap(CapableB)
  ) u_b (
      .clk_i            (clk),
      .rst_ni           (rst_b_n),
      .lane_data_i      (wire_to_b),
      .lane_lock_i      (lock_b),
      .lane_data_o      (b_to_wire),
      .sb_rx_i          (sb_to_b),
      .sb_tx_o          (sb_b),
      .phy_reinit_req_i (reinit_b),
      .retrain_request_i(retrain_b),
      .ll_fresh_i       (fresh_b),
      .flit256_en_i     (flit256_en_b),
      .lane_disable_i   (disable_b),
      .phy_up_o         (up_b),
      .far_fresh_o      (far_fresh_b),
      .flit256_o        (flit256_b),
      .phy_status_o     (status_b),
      .corr_events_o    (corr_b),
      .uncorr_event_o   (uncorr_b)
  );

  tb_train_lanes #(
      .PhyLanes  (PhyLanes),
      .WireCycles(WireCycles)
  ) u_a_to_b (
      .clk_i    (clk),
      .tx_data_i(a_to_wire),
      .rx_data_o(lanes_to_b),
      .rx_lock_o(lock_b)
  );

  tb_train_lanes #(
      .PhyLanes  (PhyLanes),
      .WireCycles(WireCycles)
  ) u_b_to_a (
      .clk_i    (clk),
      .tx_data_i(b_to_wire),
      .rx_data_o(lanes_to_a),
      .rx_lock_o(lock_a)
  );

  // Sideband wires, each with its own delay and bit errors
  always @(posedge clk) begin
    sb_a_line <= {sb_a_line[SidebandDelay-2:0], (rst_a_n ? sb_a : 1'b1) ^ sb_flip_a ^ sb_burst[0]};
    sb_b_line <= {sb_b_line[SidebandDelay-2:0], (rst_b_n ? sb_b : 1'b1) ^ sb_burst[1]};
  end

  // Take the receive end of each wire a few stages early while its slip is on
  assign sb_to_a = sb_b_line[SidebandDelay-1-SlipCycles*sb_early[1]] ||
      cut_b_line[SidebandDelay-1];
  assign sb_to_b = sb_a_line[SidebandDelay-1-SlipCycles*sb_early[0]] ||
      cut_a_line[SidebandDelay-1];

  // Log frames sent and taken, and far fresh pulses, by a count of rising edges
  longint frame_clock = 0;
  longint sent_at[2][$];
  jy_phy_pkg::sb_body_t sent_body[2][$];
  longint taken_at[2][$];
  jy_phy_pkg::sb_body_t taken_body[2][$];
  longint pulse_at[2][$];

  always @(posedge clk) begin
    if (rst_a_n && u_a.u_train.tx_load) begin
      sent_at[0].push_back(frame_clock);
      sent_body[0].push_back(u_a.u_train.tx_msg);
    end
    if (rst_b_n && u_b.u_train.tx_load) begin
      sent_at[1].push_back(frame_clock);
      sent_body[1].push_back(u_b.u_train.tx_msg);
    end
    if (rst_a_n && u_a.u_train.rx_valid) begin
      taken_at[0].push_back(frame_clock);
      taken_body[0].push_back(u_a.u_train.rx_msg);
    end
    if (rst_b_n && u_b.u_train.rx_valid) begin
      taken_at[1].push_back(frame_clock);
      taken_body[1].push_back(u_b.u_train.rx_msg);
    end
    if (rst_a_n && far_fresh_a) pulse_at[0].push_back(frame_clock);
    if (rst_b_n && far_fresh_b) pulse_at[1].push_back(frame_clock);
    frame_clock++;
  end

  // Invert each line while the edge count is in its error window. A window set at a falling edge
  // must start at a later count, to avoid a race with this block.
  always @(negedge clk) begin
    for (int side = 0; side < 2; side++) begin
      sb_burst[side] = frame_clock >= burst_from[side] && frame_clock < burst_until[side];
      sb_early[side] = frame_clock >= early_from[side] && frame_clock < early_until[side];
    end
  end

  // Order of progress, a failed end counting as not started
  function automatic int unsigned rank(int unsigned state);
    return (state == StateFailed) ? 0 : state;
  endfunction

  // Cut every frame that starts in a state at or past the cut, for its whole length
  always @(posedge clk) begin
    cut_b_line <= {
      cut_b_line[SidebandDelay-2:0],
      (cut_from_b != 0 && rank(int'(u_b.u_train.frame_state_q)) >= cut_from_b) ||
          (cut_mode_frames_from_b && int'(u_b.u_train.frame_state_q) inside {StateHello, StateLock})
    };
    cut_a_line <= {
      cut_a_line[SidebandDelay-2:0],
      cut_from_a != 0 && rank(int'(u_a.u_train.frame_state_q)) >= cut_from_a
    };
  end

  // Flip one bit a cycle on a random lane toward an end that searches for lock words
  always @(posedge clk) begin
    flip_to_a <= '0;
    flip_to_b <= '0;
    if (lane_errors && u_a.u_train.align_enable_o) begin
      flip_to_a[$urandom_range(PhyLanes-1)][$urandom_range(LaneWidth-1)] <= 1'b1;
      lane_errors_sent++;
    end
    if (lane_errors && u_b.u_train.align_enable_o) begin
      flip_to_b[$urandom_range(PhyLanes-1)][$urandom_range(LaneWidth-1)] <= 1'b1;
      lane_errors_sent++;
    end
  end

  always_comb begin
    for (int lane = 0; lane < PhyLanes; lane++) begin
      wire_to_a[lane] = lanes_to_a[lane] ^ flip_to_a[lane];
      wire_to_b[lane] = stuck_to_b[lane] ? stuck_word_to_b[lane] : lanes_to_b[lane] ^ flip_to_b[lane];
    end
  end

  // Time each state, and note the state and length of each time limit that ends one
  always @(posedge clk) begin
    if (rst_a_n && corr_a.train_restart) begin
      restarts[0]++;
      last_limit_state[0] = status_a.timeout_state;
      last_limit_cycles[0] = cycle - entered[0];
    end
    if (rst_b_n && corr_b.train_restart) begin
      restarts[1]++;
      last_limit_state[1] = status_b.timeout_state;
      last_limit_cycles[1] = cycle - entered[1];
    end
    if (rst_a_n && uncorr_a.valid) fail_info[0] = longint'(uncorr_a.info);
    if (rst_b_n && uncorr_b.valid) fail_info[1] = longint'(uncorr_b.info);
    if (!rst_a_n || status_a.train_state != 4'(seen_state[0]) || corr_a.train_restart) begin
      seen_state[0] = status_a.train_state;
      entered[0] = cycle;
    end
    if (!rst_b_n || status_b.train_state != 4'(seen_state[1]) || corr_b.train_restart) begin
      seen_state[1] = status_b.train_state;
      entered[1] = cycle;
    end
  end

  // Fresh flags of the valid frames that each end takes, in order
  bit heard_fresh_a[$];
  bit heard_fresh_b[$];

  always @(posedge clk) begin
    if (rst_a_n && u_a.u_train.rx_valid) heard_fresh_a.push_back(u_a.u_train.rx_msg.fresh);
    if (rst_b_n && u_b.u_train.rx_valid) heard_fresh_b.push_back(u_b.u_train.rx_msg.fresh);
  end

  // Every frame that B takes from A is one that A sent
  always @(posedge clk) begin
    if (rst_b_n && u_b.u_train.rx_valid) begin
      sb_valid_b++;
      if (sb_check && u_b.u_train.rx_msg != u_a.u_train.tx_msg) begin
        `TB_ERROR(
          ("sideband: B took frame %h, A sends %h", u_b.u_train.rx_msg, u_a.u_train.tx_msg));
      end
    end
  end

  // HELLO and LOCK frames carry the capable and enabled bits of their sender, and zeros above
  function automatic void check_mode_frame(string receiver, logic [23:0] message, logic capable,
                                            logic enabled);
    if (int'(message[3:0]) inside {StateHello, StateLock}) begin
      mode_frames_checked++;
      if (message[6] !== capable || message[7] !== enabled || message[23:8] !== '0) begin
        `TB_ERROR(("%s took a frame in state %0d with message %h, expected capable %0b, enabled %0b",
                   receiver, message[3:0], message, capable, enabled));
      end
    end
  endfunction

  always @(posedge clk) begin
    if (rst_b_n && u_b.u_train.rx_valid)
      check_mode_frame("B", 24'(u_b.u_train.rx_msg), 1'b1, flit256_en_a);
    if (rst_a_n && u_a.u_train.rx_valid)
      check_mode_frame("A", 24'(u_a.u_train.rx_msg), CapableB, CapableB && flit256_en_b);
  end

  // Count events and measure flit latency from A to B
  always @(posedge clk) begin
    cycle++;
    if (rst_a_n) begin
      retrains[0] += corr_a.retrain;
      repairs[0] += corr_a.repair;
      degrades[0] += corr_a.degrade;
      fails[0] += uncorr_a.valid && uncorr_a.cause == UE_TRAIN_FAIL;
      far_freshes[0] += far_fresh_a;
      if (far_fresh_a) far_fresh_cycle[0] = cycle;
    end
    if (rst_b_n) begin
      retrains[1] += corr_b.retrain;
      repairs[1] += corr_b.repair;
      degrades[1] += corr_b.degrade;
      fails[1] += uncorr_b.valid && uncorr_b.cause == UE_TRAIN_FAIL;
      far_freshes[1] += far_fresh_b;
      if (far_fresh_b) far_fresh_cycle[1] = cycle;
    end
    if (rst_b_n && u_b.rx_flit_valid && !u_b.rx_filler && u_a.sent_cycle.exists(
            u_b.rx_flit[31:0]
        )) begin
      longint latency;
      latency = (cycle - 1) - u_a.sent_cycle[u_b.rx_flit[31:0]];
      if (latency < latency_min) latency_min = latency;
      if (latency > latency_max) latency_max = latency;
      if (latency > longint'(LatencyBound))
        `TB_ERROR(("flit latency %0d over %0d", latency, LatencyBound));
    end
    if (cycle > watchdog_cycles) $fatal(1, "watchdog: no end after %0d cycles", watchdog_cycles);
  end

  // Each beat arrives with the index that the far end sent it at
  always @(posedge clk) begin
    if (rst_b_n && u_b.rx_flit_valid && u_b.flit256_o && !u_b.rx_filler &&
        u_a.sent_index.exists(u_b.rx_flit[31:0]) &&
        int'(u_b.rx_beat) != u_a.sent_index[u_b.rx_flit[31:0]]) begin
      `TB_ERROR(("B: beat %0d received with index %0d, sent as %0d", u_b.rx_flit[31:0],
                 u_b.rx_beat, u_a.sent_index[u_b.rx_flit[31:0]]));
    end
    if (rst_a_n && u_a.rx_flit_valid && u_a.flit256_o && !u_a.rx_filler &&
        u_b.sent_index.exists(u_a.rx_flit[31:0]) &&
        int'(u_a.rx_beat) != u_b.sent_index[u_a.rx_flit[31:0]]) begin
      `TB_ERROR(("A: beat %0d received with index %0d, sent as %0d", u_a.rx_flit[31:0],
                 u_a.rx_beat, u_b.sent_index[u_a.rx_flit[31:0]]));
    end
  end

  task automatic wait_cycles(int unsigned count);
    repeat (count) @(negedge clk);
  endtask

  // Random skew and bit offsets on both directions
  task automatic shuffle_lanes();
    for (int lane = 0; lane < PhyLanes; lane++) begin
      u_a_to_b.skew[lane]   = $urandom_range(MaxSkew);
      u_a_to_b.offset[lane] = $urandom_range(LaneWidth - 1);
      u_b_to_a.skew[lane]   = $urandom_range(MaxSkew);
      u_b_to_a.offset[lane] = $urandom_range(LaneWidth - 1);
    end
    u_a_to_b.reversed = $urandom_range(1);
    u_b_to_a.reversed = $urandom_range(1);
  endtask

  // Wait for both ends up, then let flits run
  task automatic expect_up(string step, bit x8, int unsigned run_cycles);
    int unsigned waited;
    longint flits_a;
    longint flits_b;
    waited = 0;
    while (!(up_a && up_b) && waited < TrainBound) begin
      wait_cycles(1);
      waited++;
    end
    if (!(up_a && up_b)) begin
      `TB_ERROR(
          ("%s: not up after %0d cycles (states %0d %0d)", step, TrainBound,
                 status_a.train_state, status_b.train_state));
      return;
    end
    if (status_a.width_x8 != x8 || status_b.width_x8 != x8) begin
      `TB_ERROR(
          ("%s: width x8 %0b %0b, expected %0b", step, status_a.width_x8, status_b.width_x8, x8));
    end
    flits_a = u_a.rx_flits;
    flits_b = u_b.rx_flits;
    wait_cycles(run_cycles);
    if (!(up_a && up_b)) `TB_ERROR(("%s: link dropped while running", step));
    if (u_a.rx_flits - flits_a < run_cycles / (x8 ? 4 : 2) ||
        u_b.rx_flits - flits_b < run_cycles / (x8 ? 4 : 2)) begin
      `TB_ERROR(
          ("%s: too few flits (%0d, %0d)", step, u_a.rx_flits - flits_a, u_b.rx_flits - flits_b));
    end
    $display("  %s: up after %0d cycles at x%0d, %0d and %0d flits received", step, waited,
             x8 ? 8 : 16, u_a.rx_flits - flits_a, u_b.rx_flits - flits_b);
  endtask

  // Wait for both ends down, with corrupted flits tolerated until then
  task automatic wait_down();
    int unsigned waited;
    waited = 0;
    while ((up_a || up_b) && waited < TrainBound) begin
      wait_cycles(1);
      waited++;
    end
    if (up_a || up_b) `TB_ERROR(("link did not drop"));
    wait_cycles(8);
    u_a.tolerate = 1'b0;
    u_b.tolerate = 1'b0;
  endtask

  // Invert A's sideband line for a window in a number of frames, one frame in three, with the
  // window moving through the frame and through the cycles of a bit. The hit frame and the one
  // after it may be lost, but the third must arrive, and the link must stay up.
  task automatic sideband_sweep(int unsigned width, int unsigned trials);
    int unsigned stride;
    longint lost;
    longint worst;
    stride = FrameCycles / trials;
    worst = 0;
    sb_check = 1'b1;
    for (int unsigned trial = 0; trial < trials; trial++) begin
      int unsigned offset;
      longint valid_before;
      offset = stride * trial + (5 * trial) % stride;
      while (!u_a.u_train.tx_load) wait_cycles(1);
      valid_before = sb_valid_b;
      wait_cycles(offset + 1);
      sb_flip_a = 1'b1;
      wait_cycles(width);
      sb_flip_a = 1'b0;
      wait_cycles(3 * FrameCycles - offset - width - 8);
      lost = 3 - (sb_valid_b - valid_before);
      if (lost > worst) worst = lost;
      if (lost > 2)
        `TB_ERROR(
          ("sideband: %0d frames lost to an error of %0d cycles at offset %0d", lost, width, offset));
      if (!(up_a && up_b))
        `TB_ERROR(("sideband: link dropped after an error at offset %0d", offset));
    end
    sb_check = 1'b0;
    $display("  %0d errors of %0d cycles across the frame: at most %0d frames lost to one", trials,
             width, worst);
  endtask

  task automatic pulse(ref logic signal);
    signal = 1'b1;
    wait_cycles(1);
    signal = 1'b0;
  endtask

  // Wait for a number of restart events at one end, then check the state and its length
  task automatic expect_restarts(string step, int side, int unsigned count, int unsigned state,
                                 int unsigned limit);
    int unsigned target;
    longint waited;
    target = restarts[side] + count;
    waited = 0;
    while (restarts[side] < target && waited < longint'(count) * (limit + TrainBound)) begin
      wait_cycles(1);
      waited++;
    end
    if (restarts[side] < target) begin
      `TB_ERROR(("%s: %0d restart(s) at %s, expected %0d more", step, restarts[side],
                 side ? "B" : "A", count));
      return;
    end
    if (last_limit_state[side] != state)
      `TB_ERROR(("%s: time-out state %0d, expected %0d", step, last_limit_state[side], state));
    if (last_limit_cycles[side] < limit || last_limit_cycles[side] > limit + 2)
      `TB_ERROR(("%s: state %0d ended after %0d cycles, limit %0d", step, state,
                 last_limit_cycles[side], limit));
    $display("  %s: %s restarted after %0d cycles in state %0d", step, side ? "B" : "A",
             last_limit_cycles[side], last_limit_state[side]);
  endtask

  // Wait until both ends are in FAILED
  task automatic wait_failed(string step);
    int unsigned waited;
    waited = 0;
    while (!(status_a.train_failed && status_b.train_failed) && waited < TrainBound) begin
      wait_cycles(1);
      waited++;
    end
    if (!status_a.train_failed || !status_b.train_failed || up_a || up_b)
      `TB_ERROR(("%s: ends not in the failed state", step));
    wait_cycles(2);
  endtask

  // Hold B without time limits, cut the frames that would let A leave a state, and check that
  // the state's limit restarts A once and the link then comes up
  task automatic limit_step(string step, int unsigned state, int unsigned limit, bit cut_to_b,
                            int unsigned cut_state);
    int unsigned restarts_b;
    int unsigned fails_a;
    $display("time limit of state %0d: %s", state, step);
    restarts_b = restarts[1];
    fails_a = fails[0];
    u_a.tolerate = 1'b1;
    u_b.tolerate = 1'b1;
    force u_b.u_train.timer_q = 15'(LockSettle);
    if (cut_to_b) cut_from_a = cut_state;
    else cut_from_b = cut_state;
    pulse(retrain_a);
    expect_restarts(step, 0, 1, state, limit);
    cut_from_a = 0;
    cut_from_b = 0;
    release u_b.u_train.timer_q;
    wait_down();
    expect_up(step, 1'b0, 1000);
    if (restarts[1] != restarts_b) `TB_ERROR(("%s: B restarted", step));
    if (fails[0] != fails_a) `TB_ERROR(("%s: A failed the training", step));
  endtask

  // Mode in use at both ends, and the mode fields of the status. An end that has taken no HELLO
  // or LOCK frame since its reset shows the far bits as 0.
  task automatic expect_mode(string step, bit mode, bit a_heard = 1'b1);
    longint beats_a;
    longint beats_b;
    if (flit256_a !== mode || flit256_b !== mode)
      `TB_ERROR(("%s: 256-byte flits %0b %0b, expected %0b", step, flit256_a, flit256_b, mode));
    if (status_a.flit256 !== mode || status_b.flit256 !== mode)
      `TB_ERROR(("%s: status shows the mode as %0b %0b", step, status_a.flit256, status_b.flit256));
    if (!status_a.flit256_cap || !status_b.flit256_cap || status_a.far_flit256_cap !== a_heard ||
        !status_b.far_flit256_cap)
      `TB_ERROR(("%s: capable bits %0b %0b, far %0b %0b", step, status_a.flit256_cap,
                 status_b.flit256_cap, status_a.far_flit256_cap, status_b.far_flit256_cap));
    if (status_a.far_flit256_en !== (a_heard && flit256_en_b) ||
        status_b.far_flit256_en !== flit256_en_a)
      `TB_ERROR(("%s: far enabled bits %0b %0b, expected %0b %0b", step, status_a.far_flit256_en,
                 status_b.far_flit256_en, a_heard && flit256_en_b, flit256_en_a));
    beats_a = u_a.rx_beats;
    beats_b = u_b.rx_beats;
    wait_cycles(200);
    if (mode && (u_a.rx_beats - beats_a < 50 || u_b.rx_beats - beats_b < 50))
      `TB_ERROR(("%s: too few beats received", step));
    if (!mode && (u_a.rx_beats != beats_a || u_b.rx_beats != beats_b))
      `TB_ERROR(("%s: beats received in the 528-bit mode", step));
    $display("  %s: %0s flits", step, mode ? "256-byte" : "528-bit");
  endtask

  // Cut B's HELLO and LOCK frames toward A, restart A while B is in ACTIVE and let A leave HELLO
  // on B's ACTIVE frames, then check A against B's REPORT frames
  task automatic lock_rule_step(bit a_enabled);
    int unsigned waited;
    string step;
    step = a_enabled ? "LOCK rule, A enabled" : "LOCK rule, A disabled";
    flit256_en_a = a_enabled;
    u_a.tolerate = 1'b1;
    u_b.tolerate = 1'b1;
    cut_mode_frames_from_b = 1'b1;
    cut_from_a = StateHello;
    rst_a_n = 1'b0;
    fresh_a = 1'b1;
    fresh_b = 1'b1;
    wait_cycles(10);
    rst_a_n = 1'b1;
    waited = 0;
    while (status_a.train_state != 4'(StateLock) && waited < TrainBound) begin
      wait_cycles(1);
      waited++;
    end
    if (status_a.train_state != 4'(StateLock) || status_b.train_state != 4'(StateActive))
      `TB_ERROR(("%s: states %0d %0d, expected A in LOCK and B in ACTIVE", step,
                 status_a.train_state, status_b.train_state));

    // Let A's frames through, so B restarts and reaches REPORT
    cut_from_a = 0;
    waited = 0;
    while (status_b.train_state != 4'(StateReport) && waited < TrainBound) begin
      wait_cycles(1);
      waited++;
    end
    if (status_b.train_state != 4'(StateReport) || status_a.train_state != 4'(StateLock))
      `TB_ERROR(("%s: states %0d %0d, expected A in LOCK and B in REPORT", step,
                 status_a.train_state, status_b.train_state));
    waited = 0;
    while (status_a.train_state == 4'(StateLock) && waited < 3 * LimitFrame) begin
      wait_cycles(1);
      waited++;
    end
    if (a_enabled && status_a.train_state != 4'(StateLock))
      `TB_ERROR(("%s: A left LOCK without a HELLO or LOCK frame from B", step));
    if (!a_enabled && status_a.train_state != 4'(StateReport))
      `TB_ERROR(("%s: A stayed in LOCK with B's REPORT frames arriving", step));
    $display("  %s: A %s LOCK with B in REPORT", step, a_enabled ? "stays in" : "leaves");

    // Up again, after A's LOCK time limit when it waits
    cut_mode_frames_from_b = 1'b0;
    waited = 0;
    while (!(up_a && up_b) && waited < 2 * StateLimit) begin
      wait_cycles(1);
      waited++;
    end
    expect_up(step, 1'b0, 1000);
    expect_mode(step, a_enabled, a_enabled);
    fresh_a = 1'b0;
    fresh_b = 1'b0;
  endtask

  // Mode choice, frame bits, the mode kept over retrains, and a change with a fresh link layer
  task automatic run_flit256();
    int unsigned dead_a;
    $display("bring-up with 256-byte flits enabled at both ends");
    flit256_en_a = 1'b1;
    flit256_en_b = 1'b1;
    wait_cycles(4);
    rst_a_n = 1'b1;
    rst_b_n = 1'b1;
    u_a.skip_some = 1'b1;
    u_b.skip_some = 1'b1;
    expect_up("bring-up", 1'b0, 2000);
    expect_mode("bring-up", 1'b1);
    fresh_a = 1'b0;
    fresh_b = 1'b0;

    $display("retrain on a PHY reinitialization request keeps the mode");
    pulse(reinit_a);
    wait_cycles(2);
    if (up_a) `TB_ERROR(("A still up after its reinitialization request"));
    expect_up("retrain", 1'b0, 1500);
    expect_mode("retrain", 1'b1);

    $display("the enable falls at A, and a retrain without a fresh link layer keeps the mode");
    flit256_en_a = 1'b0;
    u_a.tolerate = 1'b1;
    u_b.tolerate = 1'b1;
    shuffle_lanes();
    pulse(retrain_b);
    wait_down();
    expect_up("register retrain", 1'b0, 1500);
    expect_mode("register retrain", 1'b1);

    $display("repair: one lane from A to B dies");
    dead_a = $urandom_range(Lanes - 1);
    u_a.tolerate = 1'b1;
    u_b.tolerate = 1'b1;
    u_a_to_b.dead[dead_a] = 1'b1;
    wait_down();
    expect_up("repair", 1'b0, 1500);
    expect_mode("repair", 1'b1);
    if (repairs[1] == 0 && repairs[0] == 0) `TB_ERROR(("no repair event"));

    $display("degrade: two more lanes from A to B die");
    u_a.tolerate = 1'b1;
    u_b.tolerate = 1'b1;
    u_a_to_b.dead[(dead_a+5)%PhyLanes] = 1'b1;
    u_a_to_b.dead[(dead_a+11)%PhyLanes] = 1'b1;
    wait_down();
    expect_up("degrade", 1'b1, 1500);
    expect_mode("degrade", 1'b1);

    $display("back to x16 once the lanes recover");
    for (int lane = 0; lane < PhyLanes; lane++) u_a_to_b.dead[lane] = 1'b0;
    pulse(reinit_b);
    wait_down();
    expect_up("recover", 1'b0, 1500);
    expect_mode("recover", 1'b1);

    $display("LL_Reset at both ends with A disabled gives 528-bit flits");
    fresh_a = 1'b1;
    fresh_b = 1'b1;
    pulse(retrain_a);
    wait_down();
    expect_up("mismatch", 1'b0, 1500);
    expect_mode("mismatch", 1'b0);
    fresh_a = 1'b0;
    fresh_b = 1'b0;

    $display("LL_Reset at both ends with both enabled gives 256-byte flits again");
    flit256_en_a = 1'b1;
    fresh_a = 1'b1;
    fresh_b = 1'b1;
    pulse(retrain_b);
    wait_down();
    expect_up("enabled again", 1'b0, 1500);
    expect_mode("enabled again", 1'b1);
    fresh_a = 1'b0;
    fresh_b = 1'b0;

    $display("reset of A alone, both link layers fresh, chooses the mode again");
    u_a.tolerate = 1'b1;
    u_b.tolerate = 1'b1;
    rst_a_n = 1'b0;
    fresh_a = 1'b1;
    fresh_b = 1'b1;
    wait_cycles(10);
    rst_a_n = 1'b1;
    wait_cycles(1);
    if (flit256_a || status_a.flit256 || status_a.far_flit256_en)
      `TB_ERROR(("A shows the mode in the first cycle after reset"));
    wait_down();
    expect_up("reset of A", 1'b0, 1500);
    expect_mode("reset of A", 1'b1);
    fresh_a = 1'b0;
    fresh_b = 1'b0;

    $display("LOCK rule with A enabled, B's HELLO and LOCK frames cut");
    lock_rule_step(1'b1);
    $display("LOCK rule with A disabled, B's HELLO and LOCK frames cut");
    lock_rule_step(1'b0);
  endtask

  // Leave reset together and come up
  task automatic bring_up();
    wait_cycles(4);
    rst_a_n = 1'b1;
    rst_b_n = 1'b1;
    expect_up("bring-up", 1'b0, 1000);
    fresh_a = 1'b0;
    fresh_b = 1'b0;
  endtask

  // Every time limit, one after another
  task automatic run_limits();
    int unsigned fails_a;
    $display("bring-up");
    bring_up();

    limit_step("no frame from B in LOCK or later", StateLock, StateLimit, 1'b0, StateLock);
    limit_step("no frame from B in REPORT or later", StateReport, StateLimit, 1'b0, StateReport);
    limit_step("no frame from B in DESKEW or later", StateDeskew, StateLimit, 1'b0, StateDeskew);
    limit_step("no frame from B in DESKEWED or later", StateDeskewed, StateLimit, 1'b0,
               StateDeskewed);
    limit_step("B never hears A in DESKEWED, so sends no start of data", StateActive, SodLimit,
               1'b1, StateDeskewed);

    $display("time limit of HELLO: B held in reset, then started late");
    u_a.tolerate = 1'b1;
    u_b.tolerate = 1'b1;
    rst_b_n = 1'b0;
    fresh_b = 1'b1;
    pulse(retrain_a);
    expect_restarts("B in reset", 0, 2, StateHello, StateLimit);
    rst_b_n = 1'b1;
    wait_down();
    expect_up("B started late", 1'b0, 1000);
    fresh_b = 1'b0;

    $display("the fourth failed attempt ends in FAILED, which restarts by itself");
    fails_a = fails[0];
    u_a.tolerate = 1'b1;
    u_b.tolerate = 1'b1;
    force u_b.u_train.timer_q = 15'(LockSettle);
    cut_from_b = StateLock;
    pulse(retrain_a);
    expect_restarts("three attempts", 0, 3, StateLock, StateLimit);
    expect_restarts("fourth attempt and FAILED", 0, 1, StateFailed, FailedWait);
    cut_from_b = 0;
    release u_b.u_train.timer_q;
    if (fails[0] != fails_a + 1)
      `TB_ERROR(("%0d training failures at A, expected 1", fails[0] - fails_a));
    if (fail_info[0][13:10] != 4'(StateLock))
      `TB_ERROR(("training failure info %h names state %0d", fail_info[0], fail_info[0][13:10]));
    wait_down();
    expect_up("after FAILED", 1'b0, 1000);
  endtask

  // Drop the fresh flag of one end just after it starts a frame, as INIT.Param does, and reset
  // that end before a frame with the flag at 0 has left it. The far end must still take a valid
  // frame with the flag at 0, then one at 1, and pulse far_fresh_o once.
  task automatic reset_after_init(bit side, int unsigned delay);
    string near;
    string far;
    int unsigned pulses_before;
    int unsigned heard_before;
    int unsigned heard_at_reset;
    int unsigned heard_count;
    longint released;
    int zero_at;
    int rise_at;
    bit heard[$];
    near = side ? "B" : "A";
    far  = side ? "A" : "B";
    $display("reset of %s %0d cycles after its INIT.Param", near, delay);
    if (delay + 2 >= LimitFrame) `TB_ERROR(("delay %0d leaves a frame time", delay));

    // Drop the flag two cycles after a frame start
    if (side) while (!u_b.u_train.tx_load) wait_cycles(1);
    else while (!u_a.u_train.tx_load) wait_cycles(1);
    wait_cycles(2);
    heard = side ? heard_fresh_a : heard_fresh_b;
    if (heard.size() == 0 || heard[$] != 1'b1)
      `TB_ERROR(("%s has not heard %s's flag at 1 before INIT.Param", far, near));
    heard_before = heard.size();
    pulses_before = far_freshes[!side];
    if (side) fresh_b = 1'b0;
    else fresh_a = 1'b0;
    wait_cycles(delay);

    // Reset the end for 6 cycles with a fresh link layer
    heard = side ? heard_fresh_a : heard_fresh_b;
    heard_at_reset = heard.size();
    for (int frame = heard_before; frame < heard_at_reset; frame++) begin
      if (!heard[frame]) `TB_ERROR(("%s took a frame with the flag at 0 before the reset", far));
    end
    u_a.tolerate = 1'b1;
    u_b.tolerate = 1'b1;
    if (side) begin
      rst_b_n = 1'b0;
      fresh_b = 1'b1;
    end else begin
      rst_a_n = 1'b0;
      fresh_a = 1'b1;
    end
    wait_cycles(6);
    rst_a_n = 1'b1;
    rst_b_n = 1'b1;
    released = cycle;
    wait_down();
    expect_up($sformatf("reset of %s", near), 1'b0, 1000);

    // Find the flag at 0 and the rise after it in the far end's frames
    heard = side ? heard_fresh_a : heard_fresh_b;
    heard_count = heard.size() - heard_at_reset;
    zero_at = -1;
    rise_at = -1;
    for (int frame = heard_at_reset; frame < heard.size(); frame++) begin
      if (zero_at < 0 && !heard[frame]) zero_at = frame - heard_at_reset;
      if (zero_at >= 0 && rise_at < 0 && heard[frame]) rise_at = frame - heard_at_reset;
    end
    if (zero_at < 0) begin
      `TB_ERROR(("%s took %0d frames from %s after its reset, none with the flag at 0", far,
                 heard_count, near));
    end else if (rise_at < 0) begin
      `TB_ERROR(("%s took the flag at 0 from %s but no rise after it", far, near));
    end
    if (far_freshes[!side] != pulses_before + 1) begin
      `TB_ERROR(("%s saw %0d far fresh pulses, expected 1", far,
                 far_freshes[!side] - pulses_before));
    end else if (far_fresh_cycle[!side] - released > 5 * LimitFrame + SidebandDelay) begin
      `TB_ERROR(("%s saw the far fresh pulse %0d cycles after the reset, bound %0d", far,
                 far_fresh_cycle[!side] - released, 5 * LimitFrame + SidebandDelay));
    end
    $display("  %s took %0d frames from %s after its reset: flag at 0 in frame %0d, 1 in frame %0d",
             far, heard_count, near, zero_at, rise_at);
    if (far_freshes[!side] != pulses_before)
      $display("  %s pulsed far_fresh_o %0d cycles after the reset", far,
               far_fresh_cycle[!side] - released);
  endtask

  // Both ends up with fresh link layers, then each reset at offsets across the frame after its
  // INIT.Param
  task automatic run_reset_after_init();
    $display("bring-up, both ends leave reset together");
    wait_cycles(4);
    rst_a_n = 1'b1;
    rst_b_n = 1'b1;
    expect_up("bring-up", 1'b0, 1000);
    if (far_freshes[0] != 1 || far_freshes[1] != 1)
      `TB_ERROR(("%0d and %0d far fresh pulses at bring-up, expected 1 each", far_freshes[0],
                 far_freshes[1]));
    reset_after_init(1'b0, 300);
    reset_after_init(1'b1, 50);
    reset_after_init(1'b0, 5);
    reset_after_init(1'b1, 170);
    reset_after_init(1'b0, 420);
    reset_after_init(1'b1, 480);
  endtask

  // Frames that carry the fresh flag at 0 after a reset of the end, and after the flag falls
  localparam int unsigned FreshResetFrames = 4;
  localparam int unsigned FreshFallFrames = 3;

  // Frame timing in counts of frame_clock: a frame start to the valid pulse of its far end (line
  // register, wire, synchronizer, start bit to stop bit sample, valid), and the release of a reset
  // to the first frame start
  localparam int FrameLatency = 1 + SidebandDelay + 2 + 4 + 42 * SbBitCycles + 4;
  localparam int ResetToFrame = 7;
  localparam int ResetCycles = 6;

  // Frames checked after each event, and the error shapes placed on one of them
  localparam int unsigned FreshFrames = 8;
  localparam int unsigned HitShapes = 8;
  localparam int unsigned HitStartEarly = 4;
  localparam int unsigned HitIdle = 6;
  localparam int unsigned HitIdleLate = 7;
  localparam int SlipOffset = 55 * SbBitCycles;

  int base_lost = 0;
  int unsigned fresh_cases = 0;
  int unsigned cost_counts[3] = '{0, 0, 0};

  // First cycle from the frame start, length and name of each error shape
  function automatic void hit_shape(int unsigned shape, output int offset, output int width,
                                    output string name);
    unique case (shape)
      0: begin
        offset = 6 * SbBitCycles;
        width = SbBitCycles;
        name = "fresh bit";
      end
      1: begin
        offset = 6 * SbBitCycles + 3;
        width = 2;
        name = "fresh bit sample, 2 cycles";
      end
      2: begin
        offset = 6 * SbBitCycles + 1;
        width = 5;
        name = "fresh bit, 5 cycles";
      end
      3: begin
        offset = 0;
        width = SbBitCycles;
        name = "first start bit";
      end
      4: begin
        offset = 0;
        width = SbBitCycles;
        name = "first start bit, next frame 2 cycles early";
      end
      5: begin
        offset = 42 * SbBitCycles;
        width = SbBitCycles;
        name = "stop bit";
      end
      6: begin
        offset = 50 * SbBitCycles;
        width = SbBitCycles;
        name = "idle bit 50";
      end
      default: begin
        offset = 60 * SbBitCycles;
        width = SbBitCycles;
        name = "last idle bit";
      end
    endcase
  endfunction

  // List frame numbers
  function automatic string frame_list(bit frames[FreshFrames], bit value);
    string text;
    text = "";
    for (int frame = 0; frame < FreshFrames; frame++) begin
      if (frames[frame] == value) text = {text, $sformatf(" %0d", frame)};
    end
    return (text == "") ? " none" : text;
  endfunction

  // One case of the fresh flag rules. The near end drops its flag 2 cycles after a frame start, as
  // INIT.Param does, or in the cycle of the start. After delay cycles it is either reset or raises
  // the flag again (LL_Reset). Frames are numbered from the first one sent after the reset, or
  // loaded at or after the fall, and one error of the given shape hits frame hit (none for a
  // negative shape). The far end must take the flag at 0 and then at 1, and pulse far_fresh_o once.
  task automatic fresh_case(bit side, bit reset, int unsigned delay, bit fall_in_load, int hit,
                            int shape);
    string near;
    string far;
    string what;
    string shape_name;
    int offset;
    int width;
    longint start;
    longint fall;
    longint rise;
    longint first;
    int first_index;
    int unsigned retrains_before[2];
    bit taken[FreshFrames];
    bit last_heard;
    int zero_at;
    int rise_at;
    int lost;
    int far_pulses;
    int near_pulses;
    near = side ? "B" : "A";
    far = side ? "A" : "B";
    fresh_cases++;
    if (shape < 0) begin
      shape_name = "no error";
    end else begin
      hit_shape(shape, offset, width, shape_name);
      shape_name = $sformatf("%s of frame %0d", shape_name, hit);
    end
    what = $sformatf("%s %s %0d cycles after a fall %s, %s", near,
                     reset ? "reset" : "raises its flag", delay,
                     fall_in_load ? "in a frame start" : "2 cycles into a frame", shape_name);

    // Start from the flag at 1 as the far end last heard it
    last_heard = side ? (heard_fresh_a.size() != 0 && heard_fresh_a[$]) :
        (heard_fresh_b.size() != 0 && heard_fresh_b[$]);
    if (!last_heard)
      `TB_ERROR(("%s: %s has not heard %s's flag at 1 before the fall", what, far, near));
    for (int end_index = 0; end_index < 2; end_index++) begin
      sent_at[end_index].delete();
      sent_body[end_index].delete();
      taken_at[end_index].delete();
      taken_body[end_index].delete();
      pulse_at[end_index].delete();
    end
    retrains_before = retrains;
    rise = 0;

    // Wait for the near end's next frame start, and place the error of a flag fall
    if (side) while (!u_b.u_train.tx_load) wait_cycles(1);
    else while (!u_a.u_train.tx_load) wait_cycles(1);
    start = frame_clock;
    if (!reset) begin
      first = fall_in_load ? start : start + FrameTime;
      if (shape >= 0) place_error(what, side, first, hit, shape);
    end

    // Drop the flag
    if (!fall_in_load) wait_cycles(2);
    fall = frame_clock;
    if (side) fresh_b = 1'b0;
    else fresh_a = 1'b0;
    wait_cycles(delay);

    // Reset the near end with a fresh link layer, or raise its flag
    if (reset) begin
      u_a.tolerate = 1'b1;
      u_b.tolerate = 1'b1;
      if (side) begin
        rst_b_n = 1'b0;
        fresh_b = 1'b1;
      end else begin
        rst_a_n = 1'b0;
        fresh_a = 1'b1;
      end
      first = frame_clock + ResetCycles + ResetToFrame;
      if (shape >= 0) place_error(what, side, first, hit, shape);
      wait_cycles(ResetCycles);
      rst_a_n = 1'b1;
      rst_b_n = 1'b1;
      wait_down();
      expect_up(what, 1'b0, 200);
    end else begin
      rise = frame_clock;
      if (side) fresh_b = 1'b1;
      else fresh_a = 1'b1;
    end
    while (frame_clock < first + (FreshFrames - 1) * FrameTime + FrameLatency + 4)
      wait_cycles(1);

    // Find frame 0 and check the flags sent against the rules
    first_index = -1;
    for (int index = 0; index < sent_at[side].size(); index++) begin
      if (sent_at[side][index] == first) first_index = index;
    end
    if (first_index < 0 || sent_at[side].size() < first_index + FreshFrames) begin
      `TB_ERROR(("%s: %s sent no frame %0d cycles after the %s, or too few after it", what, near,
                 reset ? ResetCycles + ResetToFrame : first - fall, reset ? "reset" : "fall"));
      return;
    end
    for (int frame = 0; frame < FreshFrames; frame++) begin
      bit expected;
      int index;
      index = first_index + frame;
      if (reset) expected = frame >= FreshResetFrames;
      else expected = frame >= FreshFallFrames && sent_at[side][index] >= rise;
      if (sent_body[side][index].fresh !== expected)
        `TB_ERROR(("%s: %s sent the flag at %0b in frame %0d (cycle %0d), expected %0b", what,
                   near, sent_body[side][index].fresh, frame, sent_at[side][index], expected));
    end

    // Match every frame that the far end took to a frame sent, and follow the flag
    zero_at = -1;
    rise_at = -1;
    foreach (taken[frame]) taken[frame] = 1'b0;
    for (int take = 0; take < taken_at[!side].size(); take++) begin
      int match;
      int frame;
      if (taken_at[!side][take] < start + FrameLatency - SlipCycles) continue;
      match = -1;
      for (int index = 0; index < sent_at[side].size(); index++) begin
        if (taken_at[!side][take] - sent_at[side][index] inside
            {[FrameLatency - SlipCycles : FrameLatency + SlipCycles]})
          match = index;
      end
      if (match < 0) begin
        `TB_ERROR(("%s: %s took frame %h at cycle %0d, which %s did not send", what, far,
                   taken_body[!side][take], taken_at[!side][take], near));
        continue;
      end
      if (taken_body[!side][take] != sent_body[side][match])
        `TB_ERROR(("%s: %s took frame %h, %s sent %h", what, far, taken_body[!side][take], near,
                   sent_body[side][match]));
      frame = match - first_index;
      if (frame < 0) continue;
      if (frame < FreshFrames) taken[frame] = 1'b1;
      if (zero_at < 0 && !taken_body[!side][take].fresh) zero_at = frame;
      if (zero_at >= 0 && rise_at < 0 && taken_body[!side][take].fresh) rise_at = frame;
    end

    // Check the far end's pulse, and that the near end saw none
    far_pulses = pulse_at[!side].size();
    near_pulses = pulse_at[side].size();
    if (zero_at < 0) begin
      `TB_ERROR(("%s: %s took no frame with the flag at 0 from %s (fall at cycle %0d, lost:%s)",
                 what, far, near, fall, frame_list(taken, 1'b0)));
    end else if (rise_at < 0) begin
      `TB_ERROR(("%s: %s took the flag at 0 in frame %0d but no rise after it (fall at cycle %0d)",
                 what, far, zero_at, fall));
    end
    if (far_pulses != 1)
      `TB_ERROR(("%s: %s pulsed far_fresh_o %0d times, expected once (fall at cycle %0d)", what,
                 far, far_pulses, fall));
    if (near_pulses != 0)
      `TB_ERROR(("%s: %s pulsed far_fresh_o %0d times, expected never", what, near, near_pulses));
    if (!reset && (retrains != retrains_before || !(up_a && up_b)))
      `TB_ERROR(("%s: link retrained or down after a flag rise", what));

    // Count the frames lost, and those that the error cost beyond the error-free run
    lost = 0;
    foreach (taken[frame]) lost += !taken[frame];
    if (shape < 0) begin
      base_lost = lost;
      if (lost > (reset ? 1 : 0))
        `TB_ERROR(("%s: %0d frames lost without an error", what, lost));
      $display("  %s: lost frames%s, flag 0 in frame %0d and 1 in frame %0d", what,
               frame_list(taken, 1'b0), zero_at, rise_at);
    end else begin
      if (lost - base_lost > 2 || lost < base_lost) begin
        `TB_ERROR(("%s: the error cost %0d frames, at most 2 expected", what, lost - base_lost));
      end else begin
        cost_counts[lost-base_lost]++;
      end
      $display("  %s: lost frames%s, %0d to the error, flag 0 in frame %0d and 1 in frame %0d",
               what, frame_list(taken, 1'b0), lost - base_lost, zero_at, rise_at);
    end
  endtask

  // Set the error window of one line for an error on frame hit, counted from the frame that starts
  // at first. The window must start after the current count.
  task automatic place_error(string what, bit side, longint first, int hit, int unsigned shape);
    int offset;
    int width;
    string name;
    longint frame_start;
    hit_shape(shape, offset, width, name);
    frame_start = first + longint'(hit) * FrameTime;
    if (frame_start + 1 + offset <= frame_clock) begin
      `TB_ERROR(("%s: error placed at %0d, before the current cycle %0d", what,
                 frame_start + 1 + offset, frame_clock));
      return;
    end
    burst_from[side]  = frame_start + 1 + offset;
    burst_until[side] = frame_start + 1 + offset + width;

    // Take idle cycles out of the line after a read one bit late, so that the receiver is not yet
    // armed at the next start bit and the error costs two frames, the worst case of one error. Put
    // them back in the idle bits of a frame after the last one that can carry the flag at 0.
    if (shape == HitStartEarly) begin
      early_from[side]  = frame_start + 1 + SidebandDelay + SlipOffset;
      early_until[side] = first + (FreshFrames - 2) * FrameTime + 1 + SidebandDelay +
          SlipOffset;
    end
  endtask

  // Reset one end at offsets across the frame of its INIT.Param, the first or second half of them,
  // with one error in the idle bits before the first frame after the reset or in one of the five
  // frames that follow
  task automatic run_fresh_resets(bit side, bit half);
    int unsigned delays[] = '{3, 60, 170, 300, 338, 418, 462, 466, 482};
    foreach (delays[index]) begin
      if ((index >= 5) != half) continue;
      $display("reset of %s %0d cycles after its INIT.Param", side ? "B" : "A", delays[index]);
      fresh_case(side, 1'b1, delays[index], 1'b0, 0, -1);
      for (int hit = -1; hit < 5; hit++) begin
        for (int shape = 0; shape < HitShapes; shape++) begin
          if (hit >= 0 || shape == HitIdleLate)
            fresh_case(side, 1'b1, delays[index], 1'b0, hit, shape);
        end
      end
    end
  endtask

  // Raise the flag of one end again at offsets after its INIT.Param, with one error in the idle
  // bits before the first frame after the fall or in one of the four frames that follow
  task automatic run_fresh_falls(bit side);
    int unsigned delays[] = '{5, 200, 485, 486, 700, 1200, 2000};
    foreach (delays[index]) begin
      $display("LL_Reset of %s %0d cycles after its INIT.Param", side ? "B" : "A", delays[index]);
      fresh_case(side, 1'b0, delays[index], 1'b0, 0, -1);
      for (int hit = -1; hit < 4; hit++) begin
        for (int shape = 0; shape < HitShapes; shape++) begin
          if (hit >= 0 || shape >= HitIdle)
            fresh_case(side, 1'b0, delays[index], 1'b0, hit, shape);
        end
      end
    end
    $display("LL_Reset of %s 5 cycles after an INIT.Param in a frame start", side ? "B" : "A");
    fresh_case(side, 1'b0, 5, 1'b1, 0, -1);
    for (int hit = 0; hit < 4; hit++) begin
      for (int shape = 0; shape < HitShapes; shape++) fresh_case(side, 1'b0, 5, 1'b1, hit, shape);
    end
  endtask

  // Bring both ends up, then run one part of the fresh flag cases
  task automatic run_fresh_errors(int part);
    $display("bring-up, both ends leave reset together");
    wait_cycles(4);
    rst_a_n = 1'b1;
    rst_b_n = 1'b1;
    expect_up("bring-up", 1'b0, 200);
    if (part < 4) run_fresh_resets(part[0], part[1]);
    else run_fresh_falls(part[0]);
    $display("%0d cases, errors that cost 0, 1 and 2 frames: %0d, %0d, %0d", fresh_cases,
             cost_counts[0], cost_counts[1], cost_counts[2]);
  endtask

  // Bit errors on the lanes in every search, then stuck lanes
  task automatic run_lane_errors();
    logic [PhyLanes-1:0] all_lanes;
    all_lanes = '1;
    $display("bring-up with a bit error a cycle toward each end while it searches");
    lane_errors = 1'b1;
    bring_up();
    for (int round = 0; round < 4; round++) begin
      if (round[0]) pulse(retrain_b);
      else pulse(retrain_a);
      wait_down();
      expect_up("retrain", 1'b0, 1000);
    end
    if (status_a.lanes_good[PhyLanes-1:0] != all_lanes ||
        status_b.lanes_good[PhyLanes-1:0] != all_lanes) begin
      `TB_ERROR(("lanes judged bad under bit errors: %h %h", status_a.lanes_good,
                 status_b.lanes_good));
    end
    if (repairs[0] + repairs[1] + degrades[0] + degrades[1] != 0)
      `TB_ERROR(("repair or degrade under bit errors"));
    $display("  %0d bit errors while the ends searched, every lane judged good", lane_errors_sent);

    $display("two receive lanes at B stuck, at ones and at zeros, with their lock kept");
    begin
      int unsigned first;
      int unsigned second;
      first = $urandom_range(PhyLanes - 1);
      second = (first + 1 + $urandom_range(PhyLanes - 2)) % PhyLanes;
      u_a.tolerate = 1'b1;
      u_b.tolerate = 1'b1;
      stuck_word_to_b[first] = '1;
      stuck_word_to_b[second] = '0;
      stuck_to_b[first] = 1'b1;
      stuck_to_b[second] = 1'b1;
      pulse(retrain_b);
      wait_down();
      expect_up("stuck lanes", 1'b0, 1000);
      if (status_b.lanes_good[first] || status_b.lanes_good[second] ||
          status_b.lanes_good[PhyLanes-1:0] != (all_lanes & ~(PhyLanes'(1) << first) &
                                                ~(PhyLanes'(1) << second))) begin
        `TB_ERROR(("stuck lanes %0d and %0d: lanes good %h", first, second,
                   status_b.lanes_good));
      end
      if (repairs[1] == 0) `TB_ERROR(("no repair at B for stuck lanes"));
    end
    lane_errors = 1'b0;
  endtask

  // Training states that the sideband message does not name above
  localparam int unsigned StateReset = 0;
  localparam int unsigned StateMap = 4;

  function automatic int unsigned train_state(bit side);
    return side ? int'(u_b.u_train.state_q) : int'(u_a.u_train.state_q);
  endfunction

  // The end leaves its state at the next edge unless a request comes first
  function automatic bit leaving(bit side);
    return side ? (u_b.u_train.state_d != u_b.u_train.state_q) :
        (u_a.u_train.state_d != u_a.u_train.state_q);
  endfunction

  function automatic bit phy_up(bit side);
    return side ? up_b : up_a;
  endfunction

  // Wait until each end has taken the other's flag at 0, as after INIT.Param at both ends
  task automatic wait_flags_heard(string step);
    int unsigned waited;
    waited = 0;
    while (!(heard_fresh_a.size() != 0 && !heard_fresh_a[$] && heard_fresh_b.size() != 0 &&
             !heard_fresh_b[$]) && waited < 6 * LimitFrame) begin
      wait_cycles(1);
      waited++;
    end
    if (heard_fresh_a.size() == 0 || heard_fresh_a[$] || heard_fresh_b.size() == 0 ||
        heard_fresh_b[$])
      `TB_ERROR(("%s: the flags at 0 did not reach both ends", step));
  endtask

  // One LL_Reset at the near end while it trains. The near end pulses phy_reinit_req_i for one
  // cycle and raises its fresh flag, and the far end's link layer raises its own flag on its
  // far_fresh_o pulse. With toggle_mode the near end's 256-byte flit enable changes before the
  // training, and the far end's is set. The near end must show HELLO in the next cycle, a far end
  // that was not in LOCK must pass through HELLO, each end must pulse far_fresh_o exactly once
  // before the last rise of phy_up_o at either end, and the mode must be chosen afresh.
  task automatic ll_reset_case(bit side, int unsigned state, bit at_change, bit far_starts,
                               bit toggle_mode);
    string near;
    string far;
    string step;
    string place;
    int unsigned waited;
    int unsigned delay;
    int unsigned far_state;
    int unsigned near_retrains;
    int unsigned near_restarts;
    int unsigned fails_before[2];
    int unsigned pulses_before[2];
    longint requested;
    longint up_at[2];
    longint pulse_cycle[2];
    bit moving;
    bit far_hello;
    bit was_down[2];
    bit was_up[2];
    near = side ? "B" : "A";
    far  = side ? "A" : "B";
    step = $sformatf("LL_Reset of %s in state %0d%s", near, state, at_change ? " as it leaves" : "");
    $display("%s, retrain started by %s", step, far_starts ? far : near);
    u_a.tolerate = 1'b1;
    u_b.tolerate = 1'b1;

    // Change the near enable while the link is up, so that no HELLO or LOCK frame is in flight
    if (toggle_mode) begin
      if (side) begin
        flit256_en_a = 1'b1;
        flit256_en_b = !flit256_en_b;
      end else begin
        flit256_en_a = !flit256_en_a;
        flit256_en_b = 1'b1;
      end
    end

    // Take the near end into the state
    if (state == StateReset) begin
      if (side) rst_b_n = 1'b0;
      else rst_a_n = 1'b0;
      wait_cycles(6);
    end else if (state == StateFailed) begin
      for (int lane = 0; lane < 11; lane++) begin
        if (side) u_a_to_b.dead[lane] = 1'b1;
        else u_b_to_a.dead[lane] = 1'b1;
      end
    end else if (state != StateActive) begin
      if (side ^ far_starts) retrain_b = 1'b1;
      else retrain_a = 1'b1;
      wait_cycles(1);
      retrain_a = 1'b0;
      retrain_b = 1'b0;
    end
    waited = 0;
    while (!(train_state(side) == state &&
             (state != StateFailed || train_state(!side) == StateFailed)) &&
           waited < TrainBound) begin
      wait_cycles(1);
      waited++;
    end
    if (train_state(side) != state) begin
      `TB_ERROR(("%s: %s never reached the state", step, near));
      return;
    end
    if (state == StateFailed) begin
      if (train_state(!side) != StateFailed) `TB_ERROR(("%s: %s did not fail", step, far));
      for (int lane = 0; lane < PhyLanes; lane++) begin
        u_a_to_b.dead[lane] = 1'b0;
        u_b_to_a.dead[lane] = 1'b0;
      end
    end

    // Stay a random time, or until the cycle in which the state is left
    if (state != StateReset) begin
      delay = at_change ? TrainBound : $urandom_range(400);
      while (delay != 0 && !leaving(side)) begin
        wait_cycles(1);
        delay--;
      end
      if (at_change && !leaving(side)) begin
        `TB_ERROR(("%s: %s did not leave the state", step, near));
        return;
      end
    end

    // Request in this cycle, with the reset of the RESET case released in it
    moving = state != StateReset && leaving(side);
    far_state = train_state(!side);
    fails_before = fails;
    pulses_before = far_freshes;
    near_retrains = retrains[side];
    near_restarts = restarts[side];
    requested = cycle;
    if (side) begin
      rst_b_n = 1'b1;
      reinit_b = 1'b1;
      fresh_b = 1'b1;
    end else begin
      rst_a_n = 1'b1;
      reinit_a = 1'b1;
      fresh_a = 1'b1;
    end
    wait_cycles(1);
    reinit_a = 1'b0;
    reinit_b = 1'b0;
    place = $sformatf("%s in state %0d%s, %s in state %0d", near, state,
                      moving ? " in its last cycle" : "", far, far_state);
    if (train_state(side) != StateHello || phy_up(side))
      `TB_ERROR(("%s: %s shows state %0d and up %0b in the cycle after the request (%s)", step,
                 near, train_state(side), phy_up(side), place));

    // Follow both ends up, the far link layer taking the near end's rise as a fresh far end
    up_at = '{-1, -1};
    pulse_cycle = '{-1, -1};
    was_down = '{!up_a, !up_b};
    was_up = '{up_a, up_b};
    far_hello = 1'b0;
    waited = 0;
    while (!(up_a && up_b && was_down[0] && was_down[1]) && waited < 2 * TrainBound) begin
      if (far_fresh_a && pulse_cycle[0] < 0) pulse_cycle[0] = cycle;
      if (far_fresh_b && pulse_cycle[1] < 0) pulse_cycle[1] = cycle;
      if (up_a && !was_up[0]) up_at[0] = cycle;
      if (up_b && !was_up[1]) up_at[1] = cycle;
      if (!up_a) was_down[0] = 1'b1;
      if (!up_b) was_down[1] = 1'b1;
      was_up = '{up_a, up_b};
      if (train_state(!side) == StateHello) far_hello = 1'b1;
      if (side ? far_fresh_a : far_fresh_b) begin
        if (side) fresh_a = 1'b1;
        else fresh_b = 1'b1;
      end
      wait_cycles(1);
      waited++;
    end
    if (!(up_a && up_b && was_down[0] && was_down[1])) begin
      `TB_ERROR(("%s: not up again %0d cycles after the request (%s, states %0d %0d)", step,
                 waited, place, status_a.train_state, status_b.train_state));
      return;
    end
    if (up_a && !was_up[0]) up_at[0] = cycle;
    if (up_b && !was_up[1]) up_at[1] = cycle;

    // Check the rises against the last rise of phy_up_o at each end. The far end can still come
    // up on this end's frames from before the request, and it goes down again on the HELLO frames.
    for (int index = 0; index < 2; index++) begin
      string name;
      name = index ? "B" : "A";
      if (far_freshes[index] != pulses_before[index] + 1) begin
        `TB_ERROR(("%s: %s pulsed far_fresh_o %0d times, expected once (%s)", step, name,
                   far_freshes[index] - pulses_before[index], place));
      end else if (pulse_cycle[index] < 0 || pulse_cycle[index] >= up_at[0] ||
                   pulse_cycle[index] >= up_at[1]) begin
        `TB_ERROR(("%s: %s took the far rise at cycle %0d, up at %0d and %0d (%s)", step, name,
                   pulse_cycle[index], up_at[0], up_at[1], place));
      end
    end
    if (!far_hello && far_state != StateLock)
      `TB_ERROR(("%s: %s did not restart from HELLO (%s)", step, far, place));
    if (fails != fails_before) `TB_ERROR(("%s: training failed after the request (%s)", step, place));
    if (restarts[side] != near_restarts)
      `TB_ERROR(("%s: %s counted a training restart (%s)", step, near, place));
    if (retrains[side] != near_retrains + (state == StateActive))
      `TB_ERROR(("%s: %s counted %0d retrains (%s)", step, near, retrains[side] - near_retrains,
                 place));
    $display("  %s: far rise at %s %0d cycles and at %s %0d cycles after the request, %s up after %0d",
             place, far, pulse_cycle[!side] - requested, near, pulse_cycle[side] - requested, near,
             up_at[side] - requested);

    // Run flits in the mode chosen afresh, then send INIT.Param at both ends
    expect_up(step, 1'b0, 200);
    expect_mode(step, flit256_en_a && flit256_en_b);
    fresh_a = 1'b0;
    fresh_b = 1'b0;
    wait_flags_heard(step);
    wait_cycles($urandom_range(LimitFrame));
  endtask

  // LL_Reset at each end in every training state, and in the cycle in which each state is left
  task automatic run_ll_reset_states(bit toggle_mode);
    int unsigned states[] = '{
        StateReset,
        StateHello,
        StateLock,
        StateReport,
        StateMap,
        StateDeskew,
        StateDeskewed,
        StateActive,
        StateFailed
    };
    int unsigned cases;
    cases = 0;
    $display("bring-up, both ends leave reset together, 256-byte flits %s",
             toggle_mode ? "enabled" : "disabled");
    flit256_en_a = toggle_mode;
    flit256_en_b = toggle_mode;
    bring_up();
    wait_flags_heard("bring-up");
    for (int side = 0; side < 2; side++) begin
      foreach (states[index]) begin
        ll_reset_case(side[0], states[index], 1'b0, cases[0], toggle_mode);
        cases++;
        if (states[index] inside {[StateHello : StateDeskewed]}) begin
          ll_reset_case(side[0], states[index], 1'b1, cases[0], toggle_mode);
          cases++;
        end
      end
    end
    $display("%0d LL_Reset cases, retrains %0d/%0d", cases, retrains[0], retrains[1]);
  endtask

  initial begin
    int seed_value;
    int unsigned dead_a;
    int unsigned dead_b;
    int unsigned far_freshes_before[2];
    int part;
    if ($value$plusargs("seed=%d", seed_value)) process::self().srandom(seed_value);
    for (int side = 0; side < 2; side++) begin
      burst_from[side] = 0;
      burst_until[side] = 0;
      early_from[side] = 0;
      early_until[side] = 0;
      restarts[side] = 0;
      last_limit_state[side] = 0;
      last_limit_cycles[side] = 0;
      seen_state[side] = 0;
      entered[side] = 0;
      fail_info[side] = 0;
      far_fresh_cycle[side] = 0;
    end
    for (int lane = 0; lane < PhyLanes; lane++) begin
      stuck_to_b[lane] = 1'b0;
      stuck_word_to_b[lane] = '0;
    end
    shuffle_lanes();

    // Time limits, or lane errors, only in this run
    if ($test$plusargs("time_limits") || $test$plusargs("lane_errors")) begin
      if ($test$plusargs("time_limits")) run_limits();
      else run_lane_errors();
      $display(
          "events: retrain %0d/%0d repair %0d/%0d degrade %0d/%0d fail %0d/%0d restart %0d/%0d",
          retrains[0], retrains[1], repairs[0], repairs[1], degrades[0], degrades[1], fails[0],
          fails[1], restarts[0], restarts[1]);
      errors += u_a.errors + u_b.errors;
      if (errors != 0) $fatal(1, "%0d errors", errors);
      $display("TEST PASSED");
      $finish;
    end

    // A far end that cannot use 256-byte flits, and enables them anyway
    if (!CapableB) begin
      $display("bring-up with the mode enabled at both ends and B not capable");
      flit256_en_a = 1'b1;
      flit256_en_b = 1'b1;
      wait_cycles(4);
      rst_a_n = 1'b1;
      rst_b_n = 1'b1;
      expect_up("bring-up", 1'b0, 2000);
      if (flit256_a || flit256_b || status_a.flit256 || status_b.flit256)
        `TB_ERROR(("256-byte flits chosen with an end not capable"));
      if (status_b.flit256_cap || status_a.far_flit256_cap || status_a.far_flit256_en ||
          !status_a.flit256_cap || !status_b.far_flit256_cap || !status_b.far_flit256_en)
        `TB_ERROR(("capable and enabled bits: A %0b far %0b %0b, B %0b far %0b %0b",
                   status_a.flit256_cap, status_a.far_flit256_cap, status_a.far_flit256_en,
                   status_b.flit256_cap, status_b.far_flit256_cap, status_b.far_flit256_en));
      $display("  528-bit flits, %0d HELLO and LOCK frames checked", mode_frames_checked);
      if (mode_frames_checked == 0) `TB_ERROR(("no HELLO or LOCK frame checked"));
      errors += u_a.errors + u_b.errors;
      if (errors != 0) $fatal(1, "%0d errors", errors);
      $display("TEST PASSED");
      $finish;
    end

    // 256-byte flits only in this run
    if ($test$plusargs("flit256")) begin
      run_flit256();
      $display("%0d HELLO and LOCK frames checked, %0d and %0d beats received", mode_frames_checked,
               u_a.rx_beats, u_b.rx_beats);
      $display("flits A to B: %0d fillers, latency %0d to %0d cycles", u_b.rx_fillers, latency_min,
               latency_max);
      if (mode_frames_checked == 0) `TB_ERROR(("no HELLO or LOCK frame checked"));
      errors += u_a.errors + u_b.errors;
      if (errors != 0) $fatal(1, "%0d errors", errors);
      $display("TEST PASSED");
      $finish;
    end

    // Only resets soon after INIT.Param in this run
    if ($test$plusargs("reset_after_init")) begin
      run_reset_after_init();
      errors += u_a.errors + u_b.errors;
      if (errors != 0) $fatal(1, "%0d errors", errors);
      $display("TEST PASSED");
      $finish;
    end

    // Only LL_Reset in each training state in this run
    if ($value$plusargs("ll_reset_states=%d", part)) begin
      watchdog_cycles = 4_000_000;
      run_ll_reset_states(part != 0);
      errors += u_a.errors + u_b.errors;
      if (errors != 0) $fatal(1, "%0d errors", errors);
      $display("TEST PASSED");
      $finish;
    end

    // Only the fresh flag rules under sideband errors in this run
    if ($value$plusargs("fresh_errors=%d", part)) begin
      if (part < 0 || part > 5) $fatal(1, "+fresh_errors=%0d is not a part from 0 to 5", part);
      watchdog_cycles = 4_000_000;
      run_fresh_errors(part);
      errors += u_a.errors + u_b.errors;
      if (errors != 0) $fatal(1, "%0d errors", errors);
      $display("TEST PASSED");
      $finish;
    end

    // Only bring-up and sideband errors in this run
    if ($test$plusargs("sideband_sweep")) begin
      $display("sideband errors toward B while the link is up");
      wait_cycles(4);
      rst_a_n = 1'b1;
      rst_b_n = 1'b1;
      expect_up("bring-up", 1'b0, 1000);
      sideband_sweep(SbBitCycles, 48);
      sideband_sweep(1, 24);
      if (retrains[0] != 0 || retrains[1] != 0)
        `TB_ERROR(("retrain events %0d %0d", retrains[0], retrains[1]));
      errors += u_a.errors + u_b.errors;
      if (errors != 0) $fatal(1, "%0d errors", errors);
      $display("TEST PASSED");
      $finish;
    end

    $display("bring-up, B leaves reset later");
    wait_cycles(4);
    rst_a_n = 1'b1;
    wait_cycles($urandom_range(2000));
    rst_b_n = 1'b1;
    u_a.skip_some = 1'b1;
    expect_up("bring-up", 1'b0, 2000);
    fresh_a = 1'b0;
    fresh_b = 1'b0;
    wait_cycles(800);

    $display("retrain on a PHY reinitialization request from A");
    pulse(reinit_a);
    wait_cycles(2);
    if (up_a) `TB_ERROR(("A still up after its reinitialization request"));
    expect_up("retrain", 1'b0, 1500);

    $display("retrain on the register request at B, new skew");
    u_a.tolerate = 1'b1;
    u_b.tolerate = 1'b1;
    shuffle_lanes();
    pulse(retrain_b);
    wait_down();
    expect_up("register retrain", 1'b0, 1500);

    $display("repair: one lane from A to B dies");
    dead_a = $urandom_range(Lanes - 1);
    u_a.tolerate = 1'b1;
    u_b.tolerate = 1'b1;
    u_a_to_b.dead[dead_a] = 1'b1;
    wait_down();
    expect_up("repair", 1'b0, 1500);
    if (repairs[1] == 0 && repairs[0] == 0) `TB_ERROR(("no repair event"));

    $display("degrade: two more lanes from A to B die, and software disables one at A");
    u_a.tolerate = 1'b1;
    u_b.tolerate = 1'b1;
    u_a_to_b.dead[(dead_a+5)%PhyLanes] = 1'b1;
    u_a_to_b.dead[(dead_a+11)%PhyLanes] = 1'b1;
    dead_b = $urandom_range(PhyLanes - 1);
    disable_a[dead_b] = 1'b1;
    wait_down();
    expect_up("degrade", 1'b1, 1500);
    if (degrades[0] == 0 || degrades[1] == 0)
      `TB_ERROR(("degrade events %0d %0d", degrades[0], degrades[1]));

    $display("back to x16 once the lanes recover");
    for (int lane = 0; lane < PhyLanes; lane++) begin
      u_a_to_b.dead[lane] = 1'b0;
      u_b_to_a.dead[lane] = 1'b0;
    end
    disable_a = '0;
    pulse(reinit_b);
    wait_down();
    expect_up("recover", 1'b0, 1500);

    $display("reset of A alone, B sees a fresh far end");
    far_freshes_before = far_freshes;
    u_a.tolerate = 1'b1;
    u_b.tolerate = 1'b1;
    rst_a_n = 1'b0;
    fresh_a = 1'b1;
    wait_cycles(10);
    rst_a_n = 1'b1;
    wait_cycles(1);
    if (up_a || status_a.train_state > 4'd1)
      `TB_ERROR(("A not training in the first cycle after reset"));
    wait_down();
    expect_up("far reset", 1'b0, 1500);
    if (far_freshes[1] != far_freshes_before[1] + 1)
      `TB_ERROR(("B saw %0d far fresh pulses, expected 1", far_freshes[1] - far_freshes_before[1]));
    if (far_freshes[0] != far_freshes_before[0])
      `TB_ERROR(("A saw %0d far fresh pulses, expected 0", far_freshes[0] - far_freshes_before[0]));
    fresh_a = 1'b0;

    $display("training fails with 11 dead lanes from B to A");
    u_a.tolerate = 1'b1;
    u_b.tolerate = 1'b1;
    for (int lane = 0; lane < 11; lane++) u_b_to_a.dead[(dead_b+lane)%PhyLanes] = 1'b1;
    wait_down();
    wait_failed("dead lanes");
    if (fails[0] == 0 || fails[1] == 0)
      `TB_ERROR(("training failure events %0d %0d", fails[0], fails[1]));

    $display("the failed state restarts training by itself, and fails again");
    begin
      int unsigned fails_before[2];
      fails_before = fails;
      expect_restarts("FAILED", 0, 1, StateFailed, FailedWait);
      expect_restarts("FAILED", 1, 1, StateFailed, FailedWait);
      wait_failed("dead lanes again");
      if (fails[0] != fails_before[0] + 1 || fails[1] != fails_before[1] + 1)
        `TB_ERROR(("training failure events %0d %0d after the restart", fails[0], fails[1]));
    end

    $display("recovery from the failed state on a register request");
    for (int lane = 0; lane < PhyLanes; lane++) u_b_to_a.dead[lane] = 1'b0;
    retrain_a = 1'b1;
    retrain_b = 1'b1;
    wait_cycles(1);
    retrain_a = 1'b0;
    retrain_b = 1'b0;
    expect_up("after failure", 1'b0, 1500);

    $display("failure again, then recovery from the failed state without a request");
    u_a.tolerate = 1'b1;
    u_b.tolerate = 1'b1;
    for (int lane = 0; lane < 11; lane++) u_a_to_b.dead[(dead_a+lane)%PhyLanes] = 1'b1;
    wait_down();
    wait_failed("dead lanes from A to B");
    for (int lane = 0; lane < PhyLanes; lane++) u_a_to_b.dead[lane] = 1'b0;
    expect_restarts("FAILED", 0, 1, StateFailed, FailedWait);
    expect_up("after failure by itself", 1'b0, 1500);
    if (restarts[0] != 2 || restarts[1] != 2)
      `TB_ERROR(("restart events %0d %0d, expected 2 at each end", restarts[0], restarts[1]));

    $display(
        "events: retrain %0d/%0d repair %0d/%0d degrade %0d/%0d fail %0d/%0d restart %0d/%0d",
        retrains[0], retrains[1], repairs[0], repairs[1], degrades[0], degrades[1], fails[0],
        fails[1], restarts[0], restarts[1]);
    $display(
        "flits A to B: %0d received, %0d lost in retrains, %0d fillers, latency %0d to %0d cycles",
        u_b.rx_flits, u_b.rx_lost, u_b.rx_fillers, latency_min, latency_max);
    $display("flits B to A: %0d received, %0d lost in retrains", u_a.rx_flits, u_a.rx_lost);
    $display("flits garbled while the skew changed under traffic: %0d and %0d", u_a.rx_garbled,
             u_b.rx_garbled);
    if (u_b.rx_fillers == 0) `TB_ERROR(("no filler flit seen"));
    errors += u_a.errors + u_b.errors;
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
