// Jerycho-C2C top-level testbench

`timescale 1ns / 1ps

`ifndef JY_CACHE_EN
`define JY_CACHE_EN 1
`endif
`ifndef JY_SPARE_LANES
`define JY_SPARE_LANES 2
`endif
`ifndef JY_LLRB_DEPTH
`define JY_LLRB_DEPTH 256
`endif
`ifndef JY_MEM_TRACKERS
`define JY_MEM_TRACKERS 256
`endif
`ifndef JY_CACHE_TRACKERS
`define JY_CACHE_TRACKERS 128
`endif
`ifndef JY_WIRE_CYCLES
`define JY_WIRE_CYCLES 40
`endif
`ifndef JY_FAR_CACHE_EN
`define JY_FAR_CACHE_EN `JY_CACHE_EN
`endif
`ifndef JY_DUT
`define JY_DUT jy_c2c
`endif

module tb;
  import jy_pkg::*;
  import jy_reg_pkg::*;
  import tb_model_pkg::*;
  import tb_random_pkg::*;

  localparam bit          CacheEn = `JY_CACHE_EN;
  localparam int unsigned SpareLanes = `JY_SPARE_LANES;
  localparam int unsigned LlrbDepth = `JY_LLRB_DEPTH;
  localparam int unsigned MemTrackers = `JY_MEM_TRACKERS;
  localparam int unsigned CacheTrackers = `JY_CACHE_TRACKERS;
  localparam bit          FarCacheEn = `JY_FAR_CACHE_EN;
  localparam logic [31:0] LlCapLow = 32'h0000_0001 | ((LlrbDepth - 1) << 8);
  localparam int unsigned PhyLanes = Lanes + SpareLanes;
  localparam int unsigned WireCycles = `JY_WIRE_CYCLES;
  localparam longint      LinkUpBound = 200_000;

  // Clock, cycle count and resets
  logic   clk = 1'b0;
  longint cycle = 0;
  logic   por_rst_n;
  logic   rst_n;
  logic   far_rst_n;

  always #1.25 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // Lanes and sideband
  logic [PhyLanes-1:0][LaneWidth-1:0] dev_lane_tx;
  logic [PhyLanes-1:0][LaneWidth-1:0] dev_lane_rx;
  logic [PhyLanes-1:0]                dev_lane_lock;
  logic [PhyLanes-1:0][LaneWidth-1:0] far_lane_tx;
  logic [PhyLanes-1:0][LaneWidth-1:0] far_lane_rx;
  logic [PhyLanes-1:0]                far_lane_lock;
  logic                               dev_sb_tx;
  logic                               far_sb_tx;
  logic [WireCycles-1:0]              sb_to_far = '0;
  logic [WireCycles-1:0]              sb_to_dev = '0;

  // AXI
  logic                    awvalid;
  logic                    awready;
  logic [AxiIdWidth-1:0]   awid;
  logic [AxiAddrWidth-1:0] awaddr;
  logic [7:0]              awlen;
  logic [2:0]              awsize;
  logic [1:0]              awburst;
  logic                    awuser;
  logic                    wvalid;
  logic                    wready;
  logic [AxiDataWidth-1:0] wdata;
  logic [AxiStrbWidth-1:0] wstrb;
  logic                    wlast;
  logic                    wuser;
  logic                    bvalid;
  logic                    bready;
  logic [AxiIdWidth-1:0]   bid;
  logic [1:0]              bresp;
  logic                    arvalid;
  logic                    arready;
  logic [AxiIdWidth-1:0]   arid;
  logic [AxiAddrWidth-1:0] araddr;
  logic [7:0]              arlen;
  logic [2:0]              arsize;
  logic [1:0]              arburst;
  logic                    rvalid;
  logic                    rready;
  logic [AxiIdWidth-1:0]   rid;
  logic [AxiDataWidth-1:0] rdata;
  logic [1:0]              rresp;
  logic                    rlast;

  // Cache port
  logic        cache_req_valid;
  logic        cache_req_ready;
  cache_req_t  cache_req;
  logic        cache_snp_valid;
  logic        cache_snp_ready;
  cache_snp_t  cache_snp;
  logic        cache_cmp_valid;
  logic        cache_cmp_ready;
  cache_cmp_t  cache_cmp;
  logic        cache_srsp_valid;
  logic        cache_srsp_ready;
  cache_srsp_t cache_srsp;
  logic        cache_dat_valid;
  logic        cache_dat_ready;
  cache_dat_t  cache_dat;
  logic        cache_flush_req;
  logic        cache_flush_ack;

  // APB
  logic                      psel = 1'b0;
  logic                      penable = 1'b0;
  logic                      pwrite = 1'b0;
  logic [ApbAddrWidth-1:0]   paddr = '0;
  logic [ApbDataWidth-1:0]   pwdata = '0;
  logic [ApbDataWidth/8-1:0] pstrb = '0;
  logic                      pready;
  logic [ApbDataWidth-1:0]   prdata;
  logic                      pslverr;
  logic                      irq;

  // Plusargs
  string  model_plusargs[] = '{"requests", "cache_requests", "mem_lines", "host_lines", "snoop_percent",
                               "read_percent", "write32_percent", "partial_percent", "inv_percent",
                               "poison_percent", "slverr_permille", "gap_percent", "rx_stall_percent",
                               "burst", "measure", "depth", "expect_full", "expect_wrap_ack",
                               "expect_credit_llcrd", "expect_cache_credits", "expect_reuse", "expect_phases",
                               "even_mix", "expect_host_reinit", "expect_no_retry", "expect_retried",
                               "expect_fec", "expect_beat_full", "ack_hold_at", "ack_hold_idles",
                               "expect_late_reads", "expect_beats", "expect_cut", "expect_cut_beat",
                               "expect_cut_frames", "expect_error_flit", "expect_window"};
  string  test_name;
  string  case_name;
  int     value;
  longint link_up_cycle;
  string  event_name;
  int     event_at;
  int     event_lane;
  logic [ApbDataWidth-1:0] expect_corr;
  logic [ApbDataWidth-1:0] expect_err;
  logic [ApbDataWidth-1:0] proto_allowed;
  bit     check_first_access = 1'b0;
  int     flips = 0;
  int     flips_done = 0;
  int     flip_at = 2000;
  int     flip_spacing = 1537;
  bit     flip_exact = 1'b0;
  string  fault_plan;
  string  host_fault_plan;
  int     outage_cycles = 400;
  int     outage_ppm = 300_000;
  int     error_ppm = 0;
  logic [ApbDataWidth-1:0] expect_err_mask;
  logic [ApbDataWidth-1:0] forbid_corr;
  bit     check_flush = 1'b0;
  bit     expect_held_snoop = 1'b0;
  bit     check_training = 1'b0;
  longint train_restarts = 0;
  longint sb_frames_dropped = 0;
  int unsigned cache_flushes = 0;
  logic [ApbDataWidth-1:0] ack_timer;
  logic [ApbDataWidth-1:0] far_ack_timer = {14'h0, FlushTimerDefault, AckForceDefault};
  longint cache_held_snoops = 0;
  longint cache_first_presented = 0;
  longint cache_first_done = 0;
  longint cache_first_worst = 0;
  longint last_progress = 0;
  logic [ApbDataWidth-1:0] register_value;
  string  error_plan = "1.proto.1.malformed";
  bit     error_restart = 1'b0;
  bit     check_cap = 1'b0;
  logic [ApbDataWidth-1:0] expect_info;
  logic [ApbDataWidth-1:0] expect_info_mask;
  bit     check_lanes = 1'b0;
  bit     check_reports = 1'b0;
  bit     expect_from_model = 1'b0;
  logic [MaxPhyLanes-1:0] lane_disable = '0;

  // 256-byte flits: the enable of each end, and the checks of the mode's registers
  localparam bit          Flit256Cap = LlrbDepth / 4 - 1 >= 22;
  bit     flit256 = 1'b0;
  bit     far_flit256 = 1'b0;
  bit     mode_test = 1'b0;
  bit     check_fec = 1'b0;
  bit     far_first_access = 1'b0;
  int     mode_after = 0;
  int     event_beat = -1;
  int     event_beat_side = 0;
  int     event_replay = 0;
  int     event_frames = 0;
  int     event_owed = 0;
  int     event_req = -1;
  int     event_req_delay = 0;
  bit     irq_watch = 1'b0;
  longint irq_rise = -1;
  int     event_init = -1;
  int     expect_error_beat = -1;
  string  burst_plan;
  string  sweep_plan;

  // Resets placed after an INIT.Param at bring-up, and the checks of the drain status and LL_CAP
  int     reset_after_init = -1;
  int     reset_into_frame = -1;
  longint ll_reset_written = -1;
  int     reset_cycles = 4;
  longint link_back_bound = LinkUpBound;
  bit     drain_check = 1'b0;
  bit     drain_checked = 1'b0;
  bit     flush_hold = 1'b0;
  bit     cap_check = 1'b0;
  int     cap_checks = 0;
  longint dev_release = -1;
  longint far_release = -1;
  longint link_back_at = -1;
  localparam logic [ApbDataWidth-1:0] CapInitFields = 32'h00ff_00f0;

  // LL_Reset at the device's INIT.Param, before it with INIT.Param held back, and in a training state
  bit     init_stall = 1'b0;
  int     stall_wait = 300;
  int     stall_gap = 0;
  int     stall_hold = 500;
  int     init_lag = -1;
  int     train_target = 6;
  int     train_offset = 0;
  bit     train_mode_change = 1'b0;
  longint far_init_at = -1;
  longint case_clear = -1;
  longint case_reset = -1;
  longint case_far_clears = 0;
  longint device_inits[$];
  longint device_init_last = 0;
  longint host_hello_at = -1;
  localparam logic [ApbDataWidth-1:0] FarWrap = LlrbDepth - 1;

  // Random streams of the lane set-up and the single bit errors
  tb_random lane_random = new($sformatf("%m.lanes"));
  tb_random flip_random = new($sformatf("%m.flips"));

  // Link encryption of both ends
`include "tb_ide.svh"

  // Far end
  logic                       far_link_down;
