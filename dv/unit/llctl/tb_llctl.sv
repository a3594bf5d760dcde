// Link layer unit test, two ends back to back at the flit level

`timescale 1ns / 1ps

module tb_llctl
  import jy_pkg::*;
  import jy_reg_pkg::*;
#(
  parameter int unsigned LlrbDepth = 256
);

  localparam int unsigned WireCycles = 44;
  localparam int unsigned GearboxPeriod = 33;
  localparam int unsigned WatchdogCycles = 400000;
  localparam int unsigned RunCycles = 1000000;
  localparam int unsigned SettleCycles = 3000;
  localparam int unsigned LateAckCycles = 700;
  localparam int unsigned FreedAckCycles = 560;
  localparam int unsigned OwedReserveWire = 300;
  localparam int unsigned GapHoldCycles = 3000;
  localparam int unsigned GapStartFree = 8;

  logic                             clk;
  logic                             rst_n;
  logic                             phy_up;
  logic        [1:0]                drained;
  logic        [1:0]                far_fresh;
  csr_ctrl_t                        csr_b;
  bit                               noisy;
  csr_ctrl_t                        csr;

  logic        [1:0][          2:0] take;
  logic        [1:0]                tx_valid;
  logic        [1:0][FlitWidth-1:0] tx_flit;
  logic        [1:0]                rx_valid;
  logic        [1:0][FlitWidth-1:0] rx_flit;

  string                            scenario;
  int unsigned                      cycle = 0;

  initial clk = 1'b0;
  always #1 clk = !clk;

  llctl_end #(
    .LlrbDepth(LlrbDepth),
    .EndId    (0)
  ) end_a (
    .clk_i      (clk),
    .rst_ni     (rst_n),
    .phy_up_i   (phy_up),
    .drained_i  (drained[0]),
    .far_fresh_i(far_fresh[0]),
    .take_i     (take[0]),
    .take_beat_i('0),
    .tx_valid_o (tx_valid[0]),
    .tx_flit_o  (tx_flit[0]),
    .tx_beat_o  (),
    .tx_retry_o (),
    .rx_valid_i (rx_valid[0]),
    .rx_flit_i  (rx_flit[0]),
    .rx_beat_valid_i(1'b0),
    .rx_beat_index_i('0),
    .rx_beat_last_i(1'b0),
    .rx_beat_data_i('0),
    .rx_beat_trailer_i('0),
    .rx_beat_retry_i(1'b0),
    .rx_beat_slots_zero_i(1'b0),
    .rx_beat_bad_i(1'b0),
    .rx_beat_slots_i('0),
    .csr_ctrl_i (csr)
  );

  llctl_end #(
    .LlrbDepth(LlrbDepth),
    .EndId    (1)
  ) end_b (
    .clk_i      (clk),
    .rst_ni     (rst_n),
    .phy_up_i   (phy_up),
    .drained_i  (drained[1]),
    .far_fresh_i(far_fresh[1]),
    .take_i     (take[1]),
    .take_beat_i('0),
    .tx_valid_o (tx_valid[1]),
    .tx_flit_o  (tx_flit[1]),
    .tx_beat_o  (),
    .tx_retry_o (),
    .rx_valid_i (rx_valid[1]),
    .rx_flit_i  (rx_flit[1]),
    .rx_beat_valid_i(1'b0),
    .rx_beat_index_i('0),
    .rx_beat_last_i(1'b0),
    .rx_beat_data_i('0),
    .rx_beat_trailer_i('0),
    .rx_beat_retry_i(1'b0),
    .rx_beat_slots_zero_i(1'b0),
    .rx_beat_bad_i(1'b0),
    .rx_beat_slots_i('0),
    .csr_ctrl_i (csr_b)
  );

  // Gearbox take pattern, 32 flits in 33 cycles, with lookahead
  int unsigned phase[2];
  always @(posedge clk) begin
    cycle <= cycle + 1;
    for (int e = 0; e < 2; e++) begin
      phase[e] = (phase[e] + 1) % GearboxPeriod;
      for (int k = 0; k < 3; k++)
      take[e][k] <= ((phase[e] + k) % GearboxPeriod) != GearboxPeriod - 1;
    end
  end

  // Channels with wire delay and error injection
  typedef struct {
    int unsigned          due;
    logic [FlitWidth-1:0] flit;
  } wire_flit_t;

  wire_flit_t channel[2][$];
  int unsigned decrypted = 0;
  int unsigned last_due[2];
  int unsigned retryable_count[2];
  int unsigned ack_count[2];
  int unsigned req_count[2];
  int unsigned llcrd_count[2];
  int unsigned corrupted = 0;
  int unsigned extra_delay[2];
  int unsigned replay_start = 0;
  int unsigned replay_latency = 0;
  logic [PayloadWidth-1:0] corrupted_payload;
  logic [FlitWidth-1:0] forged[$];

  function automatic logic [FlitWidth-1:0] corrupt(logic [FlitWidth-1:0] flit);
    corrupted++;
    return flit ^ (FlitWidth'(1) << 100);
  endfunction

  // Apply the scenario's error to a flit entering direction e
  task automatic inject(int e, ref wire_flit_t w);
    logic [PayloadWidth-1:0] payload;
    logic [    CrcWidth-1:0] crc;
    logic                    is_retry;
    logic [             3:0] subtype;
    payload = w.flit[PayloadWidth-1:0];
    crc = crc16(payload);
    is_retry = (w.flit[FlitWidth-1:PayloadWidth] == (crc ^ RetryCrcMark));
    subtype = payload[11:8];
    if (e == 0 && noisy) w.flit = corrupt(w.flit);
    if (!is_retry) begin
      retryable_count[e]++;
      if (e == 0 && scenario == "reinit" && retryable_count[e] == 30) noisy = 1'b1;
      if (payload[0] && payload[7:4] == CT_LLCRD && payload[11:8] == 4'd0) llcrd_count[e]++;
      if (e == 0 && scenario inside {"init_corrupt", "init_param_replay"} &&
          retryable_count[e] == 1) begin
        w.flit = corrupt(w.flit);
      end
      if (e == 1 && scenario == "wrap_range" && retryable_count[e] == 1) begin
        payload[27:20] = SeqWidth'(MinWrap - 1);
        w.flit = {crc16(payload), payload};
      end
      if (e == 0 && scenario inside {"corrupt_proto", "frame_wait", "frame_last", "crc_on_ack",
                                     "late_ack", "retrain", "retry_ack_crc", "late_retry_ack",
                                     "replay_freed_entry", "ll_reset_cap"} &&
          retryable_count[e] == 30) begin
        corrupted_payload = payload;
        w.flit = corrupt(w.flit);
      end
      if (e == 0 && scenario == "ide_tx_corrupt" && retryable_count[e] % 89 == 50) begin
        w.flit = corrupt(w.flit);
      end
      if (e == 1 && scenario == "retry_ack_stale" && retryable_count[e] == 30) begin
        w.flit = corrupt(w.flit);
      end
      if (e == 0 && scenario == "wrap_ack" && retryable_count[e] == LlrbDepth + 1) begin
        w.flit = corrupt(w.flit);
      end
      if (e == 1 && scenario == "wrap_ack" && llcrd_count[e] == 3 && payload[0] &&
          payload[7:4] == CT_LLCRD) begin
        w.flit = corrupt(w.flit);
      end
    end else if (subtype == RT_REQ) begin
      req_count[e]++;
    end else if (subtype == RT_ACK) begin
      ack_count[e]++;
      if (e == 0 && ack_count[e] == 1) begin
        if (scenario == "frame_wait")
          channel[e][channel[e].size()-2].flit = corrupt(channel[e][channel[e].size()-2].flit);
        if (scenario == "frame_last")
          channel[e][channel[e].size()-1].flit = corrupt(channel[e][channel[e].size()-1].flit);
        if (scenario inside {"crc_on_ack", "retry_ack_crc", "ll_reset_cap"}) w.flit = corrupt(w.flit);
        if (scenario inside {"late_ack", "late_retry_ack"}) extra_delay[e] = LateAckCycles;
        if (scenario == "replay_freed_entry") extra_delay[e] = FreedAckCycles;
      end
    end
  endtask

  always @(negedge clk) begin
    if (!phy_up) begin
      channel[0].delete();
      channel[1].delete();
    end
    for (int e = 0; e < 2; e++) begin
      wire_flit_t w;
      rx_valid[1-e] = 1'b0;
      if (channel[e].size() != 0 && channel[e][0].due <= cycle) begin
        w = channel[e].pop_front();
        rx_valid[1-e] = 1'b1;
        rx_flit[1-e] = w.flit;
        if (e == 0 && replay_start != 0 && replay_latency == 0 &&
            w.flit[PayloadWidth-1:0] == corrupted_payload) begin
          replay_latency = cycle - replay_start;
        end
      end
      if (tx_valid[e] && phy_up) begin
        w.flit = tx_flit[e];

        // Decrypt the flits of end a that the far end could not read
        if (e == 0 && end_a.u_ide.plain528.exists(w.flit)) begin
          w.flit = end_a.u_ide.plain528[w.flit];
          decrypted++;
        end
        inject(e, w);

        // Drop a Retry.Idle while the channel is behind, so that a hold ends
        if (w.flit[FlitWidth-1:PayloadWidth] == (crc16(w.flit[PayloadWidth-1:0]) ^ RetryCrcMark) &&
            w.flit[11:8] == RT_IDLE && last_due[e] > cycle + WireCycles + extra_delay[e]) begin
          continue;
        end
        w.due = cycle + WireCycles + extra_delay[e];
        if (w.due <= last_due[e]) w.due = last_due[e] + 1;
        last_due[e] = w.due;
        channel[e].push_back(w);
      end
      while (e == 1 && forged.size() != 0) begin
        w.flit = forged.pop_front();
        w.due = cycle + WireCycles;
        if (w.due <= last_due[e]) w.due = last_due[e] + 1;
        last_due[e] = w.due;
        channel[e].push_back(w);
      end
    end
  end

  // Retrain on request, and once in the middle of a replay
  bit retrained = 1'b0;
  always @(negedge clk) begin
    if (rst_n && phy_up && !retrained &&
        (end_a.phy_reinit_req || end_b.phy_reinit_req ||
         (scenario == "retrain" && end_a.replay_take && end_a.u_llr.u_remote.rd_ptr_q == end_a.u_llr.u_remote.echo_q + 8'd4))) begin
      retrained = 1'b1;
      noisy = 1'b0;
      $display("tb_llctl: retrain at cycle %0d", cycle);
      @(posedge clk) phy_up <= 1'b0;
      repeat (200) @(posedge clk);
      phy_up <= 1'b1;
    end
  end

  // Reset the link layer of end a in mid-traffic. The PHY retrains and tells end b that a
  // fresh link layer is coming, as the sideband hello does.
  // With drain_hold the trackers of end a drain for that many cycles from the LL_Reset write.
  // With ll_reset_cap the reset waits until end a holds a Num_Retry and end b a Retry.Ack.
  initial begin
    int unsigned drain_hold;
    if (!$value$plusargs("drain_hold=%d", drain_hold)) drain_hold = 0;
    wait (rst_n && end_a.u_llctl.ll_active_o && end_a.sessions != 0);
    if (scenario inside {"ll_reset", "ll_reset_cap"}) begin
      if (scenario == "ll_reset_cap") begin
        wait (end_a.status.num_retry_rcvd != 0 && end_b.status.num_free_buf_rcvd != 0);
        $display("tb_llctl: a holds Num_Retry %0d, b holds Wr_Ptr %0d Echo_Eseq %0d Num_Free_Buf %0d",
                 end_a.status.num_retry_rcvd, end_b.status.wr_ptr_rcvd,
                 end_b.status.echo_eseq_rcvd, end_b.status.num_free_buf_rcvd);
      end
      repeat (400) @(posedge clk);
      $display("tb_llctl: LL_Reset on end a at cycle %0d", cycle);
      csr.ll_reset <= 1'b1;
      if (drain_hold != 0) begin
        drained[0] <= 1'b0;
        fork
          begin
            repeat (drain_hold) @(posedge clk);
            drained[0] <= 1'b1;
            $display("tb_llctl: a drained at cycle %0d", cycle);
          end
        join_none
      end
      wait (end_a.u_llctl.ll_reset_busy_o);
      wait (!end_a.u_llctl.ll_reset_busy_o);
      @(posedge clk) csr.ll_reset <= 1'b0;
      phy_up <= 1'b0;
      repeat (100) @(posedge clk);
      far_fresh[1] <= 1'b1;
      repeat (100) @(posedge clk);
      phy_up <= 1'b1;
      far_fresh[1] <= 1'b0;
    end
  end

  // Reset the link layer of end a around its first INIT.Param, which LL_Init_Stall holds back
  // until then. With init_ll_reset the LL_Reset comes in the cycle that sends the INIT.Param,
  // and the PHY falls once end b has taken it. With early_ll_reset it comes before, and order
  // puts the fall of the PHY in the cycle of end a's replay buffer clear (same), before the
  // clear (after), or at the retrain request with a second LL_Reset while the PHY is down
  // (twice). The sideband is played by the testbench: a rise of either end's fresh flag
  // reaches the other end while the PHY is down.
  localparam int unsigned StallCycles = 300;
  localparam int unsigned ReleaseCycles = 600;
  localparam int unsigned ComeBackCycles = 20000;

  string       order;
  bit          restart_run = 1'b0;
  bit          in_restart = 1'b0;
  logic [1:0]  fresh_q = 2'b11;
  logic [1:0]  fresh_rose = 2'b00;
  logic        phy_up_q = 1'b0;
  int unsigned clears_before_fall = 0;
  int unsigned clears_at_fall = 0;
  int unsigned clears_while_down = 0;
  int unsigned fresh_low_cycles = 0;
  bit          fresh_high_at_up = 1'b0;
  bit          came_back = 1'b0;

  always @(posedge clk) begin
    if (rst_n && restart_run) begin
      for (int e = 0; e < 2; e++) begin
        logic fresh;
        fresh = (e == 0) ? end_a.ll_fresh : end_b.ll_fresh;
        if (fresh && !fresh_q[e]) fresh_rose[e] = 1'b1;
      end
      if (in_restart) begin
        if (end_a.u_llctl.llr_clear_o) begin
          if (phy_up) clears_before_fall++;
          else if (phy_up_q) clears_at_fall++;
          else clears_while_down++;
        end
        if (!end_a.ll_fresh) fresh_low_cycles++;
      end
    end
    fresh_q <= {end_b.ll_fresh, end_a.ll_fresh};
    phy_up_q <= phy_up;
  end

  initial begin
    if (!$value$plusargs("order=%s", order)) order = "same";
    wait (rst_n);
    if (scenario inside {"init_ll_reset", "early_ll_reset"}) begin
      restart_run = 1'b1;
      wait (end_a.status.wrap_rcvd != '0);
      $display("tb_llctl: a holds the INIT.Param of b at cycle %0d, its own stalled", cycle);
      repeat (StallCycles) @(posedge clk);
      #0.1;
      if (scenario == "init_ll_reset") begin
        csr.ll_init_stall = 1'b0;
        #0.05;
        while (!end_a.u_llctl.init_send) begin
          @(posedge clk);
          #0.1;
        end
        csr.ll_reset = 1'b1;
        in_restart = 1'b1;
        $display("tb_llctl: LL_Reset on end a in the cycle of its INIT.Param, cycle %0d", cycle);
        for (int wait_cycles = 0; wait_cycles < 4 * WireCycles && end_b.status.wrap_rcvd == '0;
             wait_cycles++) begin
          @(posedge clk);
        end
        $display("tb_llctl: b %s the INIT.Param of a at cycle %0d",
                 end_b.status.wrap_rcvd != '0 ? "took" : "did not take", cycle);
        @(posedge clk);
        #0.1 phy_up = 1'b0;
      end else begin
        csr.ll_reset = 1'b1;
        in_restart = 1'b1;
        $display("tb_llctl: LL_Reset on end a before its INIT.Param, cycle %0d, order %s", cycle,
                 order);
        if (order == "after") begin
          phy_up = 1'b0;
        end else if (order == "same") begin
          do begin
            @(posedge clk);
            #0.1;
          end while (!end_a.u_llctl.llr_clear_o);
          phy_up = 1'b0;
        end else begin
          do begin
            @(posedge clk);
            #0.1;
          end while (!end_a.u_llctl.phy_retrain_o);
          @(posedge clk);
          #0.1 phy_up = 1'b0;
        end
      end
      $display("tb_llctl: PHY down at cycle %0d", cycle);
      repeat (10) @(posedge clk);
      #0.1 csr.ll_reset = 1'b0;

      // Reset end a again while the lanes train
      if (order == "twice" && scenario == "early_ll_reset") begin
        repeat (40) @(posedge clk);
        #0.1 csr.ll_reset = 1'b1;
        $display("tb_llctl: second LL_Reset on end a at cycle %0d", cycle);
        repeat (10) @(posedge clk);
        #0.1 csr.ll_reset = 1'b0;
        repeat (40) @(posedge clk);
      end else begin
        repeat (90) @(posedge clk);
      end

      // Pass the rises of the fresh flags over the sideband
      if (fresh_rose[0]) begin
        far_fresh[1] = 1'b1;
        $display("tb_llctl: b hears a fresh link layer at a, cycle %0d", cycle);
      end
      repeat (50) @(posedge clk);
      if (fresh_rose[1]) begin
        far_fresh[0] = 1'b1;
        $display("tb_llctl: a hears a fresh link layer at b, cycle %0d", cycle);
      end
      repeat (50) @(posedge clk);
      #0.1 phy_up = 1'b1;
      far_fresh = 2'b00;
      fresh_high_at_up = end_a.ll_fresh;
      in_restart = 1'b0;
      $display("tb_llctl: PHY up at cycle %0d", cycle);

      if (scenario == "early_ll_reset") begin
        repeat (ReleaseCycles) @(posedge clk);
        #0.1 csr.ll_init_stall = 1'b0;
        $display("tb_llctl: INIT.Param of a released at cycle %0d", cycle);
      end
      for (int wait_cycles = 0; wait_cycles < ComeBackCycles && !came_back; wait_cycles++) begin
        @(posedge clk);
        came_back = end_a.u_llctl.ll_active_o && end_b.u_llctl.ll_active_o;
      end
      if (!came_back) begin
        int unsigned failures;
        failures = 1;
        $error("tb_llctl: link not back %0d cycles after the PHY came up", ComeBackCycles);
        check_restart_results(failures);
        $error("tb_llctl: %0d failures", failures);
        $finish;
      end
    end
  end

  // Check how the link layer came back from the reset around INIT.Param
  task automatic check_restart_results(ref int unsigned failures);
    $display("tb_llctl: clears of a before the fall %0d, at the fall %0d, while down %0d",
             clears_before_fall, clears_at_fall, clears_while_down);
    $display("tb_llctl: fresh flag of a at 0 for %0d cycles, %0d at PHY up", fresh_low_cycles,
             fresh_high_at_up);
    $display("tb_llctl: Retry.Req a %0d b %0d, far resets a %0d b %0d, sessions a %0d b %0d",
             end_a.retry_reqs, end_b.retry_reqs, end_a.far_resets, end_b.far_resets,
             end_a.sessions, end_b.sessions);
    if (scenario == "init_ll_reset") begin
      if (fresh_low_cycles == 0 || !fresh_high_at_up) begin
        failures++;
        $error("tb_llctl: the fresh flag of a did not fall and rise around LL_Reset");
      end
      if (end_b.far_resets != 1 || end_a.sessions != 1 || end_b.sessions != 2) begin
        failures++;
        $error("tb_llctl: expected b to restart once, with one session at a and two at b");
      end
    end else begin
      if ((order == "same" && clears_at_fall == 0) ||
          (order == "after" && (clears_while_down == 0 || clears_before_fall + clears_at_fall != 0)) ||
          (order == "twice" && clears_while_down == 0)) begin
        failures++;
        $error("tb_llctl: the clear of a did not meet the fall of the PHY in order %s", order);
      end
      if (end_a.retry_reqs == 0) begin
        failures++;
        $error("tb_llctl: a sent no Retry.Req after the retrain");
      end
      if (end_a.far_resets != 0 || end_b.far_resets != 0 || end_a.sessions != 1 ||
          end_b.sessions != 1) begin
        failures++;
        $error("tb_llctl: expected b to keep its session and one session at each end");
      end
    end
  endtask

  // Fill the replay buffer of end a while its flits are held on the wire, let end b send so
  // that end a owes acknowledgments, and start encryption at end a. The gap of IDE.Idle flits
  // then runs out of room and needs the acknowledgments of end b, and end a must acknowledge
  // inside its gap.
  initial begin
    int unsigned msgs;
    wait (rst_n && end_a.u_llctl.ll_active_o && end_b.u_llctl.ll_active_o);
    if (scenario == "ide_gap") begin
      if (!$value$plusargs("msgs=%d", msgs)) msgs = 300;
      extra_delay[0] = GapHoldCycles;
      $display("tb_llctl: direction a to b held for %0d cycles from cycle %0d", GapHoldCycles, cycle);
      wait (end_a.llr_free <= GapStartFree);
      $display("tb_llctl: a has %0d free entries at cycle %0d, b sends and a starts", end_a.llr_free,
               cycle);
      for (int c = 0; c < NumClasses; c++) end_b.send_limit[c] = end_a.send_limit[c];
      end_a.u_ide.start_now = 1'b1;
      repeat (GapHoldCycles / 2) @(posedge clk);
      extra_delay[0] = 0;
    end
  end

  // Count the events that the model's counterexamples need
  int unsigned init_applied = 0;
  int unsigned replayed = 0;
  int unsigned freed_in_replay = 0;
  int unsigned freed_ahead = 0;
  int unsigned late_discards = 0;
  int unsigned reserve_llcrds = 0;
  int unsigned tight_headers = 0;
  int unsigned writes_in_replay = 0;
  always @(posedge clk) begin
    if (rst_n) begin
      if (end_b.u_llctl.rx_wrap_valid_o) init_applied++;
      if (end_a.u_llr.replay_take_i) replayed++;

      // An acknowledgment during a replay that frees entries of the replay range, and one
      // that frees entries the replay has still to read
      if (end_a.u_llr.ack_rcvd_valid_i && (end_a.u_llr.u_remote.replaying_q || end_a.u_llr.u_remote.ack_due_q)) begin
        int unsigned last_freed;
        last_freed = (int'(end_a.u_llr.oldest) + int'(end_a.u_llr.ack_rcvd_count_i) - 1) % LlrbDepth;
        if ((last_freed + LlrbDepth - int'(end_a.u_llr.u_remote.echo_q)) % LlrbDepth <
            (int'(end_a.u_llr.wr_ptr_q) + LlrbDepth - int'(end_a.u_llr.u_remote.echo_q)) % LlrbDepth) begin
          freed_in_replay++;
        end
        if ((int'(end_a.u_llr.u_remote.rd_ptr_q) + LlrbDepth - int'(end_a.u_llr.oldest)) % LlrbDepth <
            int'(end_a.u_llr.ack_rcvd_count_i)) begin
          freed_ahead++;
        end
      end
      if (end_a.u_llr.wr_valid_i && end_a.u_llr.u_remote.replaying_q) writes_in_replay++;
      if (end_a.u_llr.req_valid) begin
        $display("tb_llctl: a takes Retry.Req (Eseq %0d) at cycle %0d with %0d unacknowledged",
                 end_a.u_llr.rx_req.eseq, cycle, end_a.u_llr.unacked_q);
      end
      if (end_a.u_llr.u_remote.replaying_q && end_a.u_llr.replay_take_i && !end_a.u_llr.u_remote.replaying_d) begin
        $display("tb_llctl: a ends a replay at cycle %0d", cycle);
      end
      if (end_a.u_llr.ack_rcvd_valid_i && end_a.u_llr.u_remote.replaying_q) begin
        $display("tb_llctl: a takes %0d acknowledgments during a replay at cycle %0d",
                 end_a.u_llr.ack_rcvd_count_i, cycle);
      end

      // A Retry.Ack taken in the normal state starts a discard
      if (end_b.u_llr.u_local.ack_valid && end_b.u_llr.u_local.local_q == 2'd0 && end_b.u_llr.u_local.discard_d != '0) begin
        late_discards++;
      end

      // Full_Ack LLCRD sent from the reserve, and header flits at the reserve bound
      for (int e = 0; e < 2; e++) begin
        logic        llcrd;
        logic        header;
        int unsigned free;
        int unsigned owed_flits;
        llcrd = (e == 0) ? end_a.ret_llcrd_take : end_b.ret_llcrd_take;
        header = (e == 0) ? end_a.ret_hdr_take : end_b.ret_hdr_take;
        free = (e == 0) ? end_a.llr_free : end_b.llr_free;
        owed_flits = (e == 0) ? (end_a.tx_owed.size() + 3) / 4 : (end_b.tx_owed.size() + 3) / 4;
        if (llcrd && ((e == 0) ? end_a.u_llctl.ack_count_q : end_b.u_llctl.ack_count_q) != 0 &&
            free < 1 + LlcrdReserve + 1) begin
          reserve_llcrds++;
        end
        if (header && free <= 1 + LlcrdReserve + 1 + owed_flits + 1) tight_headers++;
      end
    end
  end

  // Check DRAIN_BUSY and the received LL_CAP values of both ends in every cycle. DRAIN_BUSY
  // is set while the link is down and the end is not drained. The received values read zero in
  // the cycle after each clear of the receive side or the replay buffer.
  int unsigned drain_mismatches = 0;
  int unsigned drain_busy_phy_down = 0;
  int unsigned drain_busy_error = 0;
  int unsigned cap_not_cleared = 0;
  int unsigned cap_clears = 0;
  logic [1:0] rx_clear_q = '0;
  logic [1:0] llr_clear_q = '0;
  logic [1:0][2*RetryCountWidth-1:0] req_expect = '0;
  logic [1:0][3*SeqWidth-1:0] ack_expect = '0;
  always @(posedge clk) begin
    ll_status_t status[2];
    logic       expect_busy;
    status[0] = end_a.status;
    status[1] = end_b.status;
    if (rst_n) begin
      for (int e = 0; e < 2; e++) begin
        expect_busy = !status[e].ll_active && !drained[e];
        if (status[e].drain_busy !== expect_busy) begin
          drain_mismatches++;
          if (drain_mismatches <= 5) begin
            $error("tb_llctl: end %0d DRAIN_BUSY %b at cycle %0d, expected %b (active %b, drained %b)",
                   e, status[e].drain_busy, cycle, expect_busy, status[e].ll_active, drained[e]);
          end
        end
        if (rx_clear_q[e] && {status[e].version_rcvd, status[e].wrap_rcvd} != '0) begin
          cap_not_cleared++;
          if (cap_not_cleared <= 5) begin
            $error("tb_llctl: end %0d keeps version %0d and wrap value %0d after a clear at cycle %0d",
                   e, status[e].version_rcvd, status[e].wrap_rcvd, cycle);
          end
        end
        if (llr_clear_q[e] && {status[e].num_retry_rcvd, status[e].num_phy_reinit_rcvd,
                               status[e].wr_ptr_rcvd, status[e].echo_eseq_rcvd,
                               status[e].num_free_buf_rcvd} != '0) begin
          cap_not_cleared++;
          if (cap_not_cleared <= 5) begin
            $error("tb_llctl: end %0d keeps Retry values %0d %0d %0d %0d %0d after a clear at cycle %0d",
                   e, status[e].num_retry_rcvd, status[e].num_phy_reinit_rcvd,
                   status[e].wr_ptr_rcvd, status[e].echo_eseq_rcvd, status[e].num_free_buf_rcvd,
                   cycle);
          end
        end
        if (llr_clear_q[e]) cap_clears++;
      end
      if (end_a.status.drain_busy && !phy_up) drain_busy_phy_down++;
      if (end_a.status.drain_busy && end_a.u_llctl.state_q == 2'd3) drain_busy_error++;
    end
    rx_clear_q <= {end_b.u_llctl.rx_clear_o, end_a.u_llctl.rx_clear_o};
    llr_clear_q <= {end_b.u_llctl.llr_clear_o, end_a.u_llctl.llr_clear_o};

    // Note the Retry.Req and Retry.Ack fields taken since the last clear
    if (end_a.u_llr.req_valid) begin
      req_expect[0] <= {end_a.u_llr.rx_req.num_retry, end_a.u_llr.rx_req.num_phy_reinit};
    end
    if (end_b.u_llr.req_valid) begin
      req_expect[1] <= {end_b.u_llr.rx_req.num_retry, end_b.u_llr.rx_req.num_phy_reinit};
    end
    if (end_a.u_llr.u_local.ack_taken) begin
      ack_expect[0] <= {end_a.u_llr.u_local.rx_ack.wr_ptr, end_a.u_llr.u_local.rx_ack.echo_eseq,
                        end_a.u_llr.u_local.rx_ack.num_free_buf};
    end
    if (end_b.u_llr.u_local.ack_taken) begin
      ack_expect[1] <= {end_b.u_llr.u_local.rx_ack.wr_ptr, end_b.u_llr.u_local.rx_ack.echo_eseq,
                        end_b.u_llr.u_local.rx_ack.num_free_buf};
    end
    for (int e = 0; e < 2; e++) begin
      if (e == 0 ? end_a.u_llctl.llr_clear_o : end_b.u_llctl.llr_clear_o) begin
        req_expect[e] <= '0;
        ack_expect[e] <= '0;
      end
    end
  end

  // Note when the corrupted flit reaches the far receiver
  always @(posedge clk) begin
    if (replay_start == 0 && end_b.u_llctl.rx_crc_error_o) replay_start = cycle;
  end

  // Run
  initial begin
    int unsigned msgs;
    int unsigned wait_cycles;
    int unsigned failures;
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "basic";
    if (!$value$plusargs("msgs=%d", msgs)) msgs = 300;
    $display("tb_llctl: scenario %s, %0d messages per class, replay buffer %0d", scenario, msgs,
             LlrbDepth);

    csr = '0;
    csr.ack_force_threshold = AckForceDefault;
    csr.flush_timer = FlushTimerDefault;
    csr.rx_credits[CiCacheReq] = CrdCacheReqDefault;
    csr.rx_credits[CiCacheRsp] = CrdCacheRspDefault;
    csr.rx_credits[CiCacheData] = CrdCacheDataDefault;
    csr.rx_credits[CiMemReqRsp] = CrdMemReqRspDefault;
    csr.rx_credits[CiMemData] = CrdMemDataDefault;
    csr_b = csr;
    if (scenario inside {"init_ll_reset", "early_ll_reset"}) csr.ll_init_stall = 1'b1;
    phase[0] = 0;
    phase[1] = 17;
    take = '0;
    rx_valid = '0;
    rx_flit = '0;
    for (int e = 0; e < 2; e++) begin
      last_due[e] = 0;
      retryable_count[e] = 0;
      ack_count[e] = 0;
      req_count[e] = 0;
      llcrd_count[e] = 0;
      // Lengthen the wire both ways, so acknowledgments return after both replay buffers fill
      extra_delay[e] = (scenario == "data_owed_reserve") ? OwedReserveWire : 0;
    end
    for (int c = 0; c < NumClasses; c++) begin
      end_a.send_limit[c] = index_is_cache(c) && c == CiCacheRsp ? 0 : msgs;
      end_b.send_limit[c] = (scenario inside {"wrap_ack", "ide_gap"}) ? 0 : end_a.send_limit[c];
      end_a.sent[c] = 0;
      end_b.sent[c] = 0;
      end_a.received[c] = 0;
      end_b.received[c] = 0;
      end_a.held[c] = 0;
      end_b.held[c] = 0;
    end

    end_a.u_ide.enable = scenario inside {"ide_tx", "ide_tx_corrupt", "ide_gap"};
    end_a.u_ide.manual = scenario == "ide_gap";

    rst_n = 1'b0;
    phy_up = 1'b0;
    noisy = 1'b0;
    drained = 2'b11;
    far_fresh = 2'b00;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (5) @(negedge clk);
    if (scenario == "late_drain") drained[1] = 1'b0;
    @(posedge clk) phy_up <= 1'b1;
    $display("tb_llctl: link up at cycle %0d", cycle);
    if (scenario == "late_drain") begin
      repeat (300) @(negedge clk);
      drained[1] = 1'b1;
      $display("tb_llctl: b drained at cycle %0d", cycle);
    end

    if (scenario == "wrap_range") begin
      failures = 0;
      check_wrap_range(failures);
      failures += drain_mismatches + cap_not_cleared;
      if (failures == 0) $display("TEST PASSED");
      else $error("tb_llctl: %0d failures", failures);
      $finish;
    end

    wait (end_a.u_llctl.ll_active_o && end_b.u_llctl.ll_active_o);
    $display("tb_llctl: both ends active at cycle %0d", cycle);

    wait_cycles = 0;
    while (!(end_a.done() && end_b.done() && all_received()) && wait_cycles < WatchdogCycles) begin
      @(negedge clk);
      wait_cycles++;
      if (wait_cycles % 5000 == 0) begin
        $display("tb_llctl: cycle %0d, a sent %0d received %0d, b sent %0d received %0d", cycle,
                 total(end_a.sent), total(end_a.received), total(end_b.sent), total(end_b.received
                 ));
      end
    end
    if (wait_cycles >= WatchdogCycles)
      $fatal(1, "tb_llctl: watchdog after %0d cycles", WatchdogCycles);
    $display("tb_llctl: traffic complete at cycle %0d, settling", cycle);
    end_a.u_ide.quiesce = 1'b1;
    repeat (SettleCycles) @(negedge clk);
    failures = 0;
    check_results(failures);
    if (scenario == "crc_on_ack") check_req_range(failures);
    if (scenario inside {"ack_range", "ak_range", "retry_ack_echo", "retry_ack_free",
                         "retry_ack_stale", "retry_plain_crc", "drain_error"}) begin
      check_wire_error(failures);
    end
    if (scenario == "drain_error") check_drain_error(failures);
    if (scenario == "ll_reset_cap") check_cap_session(failures);
    failures += drain_mismatches + cap_not_cleared;
    if (scenario == "ide_gap") failures += end_a.u_ide.gap_failures();
    else if (end_a.u_ide.enable) check_ide(failures);
    if (failures == 0) $display("TEST PASSED");
    else $error("tb_llctl: %0d failures", failures);
    $finish;
  end

  function automatic int unsigned total(int unsigned counts[NumClasses]);
    int unsigned sum = 0;
    for (int c = 0; c < NumClasses; c++) sum += counts[c];
    return sum;
  endfunction

  function automatic bit all_received();
    for (int c = 0; c < NumClasses; c++) begin
      if (end_b.received[c] != end_a.send_limit[c] || end_a.received[c] != end_b.send_limit[c])
        return 1'b0;
    end
    return 1'b1;
  endfunction

  // Check the encrypted direction
  task automatic check_ide(ref int unsigned failures);
    $display(
      "tb_llctl: %0d starts, %0d protected flits, %0d decrypted on the wire, %0d IDE.MAC, closes by length %0d, idle %0d, start %0d",
      end_a.u_ide.starts, end_a.u_ide.protected_flits, decrypted, end_a.u_ide.macs,
      end_a.u_ide.length_closes, end_a.u_ide.idle_closes, end_a.u_ide.start_closes);
    failures += end_a.u_ide.errors;
    if (end_a.u_ide.starts < 2 || end_a.u_ide.macs == 0 || end_a.u_ide.length_closes == 0 ||
        end_a.u_ide.idle_closes == 0 || end_a.u_ide.start_closes == 0) begin
      failures++;
      $error("tb_llctl: expected two starts and epochs closed by length, idle and start");
    end
    if (decrypted < end_a.u_ide.protected_flits) begin
      failures++;
      $error("tb_llctl: protected flits missing on the wire");
    end
    if (scenario == "ide_tx_corrupt" && replayed == 0) begin
      failures++;
      $error("tb_llctl: expected replays of protected flits");
    end
  endtask

  // Checks of the model counterexample cases
  task automatic check_model_case(ref int unsigned failures);
    $display(
      "tb_llctl: INIT.Param applied %0d, %0d replayed, %0d freed in replay (%0d ahead of the read), %0d late discards, %0d reserve LLCRD, %0d tight headers",
      init_applied, replayed, freed_in_replay, freed_ahead, late_discards, reserve_llcrds,
      tight_headers);
    if (writes_in_replay != 0) begin
      failures++;
      $error("tb_llctl: %0d new flits written during a replay", writes_in_replay);
    end
    if (scenario == "init_param_replay" && (init_applied != 1 || replayed < 2 ||
        end_b.status.echo_eseq_rcvd != 0 || end_b.retry_reqs != 1)) begin
      failures++;
      $error("tb_llctl: expected INIT.Param and a protocol flit replayed from Eseq 0");
    end
    if (scenario == "retry_ack_crc" && (end_b.retry_timeouts != 1 || end_b.retry_reqs != 2 ||
        end_a.status.num_retry_rcvd != 1)) begin
      failures++;
      $error("tb_llctl: expected one timeout and a second Retry.Req with Num_Retry 1");
    end
    if (scenario == "late_retry_ack" && (ack_count[0] != 2 || late_discards == 0)) begin
      failures++;
      $error("tb_llctl: expected a second Retry.Ack that starts a discard");
    end
    if (scenario == "replay_freed_entry" &&
        (ack_count[0] != 2 || freed_in_replay == 0 || late_discards == 0)) begin
      failures++;
      $error("tb_llctl: expected entries acknowledged during the second replay");
    end
    if (scenario == "reinit" && end_b.u_llr.u_local.num_reinit_q != 0) begin
      failures++;
      $error("tb_llctl: Num_Phy_Reinit not cleared by the Retry.Ack after the retrain");
    end
    if (scenario == "data_owed_reserve" && reserve_llcrds == 0) begin
      failures++;
      $error("tb_llctl: expected Full_Ack LLCRD sent from the reserve");
    end
  endtask

  task automatic check_results(ref int unsigned failures);
    $display(
      "tb_llctl: a: %0d protocol and %0d all-data flits received, %0d LLCRD sent, %0d Retry.Req, %0d timeouts",
      end_a.protocol_flits, end_a.all_data_flits, end_a.llcrd_sent, end_a.retry_reqs,
      end_a.retry_timeouts);
    $display(
      "tb_llctl: b: %0d protocol and %0d all-data flits received, %0d LLCRD sent, %0d Retry.Req, %0d timeouts",
      end_b.protocol_flits, end_b.all_data_flits, end_b.llcrd_sent, end_b.retry_reqs,
      end_b.retry_timeouts);
    $display("tb_llctl: %0d flits corrupted, a wrapped %0d times, replay latency %0d cycles",
             corrupted, end_a.wraps, replay_latency);
    failures += end_a.errors + end_b.errors + end_a.uncorr_seen + end_b.uncorr_seen;
    if (!end_a.u_llctl.ll_active_o || !end_b.u_llctl.ll_active_o) begin
      failures++;
      $error("tb_llctl: link not active at the end");
    end
    if (end_a.u_llr.unacked_q > 1 || end_b.u_llr.unacked_q > 1) begin
      failures++;
      $error("tb_llctl: acknowledgments not flushed (%0d, %0d)", end_a.u_llr.unacked_q,
             end_b.u_llr.unacked_q);
    end
    if (!(scenario inside {"basic", "late_drain", "ll_reset", "data_owed_reserve", "ack_range",
                           "ak_range", "retry_ack_echo", "retry_ack_free", "ide_tx",
                           "retry_plain_crc", "drain_error", "ide_gap", "init_ll_reset",
                           "early_ll_reset"}) &&
        ((scenario == "retry_ack_stale" ? end_a.retry_reqs : end_b.retry_reqs) == 0 ||
         corrupted == 0)) begin
      failures++;
      $error("tb_llctl: no retry seen");
    end
    if ((scenario inside {"frame_last", "crc_on_ack", "late_ack", "reinit", "late_retry_ack",
                          "replay_freed_entry"}) && end_b.retry_timeouts == 0) begin
      failures++;
      $error("tb_llctl: expected a retry timeout");
    end
    if ((scenario == "frame_wait" || scenario == "corrupt_proto") && end_b.retry_timeouts != 0) begin
      failures++;
      $error("tb_llctl: unexpected retry timeout");
    end
    if (scenario inside {"init_ll_reset", "early_ll_reset"}) check_restart_results(failures);
    if (scenario inside {"ll_reset", "ll_reset_cap"} &&
        (end_b.far_resets != 1 || end_a.sessions != 2 || end_b.sessions != 2)) begin
      failures++;
      $error("tb_llctl: expected one far reset and a second session on both ends");
    end
    if (scenario == "reinit" && end_b.reinits != 1) begin
      failures++;
      $error("tb_llctl: expected one PHY reinitialization");
    end
    if (scenario == "retrain" && !retrained) begin
      failures++;
      $error("tb_llctl: no retrain happened");
    end
    if (scenario == "wrap_ack" && (end_b.llcrd_sent < 4 || end_a.wraps < 2 || end_b.wrap_acks == 0)) begin
      failures++;
      $error("tb_llctl: expected LLCRDs and sequence wraps");
    end
    if (scenario == "late_ack" && ack_count[0] < 2) begin
      failures++;
      $error("tb_llctl: expected two Retry.Acks");
    end
    if (!(scenario inside {"retrain", "reinit", "ll_reset", "ll_reset_cap"}) &&
        (end_a.retry_reqs_rcvd != end_b.retry_reqs || end_b.retry_reqs_rcvd != end_a.retry_reqs)) begin
      failures++;
      $error("tb_llctl: Retry.Req received %0d and %0d, sent by the far end %0d and %0d",
             end_a.retry_reqs_rcvd, end_b.retry_reqs_rcvd, end_b.retry_reqs, end_a.retry_reqs);
    end
    check_model_case(failures);
  endtask

  // Build a Retry flit as the far end sends it
  function automatic logic [FlitWidth-1:0] retry_flit(logic [3:0] subtype, logic [SeqWidth-1:0] eseq);
    retry_req_slot_t         slot;
    logic [PayloadWidth-1:0] payload;
    slot = '0;
    slot.marker = CtlMarker;
    slot.ctype = CT_RETRY;
    slot.ftype = 1'b1;
    slot.subtype = subtype;
    if (subtype == RT_REQ) slot.eseq = eseq;
    payload = PayloadWidth'(slot);
    return {crc16(payload) ^ RetryCrcMark, payload};
  endfunction

  // Send end a a Retry.Req outside its unacknowledged range once the link is quiet. The far
  // end has accepted every flit of end a by then, so its expected sequence number is end a's
  // write pointer and the acknowledgments it still owes are end a's unacknowledged count.
  task automatic check_req_range(ref int unsigned failures);
    logic [SeqWidth-1:0] eseq;
    logic [SeqWidth-1:0] wr_ptr;
    logic [SeqWidth-1:0] unacked;
    logic [31:0]         info;
    int unsigned         uncorr_before;
    int unsigned         wait_cycles;
    wr_ptr = end_b.u_llr.u_local.eseq_q;
    unacked = SeqWidth'(end_b.u_llctl.ack_count_q);
    eseq = wr_ptr + SeqWidth'(LlrbDepth / 2);
    info = {8'd0, eseq, wr_ptr, unacked};
    uncorr_before = end_a.uncorr_seen;
    $display("tb_llctl: far end sends Retry.Req with Eseq %0d, write pointer %0d, %0d unacknowledged",
             eseq, wr_ptr, unacked);
    @(negedge clk);
    forged.push_back(retry_flit(RT_FRAME, '0));
    forged.push_back(retry_flit(RT_REQ, eseq));

    // Wait for the event and the link going down
    wait_cycles = 0;
    while (!end_a.llr_uncorr.valid && wait_cycles < 4 * WireCycles) begin
      @(negedge clk);
      wait_cycles++;
    end
    if (!end_a.llr_uncorr.valid) begin
      failures++;
      $error("tb_llctl: no uncorrectable event for a Retry.Req outside the range");
      return;
    end
    if (end_a.llr_uncorr.cause != UE_REQ_RANGE || end_a.llr_uncorr.info != info) begin
      failures++;
      $error("tb_llctl: Retry.Req outside the range gave cause %0d info %h, expected %0d %h",
             end_a.llr_uncorr.cause, end_a.llr_uncorr.info, UE_REQ_RANGE, info);
    end
    repeat (10) @(negedge clk);
    if (end_a.u_llctl.ll_active_o || end_a.uncorr_seen != uncorr_before + 1) begin
      failures++;
      $error("tb_llctl: expected end a down after one uncorrectable event");
    end
  endtask

  // Build a retryable flit from its slot 0
  function automatic logic [FlitWidth-1:0] plain_flit(logic [SlotWidth-1:0] slot);
    logic [PayloadWidth-1:0] payload;
    payload = PayloadWidth'(slot);
    return {crc16(payload), payload};
  endfunction

  // Send end a flits that it must refuse once the link is quiet. The refused flit passes nothing
  // on, and a refused Retry.Ack changes none of the values received.
  task automatic check_wire_error(ref int unsigned failures);
    llcrd_slot_t             llcrd;
    retry_ack_slot_t         ack;
    logic [SlotWidth-1:0]    slot;
    logic [PayloadWidth-1:0] payload;
    uncorr_cause_e           cause;
    logic [31:0]             info;
    logic [31:0]             mask;
    ll_status_t              status_before;
    uncorr_event_t           event_seen;
    int unsigned             uncorr_before;
    int unsigned             wait_cycles;
    bit                      passed_on;
    mask = 32'hFFFF_FF00;
    status_before = end_a.status;
    uncorr_before = end_a.uncorr_seen;
    unique case (scenario)
      "ack_range": begin
        llcrd = '0;
        llcrd.ftype = 1'b1;
        llcrd.ctype = CT_LLCRD;
        llcrd.subtype = LlcrdSubAck;
        llcrd.marker = CtlMarker;
        llcrd.ak = 1'b1;
        llcrd.ack = 8'hC0;
        forged.push_back(plain_flit(SlotWidth'(llcrd)));
        cause = UE_ACK_RANGE;
        info = {15'd0, 1'b1, 8'd200, 8'd0};
      end
      "ak_range": begin
        slot = '0;
        slot[1] = 1'b1;
        forged.push_back(plain_flit(slot));
        cause = UE_ACK_RANGE;
        info = {15'd0, 1'b0, 8'd8, 8'd0};
      end
      "retry_plain_crc": begin
        retry_req_slot_t idle;
        idle = '0;
        idle.ftype = 1'b1;
        idle.ctype = CT_RETRY;
        idle.subtype = RT_IDLE;
        idle.marker = CtlMarker;
        slot = SlotWidth'(idle);
        forged.push_back(plain_flit(slot));
        cause = UE_MALFORMED;
        info = slot[31:0];
        mask = '1;
      end
      "drain_error": begin
        llcrd = '0;
        llcrd.ftype = 1'b1;
        llcrd.ctype = ctl_type_e'(4'd5);
        llcrd.marker = CtlMarker;
        slot = SlotWidth'(llcrd);
        drained[0] = 1'b0;
        forged.push_back(plain_flit(slot));
        cause = UE_UNKNOWN_CTL;
        info = slot[31:0];
        mask = '1;
      end
      default: begin
        ack = '0;
        ack.ftype = 1'b1;
        ack.ctype = CT_RETRY;
        ack.subtype = RT_ACK;
        ack.marker = CtlMarker;
        ack.echo_eseq = end_a.u_llr.u_local.eseq_q;
        ack.wr_ptr = end_a.u_llr.u_local.eseq_q + 1'b1;
        ack.num_free_buf = SeqWidth'(LlrbDepth / 2);
        mask = 32'hFF00_0000;
        if (scenario == "retry_ack_echo") begin
          ack.echo_eseq = SeqWidth'(LlrbDepth + 8);
          mask = 32'h00FF_0000;
        end else if (scenario == "retry_ack_stale") begin
          // Repeat the last Retry.Ack acted on, long after the last Retry.Req
          ack.echo_eseq = end_a.u_llr.u_local.echo_rcvd_q;
          ack.wr_ptr = end_a.u_llr.u_local.eseq_q;
          ack.num_free_buf = '0;
          mask = 32'hFFFF_FF00;
          $display("tb_llctl: Echo_Eseq %0d, span %0d, request span %0d", ack.echo_eseq,
                   end_a.u_llr.u_local.span_q, end_a.u_llr.u_local.req_span_q);
        end else begin
          ack.num_free_buf = SeqWidth'(LlrbDepth - 1);
        end
        payload = PayloadWidth'(ack);
        forged.push_back(retry_flit(RT_FRAME, '0));
        forged.push_back({crc16(payload) ^ RetryCrcMark, payload});
        cause = UE_RETRY_ACK;
        info = {ack.num_free_buf, ack.echo_eseq, ack.wr_ptr, 8'd0};
      end
    endcase
    $display("tb_llctl: far end sends a flit that end a must refuse, cause %0d", cause);

    // Wait for the event and look at what the receive decode passed on in that cycle
    wait_cycles = 0;
    event_seen = '0;
    passed_on = 1'b0;
    while (!event_seen.valid && wait_cycles < 4 * WireCycles) begin
      @(posedge clk);
      #0.1;
      wait_cycles++;
      if (end_a.u_llctl.u_rx.uncorr_event_o.valid) begin
        event_seen = end_a.u_llctl.u_rx.uncorr_event_o;
        passed_on = end_a.u_llctl.u_rx.ack_valid_o || end_a.u_llctl.u_rx.credit_valid_o ||
                    end_a.u_llctl.u_rx.up_valid_o;
      end else if (end_a.llr_uncorr.valid) begin
        event_seen = end_a.llr_uncorr;
        passed_on = (end_a.u_llr.u_local.discard_q != '0) ||
                    ({end_a.status.wr_ptr_rcvd, end_a.status.echo_eseq_rcvd,
                      end_a.status.num_free_buf_rcvd, end_a.status.num_retry_rcvd} !==
                     {status_before.wr_ptr_rcvd, status_before.echo_eseq_rcvd,
                      status_before.num_free_buf_rcvd, status_before.num_retry_rcvd});
      end
    end
    if (!event_seen.valid) begin
      failures++;
      $error("tb_llctl: no uncorrectable event for the refused flit");
      return;
    end
    $display("tb_llctl: end a reports cause %0d info %h at cycle %0d", event_seen.cause,
             event_seen.info, cycle);
    if (event_seen.cause != cause || (event_seen.info & mask) != (info & mask)) begin
      failures++;
      $error("tb_llctl: refused flit gave cause %0d info %h, expected %0d %h under %h",
             event_seen.cause, event_seen.info, cause, info, mask);
    end
    if (cause == UE_ACK_RANGE && event_seen.info[15:8] <= event_seen.info[7:0]) begin
      failures++;
      $error("tb_llctl: acknowledgment %0d within the room of %0d", event_seen.info[15:8],
             event_seen.info[7:0]);
    end
    if (passed_on) begin
      failures++;
      $error("tb_llctl: the refused flit changed a count or passed something on");
    end
    repeat (10) @(negedge clk);
    if (end_a.u_llctl.ll_active_o || end_a.uncorr_seen != uncorr_before + 1) begin
      failures++;
      $error("tb_llctl: expected end a down after one uncorrectable event");
    end
  endtask

  // Hold the drain of end a in ERROR, then let it end
  task automatic check_drain_error(ref int unsigned failures);
    repeat (200) @(negedge clk);
    if (!end_a.status.drain_busy || drain_busy_error == 0) begin
      failures++;
      $error("tb_llctl: DRAIN_BUSY clear in ERROR while end a drains");
    end
    if (cap_clears == 0 || end_a.status.version_rcvd != '0 || end_a.status.wrap_rcvd != '0 ||
        end_a.status.num_retry_rcvd != '0) begin
      failures++;
      $error("tb_llctl: LL_CAP of end a not cleared in ERROR");
    end
    drained[0] = 1'b1;
    repeat (2) @(negedge clk);
    if (end_a.status.drain_busy) begin
      failures++;
      $error("tb_llctl: DRAIN_BUSY still set once end a drained");
    end
    $display("tb_llctl: DRAIN_BUSY set for %0d cycles in ERROR", drain_busy_error);
  endtask

  // Check that the received values of both ends come from the session after LL_Reset alone
  task automatic check_cap_session(ref int unsigned failures);
    ll_status_t status[2];
    status[0] = end_a.status;
    status[1] = end_b.status;
    $display("tb_llctl: %0d clears of the received values", cap_clears);
    for (int e = 0; e < 2; e++) begin
      $display("tb_llctl: end %0d LL_CAP version %0d wrap %0d, Retry values %0d %0d %0d %0d %0d",
               e, status[e].version_rcvd, status[e].wrap_rcvd, status[e].num_retry_rcvd,
               status[e].num_phy_reinit_rcvd, status[e].wr_ptr_rcvd, status[e].echo_eseq_rcvd,
               status[e].num_free_buf_rcvd);
      if (status[e].version_rcvd != LinkVersion || status[e].wrap_rcvd != SeqWidth'(LlrbDepth - 1) ||
          {status[e].num_retry_rcvd, status[e].num_phy_reinit_rcvd} != req_expect[e] ||
          {status[e].wr_ptr_rcvd, status[e].echo_eseq_rcvd, status[e].num_free_buf_rcvd} !=
          ack_expect[e]) begin
        failures++;
        $error("tb_llctl: end %0d LL_CAP does not hold the new session's values alone", e);
      end
    end
    if (cap_clears < 2) begin
      failures++;
      $error("tb_llctl: expected a clear at each end");
    end
  endtask

  // End b announces a wrap value below the least allowed, so end a refuses it and stays down
  task automatic check_wrap_range(ref int unsigned failures);
    int unsigned wait_cycles;
    wait_cycles = 0;
    while (!end_a.u_llctl.u_rx.uncorr_event_o.valid && wait_cycles < 4000) begin
      @(posedge clk);
      #0.1;
      wait_cycles++;
    end
    if (!end_a.u_llctl.u_rx.uncorr_event_o.valid) begin
      failures++;
      $error("tb_llctl: no uncorrectable event for wrap value %0d", MinWrap - 1);
      return;
    end
    $display("tb_llctl: end a reports cause %0d info %h at cycle %0d",
             end_a.u_llctl.u_rx.uncorr_event_o.cause, end_a.u_llctl.u_rx.uncorr_event_o.info, cycle);
    if (end_a.u_llctl.u_rx.uncorr_event_o.cause != UE_WRAP_VALUE ||
        end_a.u_llctl.u_rx.uncorr_event_o.info[27:20] != SeqWidth'(MinWrap - 1)) begin
      failures++;
      $error("tb_llctl: expected UE_WRAP_VALUE with the wrap value in ERR_INFO");
    end
    repeat (10) @(negedge clk);
    if (end_a.u_llctl.ll_active_o || end_a.status.wrap_rcvd != '0 ||
        end_a.u_llr.u_local.rx_wrap_q != SeqWidth'(DefaultWrap)) begin
      failures++;
      $error("tb_llctl: end a active or took the wrap value (%0d, %0d)", end_a.status.wrap_rcvd,
             end_a.u_llr.u_local.rx_wrap_q);
    end
  endtask

  // Stop a run that never reaches its end, whatever it waits for
  always @(negedge clk) begin
    if (cycle > RunCycles) $fatal(1, "tb_llctl: cycle watchdog at %0d cycles", cycle);
  end

endmodule
