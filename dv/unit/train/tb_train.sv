// Training testbench, two ends back to back

`timescale 1ns / 1ps

`define TB_ERROR(args) \
  begin \
    errors++; \
    $error args; \
  end

module tb_train;
  import jy_pkg::*;
  import jy_reg_pkg::*;

  localparam int unsigned SpareLanes = 2;
  localparam int unsigned PhyLanes = Lanes + SpareLanes;
  localparam int unsigned WireCycles = 40;
  localparam int unsigned SidebandDelay = 40;
  localparam int unsigned TrainBound = 20_000;
  localparam int unsigned LatencyBound = 1 + 1 + WireCycles + MaxSkew + 1 + 2;
  localparam longint WatchdogCycles = 600_000;
  localparam int unsigned SbBitCycles = jy_phy_pkg::SbBitCycles;
  localparam int unsigned FrameCycles = 48 * SbBitCycles;

  logic clk = 1'b0;
  logic rst_a_n = 1'b0;
  logic rst_b_n = 1'b0;
  longint cycle = 0;
  int unsigned errors = 0;

  logic [PhyLanes-1:0][LaneWidth-1:0] a_to_wire;
  logic [PhyLanes-1:0][LaneWidth-1:0] b_to_wire;
  logic [PhyLanes-1:0][LaneWidth-1:0] wire_to_a;
  logic [PhyLanes-1:0][LaneWidth-1:0] wire_to_b;
  logic [PhyLanes-1:0] lock_a;
  logic [PhyLanes-1:0] lock_b;
  logic sb_a;
  logic sb_b;
  logic [SidebandDelay-1:0] sb_a_line = '1;
  logic [SidebandDelay-1:0] sb_b_line = '1;
  logic sb_flip_a = 1'b0;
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
      .sb_rx_i          (sb_b_line[SidebandDelay-1]),
      .sb_tx_o          (sb_a),
      .phy_reinit_req_i (reinit_a),
      .retrain_request_i(retrain_a),
      .ll_fresh_i       (fresh_a),
      .lane_disable_i   (disable_a),
      .phy_up_o         (up_a),
      .far_fresh_o      (far_fresh_a),
      .phy_status_o     (status_a),
      .corr_events_o    (corr_a),
      .uncorr_event_o   (uncorr_a)
  );

  tb_train_end #(
      .SpareLanes(SpareLanes),
      .Name      ("B")
  ) u_b (
      .clk_i            (clk),
      .rst_ni           (rst_b_n),
      .lane_data_i      (wire_to_b),
      .lane_lock_i      (lock_b),
      .lane_data_o      (b_to_wire),
      .sb_rx_i          (sb_a_line[SidebandDelay-1]),
      .sb_tx_o          (sb_b),
      .phy_reinit_req_i (reinit_b),
      .retrain_request_i(retrain_b),
      .ll_fresh_i       (fresh_b),
      .lane_disable_i   (disable_b),
      .phy_up_o         (up_b),
      .far_fresh_o      (far_fresh_b),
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
      .rx_data_o(wire_to_b),
      .rx_lock_o(lock_b)
  );

  tb_train_lanes #(
      .PhyLanes  (PhyLanes),
      .WireCycles(WireCycles)
  ) u_b_to_a (
      .clk_i    (clk),
      .tx_data_i(b_to_wire),
      .rx_data_o(wire_to_a),
      .rx_lock_o(lock_a)
  );

  // Sideband wires, each with its own delay, and bit errors on A's line
  always @(posedge clk) begin
    sb_a_line <= {sb_a_line[SidebandDelay-2:0], (rst_a_n ? sb_a : 1'b1) ^ sb_flip_a};
    sb_b_line <= {sb_b_line[SidebandDelay-2:0], rst_b_n ? sb_b : 1'b1};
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

  // Count events and measure flit latency from A to B
  always @(posedge clk) begin
    cycle++;
    if (rst_a_n) begin
      retrains[0] += corr_a.retrain;
      repairs[0] += corr_a.repair;
      degrades[0] += corr_a.degrade;
      fails[0] += uncorr_a.valid && uncorr_a.cause == UE_TRAIN_FAIL;
      far_freshes[0] += far_fresh_a;
    end
    if (rst_b_n) begin
      retrains[1] += corr_b.retrain;
      repairs[1] += corr_b.repair;
      degrades[1] += corr_b.degrade;
      fails[1] += uncorr_b.valid && uncorr_b.cause == UE_TRAIN_FAIL;
      far_freshes[1] += far_fresh_b;
    end
    if (rst_b_n && u_b.rx_flit_valid && u_b.rx_flit != u_b.retry_idle() && u_a.sent_cycle.exists(
            u_b.rx_flit[31:0]
        )) begin
      longint latency;
      latency = (cycle - 1) - u_a.sent_cycle[u_b.rx_flit[31:0]];
      if (latency < latency_min) latency_min = latency;
      if (latency > latency_max) latency_max = latency;
      if (latency > longint'(LatencyBound))
        `TB_ERROR(("flit latency %0d over %0d", latency, LatencyBound));
    end
    if (cycle > WatchdogCycles) $fatal(1, "watchdog: no end after %0d cycles", WatchdogCycles);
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

  initial begin
    int seed_value;
    int unsigned dead_a;
    int unsigned dead_b;
    if ($value$plusargs("seed=%d", seed_value)) process::self().srandom(seed_value);
    shuffle_lanes();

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
    if (far_freshes[1] != 1) `TB_ERROR(("B saw %0d far fresh pulses, expected 1", far_freshes[1]));
    if (far_freshes[0] != 0) `TB_ERROR(("A saw %0d far fresh pulses, expected 0", far_freshes[0]));
    fresh_a = 1'b0;

    $display("training fails with 11 dead lanes from B to A");
    u_a.tolerate = 1'b1;
    u_b.tolerate = 1'b1;
    for (int lane = 0; lane < 11; lane++) u_b_to_a.dead[(dead_b+lane)%PhyLanes] = 1'b1;
    wait_down();
    wait_cycles(TrainBound);
    if (fails[0] == 0 || fails[1] == 0)
      `TB_ERROR(("training failure events %0d %0d", fails[0], fails[1]));
    if (!status_a.train_failed || !status_b.train_failed || up_a || up_b) begin
      `TB_ERROR(("ends not in the failed state"));
    end

    $display("recovery from the failed state on a register request");
    for (int lane = 0; lane < PhyLanes; lane++) u_b_to_a.dead[lane] = 1'b0;
    retrain_a = 1'b1;
    retrain_b = 1'b1;
    wait_cycles(1);
    retrain_a = 1'b0;
    retrain_b = 1'b0;
    expect_up("after failure", 1'b0, 1500);

    $display("events: retrain %0d/%0d repair %0d/%0d degrade %0d/%0d fail %0d/%0d", retrains[0],
             retrains[1], repairs[0], repairs[1], degrades[0], degrades[1], fails[0], fails[1]);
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
