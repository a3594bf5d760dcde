// Accelerator cache tracker

`include "jy_assert.svh"

module jy_cachetrk
  import jy_pkg::*;
#(
  parameter int unsigned Trackers = 128
) (
  input  logic          clk_i,
  input  logic          rst_ni,
  input  logic          port_en_i,
  input  logic          link_down_i,
  input  logic          snp_valid_i,
  output logic          snp_ready_o,
  input  link_msg_t     snp_msg_i,
  input  logic          go_valid_i,
  output logic          go_ready_o,
  input  link_msg_t     go_msg_i,
  input  logic          data_valid_i,
  output logic          data_ready_o,
  input  link_msg_t     data_msg_i,
  output logic          req_valid_o,
  input  logic          req_ready_i,
  output link_msg_t     req_msg_o,
  output logic          rsp_valid_o,
  input  logic          rsp_ready_i,
  output link_msg_t     rsp_msg_o,
  output logic          dat_valid_o,
  input  logic          dat_ready_i,
  output link_msg_t     dat_msg_o,
  input  logic          cache_req_valid_i,
  output logic          cache_req_ready_o,
  input  cache_req_t    cache_req_i,
  output logic          cache_snp_valid_o,
  input  logic          cache_snp_ready_i,
  output cache_snp_t    cache_snp_o,
  output logic          cache_cmp_valid_o,
  input  logic          cache_cmp_ready_i,
  output cache_cmp_t    cache_cmp_o,
  input  logic          cache_srsp_valid_i,
  output logic          cache_srsp_ready_o,
  input  cache_srsp_t   cache_srsp_i,
  input  logic          cache_dat_valid_i,
  output logic          cache_dat_ready_o,
  input  cache_dat_t    cache_dat_i,
  output logic          cache_flush_req_o,
  input  logic          cache_flush_ack_i,
  output logic          drained_o,
  output proto_events_t proto_events_o
);
endmodule
