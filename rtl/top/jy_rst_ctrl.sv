// Reset control

`include "jy_assert.svh"

module jy_rst_ctrl (
  input  logic clk_i,
  input  logic por_rst_ni,
  input  logic rst_ni,
  output logic por_rst_no,
  output logic func_rst_no,
  output logic sticky_we_o,
  output logic port_en_o
);

  logic por_meta_q;
  logic por_sync_q;
  logic warm_first_q;
  logic warm_second_q;

  // Release power-on reset synchronously
  always_ff @(posedge clk_i or negedge por_rst_ni) begin
    if (!por_rst_ni) begin
      por_meta_q <= 1'b0;
      por_sync_q <= 1'b0;
    end else begin
      por_meta_q <= 1'b1;
      por_sync_q <= por_meta_q;
    end
  end

  // Sample the warm reset in both directions.
  // The functional logic sees rst_ni only through these flops, so its reset edge is
  // clock-aligned and sticky fields never capture data launched by a reset edge.
  always_ff @(posedge clk_i or negedge por_rst_ni) begin
    if (!por_rst_ni) begin
      warm_first_q <= 1'b0;
      warm_second_q <= 1'b0;
    end else begin
      warm_first_q <= rst_ni;
      warm_second_q <= warm_first_q;
    end
  end

  assign por_rst_no = por_sync_q;
  assign func_rst_no = por_sync_q && warm_second_q;

  // Sticky writes stop one edge before the functional reset asserts
  assign sticky_we_o = por_sync_q && warm_first_q && warm_second_q;

  // Close the ports as soon as rst_ni falls.
  // Neighbours reset by rst_ni drop their valids at once, and nothing may be taken from them
  // while the block runs on for two more edges. Only the enables use the raw input.
  // warm_second_q is set only once por_sync_q is, so the enable leaves por_sync_q out and
  // stays off the reset net that it drives.
  assign port_en_o = rst_ni && warm_first_q && warm_second_q;

  // Waive SYNCASYNCNET, because the check reads the released power-on reset as a plain signal
  /* verilator lint_off SYNCASYNCNET */
  `JY_ASSERT_CLK(warm_after_por_a, warm_second_q |-> por_sync_q, clk_i, por_rst_ni)

endmodule
