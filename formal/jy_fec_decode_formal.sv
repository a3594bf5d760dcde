// FEC codeword decode proof harness

module jy_fec_decode_formal
  import jy_pkg::*;
(
  input logic                       clk_i,
  input logic [FecSymbols-3:0][7:0] data_i,
  input logic [           5:0]      position_i,
  input logic [           7:0]      value_i
);

  localparam int unsigned BeatSymbols = FecSymbols / BeatsPerFlit256;
  localparam int unsigned LastSymbols = BeatSymbols - 2;
  localparam int unsigned LastFirst = BeatSymbols * (BeatsPerFlit256 - 1);
  localparam int unsigned Words = 3;

  typedef logic [1:0][7:0] remainder_t;
  typedef logic [FecSymbols-1:0][7:0] codeword_t;

  remainder_t [BeatsPerFlit256-1:0] sent_remainder;
  remainder_t                       check;
  codeword_t                        codeword;
  codeword_t                        error_word;
  codeword_t  [          Words-1:0] word;
  remainder_t [          Words-1:0] residue;
  logic                             error;
  logic                             correctable;
  logic       [                5:0] symbol;
  logic       [                7:0] value;
  codeword_t                        corrected;

  // Encode as the transmitter does, three whole beats and the last one short
  assign sent_remainder[0] = '0;

  for (genvar m = 0; m < BeatsPerFlit256 - 1; m++) begin : g_encode
    jy_fec_rem #(
      .Symbols(BeatSymbols)
    ) u_rem (
      .rem_i    (sent_remainder[m]),
      .symbols_i(data_i[BeatSymbols*m+:BeatSymbols]),
      .rem_o    (sent_remainder[m+1])
    );
  end

  jy_fec_rem #(
    .Symbols(LastSymbols)
  ) u_rem_last (
    .rem_i    (sent_remainder[BeatsPerFlit256-1]),
    .symbols_i(data_i[LastFirst+:LastSymbols]),
    .rem_o    (check)
  );

  assign codeword = {check[0], check[1], data_i};

  // One symbol in error, or none when the value is zero
  always_comb begin
    error_word = '0;
    error_word[position_i] = value_i;
  end

  // Residues of the codeword, the received word and the error alone
  assign word[0] = codeword;
  assign word[1] = codeword ^ error_word;
  assign word[2] = error_word;

  for (genvar k = 0; k < Words; k++) begin : g_word
    remainder_t [BeatsPerFlit256-1:0] remainder;
    remainder_t                       last_remainder;

    assign remainder[0] = '0;

    for (genvar m = 0; m < BeatsPerFlit256 - 1; m++) begin : g_beat
      jy_fec_rem #(
        .Symbols(BeatSymbols)
      ) u_rem (
        .rem_i    (remainder[m]),
        .symbols_i(word[k][BeatSymbols*m+:BeatSymbols]),
        .rem_o    (remainder[m+1])
      );
    end

    jy_fec_rem #(
      .Symbols(LastSymbols)
    ) u_rem_last (
      .rem_i    (remainder[BeatsPerFlit256-1]),
      .symbols_i(word[k][LastFirst+:LastSymbols]),
      .rem_o    (last_remainder)
    );

    assign residue[k] = {
      last_remainder[1] ^ word[k][FecSymbols-2], last_remainder[0] ^ word[k][FecSymbols-1]
    };
  end

  // Decode the received word
  jy_fec_locate u_locate (
    .residue_i    (residue[1]),
    .error_o      (error),
    .correctable_o(correctable),
    .symbol_o     (symbol),
    .value_o      (value)
  );

  always_comb begin
    corrected = word[1];
    if (correctable) corrected[symbol] = word[1][symbol] ^ value;
  end

  jy_fec_decode_props u_props (
    .clk_i          (clk_i),
    .codeword_i     (codeword),
    .position_i     (position_i),
    .value_i        (value_i),
    .residue_i      (residue),
    .error_i        (error),
    .correctable_i  (correctable),
    .symbol_i       (symbol),
    .located_value_i(value),
    .corrected_i    (corrected)
  );

endmodule
