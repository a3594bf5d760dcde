// FEC remainder of one codeword over one beat

module jy_fec_rem #(
  parameter int unsigned Symbols = 16
) (
  input  logic [        1:0][7:0] rem_i,
  input  logic [Symbols-1:0][7:0] symbols_i,
  output logic [        1:0][7:0] rem_o
);

  localparam int unsigned InputBits = 8 * Symbols;

  typedef logic [15:0][InputBits-1:0] rem_matrix_t;

  // Multiply by the generator's constants 0x02 and 0x03
  function automatic logic [7:0] times_two(logic [7:0] value);
    return value[7] ? ((value << 1) ^ 8'h1D) : (value << 1);
  endfunction

  function automatic logic [7:0] times_three(logic [7:0] value);
    return times_two(value) ^ value;
  endfunction

  // Build the row masks, walking each symbol bit back from the last position
  function automatic rem_matrix_t build_matrix();
    rem_matrix_t       matrix;
    logic        [7:0] high;
    logic        [7:0] low;
    logic        [7:0] feedback;
    matrix = '0;
    for (int b = 0; b < 8; b++) begin
      high = times_three(8'(1 << b));
      low  = times_two(8'(1 << b));
      for (int j = Symbols - 1; j >= 0; j--) begin
        for (int r = 0; r < 8; r++) begin
          matrix[8+r][8*j+b] = high[r];
          matrix[r][8*j+b]   = low[r];
        end
        feedback = high;
        high = low ^ times_three(feedback);
        low = times_two(feedback);
      end
    end
    return matrix;
  endfunction

  localparam rem_matrix_t RemMatrix = build_matrix();

  logic [Symbols-1:0][7:0] folded;

  // Fold the running remainder into the first two symbols
  always_comb begin
    folded = symbols_i;
    folded[0] = symbols_i[0] ^ rem_i[1];
    folded[1] = symbols_i[1] ^ rem_i[0];
  end

  always_comb begin
    for (int r = 0; r < 16; r++) rem_o[r/8][r%8] = ^(folded & RemMatrix[r]);
  end

endmodule
