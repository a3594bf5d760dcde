// CRC-64 over one beat, parallel form

module jy_fec_crc64
  import jy_pkg::*;
#(
  parameter int unsigned DataWidth = BeatWidth
) (
  input  logic [Crc64Width-1:0] crc_i,
  input  logic [ DataWidth-1:0] data_i,
  output logic [Crc64Width-1:0] crc_o
);

  localparam int unsigned DataBytes = DataWidth / 8;

  typedef logic [Crc64Width-1:0][DataWidth-1:0] crc_matrix_t;

  // Advance the serial CRC by one zero input bit
  function automatic logic [Crc64Width-1:0] shift_zero(logic [Crc64Width-1:0] state);
    return state[Crc64Width-1] ? ({state[Crc64Width-2:0], 1'b0} ^ Crc64Poly) :
      {state[Crc64Width-2:0], 1'b0};
  endfunction

  // Build the row masks from each data bit's contribution, last bit first
  function automatic crc_matrix_t build_matrix();
    crc_matrix_t                  matrix;
    logic        [Crc64Width-1:0] column;
    for (int r = 0; r < Crc64Width; r++) matrix[r] = '0;
    column = Crc64Poly;
    for (int byte_index = DataBytes - 1; byte_index >= 0; byte_index--) begin
      for (int b = 7; b >= 0; b--) begin
        for (int r = 0; r < Crc64Width; r++) matrix[r][8*byte_index+b] = column[r];
        column = shift_zero(column);
      end
    end
    return matrix;
  endfunction

  localparam crc_matrix_t CrcMatrix = build_matrix();

  logic [DataWidth-1:0] folded;

  // Fold the running CRC into the first 64 data bits, where it has the same effect
  always_comb begin
    folded = data_i;
    for (int i = 0; i < Crc64Width; i++) folded[i] = data_i[i] ^ crc_i[Crc64Width-1-i];
  end

  // Reduce each row as a balanced XOR tree
  always_comb begin
    for (int r = 0; r < Crc64Width; r++) crc_o[r] = ^(folded & CrcMatrix[r]);
  end

endmodule
