// One-port macro simulation model

`include "jy_assert.svh"

module jy_macro_1p_model #(
  parameter  int unsigned Depth     = 256,
  parameter  int unsigned Width     = 256,
  localparam int unsigned AddrWidth = $clog2(Depth)
) (
  input  logic                 clk_i,
  input  logic                 ce_i,
  input  logic                 we_i,
  input  logic [AddrWidth-1:0] addr_i,
  input  logic [    Width-1:0] wdata_i,
  output logic [    Width-1:0] rdata_o
);

  logic [Width-1:0] mem_q   [Depth];
  logic [Width-1:0] rdata_q;

  // Write, or read into the output register
  always_ff @(posedge clk_i) begin
    if (ce_i && we_i) mem_q[addr_i] <= wdata_i;
    if (ce_i && !we_i) rdata_q <= mem_q[addr_i];
  end

  assign rdata_o = rdata_q;

  // Arm the checks once the enable was first known.
  // A macro has no reset pin, and its enable is unknown until the logic driving it is reset.
  logic armed_q;

  always_ff @(posedge clk_i) begin
    if (!$isunknown(ce_i)) armed_q <= 1'b1;
  end

  `JY_ASSERT_CLK(enable_known_a, !$isunknown(ce_i), clk_i, armed_q === 1'b1)
  `JY_ASSERT_CLK(access_known_a, ce_i |-> !$isunknown({we_i, addr_i}), clk_i, armed_q === 1'b1)

endmodule