`ifdef JY_FAR_RTL
  logic      [NumClasses-1:0] far_tx_valid;
  logic      [NumClasses-1:0] far_tx_ready;
  link_msg_t [NumClasses-1:0] far_tx_msg;
  logic      [NumClasses-1:0] far_rx_valid;
  logic      [NumClasses-1:0] far_rx_ready;
  link_msg_t [NumClasses-1:0] far_rx_msg;
  csr_ctrl_t                  far_ctrl;
  ll_status_t                 far_ll_status;
  phy_status_t                far_phy_status;
  corr_events_t               far_corr_events;
  uncorr_event_t              far_uncorr_event;
  logic                       far_class_absent;
  logic                       far_ll_reset = 1'b0;
  logic                       far_init_stall = 1'b0;
  logic                       far_retrain = 1'b0;
`endif

  // Device under test
  `JY_DUT #(
    .CACHE_EN      (CacheEn),
    .SPARE_LANES   (SpareLanes),
    .LLRB_DEPTH    (LlrbDepth),
    .MEM_TRACKERS  (MemTrackers),
    .CACHE_TRACKERS(CacheTrackers)
  ) dut (
    .clk_i             (clk),
    .por_rst_ni        (por_rst_n),
    .rst_ni            (rst_n),
    .lane_rx_data_i    (dev_lane_rx),
    .lane_rx_lock_i    (dev_lane_lock),
    .lane_tx_data_o    (dev_lane_tx),
    .sb_rx_i           (sb_to_dev[WireCycles-1]),
    .sb_tx_o           (dev_sb_tx),
    .m_axi_awvalid_o   (awvalid),
    .m_axi_awready_i   (awready),
    .m_axi_awid_o      (awid),
    .m_axi_awaddr_o    (awaddr),
    .m_axi_awlen_o     (awlen),
    .m_axi_awsize_o    (awsize),
    .m_axi_awburst_o   (awburst),
    .m_axi_awuser_o    (awuser),
    .m_axi_wvalid_o    (wvalid),
    .m_axi_wready_i    (wready),
    .m_axi_wdata_o     (wdata),
    .m_axi_wstrb_o     (wstrb),
    .m_axi_wlast_o     (wlast),
    .m_axi_wuser_o     (wuser),
    .m_axi_bvalid_i    (bvalid),
    .m_axi_bready_o    (bready),
    .m_axi_bid_i       (bid),
    .m_axi_bresp_i     (bresp),
    .m_axi_arvalid_o   (arvalid),
    .m_axi_arready_i   (arready),
    .m_axi_arid_o      (arid),
    .m_axi_araddr_o    (araddr),
    .m_axi_arlen_o     (arlen),
    .m_axi_arsize_o    (arsize),
    .m_axi_arburst_o   (arburst),
    .m_axi_rvalid_i    (rvalid),
    .m_axi_rready_o    (rready),
    .m_axi_rid_i       (rid),
    .m_axi_rdata_i     (rdata),
    .m_axi_rresp_i     (rresp),
    .m_axi_rlast_i     (rlast),
    .cache_req_valid_i (cache_req_valid),
    .cache_req_ready_o (cache_req_ready),
    .cache_req_i       (cache_req),
    .cache_snp_valid_o (cache_snp_valid),
    .cache_snp_ready_i (cache_snp_ready),
    .cache_snp_o       (cache_snp),
    .cache_cmp_valid_o (cache_cmp_valid),
    .cache_cmp_ready_i (cache_cmp_ready),
    .cache_cmp_o       (cache_cmp),
    .cache_srsp_valid_i(cache_srsp_valid),
    .cache_srsp_ready_o(cache_srsp_ready),
    .cache_srsp_i      (cache_srsp),
    .cache_dat_valid_i (cache_dat_valid),
    .cache_dat_ready_o (cache_dat_ready),
    .cache_dat_i       (cache_dat),
    .cache_flush_req_o (cache_flush_req),
    .cache_flush_ack_i (cache_flush_ack),
    .psel_i            (psel),
    .penable_i         (penable),
    .pwrite_i          (pwrite),
    .paddr_i           (paddr),
    .pwdata_i          (pwdata),
    .pstrb_i           (pstrb),
    .pprot_i           (3'b000),
    .pready_o          (pready),
    .prdata_o          (prdata),
    .pslverr_o         (pslverr),
    .irq_o             (irq)
  );

  // Host end of the link, the host-role RTL instance where the file list asks for it
`ifdef JY_FAR_RTL
  jy_c2c_link #(
    .Role      (ROLE_HOST),
    .CacheEn   (FarCacheEn),
    .SpareLanes(SpareLanes),
    .LlrbDepth (LlrbDepth)
  ) far_end (
    .clk_i         (clk),
    .rst_ni        (far_rst_n),
    .lane_data_i   (far_lane_rx),
    .lane_lock_i   (far_lane_lock),
    .lane_data_o   (far_lane_tx),
    .sb_rx_i       (sb_to_far[WireCycles-1]),
    .sb_tx_o       (far_sb_tx),
    .tx_valid_i    (far_tx_valid),
    .tx_ready_o    (far_tx_ready),
    .tx_msg_i      (far_tx_msg),
    .rx_valid_o    (far_rx_valid),
    .rx_ready_i    (far_rx_ready),
    .rx_msg_o      (far_rx_msg),
    .port_en_i     (1'b1),
    .link_down_o   (far_link_down),
    .drained_i     (1'b1),
    .csr_ctrl_i    (far_ctrl),
    .ll_status_o   (far_ll_status),
    .phy_status_o  (far_phy_status),
    .corr_events_o (far_corr_events),
    .uncorr_event_o(far_uncorr_event),
    .class_absent_o(far_class_absent)
  );
`else
  tb_hend #(
    .PhyLanes(PhyLanes)
  ) far_end (
    .clk_i      (clk),
    .rst_ni     (far_rst_n),
    .cycle_i    (cycle),
    .lane_data_i(far_lane_rx),
    .lane_lock_i(far_lane_lock),
    .lane_data_o(far_lane_tx),
    .sb_rx_i    (sb_to_far[WireCycles-1]),
    .sb_tx_o    (far_sb_tx),
    .link_down_o(far_link_down)
  );
`endif

  // Wires each way
  tb_lane_channel #(
    .PhyLanes  (PhyLanes),
    .WireCycles(WireCycles)
  ) to_far (
    .clk_i    (clk),
    .cycle_i  (cycle),
    .side_i   (0),
    .tx_data_i(dev_lane_tx),
    .rx_data_o(far_lane_rx),
    .rx_lock_o(far_lane_lock)
  );

  tb_lane_channel #(
    .PhyLanes  (PhyLanes),
    .WireCycles(WireCycles)
  ) to_dev (
    .clk_i    (clk),
    .cycle_i  (cycle),
    .side_i   (1),
    .tx_data_i(far_lane_tx),
    .rx_data_o(dev_lane_rx),
    .rx_lock_o(dev_lane_lock)
  );

  // Sideband wires, with bit errors placed on the frames of each sender
  logic sb_flip_to_far;
  logic sb_flip_to_dev;

  tb_sideband_faults #(
    .Side(0)
  ) sb_faults_to_far (
    .clk_i  (clk),
    .cycle_i(cycle),
    .rst_ni (por_rst_n && rst_n),
    .line_i (dev_sb_tx),
    .flip_o (sb_flip_to_far)
  );

  tb_sideband_faults #(
    .Side(1)
  ) sb_faults_to_dev (
    .clk_i  (clk),
    .cycle_i(cycle),
    .rst_ni (far_rst_n),
    .line_i (far_sb_tx),
    .flip_o (sb_flip_to_dev)
  );

  always @(posedge clk) begin
    sb_to_far <= {sb_to_far[WireCycles-2:0], dev_sb_tx ^ sb_flip_to_far};
    sb_to_dev <= {sb_to_dev[WireCycles-2:0], far_sb_tx ^ sb_flip_to_dev};
  end

  // Memory and cache models
  tb_axi_mem memory (
    .clk_i    (clk),
    .rst_ni   (por_rst_n && rst_n),
    .cycle_i  (cycle),
    .awvalid_i(awvalid),
    .awready_o(awready),
    .awid_i   (awid),
    .awaddr_i (awaddr),
    .awlen_i  (awlen),
    .awsize_i (awsize),
    .awburst_i(awburst),
    .awuser_i (awuser),
    .wvalid_i (wvalid),
    .wready_o (wready),
    .wdata_i  (wdata),
    .wstrb_i  (wstrb),
    .wlast_i  (wlast),
    .wuser_i  (wuser),
    .bvalid_o (bvalid),
    .bready_i (bready),
    .bid_o    (bid),
    .bresp_o  (bresp),
    .arvalid_i(arvalid),
    .arready_o(arready),
    .arid_i   (arid),
    .araddr_i (araddr),
    .arlen_i  (arlen),
    .arsize_i (arsize),
    .arburst_i(arburst),
    .rvalid_o (rvalid),
    .rready_i (rready),
    .rid_o    (rid),
    .rdata_o  (rdata),
    .rresp_o  (rresp),
    .rlast_o  (rlast)
  );

  if (CacheEn) begin : g_cache
    tb_cache cache (
      .clk_i       (clk),
      .rst_ni      (por_rst_n && rst_n),
      .cycle_i     (cycle),
      .req_valid_o (cache_req_valid),
      .req_ready_i (cache_req_ready),
      .req_o       (cache_req),
      .snp_valid_i (cache_snp_valid),
      .snp_ready_o (cache_snp_ready),
      .snp_i       (cache_snp),
      .cmp_valid_i (cache_cmp_valid),
      .cmp_ready_o (cache_cmp_ready),
      .cmp_i       (cache_cmp),
      .srsp_valid_o(cache_srsp_valid),
      .srsp_ready_i(cache_srsp_ready),
      .srsp_o      (cache_srsp),
      .dat_valid_o (cache_dat_valid),
      .dat_ready_i (cache_dat_ready),
      .dat_o       (cache_dat),
      .flush_req_i (cache_flush_req),
      .flush_ack_o (cache_flush_ack)
    );
  end else begin : g_no_cache
    assign cache_req_valid = 1'b0;
    assign cache_req = '0;
    assign cache_snp_ready = 1'b1;
    assign cache_cmp_ready = 1'b1;
    assign cache_srsp_valid = 1'b0;
    assign cache_srsp = '0;
    assign cache_dat_valid = 1'b0;
    assign cache_dat = '0;
    assign cache_flush_ack = cache_flush_req;

    // The cache port stays quiet without the cache channels
    assert property (@(posedge clk) disable iff (!por_rst_n || !rst_n) !cache_snp_valid && !cache_cmp_valid)
      else $error("cache port active in a build without the cache channels");
  end

`ifdef JY_FAR_RTL
  tb_host_agent host (
    .clk_i      (clk),
    .rst_ni     (far_rst_n),
    .cycle_i    (cycle),
    .link_down_i(far_link_down),
    .tx_valid_o (far_tx_valid),
    .tx_ready_i (far_tx_ready),
    .tx_msg_o   (far_tx_msg),
    .rx_valid_i (far_rx_valid),
    .rx_ready_o (far_rx_ready),
    .rx_msg_i   (far_rx_msg)
  );
`endif

  // Register defaults at the far end
  function automatic logic [CreditWidth-1:0] advertised(int unsigned index);
    case (index)
      CiCacheReq: return CacheEn ? CrdCacheReqDefault : '0;
      CiCacheRsp: return CacheEn ? CrdCacheRspDefault : '0;
      CiCacheData: return CacheEn ? CrdCacheDataDefault : '0;
      CiMemReqRsp: return CrdMemReqRspDefault;
      default: return CrdMemDataDefault;
    endcase
  endfunction

  // Credits that the host end advertises, the device's advertisement unless a test changes them
  logic [CreditWidth-1:0] far_credits[NumClasses];

  function automatic logic [CreditWidth-1:0] far_default(int unsigned index);
    if (index <= CiCacheData && FarCacheEn && !CacheEn) begin
      case (index)
        CiCacheReq: return CrdCacheReqDefault;
        CiCacheRsp: return CrdCacheRspDefault;
        default: return CrdCacheDataDefault;
      endcase
    end
    return advertised(index);
  endfunction

`ifdef JY_FAR_RTL
  always_comb begin
    far_ctrl = '0;
    for (int c = 0; c < NumClasses; c++) far_ctrl.rx_credits[c] = far_credits[c];
    far_ctrl.ack_force_threshold = far_ack_timer[7:0];
    far_ctrl.flush_timer = far_ack_timer[17:8];
    far_ctrl.flit256_en = far_flit256;
    far_ctrl.ll_reset = far_ll_reset;
    far_ctrl.ll_init_stall = far_init_stall;
    far_ctrl.retrain_request = far_retrain;
  end
`endif

  // Lane taps for the flit monitors
  always @(posedge clk) begin
    jy_lane_tap(0, cycle, 576'(dev_lane_tx), int'(PhyLanes));
    jy_lane_tap(1, cycle, 576'(far_lane_tx), int'(PhyLanes));
  end

  // Credit bound at the far end: the device advertises its register defaults
  function automatic longint far_tx_credit(int unsigned index);
`ifdef JY_FAR_RTL
    return longint'(far_ll_status.tx_credit[index]);
`else
    return jy_hend_get($sformatf("link.tx_credit_%0d", index));
`endif
  endfunction

  always @(posedge clk) begin
    if (far_rst_n && !far_link_down) begin
      for (int c = 0; c < NumClasses; c++) begin
        if (far_tx_credit(c) > longint'(advertised(c))) begin
          $error("credit: host transmit counter of class %0d is %0d, above the %0d advertised", c,
                 far_tx_credit(c), advertised(c));
        end
      end
    end
  end

  // Uncorrectable events at the far end
  bit expect_link_error = 1'b0;
  bit event_fired = 1'b0;
  bit event_resets_device = 1'b0;

  function automatic bit far_error_allowed(uncorr_cause_e cause);
    return expect_link_error || (cause == UE_FAR_RESET && event_fired && event_resets_device);
  endfunction

`ifdef JY_FAR_RTL
  always @(posedge clk) begin
    if (far_rst_n && far_uncorr_event.valid && !far_error_allowed(far_uncorr_event.cause)) begin
      $error("far end: uncorrectable event, cause %0d, info %h", far_uncorr_event.cause, far_uncorr_event.info);
    end
  end
