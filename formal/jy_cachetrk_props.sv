// Cache tracker line ownership and snoop progress properties

module jy_cachetrk_props
  import jy_pkg::*;
#(
  parameter  int unsigned Trackers   = 128,
  localparam int unsigned IndexWidth = (Trackers > 1) ? $clog2(Trackers) : 1
) (
  input logic                        clk_i,
  input logic                        rst_ni,
  input logic                        port_en_i,
  input logic                        link_down_i,
  input logic                        snp_valid_i,
  input logic                        snp_ready_o,
  input link_msg_t                   snp_msg_i,
  input logic                        req_valid_o,
  input logic                        req_ready_i,
  input link_msg_t                   req_msg_o,
  input logic                        cache_snp_valid_o,
  input logic                        cache_snp_ready_i,
  input cache_snp_t                  cache_snp_o,
  input logic                        cache_cmp_valid_o,
  input logic                        cache_cmp_ready_i,
  input cache_cmp_t                  cache_cmp_o,
  input logic       [IndexWidth-1:0] out_index,
  input logic                        table_full
);

  logic                                           sent;
  logic       [IndexWidth-1:0]                    sent_index;
  logic                                           closed;
  logic       [  Trackers-1:0]                    open;
  logic                                           line_clash;
  logic                                           index_clash;
  logic                                           snp_room;
  logic                                           snp_taken;
  logic       [  Trackers-1:0]                    forwarded_q;
  logic       [  Trackers-1:0][LineAddrWidth-1:0] line_q;
  logic                                           snp_taken_q;
  cache_snp_t                                     snp_expect_q;

  // Follow each request sent to the host until the cache takes its completion
  assign sent = req_valid_o && req_ready_i;
  assign sent_index = IndexWidth'(req_msg_o.hdr.tag);
  assign closed = cache_cmp_valid_o && cache_cmp_ready_i && (cache_cmp_o.kind != CK_PULL);

  always_comb begin
    line_clash  = 1'b0;
    index_clash = 1'b0;
    for (int i = 0; i < Trackers; i++) begin
      open[i] = forwarded_q[i] && !(closed && out_index == IndexWidth'(i));
      if (req_valid_o && open[i] && line_q[i] == req_msg_o.hdr.addr) line_clash = 1'b1;
      if (sent && open[i] && sent_index == IndexWidth'(i)) index_clash = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      forwarded_q <= '0;
      line_q <= '0;
    end else begin
      if (closed) forwarded_q[out_index] <= 1'b0;
      if (sent) begin
        forwarded_q[sent_index] <= 1'b1;
        line_q[sent_index] <= req_msg_o.hdr.addr;
      end
    end
  end

  // Record each snoop taken from the link
  assign snp_room  = !table_full && (!cache_snp_valid_o || cache_snp_ready_i);
  assign snp_taken = snp_valid_i && snp_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snp_taken_q  <= 1'b0;
      snp_expect_q <= '0;
    end else begin
      snp_taken_q <= snp_taken;
      snp_expect_q.opcode <= h2d_snp_op_e'(snp_msg_i.hdr.opcode);
      snp_expect_q.tag <= snp_msg_i.hdr.tag;
      snp_expect_q.addr <= snp_msg_i.hdr.addr;
    end
  end

`ifdef FORMAL
  always @(posedge clk_i) if (rst_ni) assert (!line_clash);
  always @(posedge clk_i) if (rst_ni) assert (!index_clash);
  always @(posedge clk_i)
    if (rst_ni)
      assert (!(snp_valid_i && port_en_i && !link_down_i && snp_room) || snp_ready_o);
  always @(posedge clk_i)
    if (rst_ni)
      assert (!(snp_taken_q && port_en_i) || (cache_snp_valid_o && cache_snp_o == snp_expect_q));
  always @(posedge clk_i) if (rst_ni) cover (req_valid_o && (forwarded_q != '0) && !line_clash);
  always @(posedge clk_i) if (rst_ni) cover (snp_taken && cache_snp_valid_o);
  always @(posedge clk_i)
    if (rst_ni)
      cover (req_valid_o && closed && line_q[out_index] == req_msg_o.hdr.addr);
`else
  one_request_per_line_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_valid_o |-> !line_clash)
  else $error("assertion %m failed");
  index_free_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sent |-> !index_clash)
  else $error("assertion %m failed");
  snoop_not_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (snp_valid_i && port_en_i && !link_down_i && snp_room) |-> snp_ready_o)
  else $error("assertion %m failed");
  snoop_passed_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    snp_taken ##1 port_en_i |-> cache_snp_valid_o && (cache_snp_o == snp_expect_q))
  else $error("assertion %m failed");
`endif

endmodule

`ifndef FORMAL
bind jy_cachetrk jy_cachetrk_props #(
  .Trackers(Trackers)
) u_props (
  .*,
  .out_index (u_cmp.out_index),
  .table_full(u_snoop.table_full)
);
`endif
