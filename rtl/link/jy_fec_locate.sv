// FEC error location of one codeword

module jy_fec_locate
  import jy_pkg::*;
  import jy_gf_pkg::*;
(
  input  logic [1:0][7:0] residue_i,
  output logic            error_o,
  output logic            correctable_o,
  output logic [5:0]      symbol_o,
  output logic [7:0]      value_o
);

  logic [7:0] s0;
  logic [7:0] s1;
  logic [7:0] log_s0;
  logic [7:0] log_s1;
  logic [8:0] difference;
  logic [7:0] distance;

  // Evaluate the residue at the generator's roots 1 and 0x02
  assign s0 = residue_i[1] ^ residue_i[0];
  assign s1 = (residue_i[1][7] ? ((residue_i[1] << 1) ^ 8'h1D) : (residue_i[1] << 1)) ^
    residue_i[0];

  assign error_o = (residue_i != '0);

  // Look up both logs
  assign log_s0 = GfLog[s0];
  assign log_s1 = GfLog[s1];

  // Subtract modulo 255, adding 255 back when the difference goes negative
  assign difference = {1'b0, log_s1} - {1'b0, log_s0};
  assign distance = difference[8] ? (difference[7:0] - 8'd1) : difference[7:0];

  // One symbol in error when both syndromes are nonzero and the distance lies in the codeword
  assign correctable_o = (s0 != '0) && (s1 != '0) && (distance < 8'(FecSymbols));
  assign symbol_o = 6'(FecSymbols - 1) - distance[5:0];
  assign value_o = s0;

endmodule
