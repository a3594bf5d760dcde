// One link end for the training testbench

module tb_train_end
  import jy_pkg::*;
  import jy_reg_pkg::*;
#(
    parameter int unsigned SpareLanes = 2,
    parameter string Name = "end",
    parameter bit Flit256Cap = 1'b1,
    localparam int unsigned PhyLanes = Lanes + SpareLanes
) (
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    input  logic          [   PhyLanes-1:0][LaneWidth-1:0] lane_data_i,
    input  logic          [   PhyLanes-1:0]                lane_lock_i,
    output logic          [   PhyLanes-1:0][LaneWidth-1:0] lane_data_o,
    input  logic                                           sb_rx_i,
    output logic                                           sb_tx_o,
    input  logic                                           phy_reinit_req_i,
    input  logic                                           retrain_request_i,
    input  logic                                           ll_fresh_i,
    input  logic                                           flit256_en_i,
    input  logic          [MaxPhyLanes-1:0]                lane_disable_i,
    output logic                                           phy_up_o,
    output logic                                           far_fresh_o,
    output logic                                           flit256_o,
    output phy_status_t                                    phy_status_o,
    output corr_events_t                                   corr_events_o,
    output uncorr_event_t                                  uncorr_event_o
);

  logic flit_valid;
  logic [FlitWidth-1:0] flit;
  logic [2:0] take;
  tx_pattern_e pattern;
  logic width_x8;
  logic [PhyLanes-1:0][LaneIdWidth-1:0] lane_select;
  logic align_enable;
  logic [Lanes-1:0][LaneIdWidth-1:0] lane_map;
  logic deskew_start;
  logic [PhyLanes-1:0] lane_aligned;
  logic [PhyLanes-1:0][LaneIdWidth-1:0] lane_id;
  logic deskew_done;
  logic deskew_fail;
  logic sod;
  logic rx_flit_valid;
  logic [FlitWidth-1:0] rx_flit;
  logic [BeatIndexWidth-1:0] take_beat;
  logic [BeatIndexWidth-1:0] rx_beat;

  // Link layer stand-in and its counters, read by the testbench top
  longint cycle = 0;
  int unsigned tx_seq = 0;
  longint sent_cycle[int unsigned];
  bit skip_some = 1'b0;
  bit tolerate = 1'b0;
  longint rx_garbled = 0;
  longint rx_flits = 0;
  longint rx_fillers = 0;
  longint rx_lost = 0;
  int unsigned rx_last_seq = 0;
  bit rx_any = 1'b0;
  bit down_since_last = 1'b0;
  int unsigned errors = 0;
  logic [1:0] take_history = '0;
  int unsigned take_window = 0;
  int unsigned take_count = 0;

  // 256-byte flits: a numbered beat per take, whole flits skipped, and the beat index of each
  logic [BeatIndexWidth-1:0] next_take_beat = '0;
  logic [Flit256Width-1:0] filler_flit;
  logic rx_filler;
  bit skip_flit = 1'b0;
  int unsigned sent_index[int unsigned];
  int unsigned data_cycles = 0;
  longint rx_beats = 0;

  jy_lphy_tx #(
      .SpareLanes(SpareLanes)
  ) u_tx (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .flit256_i    (flit256_o),
      .flit_valid_i (flit_valid),
      .flit_i       (flit),
      .take_o       (take),
      .take_beat_o  (take_beat),
      .pattern_i    (pattern),
      .width_x8_i   (width_x8),
      .lane_select_i(lane_select),
      .lane_data_o  (lane_data_o)
  );

  jy_lphy_rx #(
      .SpareLanes(SpareLanes)
  ) u_rx (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .flit256_i     (flit256_o),
      .lane_data_i   (lane_data_i),
      .lane_lock_i   (lane_lock_i),
      .align_enable_i(align_enable),
      .lane_map_i    (lane_map),
      .width_x8_i    (width_x8),
      .deskew_start_i(deskew_start),
      .lane_aligned_o(lane_aligned),
      .lane_id_o     (lane_id),
      .deskew_done_o (deskew_done),
      .deskew_fail_o (deskew_fail),
      .sod_o         (sod),
      .flit_valid_o  (rx_flit_valid),
      .flit_o        (rx_flit),
      .beat_o        (rx_beat)
  );

  jy_train #(
      .SpareLanes(SpareLanes),
      .Flit256Cap(Flit256Cap)
  ) u_train (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .sb_rx_i          (sb_rx_i),
      .sb_tx_o          (sb_tx_o),
      .lane_lock_i      (lane_lock_i),
      .lane_aligned_i   (lane_aligned),
      .lane_id_i        (lane_id),
      .deskew_done_i    (deskew_done),
      .deskew_fail_i    (deskew_fail),
      .sod_i            (sod),
      .align_enable_o   (align_enable),
      .rx_lane_map_o    (lane_map),
      .deskew_start_o   (deskew_start),
      .width_x8_o       (width_x8),
      .tx_pattern_o     (pattern),
      .tx_lane_select_o (lane_select),
      .phy_reinit_req_i (phy_reinit_req_i),
      .ll_fresh_i       (ll_fresh_i),
      .far_fresh_o      (far_fresh_o),
      .flit256_en_i     (flit256_en_i),
      .flit256_o        (flit256_o),
      .phy_up_o         (phy_up_o),
      .retrain_request_i(retrain_request_i),
      .lane_disable_i   (lane_disable_i),
      .phy_status_o     (phy_status_o),
      .corr_events_o    (corr_events_o),
      .uncorr_event_o   (uncorr_event_o)
  );

  // Numbered flit whose every bit follows from its number
  function automatic logic [FlitWidth-1:0] make_flit(int unsigned seq);
    logic [FlitWidth-1:0] value;
    value[31:0] = seq;
    for (int i = 0; i < 15; i++) value[32+32*i+:32] = (seq * 32'h9E37_79B1) ^ (i * 32'h0100_0193);
    value[FlitWidth-1-:16] = seq[15:0] ^ 16'hA5A5;
    return value;
  endfunction

  // Beat of a 256-byte flit, the numbered flit cut to the beat width
  function automatic logic [FlitWidth-1:0] make_beat(int unsigned seq);
    logic [FlitWidth-1:0] value;
    value = make_flit(seq);
    value[FlitWidth-1:BeatWidth] = '0;
    return value;
  endfunction

  // Retry.Idle as the link layer specification lays it out
  function automatic logic [FlitWidth-1:0] retry_idle();
    logic [PayloadWidth-1:0] payload;
    logic [15:0] crc;
    payload = '0;
    payload[0] = 1'b1;
    payload[7:4] = 4'd1;
    payload[127:112] = 16'hC35A;
    crc = 16'hFFFF;
    for (int i = PayloadWidth - 1; i >= 0; i--) begin
      logic feedback;
      feedback = crc[15] ^ payload[i];
      crc = {crc[14:0], 1'b0} ^ (feedback ? 16'h8BB7 : 16'h0);
    end
    return {crc ^ 16'h5AC3, payload};
  endfunction

  always @(posedge clk_i) cycle++;

  initial filler_flit = jy_fec_pkg::retry_idle_flit256();

  // Filler of the mode in use, the beat of its index with 256-byte flits
  assign rx_filler = flit256_o ? (rx_flit == FlitWidth'(filler_flit[BeatWidth*rx_beat+:BeatWidth])) :
      (rx_flit == retry_idle());

  // Offer a flit on every take, now and then leaving one out
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flit_valid <= 1'b0;
      flit <= '0;
    end else begin
      if (flit_valid && take[0]) sent_cycle[flit[31:0]] = cycle;
      next_take_beat <= take_beat;
      if (flit256_o) begin
        if (take[1] && next_take_beat == '0) skip_flit = skip_some && $urandom_range(24) == 0;
        if (take[1] && !skip_flit) begin
          flit_valid <= 1'b1;
          flit <= make_beat(tx_seq);
          sent_index[tx_seq] = next_take_beat;
          tx_seq++;
        end else begin
          flit_valid <= 1'b0;
        end
      end else if (take[1] && !(skip_some && $urandom_range(99) == 0)) begin
        flit_valid <= 1'b1;
        flit <= make_flit(tx_seq);
        tx_seq++;
      end else begin
        flit_valid <= 1'b0;
      end
    end
  end

  // Check the take lookahead and the gearbox rate
  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (take[1] !== take_history[1] || take[0] !== take_history[0]) begin
        errors++;
        $error("%s: take lookahead broken", Name);
      end
      take_history <= {take[2], take[1]};
      if (pattern == TP_DATA && take[2]) take_count++;

      // With 256-byte flits x16 takes in every data cycle and x8 in every other one
      if (flit256_o && pattern == TP_DATA) begin
        if (take[2] !== (!width_x8 || data_cycles % 2 == 0)) begin
          errors++;
          $error("%s: take %b in data cycle %0d at x%0d", Name, take[2], data_cycles,
                 width_x8 ? 8 : 16);
        end
        data_cycles++;
        take_window = 0;
        take_count = 0;
      end else if (pattern == TP_DATA) begin
        take_window++;
        if (take_window == 33) begin
          if (take_count != (width_x8 ? 16 : 32)) begin
            errors++;
            $error("%s: %0d takes in 33 cycles", Name, take_count);
          end
          take_window = 0;
          take_count  = 0;
        end
      end else begin
        take_window = 0;
        take_count  = 0;
        data_cycles = 0;
      end
    end else begin
      take_history <= '0;
    end
  end

  // Check received flits: in order, intact, gaps only across a retrain
  always @(posedge clk_i) begin
    if (rst_ni && !phy_up_o) down_since_last = 1'b1;
    if (rst_ni && rx_flit_valid) begin
      if (rx_filler) begin
        rx_fillers++;
      end else if (rx_flit != (flit256_o ? make_beat(rx_flit[31:0]) : make_flit(rx_flit[31:0]))) begin
        rx_garbled++;
        if (!tolerate) begin
          errors++;
          $error("%s: corrupted flit %0d", Name, rx_flit[31:0]);
        end
      end else begin
        if (rx_any && rx_flit[31:0] <= rx_last_seq) begin
          errors++;
          $error("%s: flit %0d after %0d", Name, rx_flit[31:0], rx_last_seq);
        end else if (rx_any && rx_flit[31:0] != rx_last_seq + 1) begin
          if (!down_since_last) begin
            errors++;
            $error("%s: flits %0d to %0d lost without a retrain", Name, rx_last_seq + 1,
                   rx_flit[31:0] - 1);
          end
          rx_lost += longint'(rx_flit[31:0] - rx_last_seq - 1);
        end
        if (flit256_o) rx_beats++;
        rx_any = 1'b1;
        rx_last_seq = rx_flit[31:0];
        down_since_last = 1'b0;
        rx_flits++;
      end
    end
  end

endmodule
