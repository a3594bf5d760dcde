// Snoop table proof harness

module jy_snoop_table_formal
  import jy_pkg::*;
#(
  parameter int unsigned Entries = 3,
  parameter int unsigned Tags = 4
) (
  input logic                     clk_i,
  input logic                     rst_ni,
  input logic                     alloc_i,
  input logic [     TagWidth-1:0] alloc_tag_i,
  input logic [LineAddrWidth-1:0] alloc_addr_i,
  input logic                     rsp_i,
  input logic [     TagWidth-1:0] rsp_tag_i,
  input logic                     rsp_forward_i,
  input logic                     data_i,
  input logic [     TagWidth-1:0] data_tag_i
);

  logic                     full;
  logic                     rsp_hit;
  logic [LineAddrWidth-1:0] rsp_addr;
  logic                     data_hit;
  logic                     empty;
  logic                     first_q = 1'b1;

  // Start in reset
  always_ff @(posedge clk_i) first_q <= 1'b0;
  always_comb if (first_q) assume (!rst_ni);

  // Use a small tag space, snoop only while the table has room and never with a tag in flight,
  // and answer each snoop once, with data once and only for a forwarding response
  always_comb assume (32'(alloc_tag_i) < Tags && 32'(rsp_tag_i) < Tags && 32'(data_tag_i) < Tags);
  always_comb if (alloc_i) assume (!full && !u_props.open_q[alloc_tag_i]);
  always_comb if (rsp_i) assume (u_props.open_q[rsp_tag_i] && !u_props.answered_q[rsp_tag_i]);
  always_comb if (rsp_i && !rsp_forward_i) assume (!u_props.data_seen_q[rsp_tag_i]);
  always_comb
    if (data_i)
      assume (u_props.open_q[data_tag_i] && !u_props.data_seen_q[data_tag_i] &&
              (!u_props.answered_q[data_tag_i] || u_props.forward_q[data_tag_i]));
  always_comb if (rsp_i && data_i && rsp_tag_i == data_tag_i) assume (rsp_forward_i);

  jy_snoop_table #(
    .Entries(Entries)
  ) u_dut (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .alloc_i      (alloc_i),
    .alloc_tag_i  (alloc_tag_i),
    .alloc_addr_i (alloc_addr_i),
    .full_o       (full),
    .rsp_i        (rsp_i),
    .rsp_tag_i    (rsp_tag_i),
    .rsp_forward_i(rsp_forward_i),
    .rsp_hit_o    (rsp_hit),
    .rsp_addr_o   (rsp_addr),
    .data_i       (data_i),
    .data_tag_i   (data_tag_i),
    .data_hit_o   (data_hit),
    .empty_o      (empty)
  );

  // Read the entry valid bits inside the table
  jy_snoop_table_props #(
    .Entries(Entries),
    .Tags   (Tags)
  ) u_props (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .alloc_i      (alloc_i),
    .alloc_tag_i  (alloc_tag_i),
    .alloc_addr_i (alloc_addr_i),
    .full_o       (full),
    .rsp_i        (rsp_i),
    .rsp_tag_i    (rsp_tag_i),
    .rsp_forward_i(rsp_forward_i),
    .rsp_hit_o    (rsp_hit),
    .rsp_addr_o   (rsp_addr),
    .data_i       (data_i),
    .data_tag_i   (data_tag_i),
    .data_hit_o   (data_hit),
    .empty_o      (empty),
    .valid_q      (u_dut.valid_q)
  );

endmodule
