// Link layer unit test with 256-byte flits, two ends back to back at the beat level

`timescale 1ns / 1ps

module tb_llctl256
  import jy_pkg::*;
  import jy_reg_pkg::*;
  import jy_fec_pkg::*;
#(
  parameter int unsigned LlrbDepth = 256,
  parameter bit          CacheEnB = 1'b1
);

  localparam int unsigned WireCycles = 44;
  localparam int unsigned WatchdogCycles = 400000;
  localparam int unsigned SettleCycles = 3000;
  localparam int unsigned RetrainCycles = 200;
  localparam int unsigned HoldCycles = 4000;
  localparam int unsigned LateReqHold = 480;
  localparam int unsigned GapStartFree = 8;
  localparam int unsigned Beats = BeatsPerFlit256;

  logic                                  clk;
  logic                                  rst_n;
  logic                                  phy_up;
  logic        [1:0]                     drained;
  logic        [1:0]                     far_fresh;
  csr_ctrl_t                             csr;
  csr_ctrl_t                             csr_b;

  logic        [1:0][               2:0] take;
  logic        [1:0][BeatIndexWidth-1:0] take_beat;
  logic        [1:0]                     tx_valid;
  logic        [1:0][     FlitWidth-1:0] tx_flit;
  logic        [1:0][BeatIndexWidth-1:0] tx_beat;
  logic        [1:0]                     tx_retry;
  logic        [1:0]                     rx_valid;
  logic        [1:0][     FlitWidth-1:0] rx_flit;

  // Beats released by the receive FEC
  typedef struct packed {
    logic                      valid;
    logic [BeatIndexWidth-1:0] index;
    logic                      last;
    logic [BeatWidth-1:0]      data;
    logic [SlotWidth-1:0]      trailer;
    logic                      retry;
    logic                      slots_zero;
    logic                      bad;
    logic [Flit256Slots*SlotWidth-1:0] slots;
  } rx_beat_t;

  rx_beat_t    [1:0]                     rx_beat;
  logic        [1:0][     BeatWidth-1:0] sealed;
  logic        [1:0]                     chan_valid;
  logic        [1:0][BeatIndexWidth-1:0] chan_index;
  logic        [1:0][     BeatWidth-1:0] chan_data;

  string                                 scenario;
  int unsigned                           cycle = 0;
  bit                                    x8;

  initial clk = 1'b0;
  always #1 clk = !clk;

  llctl_end #(
    .LlrbDepth(LlrbDepth),
    .EndId    (0),
    .Flit256  (1'b1)
  ) end_a (
    .clk_i      (clk),
    .rst_ni     (rst_n),
    .phy_up_i   (phy_up),
    .drained_i  (drained[0]),
    .far_fresh_i(far_fresh[0]),
    .take_i     (take[0]),
    .take_beat_i(take_beat[0]),
    .tx_valid_o (tx_valid[0]),
    .tx_flit_o  (tx_flit[0]),
    .tx_beat_o  (tx_beat[0]),
    .tx_retry_o (tx_retry[0]),
    .rx_valid_i (rx_valid[0]),
    .rx_flit_i  (rx_flit[0]),
    .rx_beat_valid_i(rx_beat[0].valid),
    .rx_beat_index_i(rx_beat[0].index),
    .rx_beat_last_i(rx_beat[0].last),
    .rx_beat_data_i(rx_beat[0].data),
    .rx_beat_trailer_i(rx_beat[0].trailer),
    .rx_beat_retry_i(rx_beat[0].retry),
    .rx_beat_slots_zero_i(rx_beat[0].slots_zero),
    .rx_beat_bad_i(rx_beat[0].bad),
    .rx_beat_slots_i(rx_beat[0].slots),
    .csr_ctrl_i (csr)
  );

  llctl_end #(
    .LlrbDepth(LlrbDepth),
    .EndId    (1),
    .Flit256  (1'b1),
    .CacheEn  (CacheEnB)
  ) end_b (
    .clk_i      (clk),
    .rst_ni     (rst_n),
    .phy_up_i   (phy_up),
    .drained_i  (drained[1]),
    .far_fresh_i(far_fresh[1]),
    .take_i     (take[1]),
    .take_beat_i(take_beat[1]),
    .tx_valid_o (tx_valid[1]),
    .tx_flit_o  (tx_flit[1]),
    .tx_beat_o  (tx_beat[1]),
    .tx_retry_o (tx_retry[1]),
    .rx_valid_i (rx_valid[1]),
    .rx_flit_i  (rx_flit[1]),
    .rx_beat_valid_i(rx_beat[1].valid),
    .rx_beat_index_i(rx_beat[1].index),
    .rx_beat_last_i(rx_beat[1].last),
    .rx_beat_data_i(rx_beat[1].data),
    .rx_beat_trailer_i(rx_beat[1].trailer),
    .rx_beat_retry_i(rx_beat[1].retry),
    .rx_beat_slots_zero_i(rx_beat[1].slots_zero),
    .rx_beat_bad_i(rx_beat[1].bad),
    .rx_beat_slots_i(rx_beat[1].slots),
    .csr_ctrl_i (csr_b)
  );

  // Seal each direction's flits and check them on receipt
  for (genvar e = 0; e < 2; e++) begin : gen_fec
    jy_fec_tx u_fec_tx (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .clear_i     (!phy_up),
      .beat_valid_i(tx_valid[e]),
      .beat_i      (tx_beat[e]),
      .retry_i     (tx_retry[e]),
      .data_i      (tx_flit[e][BeatWidth-1:0]),
      .data_o      (sealed[e])
    );

    jy_fec_rx u_fec_rx (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .clear_i         (1'b0),
      .beat_valid_i    (chan_valid[e]),
      .beat_i          (chan_index[e]),
      .data_i          (chan_data[e]),
      .ks_en_i         (1'b0),
      .ks_i            ('0),
      .out_valid_o     (rx_beat[1-e].valid),
      .out_beat_o      (rx_beat[1-e].index),
      .out_last_o      (rx_beat[1-e].last),
      .out_data_o      (rx_beat[1-e].data),
      .out_trailer_o   (rx_beat[1-e].trailer),
      .out_retry_o     (rx_beat[1-e].retry),
      .out_slots_zero_o(rx_beat[1-e].slots_zero),
      .out_slots_o     (rx_beat[1-e].slots),
      .out_cipher_o    (),
      .bad_o           (rx_beat[1-e].bad),
      .fec_event_o     (),
      .corrected_o     ()
    );
  end

  // Take every cycle at x16 and every other cycle at x8, beats counted from the start of data
  bit          data_on;
  bit          stop_take;
  int unsigned take_count[2];
  int unsigned half[2];
  always @(posedge clk) begin
    cycle <= cycle + 1;
    for (int e = 0; e < 2; e++) begin
      logic lead;
      half[e] = data_on ? half[e] + 1 : 0;
      lead = data_on && !stop_take && (!x8 || half[e] % 2 == 1);
      take[e][0] <= take[e][1];
      take[e][1] <= take[e][2];
      take[e][2] <= lead;
      take_beat[e] <= BeatIndexWidth'(take_count[e]);
      if (lead) take_count[e] = take_count[e] + 1;
      if (!data_on) take_count[e] = 0;
    end
  end

  // Compare each sealed beat with the reference functions
  logic [1:0][Flit256Width-1:0] tx_held;
  int unsigned seal_errors = 0;

  function automatic void check_seal(int e, logic [BeatWidth-1:0] beat,
                                     logic [BeatIndexWidth-1:0] index, logic retry,
                                     logic [BeatWidth-1:0] sealed_beat);
    logic [Flit256Width-1:0] flit;
    tx_held[e][int'(index)*BeatWidth+:BeatWidth] = beat;
    flit = flit_seal(tx_held[e], retry);
    if (sealed_beat != flit[int'(index)*BeatWidth+:BeatWidth]) begin
      seal_errors++;
      $error("tb_llctl256: beat %0d sealed wrong in direction %0d", index, e);
    end
  endfunction

  // Channels with wire delay, a hold and error injection
  typedef struct {
    int unsigned               due;
    logic [BeatIndexWidth-1:0] index;
    logic [BeatWidth-1:0]      beat;
  } wire_beat_t;

  wire_beat_t  channel     [2][$];
  int unsigned last_due    [2];
  int unsigned hold_until  [2];
  int unsigned flits_sent  [2];
  int unsigned retryable   [2];
  int unsigned inits_sent  [2];
  int unsigned reqs_sent   [2];
  int unsigned acks_sent   [2];
  int unsigned corrupted = 0;
  int unsigned error_every = 0;
  logic [BeatWidth-1:0] flit_beats[2][Beats];
  localparam int unsigned IdeUnitsBits = jy_ide_pkg::HashBlocks256 * SlotWidth;
  int unsigned decrypted = 0;

  // Break two bytes of one codeword, which no correction can repair
  function automatic logic [BeatWidth-1:0] break_beat(logic [BeatWidth-1:0] beat);
    corrupted++;
    beat[7:0] = beat[7:0] ^ 8'h21;
    beat[39:32] = beat[39:32] ^ 8'h84;
    return beat;
  endfunction

  // Decide the error of a whole flit once its last beat is known
  task automatic inject(int e, logic [Flit256Width-1:0] flit, ref bit bad);
    logic [SlotWidth-1:0] trailer;
    logic                 marked;
    retry_req_slot_t      slot;
    trailer = flit[TrailerUnit*SlotWidth+:SlotWidth];
    marked = (flit[Crc64Bytes*8+:Crc64Width] == (flit_crc64(flit) ^ RetryCrc64Mark));
    slot = retry_req_slot_t'(trailer);
    bad = 1'b0;
    flits_sent[e]++;
    if (!marked) begin
      retryable[e]++;
      if (trailer[0] && slot.ctype == CT_INIT) begin
        inits_sent[e]++;
        if (e == 0 && scenario == "init_corrupt" && inits_sent[e] == 1) bad = 1'b1;
      end
      if (error_every != 0 && $urandom_range(error_every - 1) == 0) bad = 1'b1;
      if (e == 0 && scenario inside {"lost_req", "ack_crc", "replay_retrain", "late_req_replay"} &&
          retryable[e] == 40)
        bad = 1'b1;
      if (e == 0 && scenario == "wrap_ack" && retryable[e] == 2 * (Flit256Wrap + 1) + 2) bad = 1'b1;
    end else if (slot.subtype == RT_REQ) begin
      reqs_sent[e]++;
      if (e == 1 && scenario == "lost_req" && reqs_sent[e] == 1) bad = 1'b1;

      // Hold the first Retry.Req so long that its Retry.Ack comes after the timeout, and the
      // second Retry.Req reaches end a during the replay that the first one started
      if (e == 1 && scenario == "late_req_replay" && reqs_sent[e] == 1) begin
        hold_until[1] = cycle + LateReqHold;
        $display("tb_llctl256: direction b to a held until cycle %0d", hold_until[1]);
      end
    end else if (slot.subtype == RT_ACK) begin
      acks_sent[e]++;
      if (e == 0 && scenario == "ack_crc" && acks_sent[e] == 1) bad = 1'b1;
    end
  endtask

  always @(negedge clk) begin
    if (!phy_up) begin
      for (int e = 0; e < 2; e++) channel[e].delete();
    end
    for (int e = 0; e < 2; e++) begin
      wire_beat_t w;
      if (tx_valid[e] && phy_up) begin
        check_seal(e, tx_flit[e][BeatWidth-1:0], tx_beat[e], tx_retry[e], sealed[e]);
        flit_beats[e][int'(tx_beat[e])] = sealed[e];
        if (tx_beat[e] == BeatIndexWidth'(Beats - 1)) begin
          bit bad;
          logic [Flit256Width-1:0] flit;
          for (int m = 0; m < Beats; m++) flit[m*BeatWidth+:BeatWidth] = flit_beats[e][m];

          // Decrypt the flits of end a that the far end could not read, and seal them again
          if (e == 0 && end_a.u_ide.plain256.exists(flit[IdeUnitsBits-1:0])) begin
            flit = flit_seal({flit[Flit256Width-1:IdeUnitsBits],
                              end_a.u_ide.plain256[flit[IdeUnitsBits-1:0]]}, 1'b0);
            for (int m = 0; m < Beats; m++) flit_beats[e][m] = flit[m*BeatWidth+:BeatWidth];
            decrypted++;
          end
          inject(e, flit, bad);
          if (bad) flit_beats[e][1] = break_beat(flit_beats[e][1]);

          // Drop a Retry.Idle while the channel is behind, so that a hold ends
          if (tx_retry[e] && flit[TrailerUnit*SlotWidth+8+:4] == RT_IDLE &&
              last_due[e] > cycle + WireCycles) begin
            continue;
          end
          for (int m = 0; m < Beats; m++) begin
            w.index = BeatIndexWidth'(m);
            w.beat = flit_beats[e][m];
            w.due = cycle + WireCycles - (Beats - 1 - m);
            if (w.due < hold_until[e]) w.due = hold_until[e];
            if (w.due <= last_due[e]) w.due = last_due[e] + 1;
            last_due[e] = w.due;
            channel[e].push_back(w);
          end
        end
      end
    end
  end

  // Hand the beats that arrive to the receive FEC
  always @(negedge clk) begin
    for (int e = 0; e < 2; e++) begin
      chan_valid[e] = 1'b0;
      if (channel[e].size() != 0 && channel[e][0].due <= cycle) begin
        wire_beat_t w;
        w = channel[e].pop_front();
        chan_valid[e] = 1'b1;
        chan_index[e] = w.index;
        chan_data[e] = w.beat;
      end
    end
  end

  // Count what the scenarios need
  int unsigned finish_beats[Beats];
  int unsigned idle_with_returns = 0;
  int unsigned reserve_returns = 0;
  int unsigned return_only = 0;
  int unsigned wrap_acks = 0;
  int unsigned held_restarts = 0;
  int unsigned owed_finishes = 0;
  int unsigned normal_restarts = 0;
  always @(posedge clk) begin
    if (rst_n) begin
      if (end_a.u_llr.u_remote.restart_d && !end_a.u_llr.u_remote.restart_q && end_b.u_llr.normal_o) normal_restarts++;
      if (end_a.u_llctl.u_build.step_finish && !end_a.owed_zero) owed_finishes++;
      if (end_a.u_llr.u_remote.restart_d && !end_a.u_llr.u_remote.restart_q) held_restarts++;
      if (end_b.u_llr.u_remote.restart_d && !end_b.u_llr.u_remote.restart_q) held_restarts++;
      if (end_a.u_llctl.u_build.step_finish) finish_beats[end_a.u_llctl.u_build.next_beat_q]++;
      if (end_b.u_llctl.u_build.step_finish) finish_beats[end_b.u_llctl.u_build.next_beat_q]++;
      if (end_a.u_llctl.u_build.beat_load && end_a.u_llctl.u_build.beat_last &&
          end_a.u_llctl.u_build.beat_source == SRC_PROTOCOL && !end_a.u_llctl.u_build.beat_retryable &&
          end_a.u_llctl.u_build.returns_due) begin
        idle_with_returns++;
        if (idle_with_returns == 1)
          $display("tb_llctl256: a sends Retry.Idle with %0d acknowledgments owed, %0d free, credits %0d",
                   end_a.u_llctl.ack_count_q, end_a.llr_free, end_a.ret_pending);
      end
      if (end_a.u_llctl.u_build.trailer_send && !end_a.u_llctl.u_build.flit_content) begin
        return_only++;
        if (end_a.llr_free < 4) reserve_returns++;
      end
      if (end_b.u_llctl.u_build.trailer_send && !end_b.u_llctl.u_build.flit_content &&
          end_b.u_llctl.ack_count_q > SeqCountWidth'(end_b.u_llr.u_local.eseq_q)) begin
        wrap_acks++;
      end
    end
  end

  // Reset the link layer of end a around its first INIT.Param, which LL_Init_Stall holds back
  // until then. With init_ll_reset the LL_Reset comes in the cycle of the last beat of the flit
  // that carries the INIT.Param, and the PHY falls once end b has taken it. With early_ll_reset
  // it comes at the first beat of a flit, so that the clear waits for the flit, and order puts
  // the fall of the PHY in the cycle of end a's replay buffer clear (same), in the next cycle
  // (after), or in the cycle after the retrain request with a second LL_Reset while the PHY is
  // down (twice). The sideband is played by the testbench: a rise of either end's fresh flag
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
  int unsigned reset_cycle = 0;
  int unsigned clear_cycle = 0;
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
          if (clear_cycle == 0) clear_cycle = cycle;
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
      $display("tb_llctl256: a holds the INIT.Param of b at cycle %0d, its own stalled", cycle);
      repeat (StallCycles) @(posedge clk);
      #0.1;
      if (scenario == "init_ll_reset") begin
        csr.ll_init_stall = 1'b0;
        #0.05;
        while (!end_a.u_llctl.beat_init_send) begin
          @(posedge clk);
          #0.1;
        end
        csr.ll_reset = 1'b1;
        in_restart = 1'b1;
        $display("tb_llctl256: LL_Reset on end a in the last beat of its INIT.Param, cycle %0d",
                 cycle);
        for (int wait_cycles = 0; wait_cycles < 4 * WireCycles && end_b.status.wrap_rcvd == '0;
             wait_cycles++) begin
          @(posedge clk);
        end
        $display("tb_llctl256: b %s the INIT.Param of a at cycle %0d",
                 end_b.status.wrap_rcvd != '0 ? "took" : "did not take", cycle);
        @(posedge clk);
        #0.1;
      end else begin
        // Reset at the first beat of a flit, so that the clear waits for its last beat
        while (!(end_a.u_llctl.u_build.beat_load && end_a.u_llctl.u_build.beat_first)) begin
          @(posedge clk);
          #0.1;
        end
        csr.ll_reset = 1'b1;
        in_restart = 1'b1;
        reset_cycle = cycle;
        $display("tb_llctl256: LL_Reset on end a before its INIT.Param, cycle %0d, order %s",
                 cycle, order);
        if (order == "same") begin
          do begin
            @(posedge clk);
            #0.1;
          end while (!end_a.u_llctl.llr_clear_o);
        end else if (order == "after") begin
          @(posedge clk);
          #0.1;
        end else begin
          do begin
            @(posedge clk);
            #0.1;
          end while (!end_a.u_llctl.phy_retrain_o);
          @(posedge clk);
          #0.1;
        end
      end
      phy_up = 1'b0;
      data_on = 1'b0;
      $display("tb_llctl256: PHY down at cycle %0d", cycle);
      repeat (10) @(posedge clk);
      #0.1 csr.ll_reset = 1'b0;

      // Reset end a again while the lanes train
      if (order == "twice" && scenario == "early_ll_reset") begin
        repeat (40) @(posedge clk);
        #0.1 csr.ll_reset = 1'b1;
        $display("tb_llctl256: second LL_Reset on end a at cycle %0d", cycle);
        repeat (10) @(posedge clk);
        #0.1 csr.ll_reset = 1'b0;
        repeat (40) @(posedge clk);
      end else begin
        repeat (90) @(posedge clk);
      end

      // Pass the rises of the fresh flags over the sideband
      if (fresh_rose[0]) begin
        far_fresh[1] = 1'b1;
        $display("tb_llctl256: b hears a fresh link layer at a, cycle %0d", cycle);
      end
      repeat (50) @(posedge clk);
      if (fresh_rose[1]) begin
        far_fresh[0] = 1'b1;
        $display("tb_llctl256: a hears a fresh link layer at b, cycle %0d", cycle);
      end
      repeat (50) @(posedge clk);
      #0.2 phy_up = 1'b1;
      data_on = 1'b1;
      far_fresh = 2'b00;
      fresh_high_at_up = end_a.ll_fresh;
      in_restart = 1'b0;
      $display("tb_llctl256: PHY up at cycle %0d", cycle);

      if (scenario == "early_ll_reset") begin
        repeat (ReleaseCycles) @(posedge clk);
        #0.1 csr.ll_init_stall = 1'b0;
        $display("tb_llctl256: INIT.Param of a released at cycle %0d", cycle);
      end
      for (int wait_cycles = 0; wait_cycles < ComeBackCycles && !came_back; wait_cycles++) begin
        @(posedge clk);
        came_back = end_a.u_llctl.ll_active_o && end_b.u_llctl.ll_active_o;
      end
      if (!came_back) begin
        int unsigned failures;
        failures = 1;
        $error("tb_llctl256: link not back %0d cycles after the PHY came up", ComeBackCycles);
        check_restart_results(failures);
        $error("tb_llctl256: %0d failures", failures);
        $finish;
      end
    end
  end

  // Check how the link layer came back from the reset around INIT.Param
  task automatic check_restart_results(ref int unsigned failures);
    $display("tb_llctl256: clears of a before the fall %0d, at the fall %0d, while down %0d",
             clears_before_fall, clears_at_fall, clears_while_down);
    $display("tb_llctl256: fresh flag of a at 0 for %0d cycles, %0d at PHY up", fresh_low_cycles,
             fresh_high_at_up);
    $display("tb_llctl256: Retry.Req a %0d b %0d, far resets a %0d b %0d, sessions a %0d b %0d",
             end_a.retry_reqs, end_b.retry_reqs, end_a.far_resets, end_b.far_resets,
             end_a.sessions, end_b.sessions);
    if (scenario == "init_ll_reset") begin
      if (fresh_low_cycles == 0 || !fresh_high_at_up) begin
        failures++;
        $error("tb_llctl256: the fresh flag of a did not fall and rise around LL_Reset");
      end
      if (end_b.far_resets != 1 || end_a.sessions != 1 || end_b.sessions != 2) begin
        failures++;
        $error("tb_llctl256: expected b to restart once, with one session at a and two at b");
      end
    end else begin
      $display("tb_llctl256: first clear of a %0d cycles after LL_Reset", clear_cycle - reset_cycle);
      if (clear_cycle < reset_cycle + 2) begin
        failures++;
        $error("tb_llctl256: the clear of a did not wait for an open flit");
      end
      if ((order == "same" && clears_at_fall == 0) ||
          (order == "after" && (clears_while_down == 0 || clears_before_fall + clears_at_fall != 0)) ||
          (order == "twice" && clears_while_down == 0)) begin
        failures++;
        $error("tb_llctl256: the clear of a did not meet the fall of the PHY in order %s", order);
      end
      if (end_a.retry_reqs == 0) begin
        failures++;
        $error("tb_llctl256: a sent no Retry.Req after the retrain");
      end
      if (end_a.far_resets != 0 || end_b.far_resets != 0 || end_a.sessions != 1 ||
          end_b.sessions != 1) begin
        failures++;
        $error("tb_llctl256: expected b to keep its session and one session at each end");
      end
    end
  endtask

  // Stop the stream at a given beat position of end a, then retrain
  int unsigned retrains = 0;
  int unsigned owed_stops = 0;
  task automatic retrain_at(int unsigned position, tx_source_e source, bit owed = 1'b0);
    wait (end_a.u_llctl.u_build.flit_open_q && end_a.u_llctl.u_build.flit_source_q == source &&
          (source != SRC_PROTOCOL || end_a.u_llctl.u_build.flit_content_q));
    @(posedge clk);
    #0.1;
    while (!(take[0][2] && take_beat[0] == BeatIndexWidth'(position) &&
             (!owed || end_a.tx_owed.size() > SlotsPerBeat))) begin
      @(posedge clk);
      #0.1;
    end
    stop_take = 1'b1;
    @(posedge clk);
    #0.2 phy_up = 1'b0;
    data_on = 1'b0;
    retrains++;
    $display("tb_llctl256: stream stopped after beat %0d at cycle %0d", position, cycle);
    repeat (RetrainCycles) @(posedge clk);
    #0.2 stop_take = 1'b0;
    phy_up = 1'b1;
    data_on = 1'b1;
  endtask

  initial begin
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "basic";
    wait (rst_n && end_a.u_llctl.ll_active_o && end_b.u_llctl.ll_active_o);
    if (scenario == "stop_beat") begin
      for (int unsigned position = 0; position < Beats; position++) begin
        repeat (300 + 97 * position) @(posedge clk);
        retrain_at(position, SRC_PROTOCOL);
        wait (end_a.u_llctl.ll_active_o && end_a.u_llr.normal_o && end_b.u_llr.normal_o);
      end
    end
    // Stop the stream with more chunks owed than the stopped beat holds, so that the finished
    // beats must carry them, and retry until a finished beat did
    if (scenario == "stop_owed") begin
      for (int unsigned position = 0; position < Beats - 1; position++) begin
        int unsigned finishes_before;
        finishes_before = owed_finishes;
        for (int tries = 0; tries < 20 && owed_finishes == finishes_before; tries++) begin
          repeat (300 + 97 * position) @(posedge clk);
          retrain_at(position, SRC_PROTOCOL, 1'b1);
          wait (end_a.u_llctl.ll_active_o && end_a.u_llr.normal_o && end_b.u_llr.normal_o);
        end
        if (owed_finishes != finishes_before) owed_stops++;
      end
    end

    // Retrain in the middle of a replayed flit, early in the replay, so that the Retry.Req after
    // the retrain meets the rest of the replay
    if (scenario == "replay_retrain") begin
      wait (end_a.u_llr.u_remote.replaying_q && end_a.u_llctl.u_build.flit_source_q == SRC_REPLAY);
      repeat (8) @(posedge clk);
      retrain_at(1, SRC_REPLAY);
    end

    // Fill end a's replay buffer, then let end b send so that end a owes acknowledgments
    if (scenario == "fr4") begin
      repeat (200) @(posedge clk);
      hold_until[0] = cycle + HoldCycles;
      $display("tb_llctl256: direction a to b held until cycle %0d", hold_until[0]);
      wait (end_a.llr_free <= 4);
      $display("tb_llctl256: a has %0d free entries at cycle %0d, b starts sending", end_a.llr_free,
               cycle);
      for (int c = 0; c < NumClasses; c++) end_b.send_limit[c] = end_a.send_limit[c];
    end

    // Fill end a's replay buffer while its flits are held on the wire, let end b send so that
    // end a owes acknowledgments, and start encryption at end a. Its gap of IDE.Idle flits runs
    // out of room, and end a must acknowledge inside the gap.
    if (scenario == "ide_gap") begin
      repeat (200) @(posedge clk);
      hold_until[0] = cycle + HoldCycles;
      $display("tb_llctl256: direction a to b held until cycle %0d", hold_until[0]);
      wait (end_a.llr_free <= GapStartFree);
      $display("tb_llctl256: a has %0d free entries at cycle %0d, b sends and a starts",
               end_a.llr_free, cycle);
      for (int c = 0; c < NumClasses; c++) end_b.send_limit[c] = end_a.send_limit[c];
      end_a.u_ide.start_now = 1'b1;
    end
  end

  // Run
  initial begin
    int unsigned msgs;
    int unsigned wait_cycles;
    int unsigned failures;
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "basic";
    if (!$value$plusargs("msgs=%d", msgs)) msgs = 400;
    if (!$value$plusargs("x8=%d", x8)) x8 = 1'b0;
    if (!$value$plusargs("error_every=%d", error_every)) error_every = 0;
    $display("tb_llctl256: scenario %s, %0d messages per class, replay buffer %0d rows, %s",
             scenario, msgs, LlrbDepth, x8 ? "x8" : "x16");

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
    take = '0;
    take_beat = '0;
    rx_valid = '0;
    rx_flit = '0;
    chan_valid = '0;
    chan_index = '0;
    chan_data = '0;
    data_on = 1'b0;
    stop_take = 1'b0;
    for (int e = 0; e < 2; e++) begin
      take_count[e] = 0;
      half[e] = 0;
      last_due[e] = 0;
      hold_until[e] = 0;
      flits_sent[e] = 0;
      retryable[e] = 0;
      inits_sent[e] = 0;
      reqs_sent[e] = 0;
      acks_sent[e] = 0;
      tx_held[e] = '0;
    end
    for (int m = 0; m < Beats; m++) finish_beats[m] = 0;
    for (int c = 0; c < NumClasses; c++) begin
      bit cache_off;
      cache_off = !CacheEnB && index_is_cache(c);
      end_a.send_limit[c] = (c == CiCacheRsp || cache_off) ? 0 : msgs;
      end_b.send_limit[c] = (scenario inside {"wrap_ack", "fr4", "late_req_replay", "ide_gap"}) ? 0 :
                                                                               end_a.send_limit[c];
      end_a.sent[c] = 0;
      end_b.sent[c] = 0;
      end_a.received[c] = 0;
      end_b.received[c] = 0;
      end_a.held[c] = 0;
      end_b.held[c] = 0;
    end

    end_a.u_ide.enable = scenario inside {"ide_tx", "ide_gap"};
    end_a.u_ide.manual = scenario == "ide_gap";

    // Free receive entries slowly, so that credit returns build up while the far end holds
    if (scenario == "fr4") end_a.free_percent = 2;

    // Acknowledge by the threshold alone, so that it fires as the sequence wraps
    if (scenario == "wrap_ack") csr_b.flush_timer = '1;

    rst_n = 1'b0;
    phy_up = 1'b0;
    drained = 2'b11;
    far_fresh = 2'b00;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (5) @(negedge clk);
    @(posedge clk);
    #0.2 phy_up = 1'b1;
    data_on = 1'b1;
    $display("tb_llctl256: link up at cycle %0d", cycle);

    wait (end_a.u_llctl.ll_active_o && end_b.u_llctl.ll_active_o);
    $display("tb_llctl256: both ends active at cycle %0d", cycle);

    wait_cycles = 0;
    while (!(end_a.done() && end_b.done() && all_received() &&
             (scenario != "stop_beat" || retrains == Beats) &&
             (scenario != "stop_owed" || owed_stops == Beats - 1)) && wait_cycles < WatchdogCycles) begin
      @(negedge clk);
      wait_cycles++;
      if (wait_cycles % 5000 == 0) begin
        $display("tb_llctl256: cycle %0d, a sent %0d received %0d, b sent %0d received %0d",
                 cycle, total(end_a.sent), total(end_a.received), total(end_b.sent),
                 total(end_b.received));
      end
    end
    if (wait_cycles >= WatchdogCycles)
      $fatal(1, "tb_llctl256: watchdog after %0d cycles", WatchdogCycles);
    $display("tb_llctl256: traffic complete at cycle %0d, settling", cycle);
    end_a.u_ide.quiesce = 1'b1;
    repeat (SettleCycles) @(negedge clk);
    failures = 0;
    check_results(failures);
    if (failures == 0) $display("TEST PASSED");
    else $error("tb_llctl256: %0d failures", failures);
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

  task automatic check_results(ref int unsigned failures);
    $display("tb_llctl256: a sent %0d flits (%0d retryable), b sent %0d (%0d retryable)",
             flits_sent[0], retryable[0], flits_sent[1], retryable[1]);
    $display("tb_llctl256: a received %0d protocol flits, b received %0d",
             end_a.protocol_flits, end_b.protocol_flits);
    $display("tb_llctl256: Retry.Req a %0d b %0d, timeouts a %0d b %0d, %0d flits corrupted",
             end_a.retry_reqs, end_b.retry_reqs, end_a.retry_timeouts, end_b.retry_timeouts,
             corrupted);
    $display("tb_llctl256: a wrapped %0d times, finished beats %0d %0d %0d %0d", end_a.wraps,
             finish_beats[0], finish_beats[1], finish_beats[2], finish_beats[3]);
    $display("tb_llctl256: a sent %0d flits of returns only, %0d from the reserve, %0d Retry.Idle with returns owed",
             return_only, reserve_returns, idle_with_returns);
    $display("tb_llctl256: %0d Retry.Req held until the replayed flit was out, %0d with b normal",
             held_restarts, normal_restarts);
    $display("tb_llctl256: %0d stops, %0d finished beats with chunks owed", retrains, owed_finishes);
    failures += end_a.errors + end_b.errors + end_a.uncorr_seen + end_b.uncorr_seen + seal_errors;
    if (scenario inside {"init_ll_reset", "early_ll_reset"}) check_restart_results(failures);
    if (scenario == "ide_gap") begin
      failures += end_a.u_ide.gap_failures();
    end else if (end_a.u_ide.enable) begin
      $display(
        "tb_llctl256: %0d starts, %0d protected flits, %0d decrypted on the wire, %0d IDE.MAC, closes by length %0d, idle %0d, start %0d",
        end_a.u_ide.starts, end_a.u_ide.protected_flits, decrypted, end_a.u_ide.macs,
        end_a.u_ide.length_closes, end_a.u_ide.idle_closes, end_a.u_ide.start_closes);
      failures += end_a.u_ide.errors;
      if (end_a.u_ide.starts < 2 || end_a.u_ide.macs == 0 || end_a.u_ide.length_closes == 0 ||
          end_a.u_ide.idle_closes == 0 || end_a.u_ide.start_closes == 0 ||
          decrypted < end_a.u_ide.protected_flits) begin
        failures++;
        $error("tb_llctl256: expected two starts, closes by length, idle and start, every flit decrypted");
      end
    end
    if (!end_a.u_llctl.ll_active_o || !end_b.u_llctl.ll_active_o) begin
      failures++;
      $error("tb_llctl256: link not active at the end");
    end
    if (end_a.u_llr.unacked_q > 1 || end_b.u_llr.unacked_q > 1) begin
      failures++;
      $error("tb_llctl256: acknowledgments not flushed (%0d, %0d)", end_a.u_llr.unacked_q,
             end_b.u_llr.unacked_q);
    end
    if (!(scenario inside {"stop_beat", "stop_owed", "lost_req", "replay_retrain"}) &&
        (end_a.retry_reqs_rcvd != end_b.retry_reqs || end_b.retry_reqs_rcvd != end_a.retry_reqs)) begin
      failures++;
      $error("tb_llctl256: Retry.Req received %0d and %0d, sent by the far end %0d and %0d",
             end_a.retry_reqs_rcvd, end_b.retry_reqs_rcvd, end_b.retry_reqs, end_a.retry_reqs);
    end
    if ((scenario inside {"crc", "init_corrupt", "lost_req", "ack_crc", "wrap_ack", "replay_retrain",
                          "late_req_replay"}) &&
        (end_b.retry_reqs == 0 || corrupted == 0)) begin
      failures++;
      $error("tb_llctl256: no retry seen");
    end
    if (scenario inside {"basic", "fr4", "omitted_class"} && (corrupted != 0 ||
        end_a.retry_reqs != 0 || end_b.retry_reqs != 0)) begin
      failures++;
      $error("tb_llctl256: unexpected retry");
    end
    if (scenario inside {"lost_req", "ack_crc"} && (end_b.retry_timeouts == 0 || end_b.retry_reqs < 2)) begin
      failures++;
      $error("tb_llctl256: expected a timeout and a second Retry.Req");
    end
    if (scenario == "init_corrupt" && end_a.u_llr.u_remote.echo_q != '0) begin
      failures++;
      $error("tb_llctl256: expected the replay from sequence number 0");
    end
    if (scenario == "wrap_ack" && (end_a.wraps < 2 || wrap_acks == 0)) begin
      failures++;
      $error("tb_llctl256: expected sequence wraps and an acknowledgment across one");
    end
    if (scenario == "stop_beat") begin
      if (retrains != Beats) begin
        failures++;
        $error("tb_llctl256: expected %0d stops", Beats);
      end
      for (int m = 1; m < Beats; m++) begin
        if (finish_beats[m] == 0) begin
          failures++;
          $error("tb_llctl256: beat %0d never finished without a take", m);
        end
      end
    end
    if (scenario == "late_req_replay" && (end_b.retry_timeouts == 0 || normal_restarts == 0)) begin
      failures++;
      $error("tb_llctl256: expected a second Retry.Req in a replayed flit that b accepts");
    end
    if (scenario == "stop_owed" && owed_stops != Beats - 1) begin
      failures++;
      $error("tb_llctl256: %0d of %0d stop positions finished beats with chunks owed", owed_stops,
             Beats - 1);
    end
    if (scenario == "replay_retrain" && held_restarts == 0) begin
      failures++;
      $error("tb_llctl256: expected a Retry.Req in the middle of a replayed flit");
    end
    if (scenario == "fr4" && (reserve_returns == 0 || idle_with_returns == 0)) begin
      failures++;
      $error("tb_llctl256: expected returns from the reserve and Retry.Idle with returns owed");
    end
    if (end_a.status.wrap_rcvd != SeqWidth'(Flit256Wrap) || end_b.status.wrap_rcvd != SeqWidth'(Flit256Wrap)) begin
      failures++;
      $error("tb_llctl256: wrap values %0d and %0d received, expected %0d", end_a.status.wrap_rcvd,
             end_b.status.wrap_rcvd, Flit256Wrap);
    end
    if (scenario == "omitted_class") begin
      $display("tb_llctl256: a granted %0d Cache Req credits, which b dropped",
               end_a.u_credit.rx_credits_i[CiCacheReq]);
      for (int c = 0; c < NumClasses; c++) begin
        if (index_is_cache(c) && end_b.u_credit.tx_count_o[c] != '0) begin
          failures++;
          $error("tb_llctl256: end b counts credits of omitted class %0d", c);
        end
      end
    end
  endtask

endmodule