`else
  // The C host end counts uncorrectable events and far resets apart, each from its own start
  longint far_uncorr_seen = 0;
  longint far_resets_seen = 0;

  always @(posedge clk) begin
    longint count;
    count = jy_hend_get("link.uncorrectable");
    if (far_rst_n && count > far_uncorr_seen && !far_error_allowed(UE_NONE)) begin
      $error("far end: %0d uncorrectable event(s), first cause %0d", count - far_uncorr_seen,
             jy_hend_get("link.ue_cause"));
    end
    far_uncorr_seen = count;
    count = jy_hend_get("link.far_resets");
    if (far_rst_n && count > far_resets_seen && !far_error_allowed(UE_FAR_RESET)) begin
      $error("far end: the device's link layer restarted without a device reset");
    end
    far_resets_seen = count;
  end
`endif

  // Outputs hold their reset values during power-on reset
  always @(posedge clk) begin
    if (!por_rst_n && cycle > 1) begin
      if (awvalid !== 1'b0 || wvalid !== 1'b0 || arvalid !== 1'b0 || rready !== 1'b0 || bready !== 1'b0
          || awlen !== 8'd0 || awsize !== AxiSizeLine || awburst !== AxiBurstIncr || wlast !== 1'b1
          || arlen !== 8'd0 || arsize !== AxiSizeLine || arburst !== AxiBurstIncr) begin
        $error("reset: AXI outputs differ from their reset values");
      end
      if (cache_req_ready !== 1'b0 || cache_snp_valid !== 1'b0 || cache_cmp_valid !== 1'b0
          || cache_srsp_ready !== 1'b0 || cache_dat_ready !== 1'b0 || cache_flush_req !== 1'b0) begin
        $error("reset: cache port outputs differ from their reset values");
      end
      if (pready !== 1'b1 || prdata !== '0 || pslverr !== 1'b0 || irq !== 1'b0 || dev_lane_tx !== '0) begin
        $error("reset: APB, interrupt or lane outputs differ from their reset values");
      end
    end
  end

  // Register access
  task automatic apb_wait_ready(input logic [ApbAddrWidth-1:0] addr);
    int waited;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (pready !== 1'b1 && waited < 16);
    if (pready !== 1'b1) $error("apb: access to %h got no ready in 16 cycles", addr);
  endtask

  task automatic apb_write(input logic [ApbAddrWidth-1:0] addr, input logic [ApbDataWidth-1:0] data);
    @(posedge clk);
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= 1'b1;
    paddr <= addr;
    pwdata <= data;
    pstrb <= '1;
    @(posedge clk);
    penable <= 1'b1;
    apb_wait_ready(addr);
    if (pslverr) $error("apb: write to %h returned an error", addr);
    psel <= 1'b0;
    penable <= 1'b0;
  endtask

  task automatic apb_read(input logic [ApbAddrWidth-1:0] addr, output logic [ApbDataWidth-1:0] data);
    @(posedge clk);
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= 1'b0;
    paddr <= addr;
    pstrb <= '0;
    @(posedge clk);
    penable <= 1'b1;
    apb_wait_ready(addr);
    data = prdata;
    if (pslverr) $error("apb: read of %h returned an error", addr);
    psel <= 1'b0;
    penable <= 1'b0;
  endtask

  // Compare one register with its expected value
  task automatic expect_register(input logic [ApbAddrWidth-1:0] addr, input logic [ApbDataWidth-1:0] expected,
                                 input logic [ApbDataWidth-1:0] mask, input string name);
    logic [ApbDataWidth-1:0] data;
    apb_read(addr, data);
    if ((data & mask) !== (expected & mask)) begin
      $error("registers: %s reads %h, expected %h under mask %h", name, data, expected, mask);
    end
  endtask

  // BUILD_CONFIG of this build
  function automatic logic [ApbDataWidth-1:0] build_config();
    return (32'($clog2(CacheTrackers)) << 16) | (32'($clog2(MemTrackers)) << 12) | (32'($clog2(LlrbDepth)) << 8)
        | (32'(SpareLanes) << 4) | 32'(CacheEn);
  endfunction

  // Check the reset values that do not depend on the link
  task automatic check_reset_registers();
    logic [ApbDataWidth-1:0] build;
    logic [ApbDataWidth-1:0] data;
    build = build_config();
    expect_register(RegBuildConfig, build, '1, "BUILD_CONFIG");
    expect_register(RegLlCapLo, LlCapLow, '1, "LL_CAP low");
    expect_register(RegRxCrdCtrlLo, CacheEn ? 32'h0401_0020 : 32'h0, '1, "RX_CRD_CTRL low");
    expect_register(RegRxCrdCtrlHi, 32'h0000_8020, '1, "RX_CRD_CTRL high");
    expect_register(RegAckTimerLo, 32'h0000_2010, '1, "ACK_TIMER low");
    expect_register(RegDefeatureLo, 32'h0, '1, "DEFEATURE low");
    expect_register(RegErrStatus, 32'h0, '1, "ERR_STATUS");

    // An offset with no register is refused
    apb_read_refused(12'h038);
    apb_read_refused(12'hffc);
  endtask

  task automatic apb_read_refused(input logic [ApbAddrWidth-1:0] addr);
    @(posedge clk);
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= 1'b0;
    paddr <= addr;
    @(posedge clk);
    penable <= 1'b1;
    apb_wait_ready(addr);
    if (!pslverr || prdata !== '0) $error("apb: read of %h with no register was not refused", addr);
    psel <= 1'b0;
    penable <= 1'b0;
  endtask

  // The device may hold no more transmit credits than the host end advertises
  task automatic check_device_credits();
    logic [ApbDataWidth-1:0] low;
    logic [ApbDataWidth-1:0] high;
    logic [2*ApbDataWidth-1:0] both;
    apb_read(RegTxCrdLo, low);
    apb_read(RegTxCrdHi, high);
    both = {high, low};
    for (int c = 0; c < NumClasses; c++) begin
      logic [CreditWidth-1:0] count;
      count = both[CreditWidth*c+:CreditWidth];

      // Mem Req_Rsp spans both words, which are read at different times, so only its high word is compared
      if (c == CiMemReqRsp) count[1:0] = 2'b00;
      if (count > (advertised(c) == 0 ? '0 : far_credits[c])) begin
        $error("credit: device transmit counter of class %0d is %0d, above the %0d advertised", c, count,
               advertised(c) == 0 ? '0 : far_credits[c]);
      end
    end
  endtask

  // Device receive lane that the host end's transmit lane reaches
  function automatic int unsigned device_rx_lane(int unsigned lane);
    return to_dev.reversed ? PhyLanes - 1 - lane : lane;
  endfunction

  // Host end transmit lanes that the device must leave out of its report, dead or on a disabled receive lane
  function automatic bit device_drops(int unsigned lane);
    return to_dev.dead[lane] || lane_disable[device_rx_lane(lane)];
  endfunction

  // Tell the host end which transmit lanes are dead, so that it checks both lanes-good reports. A bit error in
  // training may cost a working lane its judgment, so with errors on the lanes the reports are checked only where
  // a test asks with +check_reports.
  function automatic void tell_model_lanes();
    longint dead_to_far;
    longint dead_to_dev;
    dead_to_far = 0;
    dead_to_dev = 0;
    for (int lane = 0; lane < PhyLanes; lane++) begin
      dead_to_far[lane] = to_far.dead[lane];
      dead_to_dev[lane] = device_drops(lane);
    end
    jy_model_set("lanes_dead_to_far", dead_to_far);
    jy_model_set("lanes_dead_to_dev", dead_to_dev);
    jy_model_set("lane_reports_known", longint'((error_ppm == 0 && event_name != "outage") || check_reports));
  endfunction

  // Read the lane registers and compare them with the lanes that the testbench killed or reversed
  task automatic check_lane_registers(input string when);
    logic [MaxPhyLanes-1:0]    device_report;
    logic [MaxPhyLanes-1:0]    host_report;
    logic [ApbDataWidth-1:0]   expected_status;
    logic [ApbDataWidth-1:0]   expected_locked;
    logic [ApbDataWidth-1:0]   expected_good;
    logic [3*ApbDataWidth-1:0] expected_map;
    logic [3*ApbDataWidth-1:0] map;
    logic [ApbDataWidth-1:0]   data;
    int unsigned               host_select[MaxPhyLanes];
    int unsigned               width;
    int unsigned               logical;

`ifndef JY_FAR_RTL
    // Wait for the host end's PHY, which counts its training once it sees the device's start of data. A bit
    // error in that word costs the host end its attempt, so allow the start-of-data limit and two trainings.
    for (int waited = 0; jy_hend_get("phy_up") == 0; waited++) begin
      if (waited == 20000) $fatal(1, "tb: host end PHY not up 20000 cycles after the device's link %s", when);
      @(posedge clk);
    end
`endif

    // Form both reports by transmit lane, and the locks and good lanes by device receive lane
    device_report = '0;
    host_report = '0;
    expected_locked = '0;
    expected_good = '0;
    for (int lane = 0; lane < PhyLanes; lane++) begin
      device_report[lane] = !device_drops(lane);
      host_report[lane] = !to_far.dead[lane];
      expected_locked[device_rx_lane(lane)] = !to_dev.dead[lane] && !to_dev.lock_lost[lane];
      expected_good[device_rx_lane(lane)] = !device_drops(lane);
    end
    width = ($countones(device_report) < Lanes || $countones(host_report) < Lanes) ? Lanes / 2 : Lanes;

    // Give logical lanes to the good host transmit lanes in ascending order until the width is filled
    expected_map = '0;
    for (int n = 0; n < Lanes; n++) expected_map[ApbDataWidth*(n/6)+LaneIdWidth*(n%6)+:LaneIdWidth] = '1;
    logical = 0;
    for (int lane = 0; lane < MaxPhyLanes; lane++) begin
      host_select[lane] = 31;
      if (lane < PhyLanes && device_report[lane] && logical < width) begin
        expected_map[ApbDataWidth*(logical/6)+LaneIdWidth*(logical%6)+:LaneIdWidth] =
            LaneIdWidth'(device_rx_lane(lane));
        host_select[lane] = logical;
        logical++;
      end
    end
    expected_status = 32'h0000_0703 | (width == Lanes ? 32'h0 : 32'h10);
    $display("tb: lane registers %s at cycle %0d: device report %05x, host report %05x, x%0d expected",
             when, cycle, device_report, host_report, width);

    // Read and compare the status, lock and good lane registers
    expect_register(RegTrainCtrl, 32'(lane_disable[PhyLanes-1:0]) << 8, '1, "TRAIN_CTRL");
    expect_register(RegLinkStatus, expected_status, 32'h0000_0f3f, "LINK_STATUS");
    expect_register(RegLaneStatus, expected_locked, '1, "LANE_STATUS");
    expect_register(RegLaneGood, expected_good, '1, "LANE_GOOD");

    // Read the map and compare it field by field, then the unused bits
    for (int word = 0; word < 3; word++) begin
      apb_read(RegLaneMap0 + ApbAddrWidth'(4 * word), data);
      map[ApbDataWidth*word+:ApbDataWidth] = data;
    end
    $display("tb: LANE_MAP0 to LANE_MAP2 read %h %h %h", map[31:0], map[63:32], map[95:64]);
    for (int n = 0; n < Lanes; n++) begin
      logic [LaneIdWidth-1:0] seen;
      logic [LaneIdWidth-1:0] expected;
      seen = map[ApbDataWidth*(n/6)+LaneIdWidth*(n%6)+:LaneIdWidth];
      expected = expected_map[ApbDataWidth*(n/6)+LaneIdWidth*(n%6)+:LaneIdWidth];
      if (seen !== expected) $error("registers: LANE_MAP entry %0d is %0d %s, expected %0d", n, seen, when, expected);
    end
    for (int word = 0; word < 3; word++) begin
      logic [ApbDataWidth-1:0] unused;
      unused = word < 2 ? 32'hc000_0000 : 32'hfff0_0000;
      if ((map[ApbDataWidth*word+:ApbDataWidth] & unused) !== '0) begin
        $error("registers: LANE_MAP%0d reads %h %s, its unused bits set", word, map[ApbDataWidth*word+:ApbDataWidth],
               when);
      end
    end

    // Compare the device's map with the lane select that the host end's deskew markers showed on its lanes
    for (int lane = 0; lane < PhyLanes; lane++) begin
      int select;
      select = jy_lane_select(1, lane);
      if (select < 0) begin
        $error("lanes: the host end was not sending data %s", when);
        break;
      end
      if (select != int'(host_select[lane])) begin
        $error("lanes: host end deskew markers put logical lane %0d on transmit lane %0d %s, expected %0d", select,
               lane, when, host_select[lane]);
      end else if (select < Lanes
                   && map[ApbDataWidth*(select/6)+LaneIdWidth*(select%6)+:LaneIdWidth] != device_rx_lane(lane)) begin
        $error("lanes: LANE_MAP entry %0d is %0d %s, but the host end's markers put it on device receive lane %0d",
               select, map[ApbDataWidth*(select/6)+LaneIdWidth*(select%6)+:LaneIdWidth], when, device_rx_lane(lane));
      end
    end

`ifdef JY_FAR_RTL
    check_far_lanes(when, host_report, width);
`else
    // Check that the host end sends on the lanes the device's report allows, and that the device's map undoes it
    for (int lane = 0; lane < PhyLanes; lane++) begin
      longint select;
      select = jy_hend_get($sformatf("phy.tx_select_%0d", lane));
      if (select != longint'(host_select[lane])) begin
        $error("lanes: host end transmit lane %0d carries logical lane %0d %s, expected %0d", lane, select, when,
               host_select[lane]);
      end else if (select < Lanes) begin
        logic [LaneIdWidth-1:0] entry;
        entry = map[ApbDataWidth*(select/6)+LaneIdWidth*(select%6)+:LaneIdWidth];
        if (entry != device_rx_lane(lane)) begin
          $error("lanes: LANE_MAP entry %0d is %0d %s, but the host end sends it to device receive lane %0d", select,
                 entry, when, device_rx_lane(lane));
        end
      end
    end

    // Compare the repair and degrade counters with the host end's count of the same trainings
    expect_register(RegCntRepair, 32'(jy_hend_get("phy.repairs")), '1, "CNT_REPAIR");
    expect_register(RegCntDegrade, 32'(jy_hend_get("phy.degrades")), '1, "CNT_DEGRADE");
`endif
  endtask

`ifdef JY_FAR_RTL
  // Far end receive lane that the device's transmit lane reaches
  function automatic int unsigned far_rx_lane(int unsigned lane);
    return to_far.reversed ? PhyLanes - 1 - lane : lane;
  endfunction

  // Compare the host-role RTL's own lane status with the device's transmit lane select, seen in its markers
  task automatic check_far_lanes(input string when, input logic [MaxPhyLanes-1:0] far_report, input int unsigned width);
    logic [MaxPhyLanes-1:0] expected_good;
    int unsigned            logical;
    expected_good = '0;
    logical = 0;
    for (int lane = 0; lane < PhyLanes; lane++) begin
      int select;
      int unsigned expected;
      expected_good[far_rx_lane(lane)] = far_report[lane];
      expected = 31;
      if (far_report[lane] && logical < width) begin
        expected = logical;
        logical++;
      end
      select = jy_lane_select(0, lane);
      if (select != int'(expected)) begin
        $error("lanes: device deskew markers put logical lane %0d on transmit lane %0d %s, expected %0d", select, lane,
               when, expected);
      end else if (select < Lanes && far_phy_status.lane_map[select] != LaneIdWidth'(far_rx_lane(lane))) begin
        $error("lanes: far end receive map entry %0d is %0d %s, but the device's markers put it on its lane %0d",
               select, far_phy_status.lane_map[select], when, far_rx_lane(lane));
      end
    end
    for (int n = int'(width); n < Lanes; n++) begin
      if (far_phy_status.lane_map[n] != '1) begin
        $error("lanes: far end receive map entry %0d is %0d %s, beyond the x%0d width", n, far_phy_status.lane_map[n],
               when, width);
      end
    end
    if (far_phy_status.lanes_good[PhyLanes-1:0] !== expected_good[PhyLanes-1:0]) begin
      $error("lanes: far end good receive lanes %05x %s, expected %05x", far_phy_status.lanes_good, when,
             expected_good);
    end
    if (far_phy_status.width_x8 !== (width != Lanes)) begin
      $error("lanes: far end width x8 flag is %0b %s at x%0d", far_phy_status.width_x8, when, width);
    end
    $display("tb: far end lane status %s: good %05x, receive map checked against the device's markers", when,
             far_phy_status.lanes_good);
  endtask
`endif

  // Tell the host end its enable, and the flit monitors the flit size of the next link session
  function automatic void tell_model_mode();
    jy_model_set("flit256", longint'(far_flit256));
    jy_model_set("lanes_flit256", longint'(flit256 && far_flit256 && Flit256Cap));
  endfunction

  // FLIT_MODE once the link is up: both enables, both capabilities and the mode in use
  task automatic check_flit_mode(input string when);
    logic [ApbDataWidth-1:0] expected;
    logic                    active;
    active = flit256 && far_flit256 && Flit256Cap;
    expected = 32'(flit256) | (32'(Flit256Cap) << 8) | (32'(Flit256Cap) << 9) | (32'(far_flit256 && Flit256Cap) << 10)
        | (32'(active) << 16);
    $display("tb: FLIT_MODE %s expected %h, 256-byte flits %s", when, expected, active ? "in use" : "not in use");
    expect_register(RegFlitMode, expected, 32'h0001_0701, {"FLIT_MODE ", when});
`ifdef JY_FAR_RTL
    if (far_phy_status.flit256 !== active) begin
      $error("far end: its mode in use is %0b %s, expected %0b", far_phy_status.flit256, when, active);
    end
`endif
  endtask

  // FEC counters and log against the errors that the lane model placed on the host end's flits
  task automatic check_fec_registers();
    longint corrected;
    longint uncorrectable;
    longint log;
    corrected = jy_model_get("lanes_fec_corr_1");
    uncorrectable = jy_model_get("lanes_fec_uncorr_1");
    log = jy_model_get("lanes_fec_log_1");
    $display("tb: %0d correctable and %0d uncorrectable flits toward the device, first logged as %h", corrected,
             uncorrectable, 32'(log));
    expect_register(RegCntFecCorr, 32'(corrected), '1, "CNT_FEC_CORR");
    expect_register(RegCntFecUncorr, 32'(uncorrectable), '1, "CNT_FEC_UNCORR");
    expect_register(RegCntCrc, 32'(uncorrectable), '1, "CNT_CRC");
    expect_register(RegFecLog, 32'(log), 32'hc000_0fff, "FEC_LOG");
    expect_register(RegCorrStatus, 32'(corrected != 0) << 9, 32'h200, "CORR_STATUS.FEC_CORRECTED");
    expect_register(RegIrqStatus, 32'(log != 0) << 4, 32'h10, "IRQ_STATUS.FEC");
`ifndef JY_FAR_RTL
    // Compare the host end's own counts with the errors placed on the device's flits
    corrected = jy_model_get("lanes_fec_corr_0");
    uncorrectable = jy_model_get("lanes_fec_uncorr_0");
    $display("tb: %0d correctable and %0d uncorrectable flits toward the host end", corrected, uncorrectable);
    if (jy_hend_get("link.fec_corrected") != corrected || jy_hend_get("link.fec_uncorrectable") != uncorrectable) begin
      $error("far end: the host end corrected %0d flits and found %0d uncorrectable, expected %0d and %0d",
             jy_hend_get("link.fec_corrected"), jy_hend_get("link.fec_uncorrectable"), corrected, uncorrectable);
    end
`endif
  endtask

  // Report the FEC registers, which must be zero where no error reached the lanes
  task automatic report_fec_registers(input bit expect_zero);
    logic [ApbDataWidth-1:0] corrected;
    logic [ApbDataWidth-1:0] uncorrectable;
    logic [ApbDataWidth-1:0] log;
    apb_read(RegCntFecCorr, corrected);
    apb_read(RegCntFecUncorr, uncorrectable);
    apb_read(RegFecLog, log);
    $display("tb: CNT_FEC_CORR %0d, CNT_FEC_UNCORR %0d, FEC_LOG %h", corrected, uncorrectable, log);
    if (expect_zero && (corrected !== '0 || uncorrectable !== '0 || log !== '0)) begin
      $error("registers: the FEC counted or logged a flit on an error-free wire");
    end
  endtask

  // Wait until a transmitter sends the given beat of a flit
  task automatic wait_beat(input int side, input int beat);
    for (int waited = 0; waited < 64 && jy_lane_beat(side) != beat; waited++) @(posedge clk);
    if (jy_lane_beat(side) != beat) $error("tb: side %0d never reached beat %0d of a flit", side, beat);
    $display("tb: event placed at beat %0d of side %0d's flit, cycle %0d", beat, side, cycle);
  endtask

  // Wait until a transmitter sends a replayed flit with more to follow, a Retry flit after some Retry.Frame flits or
  // a flit that starts with chunks owed, as the flit monitor knows them, and then the given beat
  task automatic wait_flit_state(input int side, input int beat);
    int state;
    bit found;
    found = 1'b0;
    for (int waited = 0; waited < 20000 && !found; waited++) begin
      state = jy_lane_flit_state(side);
      found = (event_replay == 0 || state[7:0] >= event_replay) && (event_frames == 0 || state[11:8] == event_frames)
          && (event_owed == 0 || state[19:12] >= event_owed) && (beat < 0 || jy_lane_beat(side) == beat);
      if (!found) @(posedge clk);
    end
    if (!found) begin
      $error("tb: side %0d sent no flit with %0d replays to come, %0d Retry.Frame flits and %0d chunks owed before it",
             side, event_replay, event_frames, event_owed);
    end
    $display("tb: event at beat %0d of side %0d's flit, cycle %0d: %0d replays to come, %0d frames, %0d chunks owed",
             beat, side, cycle, state[7:0], state[11:8], state[19:12]);
  endtask

  // Wait for a Retry.Req of one side on the lanes, clear the correctable status and let it raise the interrupt, then
  // wait the given number of cycles from the Retry.Req's last word, from which the device may send no Retry.Frame
  task automatic wait_retry_req(input int side);
    string  name;
    longint sent;
    name = $sformatf("lanes_req_at_%0d", side);
    for (int waited = 0; waited < 20000 && jy_model_get(name) <= link_up_cycle; waited++) @(posedge clk);
    sent = jy_model_get(name);
    if (sent <= link_up_cycle) $error("tb: side %0d sent no Retry.Req in 20000 cycles", side);
    apb_write(RegCorrStatus, '1);

    // Leave the interrupt to the uncorrectable error where the event waits for one
    if (event_name != "error_ll_reset" && event_name != "error_rst") begin
      apb_write(RegIrqEnable, 32'h2);
      irq_watch = 1'b1;
    end
    while (cycle < sent + event_req_delay) @(posedge clk);
    jy_model_set("window_at", cycle);
    $display("tb: event %0d cycles after the Retry.Req of side %0d, which left the lanes at cycle %0d", cycle - sent, side,
             sent);
  endtask

  // First interrupt after the correctable status was cleared
  always @(posedge clk) begin
    if (irq_watch && irq === 1'b1 && irq_rise < 0) begin
      irq_rise = cycle;
      $display("tb: interrupt at cycle %0d", cycle);
    end
  end

  // Wait for the host end's link to go down after a reset, then to come back
  task automatic wait_link_up();
    longint start;
    start = cycle;
    if ((event_resets_device && !is_case_reset(event_name)) || event_name == "far") begin
      while (far_link_down !== 1'b1 && cycle - start < 5000) @(posedge clk);
      if (far_link_down !== 1'b1) $error("tb: the host end did not see %s", event_name);
    end

    // After LL_Reset at INIT.Param or in training the far end may still hold the old session, so wait for the
    // INIT.Param of the new one
    while (is_case_reset(event_name) && !case_session_started()) begin
      @(posedge clk);
      if (cycle - start > link_back_bound) begin
        $fatal(1, "tb: no INIT.Param of a new session %0d cycles after %s", link_back_bound, event_name);
      end
    end
    while (far_link_down !== 1'b0) begin
      @(posedge clk);
      if (cycle - start > link_back_bound) begin
        $fatal(1, "tb: link not back %0d cycles after %s", link_back_bound, event_name);
      end
    end
    $display("tb: link up again at cycle %0d", cycle);
  endtask

  // The device's link layer comes up within a round trip of the host end's, and the cache waits for it
  task automatic wait_device_up();
    logic [ApbDataWidth-1:0] status;
    status = '0;
    for (int poll = 0; poll < 200 && status[1:0] != 2'b11; poll++) begin
      apb_read(RegLinkStatus, status);
      if (status[1:0] != 2'b11) repeat (100) @(posedge clk);
    end
    if (status[1:0] != 2'b11) $error("registers: LINK_STATUS is %h after link up at the host end", status);
    jy_model_set("device_up", 1);
    if (mode_test) check_flit_mode(event_fired ? {"after ", event_name} : "at bring-up");
  endtask

  // Send the device a flit with a good CRC that it must refuse, and wait for the error interrupt.
  // With error_restart the fault waits for the next link-layer session, after LL_Reset.
  task automatic inject_malformed();
    longint start;
    logic [ApbDataWidth-1:0] cap_before[2];
    logic [ApbDataWidth-1:0] cap_after[2];
    logic [ApbDataWidth-1:0] data;
    apb_write(RegIrqEnable, 32'h1);
    if (check_cap) begin
      apb_read(RegLlCapLo, cap_before[0]);
      apb_read(RegLlCapHi, cap_before[1]);
      $display("tb: LL_CAP %h_%h before the fault", cap_before[1], cap_before[0]);
    end
    if (error_restart) begin
      apb_write(RegLlCtrlLo, 32'h1);
      jy_model_event("device_down");
      while (far_link_down !== 1'b1) @(posedge clk);
      $display("tb: host end down at cycle %0d, planning %s", cycle, error_plan);
    end
    jy_lane_plan(error_plan);
    start = cycle;
    while (irq !== 1'b1) begin
      @(posedge clk);
      if (cycle - start > 20000) $fatal(1, "tb: no uncorrectable error %0d cycles after %s", 20000, error_plan);
    end
    $display("tb: uncorrectable error interrupt at cycle %0d", cycle);
    jy_model_set("device_error_at", cycle);
    jy_model_event("device_down");

    // Read the beat of the device's flit after the lane tap of this cycle
    if (flit256) begin
      @(negedge clk);
      $display("tb: the interrupt came at beat %0d of the device's flit", jy_lane_beat(0));
      if (expect_error_beat >= 0 && jy_lane_beat(0) != expect_error_beat) begin
        $error("tb: the error interrupt came at beat %0d of the device's flit, the test needs beat %0d", jy_lane_beat(0),
               expect_error_beat);
      end
    end

    // Take the cause and ERR_INFO from the model's prediction for a rewritten message
    if (expect_from_model) begin
      expect_err = (32'(jy_model_get("fault_cause")) << 4) | 32'h1;
      expect_info = 32'(jy_model_get("fault_info"));
      expect_info_mask = '1;
      $display("tb: the model expects cause %0d with ERR_INFO %h", expect_err[7:4], expect_info);
      if (expect_err[7:4] == 0) $error("model: the planned fault should leave the link up, but it went down");
      if ($value$plusargs("min_span=%d", value) && jy_model_get("fault_span") < value) begin
        $error("tb: the Retry.Ack came %0d flits after the last one, the test needs %0d", jy_model_get("fault_span"),
               value);
      end
    end
    if (!check_cap) return;

    // Check that the link layer left the active state and that its clear emptied the received values
    apb_read(RegLinkStatus, data);
    if (data[1] !== 1'b0) $error("registers: LINK_STATUS is %h after the error, the link layer is still active", data);
    apb_read(RegErrInfo, data);
    $display("tb: ERR_INFO %h", data);
    if ((data & expect_info_mask) !== (expect_info & expect_info_mask)) begin
      $error("registers: ERR_INFO reads %h, expected %h under mask %h", data, expect_info, expect_info_mask);
    end
    apb_read(RegLlCapLo, cap_after[0]);
    apb_read(RegLlCapHi, cap_after[1]);
    if (cap_after[0] !== LlCapLow || cap_after[1] !== '0) begin
      $error("registers: LL_CAP reads %h_%h after the error, expected %h_%h", cap_after[1], cap_after[0], 32'h0,
             LlCapLow);
    end
  endtask

  // Reset, link-layer reset or lane event in mid-traffic
  task automatic run_event();
    int unsigned flushes_before;
    logic [ApbDataWidth-1:0] data;
    $display("tb: %s at cycle %0d", event_name, cycle);
    flushes_before = cache_flushes;
    $display("tb: %0d reads and %0d writes at the memory", memory.reads.size(), memory.write_resps.size());
    event_fired = 1'b1;
    jy_model_set("device_up", 0);
    // A device taken down by an error tells the model once the error is logged, and LL_Reset once it is written
    if (event_resets_device && event_name != "error_ll_reset" && event_name != "error_rst"
        && event_name != "ll_reset" && event_name != "mode_ll_reset" && event_name != "ide_error"
        && !is_case_reset(event_name)) begin
      jy_model_event("device_down");
    end
    if (cap_check) check_cap_before_event();
    flush_hold = drain_check;
    case (event_name)
      "rst": begin
        rst_n <= 1'b0;
        repeat (reset_cycles) @(posedge clk);
        rst_n <= 1'b1;
        if (ide && ide_first_write) ide_first_key_write();
        apb_read(RegLlCapLo, data);
        if (data !== LlCapLow) $error("registers: LL_CAP low read in the first cycle after rst_ni is %h", data);
        if (flit256) apb_write(RegFlitMode, 32'h1);
        ide_write_controls();
        ide_first_key_check("rst_ni");
      end
      "por": begin
        #0.3 por_rst_n = 1'b0;
        repeat (4) @(posedge clk);
        por_rst_n <= 1'b1;
        // The power-on reset ends three rising edges after the release, one more than rst_ni takes,
        // so the first access starts one cycle later than after rst_ni, its setup phase again in
        // the last cycle of the reset
        @(posedge clk);
        if (ide && ide_first_write) ide_first_key_write();
        apb_read(RegLlCapLo, data);
        if (data !== LlCapLow) $error("registers: LL_CAP low read in the first cycle after the power-on reset is %h", data);
        if (flit256) apb_write(RegFlitMode, 32'h1);
        ide_write_controls();
        ide_first_key_check("por_rst_ni");
      end
      "far": begin
        far_rst_n <= 1'b0;
        repeat (reset_cycles) @(posedge clk);
        far_rst_n <= 1'b1;
        if (far_first_access) begin
          apb_read(RegBuildConfig, data);
          if (data !== build_config()) begin
            $error("registers: BUILD_CONFIG read in the first cycle after the far end's reset is %h", data);
          end
        end
      end
      // Messages that the device sends until the write completes still belong to the old session
      "ll_reset": begin
        apb_write(RegLlCtrlLo, 32'h1);
        ll_reset_written = cycle;
        jy_model_event("device_down");
        check_drain_busy();
        if (ide && ide_first_write) begin
          ide_wait_ll_reset_done();
          ide_first_key_write();
          ide_first_key_check("LL_Reset");
        end
      end
      "ide_error": begin
        ide_inject_fault();
        repeat (300) @(posedge clk);
        apb_write(RegLlCtrlLo, 32'h1);
      end
      "flip": begin
        @(negedge clk);
        if (event_beat_side == 0) to_far.flip_bit(flip_random.upto(Lanes - 1), flip_random.upto(LaneWidth - 1));
        else to_dev.flip_bit(flip_random.upto(Lanes - 1), flip_random.upto(LaneWidth - 1));
      end
      // Both ends take the new enable, which the fresh link layers of the next link up apply
      "mode_ll_reset": begin
        flit256 = mode_after != 0;
        far_flit256 = flit256;
        $display("tb: 256-byte flits %s at both ends, then LL_Reset", flit256 ? "enabled" : "disabled");
        apb_write(RegFlitMode, 32'(flit256));
        tell_model_mode();
        apb_write(RegLlCtrlLo, 32'h1);
        jy_model_event("device_down");
      end
      "error_ll_reset": begin
        inject_malformed();
        check_drain_busy();
        repeat (300) @(posedge clk);
        apb_write(RegLlCtrlLo, 32'h1);
      end
      "error_rst": begin
        inject_malformed();
        rst_n <= 1'b0;
        repeat (4) @(posedge clk);
        rst_n <= 1'b1;
        apb_read(RegErrStatus, data);
        $display("tb: ERR_STATUS read in the first cycle after rst_ni is %h", data);
        if (flit256) apb_write(RegFlitMode, 32'h1);
        if ((data & 32'hf1) !== 32'h51) begin
          $error("registers: ERR_STATUS after rst_ni is %h, expected the malformed flit logged", data);
        end
      end
      "outage": begin
        to_far.error_rate_ppm = outage_ppm;
        to_dev.error_rate_ppm = outage_ppm;
        jy_model_set("in_outage", 1);
        repeat (outage_cycles) @(posedge clk);
        jy_model_set("in_outage", 0);
        to_far.error_rate_ppm = error_ppm;
        to_dev.error_rate_ppm = error_ppm;
        $display("tb: outage over at cycle %0d, %0d and %0d bit errors", cycle, to_far.errors_injected,
                 to_dev.errors_injected);
      end
      "stall_at_init": run_stall_at_init();
      "stall_before_init": run_stall_before_init();
      "train_ll_reset": run_train_ll_reset();
`ifdef JY_FAR_RTL
      "far_stall_at_init": run_far_stall_at_init();
      "far_train_ll_reset": run_far_train_ll_reset();
`endif
      "retrain": apb_write(RegTrainCtrl, 32'h1);
      "kill_lane": begin
        to_far.dead[event_lane] = 1'b1;
        to_dev.dead[event_lane] = 1'b1;
        tell_model_lanes();
      end
      "lock_drop": begin
        to_dev.lock_lost[event_lane] = 1'b1;
        repeat (20) @(posedge clk);
        to_dev.lock_lost[event_lane] = 1'b0;
      end
      default: $fatal(1, "tb: unknown event %s", event_name);
    endcase
    if (cap_check) check_cap_cleared();
    repeat (200) @(posedge clk);
    wait_link_up();
    if (check_flush && cache_flushes == flushes_before) begin
      $error("cache: the link came up again after %s without a cache flush", event_name);
    end
    wait_device_up();
    if (cap_check) check_cap_new_session();
    if (event_resets_device || event_name == "far") ide_bring_up();
    if (check_lanes) check_lane_registers({"after ", event_name});
    if (is_case_reset(event_name)) check_case_reset();
  endtask

  // Model errors become simulator errors
  always @(posedge clk) begin
    int count;
    count = jy_model_errors();
    if (count != 0) $error("model: %0d check(s) failed at cycle %0d", count, cycle);
  end

  // Watchdog
  longint max_cycles = 400_000;

  always @(posedge clk) begin
    if (cycle > max_cycles) $fatal(1, "watchdog: no end after %0d cycles", max_cycles);
  end

  task automatic configure();
    if (!$value$plusargs("test=%s", test_name)) test_name = "mem_random";
    if (!$value$plusargs("case=%s", case_name)) case_name = "";
    if ($value$plusargs("max_cycles=%d", value)) max_cycles = value;
    if ($value$plusargs("latency=%d", value)) memory.latency = value;
    if ($value$plusargs("axi_stall=%d", value)) memory.ready_stall_percent = value;
    if ($value$plusargs("axi_gap=%d", value)) memory.valid_stall_percent = value;
    if ($value$plusargs("in_order=%d", value)) memory.out_of_order = (value == 0);
    if ($value$plusargs("expect_link_error=%d", value)) expect_link_error = value != 0;
    if (!$value$plusargs("event=%s", event_name)) event_name = "";
    void'($value$plusargs("flips=%d", flips));
    check_first_access = $test$plusargs("first_access");
    void'($value$plusargs("flip_at=%d", flip_at));
    flip_exact = $value$plusargs("flip_spacing=%d", flip_spacing);
    void'($value$plusargs("outage_cycles=%d", outage_cycles));
    void'($value$plusargs("outage_ppm=%d", outage_ppm));
    if (!$value$plusargs("expect_err_mask=%h", expect_err_mask)) expect_err_mask = '1;
    if (!$value$plusargs("forbid_corr=%h", forbid_corr)) forbid_corr = '0;
    check_flush = $test$plusargs("expect_flush");
    void'($value$plusargs("far_ack_timer=%h", far_ack_timer));
    if (!$value$plusargs("ack_timer=%h", ack_timer)) ack_timer = '0;
    expect_held_snoop = $test$plusargs("expect_held_snoop");
    check_training = $test$plusargs("expect_restarts=");
    if (expect_held_snoop) jy_model_set("snoop_held_evict", 1);
    if ($value$plusargs("faults=%s", fault_plan)) jy_lane_plan(fault_plan);
    check_cap = $value$plusargs("error_plan=%s", error_plan);
    error_restart = $test$plusargs("error_restart");
    if (!$value$plusargs("expect_info=%h", expect_info)) expect_info = '0;
    if (!$value$plusargs("expect_info_mask=%h", expect_info_mask)) expect_info_mask = '0;
    if (!$value$plusargs("event_at=%d", event_at)) event_at = 3000;
    if (!$value$plusargs("event_lane=%d", event_lane)) event_lane = 5;
    if (!$value$plusargs("expect_corr=%h", expect_corr)) expect_corr = '0;
    if (!$value$plusargs("expect_err=%h", expect_err)) expect_err = '0;
    if (!$value$plusargs("proto_allowed=%h", proto_allowed)) proto_allowed = '0;
    event_resets_device = event_name == "rst" || event_name == "por" || event_name == "ll_reset"
        || event_name == "error_ll_reset" || event_name == "error_rst" || event_name == "mode_ll_reset"
        || event_name == "ide_error" || is_case_reset(event_name);
    if (event_name != "") jy_model_set("link_events", 1);
    if ($value$plusargs("dead_lanes=%h", value)) begin
      for (int lane = 0; lane < PhyLanes; lane++) begin
        to_far.dead[lane] = value[lane];
        to_dev.dead[lane] = value[lane];
      end
    end

    // Lanes dead in one direction only, by transmit lane
    if ($value$plusargs("dead_to_dev=%h", value)) begin
      for (int lane = 0; lane < PhyLanes; lane++) to_dev.dead[lane] |= value[lane];
    end
    if ($value$plusargs("dead_to_far=%h", value)) begin
      for (int lane = 0; lane < PhyLanes; lane++) to_far.dead[lane] |= value[lane];
    end

    // Lane skew, bit offsets and reversal
    if ($value$plusargs("skew=%d", value)) begin
      for (int lane = 0; lane < PhyLanes; lane++) begin
        to_far.skew[lane] = lane_random.upto(value);
        to_dev.skew[lane] = lane_random.upto(value);
      end
      to_far.skew[0] = 0;
      to_dev.skew[0] = 0;
      to_far.skew[Lanes-1] = value;
      to_dev.skew[Lanes-1] = value;
    end
    if ($value$plusargs("bit_offset=%d", value) && value != 0) begin
      for (int lane = 0; lane < PhyLanes; lane++) begin
        to_far.bit_offset[lane] = lane_random.upto(LaneWidth - 1);
        to_dev.bit_offset[lane] = lane_random.upto(LaneWidth - 1);
      end
    end
    if ($value$plusargs("reverse=%d", value)) begin
      to_far.reversed = value != 0;
      to_dev.reversed = value != 0;
    end
    if ($value$plusargs("error_ppm=%d", error_ppm)) begin
      to_far.error_rate_ppm = error_ppm;
      to_dev.error_rate_ppm = error_ppm;
    end
    check_lanes = $test$plusargs("check_lanes");
    check_reports = $test$plusargs("check_reports");
    expect_from_model = $test$plusargs("expect_from_model");
    if ($value$plusargs("lane_disable=%h", value)) lane_disable = MaxPhyLanes'(value);
    tell_model_lanes();

    // Host end credits
    for (int c = 0; c < NumClasses; c++) begin
      far_credits[c] = far_default(c);
      if ($value$plusargs($sformatf("far_credits_%0d=%%d", c), value)) far_credits[c] = value;
      jy_model_set($sformatf("far_credits_%0d", c), longint'(far_credits[c]));
    end

    // Model settings, with the host end's link layer controls
    jy_model_set("cache_en", longint'(CacheEn));
    jy_model_set("far_cache_en", longint'(FarCacheEn));
    jy_model_set("far_llrb_depth", longint'(LlrbDepth));
    jy_model_set("far_ack_force_threshold", longint'(far_ack_timer[7:0]));
    jy_model_set("far_flush_timer", longint'(far_ack_timer[17:8]));
    jy_model_set("llrb_depth", longint'(LlrbDepth));
    for (int c = 0; c < NumClasses; c++) jy_model_set($sformatf("credits_%0d", c), longint'(advertised(c)));
`ifndef JY_FAR_RTL
    jy_model_set("c_host", 1);
    if ($value$plusargs("host_faults=%s", host_fault_plan)) jy_hlink_plan(host_fault_plan);
`endif
    jy_model_set("spare_lanes", longint'(SpareLanes));
    jy_model_set("seed", longint'(test_seed()));
    if ($value$plusargs("model_seed=%d", value)) jy_model_set("seed", longint'(value));
    jy_model_set("wire_cycles", longint'(WireCycles));
    jy_model_set("mem_trackers", longint'(MemTrackers));
    jy_model_set("cache_trackers", longint'(CacheTrackers));
    for (int lane = 0; lane < PhyLanes; lane++) begin
      jy_model_set($sformatf("skew_to_dev_%0d", lane), longint'(to_dev.skew[lane]));
      jy_model_set($sformatf("skew_to_far_%0d", lane), longint'(to_far.skew[lane]));
    end
    foreach (model_plusargs[i]) begin
      if ($value$plusargs({model_plusargs[i], "=%d"}, value)) jy_model_set(model_plusargs[i], longint'(value));
    end

    // 256-byte flits at either end, error bursts and sweeps, and events placed at a beat of a flit
    if ($value$plusargs("flit256=%d", value)) flit256 = value != 0;
    far_flit256 = flit256;
    if ($value$plusargs("far_flit256=%d", value)) far_flit256 = value != 0;
    mode_test = $test$plusargs("flit256=") || $test$plusargs("far_flit256=");
    if (!$value$plusargs("mode_after=%d", mode_after)) mode_after = !flit256;
    if (mode_test) tell_model_mode();
    check_fec = $test$plusargs("check_fec");
    far_first_access = $test$plusargs("far_first_access");
    if ($value$plusargs("bursts=%s", burst_plan)) jy_lane_bursts(burst_plan);
    if ($value$plusargs("sweeps=%s", sweep_plan)) jy_lane_sweeps(sweep_plan);
    void'($value$plusargs("event_beat=%d", event_beat));
    void'($value$plusargs("event_beat_side=%d", event_beat_side));
    void'($value$plusargs("event_replay=%d", event_replay));
    void'($value$plusargs("event_frames=%d", event_frames));
    void'($value$plusargs("event_owed=%d", event_owed));
    void'($value$plusargs("event_req=%d", event_req));
    void'($value$plusargs("event_req_delay=%d", event_req_delay));
    void'($value$plusargs("event_init=%d", event_init));
    void'($value$plusargs("expect_error_beat=%d", expect_error_beat));
    init_stall = $test$plusargs("init_stall");
    void'($value$plusargs("stall_wait=%d", stall_wait));
    void'($value$plusargs("stall_gap=%d", stall_gap));
    void'($value$plusargs("stall_hold=%d", stall_hold));
    void'($value$plusargs("init_lag=%d", init_lag));
    void'($value$plusargs("train_state=%d", train_target));
    void'($value$plusargs("train_offset=%d", train_offset));
    train_mode_change = $test$plusargs("train_mode_change");
    if (stall_gap == 1) $fatal(1, "tb: two APB writes cannot complete 1 cycle apart");
    ide_configure();
  endtask

  // Test sequence
  initial begin
    configure();
    $display("tb: test %s, CACHE_EN %0d, SPARE_LANES %0d", test_name, CacheEn, SpareLanes);
    if (jy_model_start(test_name, case_name) != 0) $fatal(1, "model: cannot start test %s", test_name);

    // Release resets
    repeat (10) @(posedge clk);
    por_rst_n <= 1'b1;
    far_rst_n <= 1'b1;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    $display("tb: resets released at cycle %0d", cycle);

    // Access a register in the first cycle after the functional reset ends
    apb_read(RegLlCapLo, register_value);
    $display("tb: first register read after reset returned %h", register_value);
    if (flit256) begin
      apb_write(RegFlitMode, 32'h1);
      $display("tb: FLIT_MODE.FLIT256_EN set at cycle %0d", cycle);
    end
`ifdef JY_FAR_RTL
    far_init_stall = $test$plusargs("far_init_stall");
`endif
    if (init_stall) begin
      apb_write(RegLlCtrlLo, 32'h2);
      $display("tb: LL_CTRL written 00000002 (LL_Init_Stall) at cycle %0d", cycle);
    end
    if (check_first_access && register_value !== LlCapLow) begin
      $error("registers: LL_CAP low read in the first cycle after reset is %h, expected %h", register_value, LlCapLow);
    end

    $display("tb: checking register reset values");
    check_reset_registers();
    if (ide) ide_check_reset_values("after reset");
    ide_write_controls();

    // Disable receive lanes while training is still in HELLO, before the lanes are judged
    if (lane_disable != '0) begin
      $display("tb: LANE_DISABLE set to %05x at cycle %0d", lane_disable, cycle);
      apb_write(RegTrainCtrl, 32'(lane_disable) << 8);
    end
    if (ack_timer != 0) begin
      $display("tb: ACK_TIMER set to %h", ack_timer);
      apb_write(RegAckTimerLo, ack_timer);
    end

    // Place the event a given time after the host end starts data, to reach the device's first flits
    if (event_init >= 0) begin
      while (jy_lane_beat(1) < 0) begin
        @(posedge clk);
        if (cycle > LinkUpBound) $fatal(1, "tb: the host end sent no data in %0d cycles", LinkUpBound);
      end
      $display("tb: host end data starts at cycle %0d", cycle);
      repeat (event_init) @(posedge clk);
      if (event_beat >= 0) wait_beat(event_beat_side, event_beat);
      run_event();
    end

    // LL_Reset while INIT.Param is held back, once the far end's INIT.Param has reached the device
    if (event_name == "stall_at_init" || event_name == "stall_before_init") begin
      wait_far_init();
      run_event();
    end
`ifdef JY_FAR_RTL
    if (event_name == "far_stall_at_init") begin
      wait_device_init();
      run_event();
    end
`endif

    // Wait for the link
    while (far_link_down === 1'b1 || far_link_down === 1'bx) begin
      @(posedge clk);
      if (cycle > LinkUpBound) $fatal(1, "tb: link not up after %0d cycles", LinkUpBound);
    end
    link_up_cycle = cycle;
    $display("tb: link up at the host end at cycle %0d", cycle);
    if (reset_after_init >= 0 || reset_into_frame >= 0) run_after_init();

    // Run until the model has seen every transaction complete
    wait_device_up();
    ide_bring_up();
    if (check_lanes) check_lane_registers("at bring-up");
    while (jy_model_done() == 0) begin
      if (event_name != "" && !event_fired && cycle >= link_up_cycle + event_at) begin
        if (event_req >= 0) wait_retry_req(event_req);
        else if (event_replay > 0 || event_frames > 0 || event_owed > 0) wait_flit_state(event_beat_side, event_beat);
        else if (event_beat >= 0) wait_beat(event_beat_side, event_beat);
        run_event();
      end
      if (!flip_exact && flips_done < flips && cycle >= link_up_cycle + flip_at + flips_done * flip_spacing) begin
        @(negedge clk);
        if (flips_done % 2 == 0) to_dev.flip_bit(flip_random.upto(Lanes - 1), flip_random.upto(LaneWidth - 1));
        else to_far.flip_bit(flip_random.upto(Lanes - 1), flip_random.upto(LaneWidth - 1));
        flips_done++;
      end
      ide_run_switches();
      if (far_link_down === 1'b0) check_device_credits();
      repeat (100) @(posedge clk);
      if (cycle - last_progress >= 10_000) begin
        last_progress = cycle;
        $display("tb: cycle %0d", cycle);
      end
    end
    $display("tb: traffic complete at cycle %0d, %0d bit errors injected toward the host end, %0d toward the device",
             cycle, to_far.errors_injected, to_dev.errors_injected);
    if (event_name != "" && !event_fired) begin
      $error("tb: traffic ended before the %s planned %0d cycles after link up", event_name, event_at);
    end
    if (check_lanes) check_lane_registers("after traffic");
    ide_final_checks();

    // Errors and events logged at the device
    expect_register(RegErrStatus, expect_err, expect_err_mask, "ERR_STATUS");
    expect_register(RegProtoStatus, 32'h0, ~proto_allowed, "PROTO_STATUS");
    if (expect_from_model) begin
      register_value = 32'(jy_model_get("fault_proto"));
      expect_register(RegProtoStatus, register_value, register_value, "PROTO_STATUS");
    end
    expect_register(RegCorrStatus, expect_corr, expect_corr, "CORR_STATUS");
    expect_register(RegCorrStatus, 32'h0, forbid_corr, "CORR_STATUS");
    if (check_fec) check_fec_registers();
    else if (mode_test) begin
      report_fec_registers(fault_plan == "" && error_ppm == 0 && flips == 0 && burst_plan == "" && sweep_plan == ""
                           && host_fault_plan == "" && event_name == "");
    end
    $display("tb: %0d snoops took a line whose DirtyEvict was held on REQ with the tracker full", cache_held_snoops);
    $display("tb: %0d and %0d sideband bit errors toward the host end and the device, %0d frame errors at the device",
             sb_faults_to_far.errors, sb_faults_to_dev.errors, sb_frames_dropped);
    sb_faults_to_far.check_case();
    sb_faults_to_dev.check_case();
    if (check_training && $value$plusargs("expect_restarts=%d", value) && train_restarts != value) begin
      $error("train: %0d training restart(s) before link up, expected %0d", train_restarts, value);
    end
    if ($test$plusargs("first_cache_request")) begin
      $display("tb: %0d cache reads presented out of reset, %0d completed, accepted at most %0d cycles after",
               cache_first_presented, cache_first_done, cache_first_worst);
      if (cache_first_presented == 0 || cache_first_done != cache_first_presented) begin
        $error("cache: a read presented out of reset was not completed");
      end
    end
    if (expect_held_snoop && cache_held_snoops == 0) begin
      $error("cache: no snoop took a line whose DirtyEvict was held on REQ with the tracker full");
    end
    expect_register(RegLlCtrlLo, 32'h18, 32'h18, "LL_CTRL INIT_State");

    // Let stray messages arrive, then check that nothing is left
    repeat (500) @(posedge clk);
    if (jy_model_final() != 0) $error("model: final checks failed");
    $display("TEST PASSED");
    $finish;
  end

  // Apply planned faults to the words their flits left in, and kill a lane where the plan asks
  always @(negedge clk) begin
    int lane;
    int age;
    int bit_index;
    int action;
    for (int side = 0; side < 2; side++) begin
      action = jy_lane_action(side, lane, age, bit_index);
      while (action != 0) begin
        if (action == 2) begin
          $display("tb: lane %0d dies at cycle %0d", event_lane, cycle);
          to_far.dead[event_lane] = 1'b1;
          to_dev.dead[event_lane] = 1'b1;
          tell_model_lanes();
        end else if (side == 0) begin
          to_far.flip_sent_bit(lane, age, bit_index);
        end else begin
          to_dev.flip_sent_bit(lane, age, bit_index);
        end
        action = jy_lane_action(side, lane, age, bit_index);
      end
    end
  end

  // Single bit errors at least the spacing apart, each placed on a gearbox phase of its direction that no
  // replay has been timed from yet
  always @(negedge clk) begin
    if (flip_exact && link_up_cycle != 0 && flips_done < flips
        && cycle > link_up_cycle + flip_at + flips_done * flip_spacing
        && jy_lane_phase_open(flips_done % 2 == 0 ? 1 : 0, cycle - 1) != 0) begin
      if (flips_done % 2 == 0) to_dev.flip_bit(flip_random.upto(Lanes - 1), flip_random.upto(LaneWidth - 1));
      else to_far.flip_bit(flip_random.upto(Lanes - 1), flip_random.upto(LaneWidth - 1));
      flips_done++;
    end
  end

  // Training with sideband errors: the device reaches ACTIVE within the specification's training bound plus
  // two frame times for each bit error. A restart after the start-of-data timeout adds the timeout, the far
  // end's notice of the restart and another training.
  localparam longint TrainBound = 6144;
  localparam longint SbErrorDelay = 976;
  localparam longint SbNotice = 1018;
  localparam longint SodTimeout = 5368;
  localparam logic [3:0] StateHello = 4'(jy_phy_pkg::TS_HELLO);
  localparam logic [3:0] StateActive = 4'(jy_phy_pkg::TS_ACTIVE);
  logic [3:0] train_state_seen = '0;
  longint     train_start = -1;

  // The training check probes the device's own hierarchy, which a netlist does not keep
`ifndef JY_NETLIST_DUT
  always @(posedge clk) begin
    logic [3:0] state;
    state = dut.phy_status.train_state;
    if (rst_n && por_rst_n && train_start < 0) train_start = cycle;
    if (!check_training || !rst_n || !por_rst_n || link_up_cycle != 0) begin
      train_state_seen = state;
    end else if (state != train_state_seen) begin
      longint errors;
      longint bound;
      errors = sb_faults_to_far.errors + sb_faults_to_dev.errors;
      if (state == StateHello && train_state_seen > StateHello) begin
        train_restarts++;
        $display("tb: training restarts at cycle %0d", cycle);
      end
      if (state == StateActive) begin
        bound = TrainBound + (SodTimeout + SbNotice + TrainBound) * train_restarts + SbErrorDelay * errors;
        $display("tb: device in ACTIVE %0d cycles after reset, %0d restart(s), %0d sideband bit error(s), bound %0d",
                 cycle - train_start, train_restarts, errors, bound);
        if (cycle - train_start > bound) begin
          $error("train: ACTIVE after %0d cycles, bound %0d", cycle - train_start, bound);
        end
      end
      train_state_seen = state;
    end
    if (dut.u_link.u_train.rx_error) sb_frames_dropped++;
  end
`else
  initial begin
    #1;
    if (check_training) $fatal(1, "tb: the training check needs the RTL of the device");
  end
`endif

  // Cache model counters
  if (CacheEn) begin : g_cache_counters
    always @(posedge clk) begin
      cache_flushes <= g_cache.cache.flush_count;
      cache_held_snoops <= g_cache.cache.held_evict_snoops;
      cache_first_presented <= g_cache.cache.first_presented;
      cache_first_done <= g_cache.cache.first_done;
      cache_first_worst <= g_cache.cache.first_accept_worst;
    end
  end

  // Settings of the reset, drain and LL_CAP checks
  initial begin
    void'($value$plusargs("reset_after_init=%d", reset_after_init));
    void'($value$plusargs("reset_into_frame=%d", reset_into_frame));
    void'($value$plusargs("reset_cycles=%d", reset_cycles));
    drain_check = $test$plusargs("drain_check");
    cap_check = $test$plusargs("ll_cap_check");
  end

  // Release of each end's reset
  always @(posedge rst_n) dev_release = cycle;

  always @(posedge far_rst_n) far_release = cycle;

  // Fresh flags in the whole sideband frames of one end, 0 the device and 1 the far end: frames with the flag at
  // 0, rises, and the stop bit cycles of the last of each
  typedef struct {
    longint zeros;
    longint rises;
    longint last_zero;
    longint last_rise;
  } fresh_seen_t;

  function automatic fresh_seen_t fresh_seen(input int side);
    if (side) begin
      return '{sb_faults_to_dev.zero_frames, sb_faults_to_dev.fresh_rises, sb_faults_to_dev.last_zero_end,
               sb_faults_to_dev.last_rise_end};
    end
    return '{sb_faults_to_far.zero_frames, sb_faults_to_far.fresh_rises, sb_faults_to_far.last_zero_end,
             sb_faults_to_far.last_rise_end};
  endfunction

  // The link is back within the far end's notice of the restart, a training and the exchange of INIT.Param,
  // counted from the end of the functional reset, two edges after the release
  localparam longint InitAllowance = 500;
  localparam longint ResetBackBound = SbNotice + TrainBound + InitAllowance;
  localparam longint FrameCycles = 488;

  // The sideband monitor times a frame by its stop bit sample, 340 cycles after the frame starts
  localparam longint StopSample = 340;
  localparam int     ResetSync = 2;

  // An INIT.Param that left with LL_Reset reaches the lanes within this many cycles of the write
  localparam longint InitWindow = 100;
  localparam longint CaseWait = 20_000;
  fresh_seen_t case_fresh;
  fresh_seen_t case_fresh_back;
  bit          case_back = 1'b0;

  // The link must be back by the deadline that a reset placed after INIT.Param sets
  longint back_deadline = -1;

  always @(posedge clk) begin
    if (back_deadline >= 0 && cycle > back_deadline) begin
      $fatal(1, "tb: link not back by cycle %0d, %0d cycles after the %s ended", back_deadline, ResetBackBound,
             event_name);
    end
  end

  // Reset one end or its link layer a planned time after its INIT.Param at bring-up, while its last whole
  // sideband frame still shows the fresh flag at 1. The time is counted from the INIT.Param, or from the start
  // of the first sideband frame after it. The other end must see the flag at 0 and then 1 in whole frames, and
  // the link must come back by itself. The rise must come within five frame times of the end of a reset, because
  // the first four frames after it carry the flag at 0, and in a frame that starts within four frame times of
  // LL_Reset. Each sideband bit error still to come may add two frame times to the training.
  task automatic run_after_init();
    int          side;
    string       name;
    longint      init_at;
    longint      frame_at;
    longint      sb_errors;
    fresh_seen_t earlier;
    fresh_seen_t later;
    longint      reset_end;
    longint      far_clears;
    if (event_name != "rst" && event_name != "far" && event_name != "ll_reset") begin
      $fatal(1, "tb: +reset_after_init and +reset_into_frame need +event=rst, far or ll_reset");
    end
    side = event_name == "far" ? 1 : 0;
    name = $sformatf("lanes_init_at_%0d", side);
    for (int waited = 0; jy_model_get(name) <= 0; waited++) begin
      if (waited == 2000) $fatal(1, "tb: side %0d sent no INIT.Param within 2000 cycles of link up", side);
      @(posedge clk);
    end
    init_at = jy_model_get(name);
    if (reset_into_frame >= 0) begin
      frame_at = -1;
      while (frame_at < 0) begin
        frame_at = side ? sb_faults_to_dev.first_start_after(init_at) : sb_faults_to_far.first_start_after(init_at);
        if (frame_at < 0) @(posedge clk);
        if (cycle > init_at + 2 * FrameCycles) begin
          $fatal(1, "tb: side %0d started no sideband frame after INIT.Param", side);
        end
      end
      $display("tb: side %0d started its first sideband frame after INIT.Param at cycle %0d", side, frame_at);
      while (cycle < frame_at + reset_into_frame) @(posedge clk);
    end else begin
      while (cycle < init_at + reset_after_init) @(posedge clk);
    end

    // Check that the case is reached: no whole frame with the flag at 0 since INIT.Param
    earlier = fresh_seen(side);
    $display("tb: side %0d INIT.Param at cycle %0d, %s at cycle %0d, last whole frame with fresh 0 ended at %0d",
             side, init_at, event_name, cycle, earlier.last_zero);
    if (earlier.last_zero >= init_at) begin
      $error("tb: side %0d sent a whole frame with the fresh flag at 0 at cycle %0d, after its INIT.Param", side,
             earlier.last_zero);
    end

    // Reset, and wait for the link within the bound, polled every 100 cycles
    sb_errors = sb_faults_to_far.errors_planned() + sb_faults_to_dev.errors_planned() - sb_faults_to_far.errors
        - sb_faults_to_dev.errors;
    link_back_bound = ResetBackBound + SbErrorDelay * sb_errors;
    back_deadline = cycle + reset_cycles + ResetSync + link_back_bound + 100;
`ifndef JY_FAR_RTL
    far_clears = jy_hend_get("link.far_resets");
`endif
    run_event();
    back_deadline = -1;
    link_back_at = cycle;
    if (event_name == "ll_reset") reset_end = ll_reset_written;
    else reset_end = (side ? far_release : dev_release) + ResetSync;
    later = fresh_seen(side);
    $display("tb: after the reset side %0d sent %0d whole frame(s) with the fresh flag at 0 and %0d rise(s), %s %0d",
             side, later.zeros - earlier.zeros, later.rises - earlier.rises, "the last rise ending at cycle",
             later.last_rise);
    if (later.zeros == earlier.zeros || later.rises == earlier.rises || later.last_rise < later.last_zero) begin
      $error("train: side %0d did not send the fresh flag at 0 and then 1 in whole frames after its reset", side);
    end else if (event_name == "ll_reset" && later.last_rise > reset_end + 4 * FrameCycles + StopSample) begin
      $error("train: the fresh flag of side %0d rose in a frame that started %0d cycles after LL_Reset, %s", side,
             later.last_rise - StopSample - reset_end, "more than four frame times");
    end else if (later.last_rise > reset_end + 5 * FrameCycles) begin
      $error("train: the fresh flag of side %0d rose in a frame that ended %0d cycles after its reset, %s",
             side, later.last_rise - reset_end, "more than five frame times");
    end
    $display("tb: link back by %0d cycles after the reset ended, bound %0d", link_back_at - reset_end,
             link_back_bound);

    // Check that the C host end cleared its link layer on the device's rise
`ifndef JY_FAR_RTL
    if (side == 0 && jy_hend_get("link.far_resets") == far_clears) begin
      $error("far end: the host end kept its link layer through the device's %s", event_name);
    end
`endif
  endtask

  function automatic bit is_case_reset(input string name);
    return name == "stall_at_init" || name == "stall_before_init" || name == "train_ll_reset" || is_far_case(name);
  endfunction

  function automatic bit is_far_case(input string name);
    return name == "far_stall_at_init" || name == "far_train_ll_reset";
  endfunction

  // Log the cycles at which the device's INIT.Params reach the lanes
  always @(posedge clk) begin
    longint at;
    if (is_case_reset(event_name)) begin
      at = jy_model_get("lanes_init_at_0");
      if (at != device_init_last) begin
        device_init_last = at;
        device_inits.push_back(at);
        $display("tb: device INIT.Param on the lanes at cycle %0d", at);
      end
    end

    // Keep the device's fresh flag counts up to the INIT.Param of its new session
    if (case_reset >= 0 && !case_back) begin
      case_fresh_back = fresh_seen(0);
      case_back = device_init_last > case_reset + InitWindow;
    end
  end

  // The far end's INIT.Params on the lanes, for LL_Reset at the far RTL end
  longint far_inits[$];
  longint far_init_last = 0;

  always @(posedge clk) begin
    longint at;
    if (is_far_case(event_name)) begin
      at = jy_model_get("lanes_init_at_1");
      if (at != far_init_last) begin
        far_init_last = at;
        far_inits.push_back(at);
        $display("tb: far end INIT.Param on the lanes at cycle %0d", at);
      end
    end
  end

  // The end that took LL_Reset has sent the INIT.Param of its next session
  function automatic bit case_session_started();
    if (is_far_case(event_name)) return far_init_last > case_reset + InitWindow;
    return device_init_last > case_reset + InitWindow && device_init_last > case_clear;
  endfunction

  // First INIT.Param of the device on the lanes from one cycle to another, or -1
  function automatic longint device_init_between(input longint first, input longint last);
    foreach (device_inits[i]) begin
      if (device_inits[i] >= first && device_inits[i] <= last) return device_inits[i];
    end
    return -1;
  endfunction

  // Clears of the far end's link layer on a fresh device
`ifdef JY_FAR_RTL
  longint far_rtl_clears = 0;

  always @(posedge clk) begin
    if (far_rst_n && far_uncorr_event.valid && far_uncorr_event.cause == UE_FAR_RESET) far_rtl_clears++;
  end

  function automatic longint far_clears_now();
    return far_rtl_clears;
  endfunction
`else
  function automatic longint far_clears_now();
    return jy_hend_get("link.far_resets");
  endfunction

  // Note when the host end first sees the device in HELLO after the LL_Reset
  always @(posedge clk) begin
    if (event_name == "train_ll_reset" && case_reset >= 0 && host_hello_at < 0
        && jy_hend_get("phy.far_state") == longint'(jy_phy_pkg::TS_HELLO)) begin
      host_hello_at = cycle;
      $display("tb: the host end sees the device in HELLO at cycle %0d, %0d cycles after LL_Reset", cycle,
               cycle - case_reset);
    end
  end
`endif

  // Write a register and give the cycle of its access phase
  task automatic apb_write_timed(input logic [ApbAddrWidth-1:0] addr, input logic [ApbDataWidth-1:0] data,
                                 output longint done);
    apb_write(addr, data);
    done = cycle;
  endtask

  // Write one register twice, with the access phases the given number of cycles apart (2 or more)
  task automatic apb_write_pair(input logic [ApbAddrWidth-1:0] addr, input logic [ApbDataWidth-1:0] first,
                                input logic [ApbDataWidth-1:0] second, input int gap, output longint first_done,
                                output longint second_done);
    @(posedge clk);
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= 1'b1;
    paddr <= addr;
    pwdata <= first;
    pstrb <= '1;
    @(posedge clk);
    penable <= 1'b1;
    @(posedge clk);
    first_done = cycle;
    if (pready !== 1'b1 || pslverr !== 1'b0) $error("apb: first write to %h not taken in its first access cycle", addr);

    // Go idle between the accesses where the gap is longer than back to back
    if (gap > 2) begin
      psel <= 1'b0;
      penable <= 1'b0;
      repeat (gap - 2) @(posedge clk);
    end
    psel <= 1'b1;
    penable <= 1'b0;
    pwdata <= second;
    @(posedge clk);
    penable <= 1'b1;
    @(posedge clk);
    second_done = cycle;
    if (pready !== 1'b1 || pslverr !== 1'b0) begin
      $error("apb: second write to %h not taken in its first access cycle", addr);
    end
    psel <= 1'b0;
    penable <= 1'b0;
  endtask

  // Wait until the device has taken the far end's INIT.Param, with its own held back, and then for the offset
  task automatic wait_far_init();
    logic [ApbDataWidth-1:0] data;
    while (jy_model_get("lanes_init_at_1") <= 0) begin
      if (cycle > LinkUpBound) $fatal(1, "tb: the far end sent no INIT.Param in %0d cycles", LinkUpBound);
      @(posedge clk);
    end
    far_init_at = jy_model_get("lanes_init_at_1");
    $display("tb: far end INIT.Param on the lanes at cycle %0d", far_init_at);
    do begin
      apb_read(RegLlCapLo, data);
      if (cycle > far_init_at + 2000) begin
        $fatal(1, "tb: LL_CAP shows no INIT.Param 2000 cycles after the far end sent it, reads %h", data);
      end
    end while (data[7:4] != 4'h1);
    $display("tb: LL_CAP low reads %h at cycle %0d, the far end's INIT.Param taken", data, cycle);
    apb_read(RegLlCtrlLo, data);
    if (data[1] !== 1'b1 || data[4:3] !== 2'd0) begin
      $error("registers: LL_CTRL reads %h with INIT.Param held back, expected LL_Init_Stall set and INIT_State 0",
             data);
    end
    if (device_inits.size() != 0) begin
      $error("tb: the device sent INIT.Param at cycle %0d with LL_Init_Stall set", device_inits[0]);
    end
    if (cycle > far_init_at + stall_wait) begin
      $error("tb: cycle %0d is already past the offset of %0d cycles after the far end's INIT.Param", cycle,
             stall_wait);
    end
    while (cycle < far_init_at + stall_wait) @(posedge clk);
  endtask

  // Release the stall and LL_Reset in one write, or release it and write LL_Reset the gap later
  task automatic run_stall_at_init();
    case_fresh = fresh_seen(0);
    case_far_clears = far_clears_now();
    if (stall_gap == 0) begin
      apb_write_timed(RegLlCtrlLo, 32'h1, case_reset);
      case_clear = case_reset;
      $display("tb: LL_CTRL written 00000001 at cycle %0d, %0d cycles after the far end's INIT.Param", case_reset,
               case_reset - far_init_at);
    end else begin
      apb_write_pair(RegLlCtrlLo, 32'h0, 32'h1, stall_gap, case_clear, case_reset);
      $display("tb: LL_CTRL written 00000000 at cycle %0d and 00000001 at cycle %0d, %0d cycles after the far %s",
               case_clear, case_reset, case_reset - far_init_at, "end's INIT.Param");
    end
    ll_reset_written = case_reset;
    jy_model_event("device_down");
  endtask

  // LL_Reset with the stall kept, and the stall released a while after LL_Reset reads 0
  task automatic run_stall_before_init();
    logic [ApbDataWidth-1:0] data;
    longint                  released;
    case_fresh = fresh_seen(0);
    case_far_clears = far_clears_now();
    apb_write_timed(RegLlCtrlLo, 32'h3, case_reset);
    ll_reset_written = case_reset;
    jy_model_event("device_down");
    $display("tb: LL_CTRL written 00000003 at cycle %0d, %0d cycles after the far end's INIT.Param", case_reset,
             case_reset - far_init_at);
    do begin
      apb_read(RegLlCtrlLo, data);
      if (cycle > case_reset + CaseWait) $fatal(1, "tb: LL_Reset still reads 1 %0d cycles after the write", CaseWait);
    end while (data[0] !== 1'b0);
    released = cycle;
    $display("tb: LL_CTRL reads %h at cycle %0d, LL_Reset clear %0d cycles after the write", data, released,
             released - case_reset);
    while (cycle < released + stall_hold) @(posedge clk);
    if (device_inits.size() != 0) begin
      $error("tb: the device sent INIT.Param at cycle %0d with LL_Init_Stall set, so the case was not reached",
             device_inits[0]);
    end
    apb_write_timed(RegLlCtrlLo, 32'h0, case_clear);
    $display("tb: LL_CTRL written 00000000 at cycle %0d, %0d cycles after LL_Reset read 0", case_clear,
             case_clear - released);
  endtask

  // Retrain, wait for a training state and write LL_Reset the offset later. Training must then start again
  // from HELLO before it reaches ACTIVE.
  task automatic run_train_ll_reset();
    logic [ApbDataWidth-1:0] status;
    longint                  start;
    longint                  seen_at;
    bit                      hello;
    apb_write(RegTrainCtrl, (32'(lane_disable[PhyLanes-1:0]) << 8) | 32'h1);
    start = cycle;
    $display("tb: TRAIN_CTRL written 00000001 at cycle %0d, waiting for TRAIN_STATE %0d", start, train_target);
    do begin
      apb_read(RegLinkStatus, status);
      if (cycle - start > CaseWait) begin
        $fatal(1, "tb: TRAIN_STATE never read %0d in %0d cycles after the retrain", train_target, CaseWait);
      end
    end while (status[11:8] != 4'(train_target));
    seen_at = cycle;
    $display("tb: LINK_STATUS reads %h at cycle %0d, TRAIN_STATE %0d", status, seen_at, status[11:8]);

    // Change the flit mode at both ends, which the next link up must apply alike
    if (train_mode_change) begin
      flit256 = !flit256;
      far_flit256 = flit256;
      apb_write(RegFlitMode, 32'(flit256));
      tell_model_mode();
      $display("tb: 256-byte flits %s at both ends at cycle %0d", flit256 ? "enabled" : "disabled", cycle);
    end
    while (cycle < seen_at + train_offset) @(posedge clk);
    case_fresh = fresh_seen(0);
    case_far_clears = far_clears_now();
    apb_write_timed(RegLlCtrlLo, 32'h1, case_reset);
    ll_reset_written = case_reset;
    jy_model_event("device_down");
`ifndef JY_NETLIST_DUT
    $display("tb: LL_CTRL written 00000001 at cycle %0d, %0d cycles after TRAIN_STATE read %0d, training in state %0d",
             case_reset, case_reset - seen_at, train_target, dut.phy_status.train_state);
`else
    $display("tb: LL_CTRL written 00000001 at cycle %0d, %0d cycles after TRAIN_STATE read %0d", case_reset,
             case_reset - seen_at, train_target);
`endif

    // Poll TRAIN_STATE until HELLO or ACTIVE
    hello = 1'b0;
    start = cycle;
    do begin
      apb_read(RegLinkStatus, status);
      hello = status[11:8] == 4'(jy_phy_pkg::TS_HELLO);
      if (cycle - start > CaseWait) $fatal(1, "tb: training neither in HELLO nor in ACTIVE after LL_Reset");
    end while (!hello && status[11:8] != 4'(jy_phy_pkg::TS_ACTIVE));
    if (hello) begin
      $display("tb: TRAIN_STATE reads HELLO at cycle %0d, %0d cycles after LL_Reset", cycle, cycle - case_reset);
    end else begin
      $error("train: TRAIN_STATE reads ACTIVE at cycle %0d, %0d cycles after LL_Reset, without a restart from HELLO",
             cycle, cycle - case_reset);
    end
  endtask

  // Checks once the link is back: the device's INIT.Param and fresh flag, the far end's clear and ERR_STATUS
  task automatic check_case_reset();
    fresh_seen_t later;
    longint      sent;
    longint      clears;
`ifdef JY_FAR_RTL
    if (is_far_case(event_name)) begin
      check_far_case_reset();
      return;
    end
`endif
    later = case_back ? case_fresh_back : fresh_seen(0);
    clears = far_clears_now();
    sent = device_init_between(case_clear, case_reset + InitWindow);
    $display("tb: after LL_Reset the device sent %0d whole frame(s) with the fresh flag at 0 and %0d rise(s), %s %0d",
             later.zeros - case_fresh.zeros, later.rises - case_fresh.rises, "the last rise ending at cycle",
             later.last_rise);
    $display("tb: the far end cleared its link layer %0d time(s) after the LL_Reset", clears - case_far_clears);
    case (event_name)
      "stall_at_init": begin
        if (sent < 0) begin
          $display("tb: no INIT.Param of the device reached the lanes between the stall release at cycle %0d %s %0d",
                   case_clear, "and the LL_Reset write plus", InitWindow);
          if (init_lag >= 0) $error("tb: the INIT.Param did not leave with LL_Reset, so the case was not reached");
        end else begin
          $display("tb: the device's INIT.Param reached the lanes at cycle %0d, %0d cycles after the LL_Reset write",
                   sent, sent - case_reset);
          if (init_lag >= 0 && sent - case_reset != init_lag) begin
            $error("tb: the INIT.Param reached the lanes %0d cycles after the LL_Reset write, where %0d %s", sent -
                   case_reset, init_lag, "cycles place it in the cycle of LL_Reset, so the case was not reached");
          end
        end
        check_fresh_after_init(later, clears, sent >= 0);
      end
      "stall_before_init": begin
        if (device_init_between(0, case_clear) >= 0) $error("tb: the device sent INIT.Param before the stall release");
      end
      default: begin
        check_fresh_after_init(later, clears, 1'b1);
`ifndef JY_FAR_RTL
        if (host_hello_at < 0) $error("far end: the host end never saw the device in HELLO after LL_Reset");
`endif
      end
    endcase
    expect_register(RegErrStatus, 32'h0, '1, "ERR_STATUS once the link is back after LL_Reset");
  endtask

`ifdef JY_FAR_RTL
  // LL_Reset at the far RTL end. The request is held until its busy flag has risen and fallen, as LL_CTRL holds
  // LL_Reset, and the stall bit takes its new value in the same cycle as the request.
  task automatic far_ll_reset_request(input bit stall, output longint written);
    longint start;
    bit     busy_seen;
    @(posedge clk);
    far_ll_reset <= 1'b1;
    far_init_stall <= stall;
    @(posedge clk);
    written = cycle;
    busy_seen = 1'b0;
    start = cycle;
    while (!busy_seen || far_ll_status.ll_reset_busy) begin
      busy_seen |= far_ll_status.ll_reset_busy;
      if (cycle - start > CaseWait) begin
        $fatal(1, "tb: the far end's link layer reset did not finish in %0d cycles", CaseWait);
      end
      @(posedge clk);
    end
    far_ll_reset <= 1'b0;
    $display("tb: far end LL_Reset requested at cycle %0d and finished at cycle %0d", written, cycle);
  endtask

  // Wait until the far end has taken the device's INIT.Param, with its own held back, and then for the offset
  task automatic wait_device_init();
    longint device_at;
    while (jy_model_get("lanes_init_at_0") <= 0) begin
      if (cycle > LinkUpBound) $fatal(1, "tb: the device sent no INIT.Param in %0d cycles", LinkUpBound);
      @(posedge clk);
    end
    device_at = jy_model_get("lanes_init_at_0");
    while (far_ll_status.version_rcvd != 4'h1) begin
      if (cycle > device_at + 2000) begin
        $fatal(1, "tb: the far end took no INIT.Param 2000 cycles after the device sent it");
      end
      @(posedge clk);
    end
    $display("tb: device INIT.Param on the lanes at cycle %0d, taken by the far end by cycle %0d", device_at, cycle);
    if (far_inits.size() != 0) $error("tb: the far end sent INIT.Param at cycle %0d while stalled", far_inits[0]);
    far_init_at = device_at;
    while (cycle < far_init_at + stall_wait) @(posedge clk);
  endtask

  // Release the far end's stall in the cycle of its LL_Reset
  task automatic run_far_stall_at_init();
    case_fresh = fresh_seen(1);
    far_ll_reset_request(1'b0, case_reset);
    case_clear = case_reset;
    $display("tb: far end LL_Reset with its stall released at cycle %0d, %0d cycles after the device's INIT.Param",
             case_reset, case_reset - far_init_at);
  endtask

  // Retrain at the far end, wait for its training state and request LL_Reset there the offset later
  task automatic run_far_train_ll_reset();
    longint start;
    longint seen_at;
    bit     hello;
    @(posedge clk);
    far_retrain <= 1'b1;
    @(posedge clk);
    far_retrain <= 1'b0;
    start = cycle;
    while (far_phy_status.train_state != 4'(train_target)) begin
      if (cycle - start > CaseWait) $fatal(1, "tb: the far end never reached training state %0d", train_target);
      @(posedge clk);
    end
    seen_at = cycle;
    $display("tb: far end retrain at cycle %0d, in training state %0d at cycle %0d", start, train_target, seen_at);
    while (cycle < seen_at + train_offset) @(posedge clk);
    case_fresh = fresh_seen(1);
    far_ll_reset_request(1'b0, case_reset);
    $display("tb: far end LL_Reset at cycle %0d, %0d cycles into training state %0d, now in state %0d", case_reset,
             case_reset - seen_at, train_target, far_phy_status.train_state);

    // Follow the far end's training until HELLO or ACTIVE
    hello = 1'b0;
    start = cycle;
    while (!hello && far_phy_status.train_state != 4'(jy_phy_pkg::TS_ACTIVE)) begin
      hello = far_phy_status.train_state == 4'(jy_phy_pkg::TS_HELLO);
      if (cycle - start > CaseWait) $fatal(1, "tb: far end training neither in HELLO nor in ACTIVE after LL_Reset");
      if (!hello) @(posedge clk);
    end
    if (hello) begin
      $display("tb: far end training in HELLO at cycle %0d, %0d cycles after LL_Reset", cycle, cycle - case_reset);
    end else begin
      $error("train: the far end reached ACTIVE at cycle %0d after LL_Reset without a restart from HELLO", cycle);
    end
  endtask

  // The far end's INIT.Param and fresh flag, and the device's clear, logged as UE_FAR_RESET
  task automatic check_far_case_reset();
    fresh_seen_t later;
    longint      sent;
    logic [ApbDataWidth-1:0] data;
    later = fresh_seen(1);
    sent = -1;
    foreach (far_inits[i]) begin
      if (sent < 0 && far_inits[i] >= case_clear && far_inits[i] <= case_reset + InitWindow) sent = far_inits[i];
    end
    $display("tb: after LL_Reset the far end sent %0d whole frame(s) with the fresh flag at 0 and %0d rise(s)",
             later.zeros - case_fresh.zeros, later.rises - case_fresh.rises);
    if (event_name == "far_stall_at_init") begin
      if (sent < 0) begin
        $error("tb: no INIT.Param of the far end reached the lanes within %0d cycles of its LL_Reset, %s", InitWindow,
               "so the case was not reached");
      end else begin
        $display("tb: the far end's INIT.Param reached the lanes at cycle %0d, %0d cycles after its LL_Reset", sent,
                 sent - case_reset);
        if (init_lag >= 0 && sent - case_reset != init_lag) begin
          $error("tb: the far end's INIT.Param reached the lanes %0d cycles after its LL_Reset, where %0d %s",
                 sent - case_reset, init_lag, "cycles place it in the cycle of LL_Reset");
        end
      end
    end
    if (later.rises == case_fresh.rises
        || (event_name == "far_stall_at_init" && sent >= 0 && later.zeros == case_fresh.zeros)) begin
      $error("train: the far end did not send the fresh flag at 0 and then 1 in whole frames after its LL_Reset");
    end
    apb_read(RegErrStatus, data);
    $display("tb: device ERR_STATUS reads %h once the link is back", data);
    if ((data & 32'hf1) !== 32'h91) $error("registers: ERR_STATUS reads %h, expected the far end's reset logged", data);
  endtask
`endif

  // A device that sent INIT.Param and then LL_Reset must fall and rise its fresh flag, and the far end must clear
  task automatic check_fresh_after_init(input fresh_seen_t later, input longint clears, input bit init_sent);
    if (!init_sent) return;
    // In training the flag has been at 0 since the INIT.Param of the old session, so only the rise is owed
    if (event_name == "train_ll_reset" && later.rises == case_fresh.rises) begin
      $error("train: the device's fresh flag did not rise in a whole frame after LL_Reset");
    end else if (event_name != "train_ll_reset" && (later.zeros == case_fresh.zeros || later.rises == case_fresh.rises
                                                    || later.last_rise < later.last_zero)) begin
      $error("train: the device did not send the fresh flag at 0 and then 1 in whole frames after INIT.Param %s",
             "and LL_Reset");
    end else if (later.last_rise > case_reset + 4 * FrameCycles + StopSample) begin
      $error("train: the device's fresh flag rose in a frame that started %0d cycles after LL_Reset, %s",
             later.last_rise - StopSample - case_reset, "more than four frame times");
    end
    if (clears == case_far_clears) begin
      $error("far end: it kept its link layer through the device's LL_Reset after INIT.Param");
    end
  endtask

  // Hold the cache's flush acknowledgment and read LINK_STATUS.DRAIN_BUSY while the flush waits, then give the
  // acknowledgment and read it again once the drain has ended
  localparam int DrainReads[2] = '{20, 420};
  localparam longint DrainWait = 20_000;

  if (CacheEn) begin : g_flush_hold
    always @(posedge clk) g_cache.cache.hold_flush_ack <= flush_hold;
  end

  task automatic check_drain_busy();
    longint                  start;
    longint                  rise;
    logic [ApbDataWidth-1:0] status;
    if (!drain_check) return;
    if (!CacheEn) $fatal(1, "tb: +drain_check needs the cache channels");
    start = cycle;
    while (cache_flush_req !== 1'b1) begin
      @(posedge clk);
      if (cycle - start > DrainWait) $fatal(1, "tb: no cache flush request %0d cycles after %s", DrainWait, event_name);
    end
    rise = cycle;
    $display("tb: cache_flush_req_o rose at cycle %0d, acknowledgment held", rise);
    foreach (DrainReads[i]) begin
      while (cycle < rise + DrainReads[i]) @(posedge clk);
      if (cache_flush_req !== 1'b1 || cache_flush_ack !== 1'b0) begin
        $error("tb: the flush no longer waits %0d cycles after its request", DrainReads[i]);
      end
      apb_read(RegLinkStatus, status);
      $display("tb: LINK_STATUS reads %h %0d cycles after the flush request, acknowledgment held", status,
               DrainReads[i]);
      if (status[2] !== 1'b1) begin
        $error("registers: LINK_STATUS reads %h while the flush waits for its acknowledgment, DRAIN_BUSY clear",
               status);
      end
    end

    // Give the acknowledgment and read the status once the request has fallen
    flush_hold = 1'b0;
    start = cycle;
    while (cache_flush_req !== 1'b0) begin
      @(posedge clk);
      if (cycle - start > DrainWait) $fatal(1, "tb: flush request high %0d cycles after its acknowledgment", DrainWait);
    end
    repeat (DrainReads[0]) @(posedge clk);
    apb_read(RegLinkStatus, status);
    $display("tb: LINK_STATUS reads %h %0d cycles after the flush request fell", status, DrainReads[0]);
    if (status[2] !== 1'b0) begin
      $error("registers: LINK_STATUS reads %h after the flush was acknowledged, DRAIN_BUSY still set", status);
    end
    drain_checked = 1'b1;
  endtask

  // Read LL_CAP and compare both words with their expected values
  task automatic expect_cap(input logic [ApbDataWidth-1:0] low, input logic [ApbDataWidth-1:0] high,
                            input string when);
    logic [ApbDataWidth-1:0] data[2];
    apb_read(RegLlCapLo, data[0]);
    apb_read(RegLlCapHi, data[1]);
    $display("tb: LL_CAP reads %h_%h %s", data[1], data[0], when);
    if (data[0] !== low || data[1] !== high) begin
      $error("registers: LL_CAP reads %h_%h %s, expected %h_%h", data[1], data[0], when, high, low);
    end
  endtask

  // The old session's values: version 1, the far end's wrap value and the fields of a Retry.Ack
  task automatic check_cap_before_event();
    logic [ApbDataWidth-1:0] data[2];
    apb_read(RegLlCapLo, data[0]);
    apb_read(RegLlCapHi, data[1]);
    $display("tb: LL_CAP reads %h_%h before %s", data[1], data[0], event_name);
    if ((data[0] & CapInitFields) !== (32'h10 | FarWrap << 16)) begin
      $error("registers: LL_CAP reads %h_%h before %s, without version 1 and wrap value %0d", data[1], data[0],
             event_name, FarWrap);
    end
    if (data[1][25:2] == '0) $error("tb: LL_CAP shows no Retry.Ack received before %s", event_name);
    cap_checks++;
  endtask

  // Once the link layer is cleared, before the far end's next INIT.Param reaches the device
  task automatic check_cap_cleared();
    longint                  start;
    longint                  init_at;
    logic [ApbDataWidth-1:0] data;
    start = cycle;
    do begin
      repeat (10) @(posedge clk);
      if (event_name == "far") apb_read(RegErrStatus, data);
      else apb_read(RegLlCtrlLo, data);
      if (cycle - start > DrainWait) begin
        $fatal(1, "tb: the link layer was not cleared %0d cycles after %s", DrainWait, event_name);
      end
    end while (event_name == "far" ? (data & 32'hf1) !== 32'h91 : data[0] !== 1'b0);
    $display("tb: link layer cleared after %s by cycle %0d", event_name, cycle);
    expect_cap(LlCapLow, '0, {"once the link layer is cleared after ", event_name});
    init_at = jy_model_get("lanes_init_at_1");
    if (init_at > start && init_at + WireCycles <= cycle) begin
      $error("tb: the far end's INIT.Param of cycle %0d reached the device before LL_CAP was read", init_at);
    end
    cap_checks++;
  endtask

  // Once the new session is active: the new INIT.Param's values, and no Retry field until the next retry
  task automatic check_cap_new_session();
    expect_cap(LlCapLow | 32'h10 | FarWrap << 16, '0, {"in the session after ", event_name});
    cap_checks++;
  endtask

  // Every planned check ran
  final begin
    if (drain_check && !drain_checked) $error("tb: the drain status was never checked");
    if (cap_check && cap_checks != 3) $error("tb: %0d of the 3 LL_CAP checks ran", cap_checks);
  end

  // Assert the resets by an edge before the first clock edge, so that no register of either end
  // is unknown while the clock runs. A netlist does not mask unknown lane words as the RTL does.
  // This process comes last so that the random streams of the processes above stay as they are.
  initial begin
    #0.1;
    por_rst_n = 1'b0;
    rst_n = 1'b0;
    far_rst_n = 1'b0;
  end

endmodule
