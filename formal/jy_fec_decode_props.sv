// FEC codeword decode properties

module jy_fec_decode_props
  import jy_pkg::*;
(
  input logic                            clk_i,
  input logic [FecSymbols-1:0][7:0]      codeword_i,
  input logic [           5:0]           position_i,
  input logic [           7:0]           value_i,
  input logic [           2:0][1:0][7:0] residue_i,
  input logic                            error_i,
  input logic                            correctable_i,
  input logic [           5:0]           symbol_i,
  input logic [           7:0]           located_value_i,
  input logic [FecSymbols-1:0][7:0]      corrected_i
);

  logic encoded;
  logic split;
  logic single_error;
  logic located;
  logic restored;

  // A codeword leaves no residue, and the residue of the received word is the sum of the residues
  // of the codeword and of the error
  assign encoded = (residue_i[0] == '0);
  assign split = (residue_i[1] == (residue_i[0] ^ residue_i[2]));
  assign single_error = (error_i == (value_i != '0)) && (correctable_i == (value_i != '0));
  assign located = (value_i == '0) || ((symbol_i == position_i) && (located_value_i == value_i));
  assign restored = (corrected_i == codeword_i);

`ifdef FORMAL
`ifdef FEC_ENCODED
  always_comb assert (encoded);
`else
  // Take the encoded lemma from its own task, and the split from the linear remainder steps that
  // the linear tasks prove
  always_comb assume (encoded);
  always_comb assume (split);
  always_comb assert (single_error);
  always_comb assert (located);
  always_comb assert (restored);
`endif
`else
  encoded_a :
  assert property (@(posedge clk_i) encoded)
  else $error("assertion %m failed");
  split_a :
  assert property (@(posedge clk_i) split)
  else $error("assertion %m failed");
  single_error_a :
  assert property (@(posedge clk_i) single_error)
  else $error("assertion %m failed");
  located_a :
  assert property (@(posedge clk_i) located)
  else $error("assertion %m failed");
  restored_a :
  assert property (@(posedge clk_i) restored)
  else $error("assertion %m failed");
`endif

endmodule
