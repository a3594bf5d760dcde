// Host memory request tracker

`include "jy_assert.svh"

module jy_memtrk
  import jy_pkg::*;
#(
  parameter int unsigned Trackers = 256
) (
  input  logic                    clk_i,
  input  logic                    rst_ni,
  input  logic                    port_en_i,
  input  logic                    link_down_i,
  input  logic                    req_valid_i,
  output logic                    req_ready_o,
  input  link_msg_t               req_msg_i,
  input  logic                    wr_valid_i,
  output logic                    wr_ready_o,
  input  link_msg_t               wr_msg_i,
  output logic                    cmp_valid_o,
  input  logic                    cmp_ready_i,
  output link_msg_t               cmp_msg_o,
  output logic                    rdata_valid_o,
  input  logic                    rdata_ready_i,
  output link_msg_t               rdata_msg_o,
  output logic                    m_axi_awvalid_o,
  input  logic                    m_axi_awready_i,
  output logic [AxiIdWidth-1:0]   m_axi_awid_o,
  output logic [AxiAddrWidth-1:0] m_axi_awaddr_o,
  output logic [7:0]              m_axi_awlen_o,
  output logic [2:0]              m_axi_awsize_o,
  output logic [1:0]              m_axi_awburst_o,
  output logic                    m_axi_awuser_o,
  output logic                    m_axi_wvalid_o,
  input  logic                    m_axi_wready_i,
  output logic [AxiDataWidth-1:0] m_axi_wdata_o,
  output logic [AxiStrbWidth-1:0] m_axi_wstrb_o,
  output logic                    m_axi_wlast_o,
  output logic                    m_axi_wuser_o,
  input  logic                    m_axi_bvalid_i,
  output logic                    m_axi_bready_o,
  input  logic [AxiIdWidth-1:0]   m_axi_bid_i,
  input  logic [1:0]              m_axi_bresp_i,
  output logic                    m_axi_arvalid_o,
  input  logic                    m_axi_arready_i,
  output logic [AxiIdWidth-1:0]   m_axi_arid_o,
  output logic [AxiAddrWidth-1:0] m_axi_araddr_o,
  output logic [7:0]              m_axi_arlen_o,
  output logic [2:0]              m_axi_arsize_o,
  output logic [1:0]              m_axi_arburst_o,
  input  logic                    m_axi_rvalid_i,
  output logic                    m_axi_rready_o,
  input  logic [AxiIdWidth-1:0]   m_axi_rid_i,
  input  logic [AxiDataWidth-1:0] m_axi_rdata_i,
  input  logic [1:0]              m_axi_rresp_i,
  input  logic                    m_axi_rlast_i,
  output logic                    drained_o,
  output proto_events_t           proto_events_o
);
endmodule
