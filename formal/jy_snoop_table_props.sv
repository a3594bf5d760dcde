// Snoop table properties

module jy_snoop_table_props
  import jy_pkg::*;
#(
  parameter int unsigned Entries = 32,
  parameter int unsigned Tags = 1 << TagWidth,
  localparam int unsigned CountWidth = $clog2(Tags + 1)
) (
  input logic                     clk_i,
  input logic                     rst_ni,
  input logic                     alloc_i,
  input logic [     TagWidth-1:0] alloc_tag_i,
  input logic [LineAddrWidth-1:0] alloc_addr_i,
  input logic                     full_o,
  input logic                     rsp_i,
  input logic [     TagWidth-1:0] rsp_tag_i,
  input logic                     rsp_forward_i,
  input logic                     rsp_hit_o,
  input logic [LineAddrWidth-1:0] rsp_addr_o,
  input logic                     data_i,
  input logic [     TagWidth-1:0] data_tag_i,
  input logic                     data_hit_o,
  input logic                     empty_o,
  input logic [      Entries-1:0] valid_q
);

  logic [      Tags-1:0]                    open_q;
  logic [      Tags-1:0]                    answered_q;
  logic [      Tags-1:0]                    forward_q;
  logic [      Tags-1:0]                    data_seen_q;
  logic [      Tags-1:0][LineAddrWidth-1:0] line_q;
  logic [CountWidth-1:0]                    open_count;
  logic [CountWidth-1:0]                    held_count;
  logic                                     rsp_open;
  logic                                     data_open;
  logic                                     rsp_found;
  logic                                     data_found;
  logic                                     counts_match;
  logic                                     flags_match;

  // Count the snoops still open and the entries held
  always_comb begin
    open_count = '0;
    held_count = '0;
    for (int t = 0; t < Tags; t++) open_count = open_count + CountWidth'(open_q[t]);
    for (int i = 0; i < Entries; i++) held_count = held_count + CountWidth'(valid_q[i]);
  end

  assign rsp_open = (32'(rsp_tag_i) < Tags) && open_q[rsp_tag_i] && !answered_q[rsp_tag_i];
  assign data_open = (32'(data_tag_i) < Tags) && open_q[data_tag_i] && !data_seen_q[data_tag_i];
  assign rsp_found = !(rsp_i && rsp_open) || (rsp_hit_o && rsp_addr_o == line_q[rsp_tag_i]);
  assign data_found = !(data_i && data_open) || data_hit_o;
  assign counts_match = (held_count == open_count);
  assign flags_match = (empty_o == (open_count == '0)) &&
                       (full_o == (open_count == CountWidth'(Entries)));

  // Open a snoop on allocation and close it once its response and any data have passed
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
      answered_q <= '0;
      forward_q <= '0;
      data_seen_q <= '0;
      line_q <= '0;
    end else begin
      for (int t = 0; t < Tags; t++) begin
        logic answered;
        logic forward;
        logic data_seen;
        answered  = answered_q[t] || (rsp_i && 32'(rsp_tag_i) == t);
        forward   = (rsp_i && 32'(rsp_tag_i) == t) ? rsp_forward_i : forward_q[t];
        data_seen = data_seen_q[t] || (data_i && 32'(data_tag_i) == t);
        if (open_q[t]) begin
          answered_q[t]  <= answered;
          forward_q[t]   <= forward;
          data_seen_q[t] <= data_seen;
          if (answered && (data_seen || !forward)) open_q[t] <= 1'b0;
        end else if (alloc_i && 32'(alloc_tag_i) == t) begin
          open_q[t] <= 1'b1;
          answered_q[t] <= 1'b0;
          forward_q[t] <= 1'b0;
          data_seen_q[t] <= 1'b0;
          line_q[t] <= alloc_addr_i;
        end
      end
    end
  end

`ifdef FORMAL
  always @(posedge clk_i) if (rst_ni) assert (rsp_found);
  always @(posedge clk_i) if (rst_ni) assert (data_found);
  always @(posedge clk_i) if (rst_ni) assert (counts_match);
  always @(posedge clk_i) if (rst_ni) assert (flags_match);
  always @(posedge clk_i) if (rst_ni) cover (full_o && rsp_i && rsp_forward_i && data_i);
`else
  response_found_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (rsp_i && rsp_open) |->
    (rsp_hit_o && rsp_addr_o == line_q[rsp_tag_i]))
  else $error("assertion %m failed");
  data_found_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (data_i && data_open) |-> data_hit_o)
  else $error("assertion %m failed");
  entries_match_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) counts_match)
  else $error("assertion %m failed");
  flags_match_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flags_match)
  else $error("assertion %m failed");
`endif

endmodule

`ifndef FORMAL
bind jy_snoop_table jy_snoop_table_props #(.Entries(Entries)) u_props (.*);
`endif
