// Host memory request tracker

`include "jy_assert.svh"

module jy_memtrk
  import jy_pkg::*;
#(
    parameter int unsigned Trackers = 256
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             port_en_i,
    input  logic                             link_down_i,
    input  logic                             req_valid_i,
    output logic                             req_ready_o,
    input  link_msg_t                        req_msg_i,
    input  logic                             wr_valid_i,
    output logic                             wr_ready_o,
    input  link_msg_t                        wr_msg_i,
    output logic                             cmp_valid_o,
    input  logic                             cmp_ready_i,
    output link_msg_t                        cmp_msg_o,
    output logic                             rdata_valid_o,
    input  logic                             rdata_ready_i,
    output link_msg_t                        rdata_msg_o,
    output logic                             m_axi_awvalid_o,
    input  logic                             m_axi_awready_i,
    output logic          [  AxiIdWidth-1:0] m_axi_awid_o,
    output logic          [AxiAddrWidth-1:0] m_axi_awaddr_o,
    output logic          [             7:0] m_axi_awlen_o,
    output logic          [             2:0] m_axi_awsize_o,
    output logic          [             1:0] m_axi_awburst_o,
    output logic                             m_axi_awuser_o,
    output logic                             m_axi_wvalid_o,
    input  logic                             m_axi_wready_i,
    output logic          [AxiDataWidth-1:0] m_axi_wdata_o,
    output logic          [AxiStrbWidth-1:0] m_axi_wstrb_o,
    output logic                             m_axi_wlast_o,
    output logic                             m_axi_wuser_o,
    input  logic                             m_axi_bvalid_i,
    output logic                             m_axi_bready_o,
    input  logic          [  AxiIdWidth-1:0] m_axi_bid_i,
    input  logic          [             1:0] m_axi_bresp_i,
    output logic                             m_axi_arvalid_o,
    input  logic                             m_axi_arready_i,
    output logic          [  AxiIdWidth-1:0] m_axi_arid_o,
    output logic          [AxiAddrWidth-1:0] m_axi_araddr_o,
    output logic          [             7:0] m_axi_arlen_o,
    output logic          [             2:0] m_axi_arsize_o,
    output logic          [             1:0] m_axi_arburst_o,
    input  logic                             m_axi_rvalid_i,
    output logic                             m_axi_rready_o,
    input  logic          [  AxiIdWidth-1:0] m_axi_rid_i,
    input  logic          [AxiDataWidth-1:0] m_axi_rdata_i,
    input  logic          [             1:0] m_axi_rresp_i,
    input  logic                             m_axi_rlast_i,
    output logic                             drained_o,
    output proto_events_t                    proto_events_o
);

  localparam int unsigned IndexWidth = (Trackers > 1) ? $clog2(Trackers) : 1;
  localparam int unsigned TagSpace = 1 << TagWidth;
  localparam int unsigned IssueDepth = 2;
  localparam int unsigned InvDepth = 4;
  localparam int unsigned HalfBytes = LineBytes / 2;
  localparam int unsigned LineOffsetWidth = AxiAddrWidth - LineAddrWidth;

  typedef struct packed {
    logic [AxiIdWidth-1:0]    id;
    logic [LineAddrWidth-1:0] addr;
  } read_cmd_t;

  typedef struct packed {
    logic [AxiIdWidth-1:0]    id;
    logic [LineAddrWidth-1:0] addr;
    logic                     poison;
    logic [AxiStrbWidth-1:0]  strb;
    logic [AxiDataWidth-1:0]  data;
  } write_cmd_t;

  // Tag checks
  function automatic logic tag_in_range(logic [TagWidth-1:0] tag);
    return (Trackers >= TagSpace) || (int'(tag) < Trackers);
  endfunction

  function automatic logic [IndexWidth-1:0] tag_index(logic [TagWidth-1:0] tag);
    return IndexWidth'(tag);
  endfunction

  // Requests in flight, by host tag
  logic          [            Trackers-1:0] inflight_q;
  logic          [            Trackers-1:0] inflight_d;

  // Issue queues
  logic                                     read_push;
  logic                                     read_in_ready;
  logic                                     read_out_valid;
  logic                                     read_pop;
  read_cmd_t                                read_cmd_in;
  read_cmd_t                                read_cmd_out;
  logic                                     write_push;
  logic                                     write_in_ready;
  logic                                     write_out_valid;
  logic                                     write_pop;
  write_cmd_t                               write_cmd_in;
  write_cmd_t                               write_cmd_out;
  logic                                     aw_sent_q;
  logic                                     w_sent_q;
  logic                                     aw_fire;
  logic                                     w_fire;

  // Invalidate completions
  logic                                     inv_push;
  logic                                     inv_in_ready;
  logic                                     inv_out_valid;
  logic                                     inv_pop;
  logic          [            TagWidth-1:0] inv_tag;

  // Completion mux
  logic                                     cmp_hold_q;
  logic                                     cmp_sel_inv_q;
  logic                                     cmp_prefer_inv_q;
  logic                                     cmp_sel_inv;
  logic                                     b_fire;
  logic                                     r_fire;

  // Request decode
  logic                                     req_fire;
  logic                                     req_is_read;
  logic                                     req_is_inv;
  logic                                     req_range_ok;
  logic                                     req_busy;
  logic                                     req_ok;
  logic          [          IndexWidth-1:0] req_index;

  // Write decode
  logic                                     wr_fire;
  logic                                     wr_known;
  logic                                     wr_range_ok;
  logic                                     wr_busy;
  logic                                     wr_ok;
  logic          [          IndexWidth-1:0] wr_index;
  logic          [           LineBytes-1:0] wr_half_mask;

  proto_events_t                            proto_events_d;
  proto_events_t                            proto_events_q;

  // Fields the tracker does not use
  logic          [$clog2(IssueDepth+1)-1:0] unused_read_count;
  logic          [$clog2(IssueDepth+1)-1:0] unused_write_count;
  logic          [  $clog2(InvDepth+1)-1:0] unused_inv_count;
  logic                                     unused_msg_bits;

  assign unused_msg_bits = ^{req_msg_i.data, req_msg_i.be, req_msg_i.be_en, req_msg_i.full,
                             req_msg_i.hdr.id, req_msg_i.hdr.poison, req_msg_i.hdr.flag,
                             req_msg_i.hdr.cls, wr_msg_i.be_en, wr_msg_i.hdr.id,
                             wr_msg_i.hdr.cls};

  // Accept requests
  assign req_ready_o = port_en_i && !link_down_i && read_in_ready && inv_in_ready;
  assign wr_ready_o = port_en_i && !link_down_i && write_in_ready;
  assign req_fire = req_valid_i && req_ready_o;
  assign wr_fire = wr_valid_i && wr_ready_o;

  // Decode memory requests
  assign req_is_read = (req_msg_i.hdr.opcode == OP_MEM_RD);
  assign req_is_inv = (req_msg_i.hdr.opcode == OP_MEM_INV);
  assign req_range_ok = tag_in_range(req_msg_i.hdr.tag);
  assign req_index = tag_index(req_msg_i.hdr.tag);
  assign req_busy = inflight_q[req_index];
  assign req_ok = req_fire && (req_is_read || req_is_inv) && req_range_ok && !req_busy;
  assign read_push = req_ok && req_is_read;
  assign inv_push = req_ok && req_is_inv;

  // Decode writes. A request taken in the same cycle owns a shared tag.
  assign wr_known = (wr_msg_i.hdr.opcode == OP_MEM_WR) || (wr_msg_i.hdr.opcode == OP_MEM_WR_PTL);
  assign wr_range_ok = tag_in_range(wr_msg_i.hdr.tag);
  assign wr_index = tag_index(wr_msg_i.hdr.tag);
  assign wr_busy = inflight_q[wr_index] || (req_ok && (req_index == wr_index));
  assign wr_ok = wr_fire && wr_known && wr_range_ok && !wr_busy;
  assign write_push = wr_ok;

  // Select the written half of the line
  always_comb begin
    if (wr_msg_i.full) begin
      wr_half_mask = '1;
    end else if (wr_msg_i.hdr.flag) begin
      wr_half_mask = {{HalfBytes{1'b1}}, {HalfBytes{1'b0}}};
    end else begin
      wr_half_mask = {{HalfBytes{1'b0}}, {HalfBytes{1'b1}}};
    end
  end

  // Log dropped requests
  always_comb begin
    proto_events_d = '0;
    proto_events_d.mem_unknown_opcode = (req_fire && !(req_is_read || req_is_inv))
                                        || (wr_fire && !wr_known);
    proto_events_d.mem_tag_range = (req_fire && (req_is_read || req_is_inv) && !req_range_ok)
                                   || (wr_fire && wr_known && !wr_range_ok);
    proto_events_d.mem_tag_reuse = (req_fire && (req_is_read || req_is_inv) && req_range_ok
                                    && req_busy)
                                   || (wr_fire && wr_known && wr_range_ok && wr_busy);
  end

  // Read issue queue
  assign read_cmd_in.id   = req_msg_i.hdr.tag;
  assign read_cmd_in.addr = req_msg_i.hdr.addr;

  jy_fifo #(
      .Depth(IssueDepth),
      .Width($bits(read_cmd_t))
  ) u_read_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (1'b0),
      .in_valid_i (read_push),
      .in_ready_o (read_in_ready),
      .in_data_i  (read_cmd_in),
      .out_valid_o(read_out_valid),
      .out_ready_i(read_pop),
      .out_data_o (read_cmd_out),
      .count_o    (unused_read_count)
  );

  // Drive AR
  assign m_axi_arvalid_o     = read_out_valid && port_en_i;
  assign m_axi_arid_o        = read_cmd_out.id;
  assign m_axi_araddr_o      = {read_cmd_out.addr, LineOffsetWidth'(0)};
  assign m_axi_arlen_o       = 8'd0;
  assign m_axi_arsize_o      = AxiSizeLine;
  assign m_axi_arburst_o     = AxiBurstIncr;
  assign read_pop            = m_axi_arvalid_o && m_axi_arready_i;

  // Write issue queue
  assign write_cmd_in.id     = wr_msg_i.hdr.tag;
  assign write_cmd_in.addr   = wr_msg_i.hdr.addr;
  assign write_cmd_in.poison = wr_msg_i.hdr.poison;
  assign write_cmd_in.strb   = wr_msg_i.be & wr_half_mask;
  assign write_cmd_in.data   = wr_msg_i.data;

  jy_fifo #(
      .Depth(IssueDepth),
      .Width($bits(write_cmd_t))
  ) u_write_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (1'b0),
      .in_valid_i (write_push),
      .in_ready_o (write_in_ready),
      .in_data_i  (write_cmd_in),
      .out_valid_o(write_out_valid),
      .out_ready_i(write_pop),
      .out_data_o (write_cmd_out),
      .count_o    (unused_write_count)
  );

  // Drive AW and W together, each held until its own ready
  assign m_axi_awvalid_o = write_out_valid && port_en_i && !aw_sent_q;
  assign m_axi_awid_o = write_cmd_out.id;
  assign m_axi_awaddr_o = {write_cmd_out.addr, LineOffsetWidth'(0)};
  assign m_axi_awlen_o = 8'd0;
  assign m_axi_awsize_o = AxiSizeLine;
  assign m_axi_awburst_o = AxiBurstIncr;
  assign m_axi_awuser_o = write_cmd_out.poison;
  assign m_axi_wvalid_o = write_out_valid && port_en_i && !w_sent_q;
  assign m_axi_wdata_o = write_cmd_out.data;
  assign m_axi_wstrb_o = write_cmd_out.strb;
  assign m_axi_wlast_o = 1'b1;
  assign m_axi_wuser_o = write_cmd_out.poison;

  assign aw_fire = m_axi_awvalid_o && m_axi_awready_i;
  assign w_fire = m_axi_wvalid_o && m_axi_wready_i;
  assign write_pop = write_out_valid && port_en_i && (aw_sent_q || aw_fire) && (w_sent_q || w_fire);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_sent_q <= 1'b0;
      w_sent_q  <= 1'b0;
    end else if (write_pop) begin
      aw_sent_q <= 1'b0;
      w_sent_q  <= 1'b0;
    end else begin
      aw_sent_q <= aw_sent_q || aw_fire;
      w_sent_q  <= w_sent_q || w_fire;
    end
  end

  // Invalidate completion queue
  jy_fifo #(
      .Depth(InvDepth),
      .Width(TagWidth)
  ) u_inv_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (1'b0),
      .in_valid_i (inv_push),
      .in_ready_o (inv_in_ready),
      .in_data_i  (req_msg_i.hdr.tag),
      .out_valid_o(inv_out_valid),
      .out_ready_i(inv_pop),
      .out_data_o (inv_tag),
      .count_o    (unused_inv_count)
  );

  // Pick B or an invalidate completion
  // Keep a choice shown and not taken until cmp_ready_i
  always_comb begin
    if (cmp_hold_q) begin
      cmp_sel_inv = cmp_sel_inv_q;
    end else if (inv_out_valid && m_axi_bvalid_i) begin
      cmp_sel_inv = cmp_prefer_inv_q;
    end else begin
      cmp_sel_inv = inv_out_valid;
    end
  end

  // Send completions, or drop them during link down
  assign cmp_valid_o = port_en_i && !link_down_i && (cmp_sel_inv ? inv_out_valid : m_axi_bvalid_i);
  assign m_axi_bready_o = port_en_i && (link_down_i || (cmp_ready_i && !cmp_sel_inv));
  assign inv_pop = inv_out_valid && port_en_i && (link_down_i || (cmp_ready_i && cmp_sel_inv));
  assign b_fire = m_axi_bvalid_i && m_axi_bready_o;

  always_comb begin
    cmp_msg_o = '0;
    cmp_msg_o.full = 1'b1;
    cmp_msg_o.be = '1;
    cmp_msg_o.hdr.cls = MC_MEM_REQ_RSP;
    if (cmp_sel_inv) begin
      cmp_msg_o.hdr.opcode = OP_CMP_INV;
      cmp_msg_o.hdr.tag = inv_tag;
    end else begin
      cmp_msg_o.hdr.opcode = OP_CMP;
      cmp_msg_o.hdr.tag = m_axi_bid_i;
      cmp_msg_o.hdr.flag = m_axi_bresp_i[1];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmp_hold_q <= 1'b0;
      cmp_sel_inv_q <= 1'b0;
      cmp_prefer_inv_q <= 1'b0;
    end else begin
      cmp_hold_q <= cmp_valid_o && !cmp_ready_i;
      cmp_sel_inv_q <= cmp_sel_inv;
      if (cmp_valid_o && cmp_ready_i && inv_out_valid && m_axi_bvalid_i) begin
        cmp_prefer_inv_q <= !cmp_sel_inv;
      end
    end
  end

  // Pass R straight through, so read data is queued in the R cycle
  assign rdata_valid_o  = port_en_i && !link_down_i && m_axi_rvalid_i;
  assign m_axi_rready_o = port_en_i && (link_down_i || rdata_ready_i);
  assign r_fire         = m_axi_rvalid_i && m_axi_rready_o;

  always_comb begin
    rdata_msg_o = '0;
    rdata_msg_o.hdr.cls = MC_MEM_DATA;
    rdata_msg_o.hdr.opcode = OP_RD_DATA;
    rdata_msg_o.hdr.tag = m_axi_rid_i;
    rdata_msg_o.hdr.poison = m_axi_rresp_i[1];
    rdata_msg_o.full = 1'b1;
    rdata_msg_o.be = '1;
    rdata_msg_o.data = m_axi_rdata_i;
  end

  // Update the in-flight vector
  always_comb begin
    inflight_d = inflight_q;
    if (read_push || inv_push) inflight_d[req_index] = 1'b1;
    if (write_push) inflight_d[wr_index] = 1'b1;
    if (r_fire) inflight_d[tag_index(m_axi_rid_i)] = 1'b0;
    if (b_fire) inflight_d[tag_index(m_axi_bid_i)] = 1'b0;
    if (inv_pop) inflight_d[tag_index(inv_tag)] = 1'b0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inflight_q <= '0;
      proto_events_q <= '0;
    end else begin
      inflight_q <= inflight_d;
      proto_events_q <= proto_events_d;
    end
  end

  assign drained_o = ~|inflight_q;
  assign proto_events_o = proto_events_q;

  // Output handshakes
  `JY_ASSERT(ar_hold_a,
             (m_axi_arvalid_o && !m_axi_arready_i && port_en_i) |=> (m_axi_arvalid_o || !port_en_i))
  `JY_ASSERT(ar_stable_a, (m_axi_arvalid_o && !m_axi_arready_i && port_en_i) |=> ($stable
                          ({m_axi_arid_o, m_axi_araddr_o}) || !port_en_i))
  `JY_ASSERT(aw_hold_a,
             (m_axi_awvalid_o && !m_axi_awready_i && port_en_i) |=> (m_axi_awvalid_o || !port_en_i))
  `JY_ASSERT(aw_stable_a, (m_axi_awvalid_o && !m_axi_awready_i && port_en_i) |=> ($stable
                          ({m_axi_awid_o, m_axi_awaddr_o, m_axi_awuser_o}) || !port_en_i))
  `JY_ASSERT(w_hold_a,
             (m_axi_wvalid_o && !m_axi_wready_i && port_en_i) |=> (m_axi_wvalid_o || !port_en_i))
  `JY_ASSERT(w_stable_a, (m_axi_wvalid_o && !m_axi_wready_i && port_en_i) |=> ($stable
                         ({m_axi_wdata_o, m_axi_wstrb_o, m_axi_wuser_o}) || !port_en_i))
  `JY_ASSERT(cmp_hold_a,
             (cmp_valid_o && !cmp_ready_i) |=> (cmp_valid_o || !port_en_i || link_down_i))
  `JY_ASSERT(cmp_stable_a, (cmp_valid_o && !cmp_ready_i) |=> ($stable(cmp_msg_o)
                           || !port_en_i || link_down_i))
  `JY_ASSERT(rdata_hold_a,
             (rdata_valid_o && !rdata_ready_i) |=> (rdata_valid_o || !port_en_i || link_down_i))
  `JY_ASSERT(rdata_stable_a, (rdata_valid_o && !rdata_ready_i) |=> ($stable(rdata_msg_o)
                             || !port_en_i || link_down_i))

  // AXI response handshakes
  `JY_ASSERT_HANDSHAKE_EN(r_in_a, m_axi_rvalid_i, m_axi_rready_o,
                          {m_axi_rid_i, m_axi_rdata_i, m_axi_rresp_i}, port_en_i)
  `JY_ASSERT_HANDSHAKE_EN(b_in_a, m_axi_bvalid_i, m_axi_bready_o, {m_axi_bid_i, m_axi_bresp_i},
                          port_en_i)

  // Responses for tags in flight
  `JY_ASSERT(r_known_a, m_axi_rvalid_i |-> (tag_in_range(m_axi_rid_i) && inflight_q[tag_index(
                        m_axi_rid_i)]))
  `JY_ASSERT(b_known_a, m_axi_bvalid_i |-> (tag_in_range(m_axi_bid_i) && inflight_q[tag_index(
                        m_axi_bid_i)]))
  `JY_ASSERT(r_last_a, m_axi_rvalid_i |-> m_axi_rlast_i)
  `JY_ASSERT(r_b_distinct_a, (r_fire && b_fire) |-> (m_axi_rid_i != m_axi_bid_i))

  // Receive classes
  `JY_ASSERT(req_class_a, req_valid_i |-> (req_msg_i.hdr.cls == MC_MEM_REQ_RSP))
  `JY_ASSERT(wr_class_a, wr_valid_i |-> (wr_msg_i.hdr.cls == MC_MEM_DATA))

  // Closed port
  `JY_ASSERT(
      closed_a,
      !port_en_i |-> !(req_ready_o || wr_ready_o || m_axi_rready_o || m_axi_bready_o || m_axi_arvalid_o || m_axi_awvalid_o || m_axi_wvalid_o))

  `JY_ASSERT_KNOWN(ar_valid_known_a, m_axi_arvalid_o)
  `JY_ASSERT_KNOWN(aw_valid_known_a, m_axi_awvalid_o)
  `JY_ASSERT_KNOWN(w_valid_known_a, m_axi_wvalid_o)
  `JY_ASSERT_KNOWN(cmp_valid_known_a, cmp_valid_o)
  `JY_ASSERT_KNOWN(rdata_valid_known_a, rdata_valid_o)
  `JY_ASSERT_KNOWN(ready_known_a, {req_ready_o, wr_ready_o, m_axi_rready_o, m_axi_bready_o})

endmodule
