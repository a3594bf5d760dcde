// One-port RAM wrapper

`include "jy_assert.svh"

module jy_ram_1p #(
  parameter int unsigned Depth = 256,
  parameter int unsigned Width = 528,
  localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
  input  logic                 clk_i,
  input  logic                 rst_ni,
  input  logic                 req_i,
  input  logic                 we_i,
  input  logic [AddrWidth-1:0] addr_i,
  input  logic [Width-1:0]     wdata_i,
  output logic [Width-1:0]     rdata_o
);

  // Behavioural array; synthesis maps large arrays onto macros
  logic [Width-1:0] mem_q[Depth];
  logic [Width-1:0] rdata_q;

  always_ff @(posedge clk_i) begin
    if (req_i && we_i) mem_q[addr_i] <= wdata_i;
    if (req_i && !we_i) rdata_q <= mem_q[addr_i];
  end

  assign rdata_o = rdata_q;

  `JY_ASSERT(addr_in_range_a, req_i |-> (int'(addr_i) < Depth))

endmodule
