// Synthesized netlist in place of jy_c2c

`timescale 1ns / 1ps

module tb_gates_dut
  import jy_pkg::*;
  import jy_reg_pkg::*;
#(
  parameter  bit          CACHE_EN       = 1'b1,
  parameter  int unsigned SPARE_LANES    = 2,
  parameter  int unsigned LLRB_DEPTH     = 256,
  parameter  int unsigned MEM_TRACKERS   = 256,
  parameter  int unsigned CACHE_TRACKERS = 128,
  localparam int unsigned PhyLanes       = Lanes + SPARE_LANES
) (
  input logic clk_i,
  input logic por_rst_ni,
  input logic rst_ni,

  // Lanes
  input  logic [PhyLanes-1:0][LaneWidth-1:0] lane_rx_data_i,
  input  logic [PhyLanes-1:0]                lane_rx_lock_i,
  output logic [PhyLanes-1:0][LaneWidth-1:0] lane_tx_data_o,

  // Sideband
  input  logic sb_rx_i,
  output logic sb_tx_o,

  // AXI4 manager, write address
  output logic                    m_axi_awvalid_o,
  input  logic                    m_axi_awready_i,
  output logic [  AxiIdWidth-1:0] m_axi_awid_o,
  output logic [AxiAddrWidth-1:0] m_axi_awaddr_o,
  output logic [             7:0] m_axi_awlen_o,
  output logic [             2:0] m_axi_awsize_o,
  output logic [             1:0] m_axi_awburst_o,
  output logic                    m_axi_awuser_o,

  // AXI4 manager, write data
  output logic                    m_axi_wvalid_o,
  input  logic                    m_axi_wready_i,
  output logic [AxiDataWidth-1:0] m_axi_wdata_o,
  output logic [AxiStrbWidth-1:0] m_axi_wstrb_o,
  output logic                    m_axi_wlast_o,
  output logic                    m_axi_wuser_o,

  // AXI4 manager, write response
  input  logic                  m_axi_bvalid_i,
  output logic                  m_axi_bready_o,
  input  logic [AxiIdWidth-1:0] m_axi_bid_i,
  input  logic [           1:0] m_axi_bresp_i,

  // AXI4 manager, read address
  output logic                    m_axi_arvalid_o,
  input  logic                    m_axi_arready_i,
  output logic [  AxiIdWidth-1:0] m_axi_arid_o,
  output logic [AxiAddrWidth-1:0] m_axi_araddr_o,
  output logic [             7:0] m_axi_arlen_o,
  output logic [             2:0] m_axi_arsize_o,
  output logic [             1:0] m_axi_arburst_o,

  // AXI4 manager, read data
  input  logic                    m_axi_rvalid_i,
  output logic                    m_axi_rready_o,
  input  logic [  AxiIdWidth-1:0] m_axi_rid_i,
  input  logic [AxiDataWidth-1:0] m_axi_rdata_i,
  input  logic [             1:0] m_axi_rresp_i,
  input  logic                    m_axi_rlast_i,

  // Accelerator cache
  input  logic        cache_req_valid_i,
  output logic        cache_req_ready_o,
  input  cache_req_t  cache_req_i,
  output logic        cache_snp_valid_o,
  input  logic        cache_snp_ready_i,
  output cache_snp_t  cache_snp_o,
  output logic        cache_cmp_valid_o,
  input  logic        cache_cmp_ready_i,
  output cache_cmp_t  cache_cmp_o,
  input  logic        cache_srsp_valid_i,
  output logic        cache_srsp_ready_o,
  input  cache_srsp_t cache_srsp_i,
  input  logic        cache_dat_valid_i,
  output logic        cache_dat_ready_o,
  input  cache_dat_t  cache_dat_i,
  output logic        cache_flush_req_o,
  input  logic        cache_flush_ack_i,

  // Registers
  input  logic                      psel_i,
  input  logic                      penable_i,
  input  logic                      pwrite_i,
  input  logic [  ApbAddrWidth-1:0] paddr_i,
  input  logic [  ApbDataWidth-1:0] pwdata_i,
  input  logic [ApbDataWidth/8-1:0] pstrb_i,
  input  logic [               2:0] pprot_i,
  output logic                      pready_o,
  output logic [  ApbDataWidth-1:0] prdata_o,
  output logic                      pslverr_o,

  // Interrupt
  output logic irq_o
);

  // The netlist is of the layout build only
  initial begin
    if (!CACHE_EN || SPARE_LANES != 2 || LLRB_DEPTH != 64 || MEM_TRACKERS != 32
        || CACHE_TRACKERS != 32) begin
      $fatal(1, "gates: the netlist is of the layout build, not of these parameters");
    end
  end

  jy_c2c_gates u_gates (
    .clk_i             (clk_i),
    .por_rst_ni        (por_rst_ni),
    .rst_ni            (rst_ni),
    .lane_rx_data_i    (lane_rx_data_i),
    .lane_rx_lock_i    (lane_rx_lock_i),
    .lane_tx_data_o    (lane_tx_data_o),
    .sb_rx_i           (sb_rx_i),
    .sb_tx_o           (sb_tx_o),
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
    .psel_i            (psel_i),
    .penable_i         (penable_i),
    .pwrite_i          (pwrite_i),
    .paddr_i           (paddr_i),
    .pwdata_i          (pwdata_i),
    .pstrb_i           (pstrb_i),
    .pprot_i           (pprot_i),
    .pready_o          (pready_o),
    .prdata_o          (prdata_o),
    .pslverr_o         (pslverr_o),
    .irq_o             (irq_o)
  );

endmodule
