// Cache tracker proof harness

module jy_cachetrk_formal
  import jy_pkg::*;
#(
  parameter int unsigned Trackers = 2,
  parameter bit CacheRules = 1'b0,
  localparam int unsigned IndexWidth = (Trackers > 1) ? $clog2(Trackers) : 1
) (
  input logic        clk_i,
  input logic        rst_ni,
  input logic        port_en_i,
  input logic        link_down_i,
  input logic        snp_valid_i,
  input link_msg_t   snp_msg_i,
  input logic        go_valid_i,
  input link_msg_t   go_msg_i,
  input logic        data_valid_i,
  input link_msg_t   data_msg_i,
  input logic        req_ready_i,
  input logic        rsp_ready_i,
  input logic        dat_ready_i,
  input logic        cache_req_valid_i,
  input cache_req_t  cache_req_i,
  input logic        cache_snp_ready_i,
  input logic        cache_cmp_ready_i,
  input logic        cache_srsp_valid_i,
  input cache_srsp_t cache_srsp_i,
  input logic        cache_dat_valid_i,
  input cache_dat_t  cache_dat_i,
  input logic        cache_flush_ack_i
);

  logic          snp_ready;
  logic          go_ready;
  logic          data_ready;
  logic          req_valid;
  link_msg_t     req_msg;
  logic          rsp_valid;
  link_msg_t     rsp_msg;
  logic          dat_valid;
  link_msg_t     dat_msg;
  logic          cache_req_ready;
  logic          cache_snp_valid;
  cache_snp_t    cache_snp;
  logic          cache_cmp_valid;
  cache_cmp_t    cache_cmp;
  logic          cache_srsp_ready;
  logic          cache_dat_ready;
  logic          cache_flush_req;
  logic          drained;
  proto_events_t proto_events;
  logic          first_q = 1'b1;

  // Start in reset
  always_ff @(posedge clk_i) first_q <= 1'b0;
  always_comb if (first_q) assume (!rst_ni);

  // Track pending lines, and in the rules task hold the cache to the REQ rules
  logic                                         req_waiting_q;
  cache_req_t                                   req_held_q;
  logic       [Trackers-1:0]                    pending_q;
  logic       [Trackers-1:0][LineAddrWidth-1:0] pending_line_q;
  logic                                         cmp_close;
  logic                                         line_busy;

  assign cmp_close = cache_cmp_valid && cache_cmp_ready_i && (cache_cmp.kind != CK_PULL);

  always_comb begin
    line_busy = 1'b0;
    for (int i = 0; i < Trackers; i++) begin
      if (pending_q[i] && !(cmp_close && u_dut.u_cmp.out_index == IndexWidth'(i))
          && pending_line_q[i] == cache_req_i.addr) begin
        line_busy = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_waiting_q <= 1'b0;
      req_held_q <= '0;
      pending_q <= '0;
      pending_line_q <= '0;
    end else begin
      req_waiting_q <= cache_req_valid_i && !cache_req_ready && port_en_i;
      req_held_q <= cache_req_i;
      if (cmp_close) pending_q[u_dut.u_cmp.out_index] <= 1'b0;
      if (cache_req_valid_i && cache_req_ready) begin
        pending_q[u_dut.u_entries.req_index] <= 1'b1;
        pending_line_q[u_dut.u_entries.req_index] <= cache_req_i.addr;
      end
    end
  end

  if (CacheRules) begin : g_cache_rules
    always_comb
      if (rst_ni && req_waiting_q && port_en_i)
        assume (cache_req_valid_i && cache_req_i == req_held_q);
    always_comb if (cache_req_valid_i) assume (!line_busy);
  end

  jy_cachetrk #(
    .Trackers(Trackers)
  ) u_dut (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .port_en_i         (port_en_i),
    .link_down_i       (link_down_i),
    .snp_valid_i       (snp_valid_i),
    .snp_ready_o       (snp_ready),
    .snp_msg_i         (snp_msg_i),
    .go_valid_i        (go_valid_i),
    .go_ready_o        (go_ready),
    .go_msg_i          (go_msg_i),
    .data_valid_i      (data_valid_i),
    .data_ready_o      (data_ready),
    .data_msg_i        (data_msg_i),
    .req_valid_o       (req_valid),
    .req_ready_i       (req_ready_i),
    .req_msg_o         (req_msg),
    .rsp_valid_o       (rsp_valid),
    .rsp_ready_i       (rsp_ready_i),
    .rsp_msg_o         (rsp_msg),
    .dat_valid_o       (dat_valid),
    .dat_ready_i       (dat_ready_i),
    .dat_msg_o         (dat_msg),
    .cache_req_valid_i (cache_req_valid_i),
    .cache_req_ready_o (cache_req_ready),
    .cache_req_i       (cache_req_i),
    .cache_snp_valid_o (cache_snp_valid),
    .cache_snp_ready_i (cache_snp_ready_i),
    .cache_snp_o       (cache_snp),
    .cache_cmp_valid_o (cache_cmp_valid),
    .cache_cmp_ready_i (cache_cmp_ready_i),
    .cache_cmp_o       (cache_cmp),
    .cache_srsp_valid_i(cache_srsp_valid_i),
    .cache_srsp_ready_o(cache_srsp_ready),
    .cache_srsp_i      (cache_srsp_i),
    .cache_dat_valid_i (cache_dat_valid_i),
    .cache_dat_ready_o (cache_dat_ready),
    .cache_dat_i       (cache_dat_i),
    .cache_flush_req_o (cache_flush_req),
    .cache_flush_ack_i (cache_flush_ack_i),
    .drained_o         (drained),
    .proto_events_o    (proto_events)
  );

  // Read the completion index and the snoop table state inside the tracker
  jy_cachetrk_props #(
    .Trackers(Trackers)
  ) u_props (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .port_en_i        (port_en_i),
    .link_down_i      (link_down_i),
    .snp_valid_i      (snp_valid_i),
    .snp_ready_o      (snp_ready),
    .snp_msg_i        (snp_msg_i),
    .req_valid_o      (req_valid),
    .req_ready_i      (req_ready_i),
    .req_msg_o        (req_msg),
    .cache_snp_valid_o(cache_snp_valid),
    .cache_snp_ready_i(cache_snp_ready_i),
    .cache_snp_o      (cache_snp),
    .cache_cmp_valid_o(cache_cmp_valid),
    .cache_cmp_ready_i(cache_cmp_ready_i),
    .cache_cmp_o      (cache_cmp),
    .out_index        (u_dut.u_cmp.out_index),
    .table_full       (u_dut.u_snoop.table_full)
  );

endmodule
