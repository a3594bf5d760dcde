// Flit CRC, parallel form

module jy_crc16
  import jy_pkg::*;
(
  input  logic [PayloadWidth-1:0] payload_i,
  output logic [    CrcWidth-1:0] crc_o
);

  typedef logic [CrcWidth-1:0][PayloadWidth-1:0] crc_matrix_t;

  // Advance the serial CRC by one zero input bit
  function automatic logic [CrcWidth-1:0] shift_zero(logic [CrcWidth-1:0] state);
    return state[CrcWidth-1] ? ({state[CrcWidth-2:0], 1'b0} ^ CrcPoly) : {state[CrcWidth-2:0], 1'b0};
  endfunction

  // Build the row masks from each payload bit's contribution
  function automatic crc_matrix_t build_matrix();
    crc_matrix_t                matrix;
    logic        [CrcWidth-1:0] column;
    matrix = '0;
    column = CrcPoly;
    for (int b = 0; b < PayloadWidth; b++) begin
      for (int r = 0; r < CrcWidth; r++) matrix[r][b] = column[r];
      column = shift_zero(column);
    end
    return matrix;
  endfunction

  // Shift the initial value through the whole payload
  function automatic logic [CrcWidth-1:0] build_offset();
    logic [CrcWidth-1:0] state;
    state = CrcInit;
    for (int b = 0; b < PayloadWidth; b++) state = shift_zero(state);
    return state;
  endfunction

  localparam crc_matrix_t CrcMatrix = build_matrix();
  localparam logic [CrcWidth-1:0] CrcOffset = build_offset();

  // Reduce each row as a balanced XOR tree
  always_comb begin
    for (int r = 0; r < CrcWidth; r++) begin
      crc_o[r] = CrcOffset[r] ^ (^(payload_i & CrcMatrix[r]));
    end
  end

endmodule
