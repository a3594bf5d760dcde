// FEC codeword decode properties

module jy_fec_decode_props
  import jy_pkg::*;
(
  input logic                        clk_i,
  input logic [FecSymbols-1:0][7:0] codeword_i,
  input logic [             7:0] value_i,
  input logic                  error_i,
  input logic                  correctable_i,
  input logic [FecSymbols-1:0][7:0] corrected_i
);

`ifdef FORMAL
  always_comb assert (error_i == (value_i != '0));
  always_comb assert (correctable_i == (value_i != '0));
  always_comb assert (corrected_i == codeword_i);
`else
  error_seen_a :
  assert property (@(posedge clk_i) error_i == (value_i != '0))
  else $error("assertion %m failed");
  error_correctable_a :
  assert property (@(posedge clk_i) correctable_i == (value_i != '0))
  else $error("assertion %m failed");
  codeword_restored_a :
  assert property (@(posedge clk_i) corrected_i == codeword_i)
  else $error("assertion %m failed");
`endif

endmodule
