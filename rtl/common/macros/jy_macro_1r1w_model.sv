// Register file macro simulation model

`include "jy_assert.svh"

module jy_macro_1r1w_model #(
  parameter  int unsigned Depth     = 64,
  parameter  int unsigned Width     = 64,
  localparam int unsigned AddrWidth = $clog2(Depth)
) (
  input  logic                 wclk_i,
  input  logic                 we_i,
  input  logic [AddrWidth-1:0] waddr_i,
  input  logic [    Width-1:0] wdata_i,
  input  logic [    Width-1:0] wmask_i,
  input  logic                 rclk_i,
  input  logic                 re_i,
  input  logic [AddrWidth-1:0] raddr_i,
  output logic [    Width-1:0] rdata_o
);

  logic [Width-1:0] mem_q   [Depth];
  logic [Width-1:0] rdata_q;

  // Write the masked bits
  always_ff @(posedge wclk_i) begin
    if (we_i) mem_q[waddr_i] <= (mem_q[waddr_i] & ~wmask_i) | (wdata_i & wmask_i);
  end

  // Read into the output register
  always_ff @(posedge rclk_i) begin
    if (re_i) rdata_q <= mem_q[raddr_i];
  end

  assign rdata_o = rdata_q;

  // Arm the checks once the enables were first known.
  // A macro has no reset pin, and its enables are unknown until the logic driving them is reset.
  logic write_armed_q;
  logic read_armed_q;

  always_ff @(posedge wclk_i) begin
    if (!$isunknown(we_i)) write_armed_q <= 1'b1;
  end

  always_ff @(posedge rclk_i) begin
    if (!$isunknown(re_i)) read_armed_q <= 1'b1;
  end

  `JY_ASSERT_CLK(write_enable_known_a, !$isunknown(we_i), wclk_i, write_armed_q === 1'b1)
  `JY_ASSERT_CLK(write_addr_known_a, we_i |-> !$isunknown(waddr_i), wclk_i, write_armed_q === 1'b1)
  `JY_ASSERT_CLK(read_enable_known_a, !$isunknown(re_i), rclk_i, read_armed_q === 1'b1)
  `JY_ASSERT_CLK(read_addr_known_a, re_i |-> !$isunknown(raddr_i), rclk_i, read_armed_q === 1'b1)

endmodule
