// FEC remainder step linearity proof harness

module jy_fec_rem_formal #(
  parameter int unsigned Symbols = 16
) (
  input logic                    clk_i,
  input logic [        1:0][7:0] first_rem_i,
  input logic [Symbols-1:0][7:0] first_symbols_i,
  input logic [        1:0][7:0] second_rem_i,
  input logic [Symbols-1:0][7:0] second_symbols_i
);

  logic [1:0][7:0] first_rem;
  logic [1:0][7:0] second_rem;
  logic [1:0][7:0] sum_rem;
  logic            linear;

  jy_fec_rem #(
    .Symbols(Symbols)
  ) u_first (
    .rem_i    (first_rem_i),
    .symbols_i(first_symbols_i),
    .rem_o    (first_rem)
  );

  jy_fec_rem #(
    .Symbols(Symbols)
  ) u_second (
    .rem_i    (second_rem_i),
    .symbols_i(second_symbols_i),
    .rem_o    (second_rem)
  );

  jy_fec_rem #(
    .Symbols(Symbols)
  ) u_sum (
    .rem_i    (first_rem_i ^ second_rem_i),
    .symbols_i(first_symbols_i ^ second_symbols_i),
    .rem_o    (sum_rem)
  );

  // The step of a sum is the sum of the steps
  assign linear = (sum_rem == (first_rem ^ second_rem));

`ifdef FORMAL
  always_comb assert (linear);
`else
  linear_a :
  assert property (@(posedge clk_i) linear)
  else $error("assertion %m failed");
`endif

endmodule
