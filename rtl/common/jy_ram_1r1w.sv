// Two-port RAM wrapper, one read and one write port

`include "jy_assert.svh"

module jy_ram_1r1w #(
  parameter int unsigned Depth = 64,
  parameter int unsigned Width = 64,
  localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
  input  logic                 clk_i,
  input  logic                 rst_ni,
  input  logic                 we_i,
  input  logic [AddrWidth-1:0] waddr_i,
  input  logic [Width-1:0]     wdata_i,
  input  logic                 re_i,
  input  logic [AddrWidth-1:0] raddr_i,
  output logic [Width-1:0]     rdata_o
);

  // Behavioural array; synthesis maps large arrays onto macros
  logic [Width-1:0] mem_q[Depth];
  logic [Width-1:0] rdata_q;

  always_ff @(posedge clk_i) begin
    if (we_i) mem_q[waddr_i] <= wdata_i;
    if (re_i) rdata_q <= mem_q[raddr_i];
  end

  assign rdata_o = rdata_q;

  `JY_ASSERT(waddr_in_range_a, we_i |-> (int'(waddr_i) < Depth))
  `JY_ASSERT(raddr_in_range_a, re_i |-> (int'(raddr_i) < Depth))
  // A read of the address being written returns old data; callers bypass it
  `JY_ASSERT(no_read_during_write_a, (we_i && re_i) |-> (waddr_i != raddr_i))

endmodule
