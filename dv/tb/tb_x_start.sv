// Reset from unknown state

`timescale 1ns / 1ps

`ifndef JY_DUT
`define JY_DUT jy_c2c
`endif

module tb_x_start;
  import jy_pkg::*;
  import jy_reg_pkg::*;

  localparam int unsigned SpareLanes = 2;
  localparam int unsigned PhyLanes = Lanes + SpareLanes;
  localparam int unsigned ResetCycles = 10;
  localparam int unsigned CheckCycles = 200;

  logic   clk = 1'b0;
  longint cycle = 0;
  logic   por_rst_n = 1'b0;
  logic   rst_n = 1'b0;
  int     errors = 0;

  always #1.25 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // Outputs
  logic       [    PhyLanes-1:0][LaneWidth-1:0] lane_tx_data;
  logic                                         sb_tx;
  logic                                         awvalid;
  logic       [  AxiIdWidth-1:0]                awid;
  logic       [AxiAddrWidth-1:0]                awaddr;
  logic       [             7:0]                awlen;
  logic       [             2:0]                awsize;
  logic       [             1:0]                awburst;
  logic                                         awuser;
  logic                                         wvalid;
  logic       [AxiDataWidth-1:0]                wdata;
  logic       [AxiStrbWidth-1:0]                wstrb;
  logic                                         wlast;
  logic                                         wuser;
  logic                                         bready;
  logic                                         arvalid;
  logic       [  AxiIdWidth-1:0]                arid;
  logic       [AxiAddrWidth-1:0]                araddr;
  logic       [             7:0]                arlen;
  logic       [             2:0]                arsize;
  logic       [             1:0]                arburst;
  logic                                         rready;
  logic                                         cache_req_ready;
  logic                                         cache_snp_valid;
  cache_snp_t                                   cache_snp;
  logic                                         cache_cmp_valid;
  cache_cmp_t                                   cache_cmp;
  logic                                         cache_srsp_ready;
  logic                                         cache_dat_ready;
  logic                                         cache_flush_req;
  logic                                         pready;
  logic       [ApbDataWidth-1:0]                prdata;
  logic                                         pslverr;
  logic                                         irq;

  // Device under test at the sizes of the layout build, with every input idle
  `JY_DUT #(
    .LLRB_DEPTH    (64),
    .MEM_TRACKERS  (32),
    .CACHE_TRACKERS(32)
  ) dut (
    .clk_i             (clk),
    .por_rst_ni        (por_rst_n),
    .rst_ni            (rst_n),
    .lane_rx_data_i    ('0),
    .lane_rx_lock_i    ('0),
    .lane_tx_data_o    (lane_tx_data),
    .sb_rx_i           (1'b1),
    .sb_tx_o           (sb_tx),
    .m_axi_awvalid_o   (awvalid),
    .m_axi_awready_i   (1'b0),
    .m_axi_awid_o      (awid),
    .m_axi_awaddr_o    (awaddr),
    .m_axi_awlen_o     (awlen),
    .m_axi_awsize_o    (awsize),
    .m_axi_awburst_o   (awburst),
    .m_axi_awuser_o    (awuser),
    .m_axi_wvalid_o    (wvalid),
    .m_axi_wready_i    (1'b0),
    .m_axi_wdata_o     (wdata),
    .m_axi_wstrb_o     (wstrb),
    .m_axi_wlast_o     (wlast),
    .m_axi_wuser_o     (wuser),
    .m_axi_bvalid_i    (1'b0),
    .m_axi_bready_o    (bready),
    .m_axi_bid_i       ('0),
    .m_axi_bresp_i     ('0),
    .m_axi_arvalid_o   (arvalid),
    .m_axi_arready_i   (1'b0),
    .m_axi_arid_o      (arid),
    .m_axi_araddr_o    (araddr),
    .m_axi_arlen_o     (arlen),
    .m_axi_arsize_o    (arsize),
    .m_axi_arburst_o   (arburst),
    .m_axi_rvalid_i    (1'b0),
    .m_axi_rready_o    (rready),
    .m_axi_rid_i       ('0),
    .m_axi_rdata_i     ('0),
    .m_axi_rresp_i     ('0),
    .m_axi_rlast_i     (1'b0),
    .cache_req_valid_i (1'b0),
    .cache_req_ready_o (cache_req_ready),
    .cache_req_i       ('0),
    .cache_snp_valid_o (cache_snp_valid),
    .cache_snp_ready_i (1'b0),
    .cache_snp_o       (cache_snp),
    .cache_cmp_valid_o (cache_cmp_valid),
    .cache_cmp_ready_i (1'b0),
    .cache_cmp_o       (cache_cmp),
    .cache_srsp_valid_i(1'b0),
    .cache_srsp_ready_o(cache_srsp_ready),
    .cache_srsp_i      ('0),
    .cache_dat_valid_i (1'b0),
    .cache_dat_ready_o (cache_dat_ready),
    .cache_dat_i       ('0),
    .cache_flush_req_o (cache_flush_req),
    .cache_flush_ack_i (1'b0),
    .psel_i            (1'b0),
    .penable_i         (1'b0),
    .pwrite_i          (1'b0),
    .paddr_i           ('0),
    .pwdata_i          ('0),
    .pstrb_i           ('0),
    .pprot_i           (3'b000),
    .pready_o          (pready),
    .prdata_o          (prdata),
    .pslverr_o         (pslverr),
    .irq_o             (irq)
  );

  // Control outputs, with the value each one has in reset
  function automatic int check_controls(bit in_reset);
    int failures = 0;
    logic [15:0] seen;
    logic [15:0] reset_value;
    string names[16] = '{
      "m_axi_awvalid_o",
      "m_axi_wvalid_o",
      "m_axi_bready_o",
      "m_axi_arvalid_o",
      "m_axi_rready_o",
      "cache_req_ready_o",
      "cache_snp_valid_o",
      "cache_cmp_valid_o",
      "cache_srsp_ready_o",
      "cache_dat_ready_o",
      "cache_flush_req_o",
      "pready_o",
      "pslverr_o",
      "irq_o",
      "sb_tx_o",
      "lane_tx_data_o"
    };
    seen = {
      |lane_tx_data,
      sb_tx,
      irq,
      pslverr,
      pready,
      cache_flush_req,
      cache_dat_ready,
      cache_srsp_ready,
      cache_cmp_valid,
      cache_snp_valid,
      cache_req_ready,
      rready,
      arvalid,
      bready,
      wvalid,
      awvalid
    };
    reset_value = 16'b0100_1000_0000_0000;
    for (int i = 0; i < 16; i++) begin
      if (i == 15 ? $isunknown(lane_tx_data) : $isunknown(seen[i])) begin
        $error("x_start: %s is unknown at cycle %0d%s", names[i], cycle,
               in_reset ? " in reset" : "");
        failures++;
      end else if (in_reset && seen[i] !== reset_value[i]) begin
        $error("x_start: %s is %b in reset, expected %b", names[i], seen[i], reset_value[i]);
        failures++;
      end
    end
    return failures;
  endfunction

  // Reset from unknown state, then idle
  initial begin
    $display("x_start: resets held for %0d cycles from unknown state", ResetCycles);
    repeat (ResetCycles) @(posedge clk);
    #0.5 errors += check_controls(1'b1);
    por_rst_n = 1'b1;
    repeat (3) @(posedge clk);
    #0.5 rst_n = 1'b1;
    $display("x_start: resets released at cycle %0d, checking %0d cycles", cycle, CheckCycles);
    for (int i = 0; i < CheckCycles; i++) begin
      @(posedge clk);
      #0.5 errors += check_controls(1'b0);
      if (errors > 20) break;
    end
    if (errors == 0) begin
      $display("x_start: every control output known in reset and for %0d cycles after",
               CheckCycles);
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
