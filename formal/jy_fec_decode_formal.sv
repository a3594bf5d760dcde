// FEC codeword decode proof harness

module jy_fec_decode_formal
  import jy_pkg::*;
#(
  parameter int unsigned FirstPosition = 0,
  parameter int unsigned LastPosition = FecSymbols - 1
) (
  input logic                       clk_i,
  input logic [FecSymbols-3:0][7:0] data_i,
  input logic [              7:0] value_i
);

  localparam int unsigned BeatSymbols = FecSymbols / BeatsPerFlit256;
  localparam int unsigned LastSymbols = BeatSymbols - 2;
  localparam int unsigned LastFirst = BeatSymbols * (BeatsPerFlit256 - 1);

  typedef logic [1:0][7:0] remainder_t;
  typedef logic [FecSymbols-1:0][7:0] codeword_t;

  remainder_t [BeatsPerFlit256-1:0] sent_remainder;
  remainder_t                       check;
  codeword_t                        codeword;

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

  // Decode with one symbol in error at each position in turn, or none when the value is zero
  for (genvar p = FirstPosition; p <= LastPosition; p++) begin : g_position
    codeword_t                        received;
    remainder_t [BeatsPerFlit256-1:0] remainder;
    remainder_t                       last_remainder;
    remainder_t                       residue;
    logic                             error;
    logic                             correctable;
    logic       [                5:0] symbol;
    logic       [                7:0] value;
    codeword_t                        corrected;

    always_comb begin
      received = codeword;
      received[p] = codeword[p] ^ value_i;
    end

    assign remainder[0] = '0;

    for (genvar m = 0; m < BeatsPerFlit256 - 1; m++) begin : g_decode
      jy_fec_rem #(
        .Symbols(BeatSymbols)
      ) u_rem (
        .rem_i    (remainder[m]),
        .symbols_i(received[BeatSymbols*m+:BeatSymbols]),
        .rem_o    (remainder[m+1])
      );
    end

    jy_fec_rem #(
      .Symbols(LastSymbols)
    ) u_rem_last (
      .rem_i    (remainder[BeatsPerFlit256-1]),
      .symbols_i(received[LastFirst+:LastSymbols]),
      .rem_o    (last_remainder)
    );

    assign residue = {last_remainder[1] ^ received[FecSymbols-2],
                      last_remainder[0] ^ received[FecSymbols-1]};

    jy_fec_locate u_locate (
      .residue_i    (residue),
      .error_o      (error),
      .correctable_o(correctable),
      .symbol_o     (symbol),
      .value_o      (value)
    );

    always_comb begin
      corrected = received;
      if (correctable) corrected[symbol] = received[symbol] ^ value;
    end

    jy_fec_decode_props u_props (
      .clk_i        (clk_i),
      .codeword_i   (codeword),
      .value_i      (value_i),
      .error_i      (error),
      .correctable_i(correctable),
      .corrected_i  (corrected)
    );
  end

endmodule
