// Registers over APB

`include "jy_assert.svh"

module jy_csr
  import jy_pkg::*;
  import jy_reg_pkg::*;
#(
  parameter bit          CacheEn = 1'b1,
  parameter int unsigned SpareLanes = 2,
  parameter int unsigned LlrbDepth = 256,
  parameter int unsigned MemTrackers = 256,
  parameter int unsigned CacheTrackers = 128
) (
  input  logic                      clk_i,
  input  logic                      por_rst_ni,
  input  logic                      rst_ni,
  input  logic                      sticky_we_i,
  input  logic                      psel_i,
  input  logic                      penable_i,
  input  logic                      pwrite_i,
  input  logic [ApbAddrWidth-1:0]   paddr_i,
  input  logic [ApbDataWidth-1:0]   pwdata_i,
  input  logic [ApbDataWidth/8-1:0] pstrb_i,
  input  logic [2:0]                pprot_i,
  output logic                      pready_o,
  output logic [ApbDataWidth-1:0]   prdata_o,
  output logic                      pslverr_o,
  output csr_ctrl_t                 ctrl_o,
  input  ll_status_t                ll_status_i,
  input  phy_status_t               phy_status_i,
  input  corr_events_t              corr_events_i,
  input  uncorr_event_t             uncorr_event_i,
  input  proto_events_t             proto_events_i,
  output logic                      irq_o
);
endmodule
