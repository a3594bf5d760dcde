// Cache snoop table

`include "jy_assert.svh"

module jy_snoop_table
  import jy_pkg::*;
#(
    parameter int unsigned Entries = 32
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     alloc_i,
    input  logic [     TagWidth-1:0] alloc_tag_i,
    input  logic [LineAddrWidth-1:0] alloc_addr_i,
    output logic                     full_o,
    input  logic                     rsp_i,
    input  logic [     TagWidth-1:0] rsp_tag_i,
    input  logic                     rsp_forward_i,
    output logic                     rsp_hit_o,
    output logic [LineAddrWidth-1:0] rsp_addr_o,
    input  logic                     data_i,
    input  logic [     TagWidth-1:0] data_tag_i,
    output logic                     data_hit_o,
    output logic                     empty_o
);

  localparam int unsigned IndexWidth = (Entries > 1) ? $clog2(Entries) : 1;

  logic [   Entries-1:0]                    valid_q;
  logic [   Entries-1:0]                    rsp_done_q;
  logic [   Entries-1:0]                    data_done_q;
  logic [   Entries-1:0]                    forward_q;
  logic [   Entries-1:0][     TagWidth-1:0] tag_q;
  logic [   Entries-1:0][LineAddrWidth-1:0] addr_q;

  logic [IndexWidth-1:0]                    free_index;
  logic [   Entries-1:0]                    rsp_match;
  logic [   Entries-1:0]                    data_match;

  // Find a free entry
  always_comb begin
    free_index = '0;
    for (int i = Entries - 1; i >= 0; i--) begin
      if (!valid_q[i]) free_index = IndexWidth'(i);
    end
  end

  assign full_o  = &valid_q;
  assign empty_o = ~|valid_q;

  // Match by snoop tag
  always_comb begin
    rsp_match  = '0;
    data_match = '0;
    rsp_addr_o = '0;
    for (int i = 0; i < Entries; i++) begin
      rsp_match[i]  = valid_q[i] && !rsp_done_q[i] && (tag_q[i] == rsp_tag_i);
      data_match[i] = valid_q[i] && !data_done_q[i] && (tag_q[i] == data_tag_i);
      if (rsp_match[i]) rsp_addr_o = rsp_addr_o | addr_q[i];
    end
  end

  assign rsp_hit_o  = |rsp_match;
  assign data_hit_o = |data_match;

  // Update and free entries
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      rsp_done_q <= '0;
      data_done_q <= '0;
      forward_q <= '0;
    end else begin
      for (int i = 0; i < Entries; i++) begin
        logic rsp_done;
        logic data_done;
        logic forward;
        rsp_done  = rsp_done_q[i] || (rsp_i && rsp_match[i]);
        data_done = data_done_q[i] || (data_i && data_match[i]);
        forward   = (rsp_i && rsp_match[i]) ? rsp_forward_i : forward_q[i];
        if (valid_q[i]) begin
          rsp_done_q[i]  <= rsp_done;
          data_done_q[i] <= data_done;
          forward_q[i]   <= forward;
          if (rsp_done && (data_done || !forward)) valid_q[i] <= 1'b0;
        end else if (alloc_i && (free_index == IndexWidth'(i))) begin
          valid_q[i] <= 1'b1;
          rsp_done_q[i] <= 1'b0;
          data_done_q[i] <= 1'b0;
          forward_q[i] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_i && !full_o) begin
      tag_q[free_index]  <= alloc_tag_i;
      addr_q[free_index] <= alloc_addr_i;
    end
  end

  `JY_ASSERT(alloc_not_full_a, alloc_i |-> !full_o)
  `JY_ASSERT(rsp_known_a, rsp_i |-> rsp_hit_o)
  `JY_ASSERT(data_known_a, data_i |-> data_hit_o)
  `JY_ASSERT(rsp_unique_a, $onehot0(rsp_match))
  `JY_ASSERT(data_unique_a, $onehot0(data_match))
  `JY_ASSERT(data_needs_forward_a, (rsp_i && !rsp_forward_i) |-> !(|(rsp_match & data_done_q)))

endmodule
