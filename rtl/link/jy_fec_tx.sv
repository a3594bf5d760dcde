// Transmit FEC

module jy_fec_tx
  import jy_pkg::*;
(
  input  logic                      clk_i,
  input  logic                      rst_ni,
  input  logic                      clear_i,
  input  logic                      beat_valid_i,
  input  logic [BeatIndexWidth-1:0] beat_i,
  input  logic                      retry_i,
  input  logic [     BeatWidth-1:0] data_i,
  output logic [     BeatWidth-1:0] data_o
);

  localparam int unsigned BeatBytes = BeatWidth / 8;
  localparam int unsigned BeatSymbols = BeatBytes / FecCodewords;
  localparam int unsigned LastSymbols = BeatSymbols - 2;
  localparam int unsigned CrcLow = (Crc64Bytes % BeatBytes) * 8;
  localparam int unsigned CheckLow = CrcLow + Crc64Width;
  localparam logic [BeatIndexWidth-1:0] LastBeat = BeatIndexWidth'(BeatsPerFlit256 - 1);

  typedef logic [1:0][7:0] remainder_t;
  typedef logic [BeatSymbols-1:0][7:0] beat_symbols_t;
  typedef logic [LastSymbols-1:0][7:0] last_symbols_t;

  logic       [  Crc64Width-1:0] crc_q;
  remainder_t [FecCodewords-1:0] remainder_q;
  logic                          first_beat;
  logic       [  Crc64Width-1:0] crc_in;
  remainder_t [FecCodewords-1:0] remainder_in;
  logic       [  Crc64Width-1:0] crc_beat;
  logic       [  Crc64Width-1:0] crc_plain;
  logic       [  Crc64Width-1:0] crc_sent;
  logic       [      CrcLow-1:0] last_head;
  logic       [    CheckLow-1:0] last_sealed;
  remainder_t [FecCodewords-1:0] remainder_beat;
  remainder_t [FecCodewords-1:0] check;

  // Start every flit from the initial state
  assign first_beat = (beat_i == '0);
  assign crc_in = first_beat ? Crc64Init : crc_q;
  assign remainder_in = first_beat ? '0 : remainder_q;

  // Step the CRC over a whole beat, and over the last beat's bytes ahead of the CRC
  jy_fec_crc64 #(
    .DataWidth(BeatWidth)
  ) u_crc_beat (
    .crc_i (crc_in),
    .data_i(data_i),
    .crc_o (crc_beat)
  );

  assign last_head = data_i[CrcLow-1:0];

  jy_fec_crc64 #(
    .DataWidth(CrcLow)
  ) u_crc_last (
    .crc_i (crc_in),
    .data_i(last_head),
    .crc_o (crc_plain)
  );

  assign crc_sent = crc_plain ^ (retry_i ? RetryCrc64Mark : '0);
  assign last_sealed = {crc_sent, last_head};

  // Step each codeword's remainder, the last beat with the CRC just formed
  for (genvar c = 0; c < FecCodewords; c++) begin : g_codeword
    beat_symbols_t beat_symbols;
    last_symbols_t last_symbols;

    always_comb begin
      for (int j = 0; j < BeatSymbols; j++) beat_symbols[j] = data_i[32*j+8*c+:8];
      for (int j = 0; j < LastSymbols; j++) last_symbols[j] = last_sealed[32*j+8*c+:8];
    end

    jy_fec_rem #(
      .Symbols(BeatSymbols)
    ) u_rem_beat (
      .rem_i    (remainder_in[c]),
      .symbols_i(beat_symbols),
      .rem_o    (remainder_beat[c])
    );

    jy_fec_rem #(
      .Symbols(LastSymbols)
    ) u_rem_last (
      .rem_i    (remainder_in[c]),
      .symbols_i(last_symbols),
      .rem_o    (check[c])
    );
  end

  // Merge the trailer into the last beat
  always_comb begin
    data_o = data_i;
    if (beat_i == LastBeat) begin
      data_o[CheckLow-1:0] = last_sealed;
      for (int c = 0; c < FecCodewords; c++) begin
        data_o[CheckLow+8*c+:8] = check[c][1];
        data_o[CheckLow+8*(c+FecCodewords)+:8] = check[c][0];
      end
    end
  end

  // Accumulate beat by beat
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crc_q <= Crc64Init;
      remainder_q <= '0;
    end else if (clear_i) begin
      crc_q <= Crc64Init;
      remainder_q <= '0;
    end else if (beat_valid_i) begin
      crc_q <= crc_beat;
      remainder_q <= remainder_beat;
    end
  end

endmodule
