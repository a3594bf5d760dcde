// Receive FEC proof harness

module jy_fec_rx_formal
  import jy_pkg::*;
(
  input logic                      clk_i,
  input logic                      rst_ni,
  input logic                      clear_i,
  input logic                      beat_valid_i,
  input logic [BeatIndexWidth-1:0] beat_i,
  input logic [     BeatWidth-1:0] data_i,
  input logic                      ks_en_i,
  input logic [  Flit256Width-1:0] ks_i
);

  logic                            out_valid;
  logic       [BeatIndexWidth-1:0] out_beat;
  logic                            out_last;
  logic       [     BeatWidth-1:0] out_data;
  logic       [     SlotWidth-1:0] out_trailer;
  logic                            out_retry;
  logic                            out_slots_zero;
  logic [Flit256Slots*SlotWidth-1:0] out_slots;
  logic                            bad;
  fec_event_t                      fec_event;
  logic                            corrected;
  logic                            first_q = 1'b1;

  // Start in reset
  always_ff @(posedge clk_i) first_q <= 1'b0;
  always_comb if (first_q) assume (!rst_ni);

  jy_fec_rx u_dut (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .clear_i         (clear_i),
    .beat_valid_i    (beat_valid_i),
    .beat_i          (beat_i),
    .data_i          (data_i),
    .ks_en_i         (ks_en_i),
    .ks_i            (ks_i),
    .out_valid_o     (out_valid),
    .out_beat_o      (out_beat),
    .out_last_o      (out_last),
    .out_data_o      (out_data),
    .out_trailer_o   (out_trailer),
    .out_retry_o     (out_retry),
    .out_slots_zero_o(out_slots_zero),
    .out_slots_o     (out_slots),
    .out_cipher_o    (),
    .bad_o           (bad),
    .fec_event_o     (fec_event),
    .corrected_o     (corrected)
  );

  jy_fec_rx_props u_props (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .clear_i     (clear_i),
    .beat_valid_i(beat_valid_i),
    .beat_i      (beat_i),
    .out_valid_o (out_valid),
    .out_beat_o  (out_beat),
    .out_last_o  (out_last),
    .bad_o       (bad),
    .fec_event_o (fec_event),
    .corrected_o (corrected)
  );

endmodule
