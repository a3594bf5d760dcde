// Jerycho-C2C device top level

`include "jy_assert.svh"

module jy_c2c
  import jy_pkg::*;
  import jy_reg_pkg::*;
#(
  parameter bit          CACHE_EN = 1'b1,
  parameter int unsigned SPARE_LANES = 2,
  parameter int unsigned LLRB_DEPTH = 256,
  parameter int unsigned MEM_TRACKERS = 256,
  parameter int unsigned CACHE_TRACKERS = 128,
  localparam int unsigned PhyLanes = Lanes + SPARE_LANES
) (
  input  logic                               clk_i,
  input  logic                               por_rst_ni,
  input  logic                               rst_ni,

  // Lanes
  input  logic [PhyLanes-1:0][LaneWidth-1:0] lane_rx_data_i,
  input  logic [PhyLanes-1:0]                lane_rx_lock_i,
  output logic [PhyLanes-1:0][LaneWidth-1:0] lane_tx_data_o,

  // Sideband
  input  logic                               sb_rx_i,
  output logic                               sb_tx_o,

  // AXI4 manager, write address
  output logic                               m_axi_awvalid_o,
  input  logic                               m_axi_awready_i,
  output logic [AxiIdWidth-1:0]              m_axi_awid_o,
  output logic [AxiAddrWidth-1:0]            m_axi_awaddr_o,
  output logic [7:0]                         m_axi_awlen_o,
  output logic [2:0]                         m_axi_awsize_o,
  output logic [1:0]                         m_axi_awburst_o,
  output logic                               m_axi_awuser_o,

  // AXI4 manager, write data
  output logic                               m_axi_wvalid_o,
  input  logic                               m_axi_wready_i,
  output logic [AxiDataWidth-1:0]            m_axi_wdata_o,
  output logic [AxiStrbWidth-1:0]            m_axi_wstrb_o,
  output logic                               m_axi_wlast_o,
  output logic                               m_axi_wuser_o,

  // AXI4 manager, write response
  input  logic                               m_axi_bvalid_i,
  output logic                               m_axi_bready_o,
  input  logic [AxiIdWidth-1:0]              m_axi_bid_i,
  input  logic [1:0]                         m_axi_bresp_i,

  // AXI4 manager, read address
  output logic                               m_axi_arvalid_o,
  input  logic                               m_axi_arready_i,
  output logic [AxiIdWidth-1:0]              m_axi_arid_o,
  output logic [AxiAddrWidth-1:0]            m_axi_araddr_o,
  output logic [7:0]                         m_axi_arlen_o,
  output logic [2:0]                         m_axi_arsize_o,
  output logic [1:0]                         m_axi_arburst_o,

  // AXI4 manager, read data
  input  logic                               m_axi_rvalid_i,
  output logic                               m_axi_rready_o,
  input  logic [AxiIdWidth-1:0]              m_axi_rid_i,
  input  logic [AxiDataWidth-1:0]            m_axi_rdata_i,
  input  logic [1:0]                         m_axi_rresp_i,
  input  logic                               m_axi_rlast_i,

  // Accelerator cache
  input  logic                               cache_req_valid_i,
  output logic                               cache_req_ready_o,
  input  cache_req_t                         cache_req_i,
  output logic                               cache_snp_valid_o,
  input  logic                               cache_snp_ready_i,
  output cache_snp_t                         cache_snp_o,
  output logic                               cache_cmp_valid_o,
  input  logic                               cache_cmp_ready_i,
  output cache_cmp_t                         cache_cmp_o,
  input  logic                               cache_srsp_valid_i,
  output logic                               cache_srsp_ready_o,
  input  cache_srsp_t                        cache_srsp_i,
  input  logic                               cache_dat_valid_i,
  output logic                               cache_dat_ready_o,
  input  cache_dat_t                         cache_dat_i,
  output logic                               cache_flush_req_o,
  input  logic                               cache_flush_ack_i,

  // Registers
  input  logic                               psel_i,
  input  logic                               penable_i,
  input  logic                               pwrite_i,
  input  logic [ApbAddrWidth-1:0]            paddr_i,
  input  logic [ApbDataWidth-1:0]            pwdata_i,
  input  logic [ApbDataWidth/8-1:0]          pstrb_i,
  input  logic [2:0]                         pprot_i,
  output logic                               pready_o,
  output logic [ApbDataWidth-1:0]            prdata_o,
  output logic                               pslverr_o,

  // Interrupt
  output logic                               irq_o
);

  // Resets
  logic por_rst_n;
  logic func_rst_n;
  logic sticky_we;
  logic port_en;

  // Link stack
  logic [NumClasses-1:0]     tx_valid;
  logic [NumClasses-1:0]     tx_ready;
  link_msg_t [NumClasses-1:0] tx_msg;
  logic [NumClasses-1:0]     rx_valid;
  logic [NumClasses-1:0]     rx_ready;
  link_msg_t [NumClasses-1:0] rx_msg;
  logic                      link_down;
  logic                      mem_drained;
  logic                      cache_drained;
  csr_ctrl_t                 csr_ctrl;
  ide_ctrl_t                 ide_ctrl;
  ll_status_t                ll_status;
  ide_status_t               ide_status;
  phy_status_t               phy_status;
  corr_events_t              corr_events;
  fec_event_t                fec_event;
  uncorr_event_t             uncorr_event;
  logic                      class_absent;
  proto_events_t             mem_proto_events;
  proto_events_t             cache_proto_events;
  proto_events_t             proto_events;

  jy_rst_ctrl u_rst_ctrl (
    .clk_i      (clk_i),
    .por_rst_ni (por_rst_ni),
    .rst_ni     (rst_ni),
    .por_rst_no (por_rst_n),
    .func_rst_no(func_rst_n),
    .sticky_we_o(sticky_we),
    .port_en_o  (port_en)
  );

  jy_c2c_link #(
    .Role      (ROLE_DEVICE),
    .CacheEn   (CACHE_EN),
    .SpareLanes(SPARE_LANES),
    .LlrbDepth (LLRB_DEPTH)
  ) u_link (
    .clk_i         (clk_i),
    .rst_ni        (func_rst_n),
    .lane_data_i   (lane_rx_data_i),
    .lane_lock_i   (lane_rx_lock_i),
    .lane_data_o   (lane_tx_data_o),
    .sb_rx_i       (sb_rx_i),
    .sb_tx_o       (sb_tx_o),
    .tx_valid_i    (tx_valid),
    .tx_ready_o    (tx_ready),
    .tx_msg_i      (tx_msg),
    .rx_valid_o    (rx_valid),
    .rx_ready_i    (rx_ready),
    .rx_msg_o      (rx_msg),
    .port_en_i     (port_en),
    .link_down_o   (link_down),
    .drained_i     (mem_drained && cache_drained),
    .csr_ctrl_i    (csr_ctrl),
    .ide_ctrl_i    (ide_ctrl),
    .ll_status_o   (ll_status),
    .ide_status_o  (ide_status),
    .phy_status_o  (phy_status),
    .corr_events_o (corr_events),
    .fec_event_o   (fec_event),
    .uncorr_event_o(uncorr_event),
    .class_absent_o(class_absent)
  );

  jy_memtrk #(
    .Trackers(MEM_TRACKERS)
  ) u_memtrk (
    .clk_i             (clk_i),
    .rst_ni            (func_rst_n),
    .port_en_i         (port_en),
    .link_down_i       (link_down),
    .req_valid_i       (rx_valid[CiMemReqRsp]),
    .req_ready_o       (rx_ready[CiMemReqRsp]),
    .req_msg_i         (rx_msg[CiMemReqRsp]),
    .wr_valid_i        (rx_valid[CiMemData]),
    .wr_ready_o        (rx_ready[CiMemData]),
    .wr_msg_i          (rx_msg[CiMemData]),
    .cmp_valid_o       (tx_valid[CiMemReqRsp]),
    .cmp_ready_i       (tx_ready[CiMemReqRsp]),
    .cmp_msg_o         (tx_msg[CiMemReqRsp]),
    .rdata_valid_o     (tx_valid[CiMemData]),
    .rdata_ready_i     (tx_ready[CiMemData]),
    .rdata_msg_o       (tx_msg[CiMemData]),
    .m_axi_awvalid_o   (m_axi_awvalid_o),
    .m_axi_awready_i   (m_axi_awready_i),
    .m_axi_awid_o      (m_axi_awid_o),
    .m_axi_awaddr_o    (m_axi_awaddr_o),
    .m_axi_awlen_o     (m_axi_awlen_o),
    .m_axi_awsize_o    (m_axi_awsize_o),
    .m_axi_awburst_o   (m_axi_awburst_o),
    .m_axi_awuser_o    (m_axi_awuser_o),
    .m_axi_wvalid_o    (m_axi_wvalid_o),
    .m_axi_wready_i    (m_axi_wready_i),
    .m_axi_wdata_o     (m_axi_wdata_o),
    .m_axi_wstrb_o     (m_axi_wstrb_o),
    .m_axi_wlast_o     (m_axi_wlast_o),
    .m_axi_wuser_o     (m_axi_wuser_o),
    .m_axi_bvalid_i    (m_axi_bvalid_i),
    .m_axi_bready_o    (m_axi_bready_o),
    .m_axi_bid_i       (m_axi_bid_i),
    .m_axi_bresp_i     (m_axi_bresp_i),
    .m_axi_arvalid_o   (m_axi_arvalid_o),
    .m_axi_arready_i   (m_axi_arready_i),
    .m_axi_arid_o      (m_axi_arid_o),
    .m_axi_araddr_o    (m_axi_araddr_o),
    .m_axi_arlen_o     (m_axi_arlen_o),
    .m_axi_arsize_o    (m_axi_arsize_o),
    .m_axi_arburst_o   (m_axi_arburst_o),
    .m_axi_rvalid_i    (m_axi_rvalid_i),
    .m_axi_rready_o    (m_axi_rready_o),
    .m_axi_rid_i       (m_axi_rid_i),
    .m_axi_rdata_i     (m_axi_rdata_i),
    .m_axi_rresp_i     (m_axi_rresp_i),
    .m_axi_rlast_i     (m_axi_rlast_i),
    .drained_o         (mem_drained),
    .proto_events_o    (mem_proto_events)
  );

  if (CACHE_EN) begin : g_cache
    jy_cachetrk #(
      .Trackers(CACHE_TRACKERS)
    ) u_cachetrk (
      .clk_i             (clk_i),
      .rst_ni            (func_rst_n),
      .port_en_i         (port_en),
      .link_down_i       (link_down),
      .snp_valid_i       (rx_valid[CiCacheReq]),
      .snp_ready_o       (rx_ready[CiCacheReq]),
      .snp_msg_i         (rx_msg[CiCacheReq]),
      .go_valid_i        (rx_valid[CiCacheRsp]),
      .go_ready_o        (rx_ready[CiCacheRsp]),
      .go_msg_i          (rx_msg[CiCacheRsp]),
      .data_valid_i      (rx_valid[CiCacheData]),
      .data_ready_o      (rx_ready[CiCacheData]),
      .data_msg_i        (rx_msg[CiCacheData]),
      .req_valid_o       (tx_valid[CiCacheReq]),
      .req_ready_i       (tx_ready[CiCacheReq]),
      .req_msg_o         (tx_msg[CiCacheReq]),
      .rsp_valid_o       (tx_valid[CiCacheRsp]),
      .rsp_ready_i       (tx_ready[CiCacheRsp]),
      .rsp_msg_o         (tx_msg[CiCacheRsp]),
      .dat_valid_o       (tx_valid[CiCacheData]),
      .dat_ready_i       (tx_ready[CiCacheData]),
      .dat_msg_o         (tx_msg[CiCacheData]),
      .cache_req_valid_i (cache_req_valid_i),
      .cache_req_ready_o (cache_req_ready_o),
      .cache_req_i       (cache_req_i),
      .cache_snp_valid_o (cache_snp_valid_o),
      .cache_snp_ready_i (cache_snp_ready_i),
      .cache_snp_o       (cache_snp_o),
      .cache_cmp_valid_o (cache_cmp_valid_o),
      .cache_cmp_ready_i (cache_cmp_ready_i),
      .cache_cmp_o       (cache_cmp_o),
      .cache_srsp_valid_i(cache_srsp_valid_i),
      .cache_srsp_ready_o(cache_srsp_ready_o),
      .cache_srsp_i      (cache_srsp_i),
      .cache_dat_valid_i (cache_dat_valid_i),
      .cache_dat_ready_o (cache_dat_ready_o),
      .cache_dat_i       (cache_dat_i),
      .cache_flush_req_o (cache_flush_req_o),
      .cache_flush_ack_i (cache_flush_ack_i),
      .drained_o         (cache_drained),
      .proto_events_o    (cache_proto_events)
    );
  end else begin : g_no_cache
    // Tie off the absent cache classes
    assign tx_valid[CiCacheData:CiCacheReq] = '0;
    assign tx_msg[CiCacheData:CiCacheReq] = '0;
    assign rx_ready[CiCacheData:CiCacheReq] = '1;
    assign cache_req_ready_o = 1'b0;
    assign cache_snp_valid_o = 1'b0;
    assign cache_snp_o = '0;
    assign cache_cmp_valid_o = 1'b0;
    assign cache_cmp_o = '0;
    assign cache_srsp_ready_o = 1'b0;
    assign cache_dat_ready_o = 1'b0;
    assign cache_flush_req_o = 1'b0;
    assign cache_drained = 1'b1;
    assign cache_proto_events = '0;
  end

  // Merge logged protocol errors
  always_comb begin
    proto_events = mem_proto_events | cache_proto_events;
    proto_events.cache_class_absent = proto_events.cache_class_absent | class_absent;
  end

  jy_csr #(
    .CacheEn      (CACHE_EN),
    .SpareLanes   (SPARE_LANES),
    .LlrbDepth    (LLRB_DEPTH),
    .MemTrackers  (MEM_TRACKERS),
    .CacheTrackers(CACHE_TRACKERS)
  ) u_csr (
    .clk_i            (clk_i),
    .por_rst_ni       (por_rst_n),
    .rst_ni           (func_rst_n),
    .sticky_we_i      (sticky_we),
    .psel_i           (psel_i),
    .penable_i        (penable_i),
    .pwrite_i         (pwrite_i),
    .paddr_i          (paddr_i),
    .pwdata_i         (pwdata_i),
    .pstrb_i          (pstrb_i),
    .pprot_i          (pprot_i),
    .pready_o         (pready_o),
    .prdata_o         (prdata_o),
    .pslverr_o        (pslverr_o),
    .ctrl_o           (csr_ctrl),
    .ll_status_i      (ll_status),
    .phy_status_i     (phy_status),
    .corr_events_i    (corr_events),
    .uncorr_event_i   (uncorr_event),
    .proto_events_i   (proto_events),
    .fec_event_i      (fec_event),
    .ide_ctrl_o       (ide_ctrl),
    .ide_status_i     (ide_status),
    .irq_o            (irq_o)
  );

endmodule
