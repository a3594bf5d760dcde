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

  // Waive SYNCASYNCNET, because registers also read the functional reset as data
  /* verilator lint_off SYNCASYNCNET */
  logic warm_second_q;
  /* verilator lint_on SYNCASYNCNET */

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
  // The logic sees rst_ni only through these flops, so sticky fields never capture data launched
  // by a reset edge.
  always_ff @(posedge clk_i or negedge por_rst_ni) begin
    if (!por_rst_ni) begin
      warm_first_q <= 1'b0;
    end else begin
      warm_first_q <= rst_ni;
    end
  end

  // Hold the second warm flop clear until por_sync_q is set.
  // por_meta_q and warm_first_q are both first stages of the rising por_rst_ni, so near a clock
  // edge warm_first_q can run a cycle ahead of por_sync_q. Cleared by por_sync_q, warm_second_q
  // never leaves reset before it, and the functional reset comes from this one flop: a reset
  // formed by a gate from several flops could pulse when they change at the same edge.
  always_ff @(posedge clk_i or negedge por_sync_q) begin
    if (!por_sync_q) begin
      warm_second_q <= 1'b0;
    end else begin
      warm_second_q <= warm_first_q;
    end
  end

  // warm_second_q is set only while por_sync_q is, so the functional reset, the sticky writes and
  // the ports leave out por_sync_q and still wait for it.
  assign por_rst_no  = por_sync_q;
  assign func_rst_no = warm_second_q;
  assign sticky_we_o = warm_first_q && warm_second_q;

  // Close the ports as soon as rst_ni falls.
  // Neighbours reset by rst_ni drop their valids at once.
  assign port_en_o   = rst_ni && warm_first_q && warm_second_q;

  // Waive SYNCASYNCNET, because the checks read the released power-on reset as a plain signal
  /* verilator lint_off SYNCASYNCNET */
  `JY_ASSERT_CLK(func_rst_match_a, func_rst_no == (por_sync_q && warm_second_q), clk_i, por_rst_ni)
  `JY_ASSERT_CLK(sticky_we_match_a, sticky_we_o == (por_sync_q && warm_first_q && warm_second_q),
                 clk_i, por_rst_ni)
  `JY_ASSERT_CLK(port_closed_in_reset_a, port_en_o |-> (func_rst_no && sticky_we_o), clk_i,
                 por_rst_ni)

endmodule
