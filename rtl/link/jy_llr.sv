// Link layer retry

`include "jy_assert.svh"

module jy_llr
  import jy_pkg::*;
#(
  parameter int unsigned LlrbDepth = 256
) (
  input  logic                       clk_i,
  input  logic                       rst_ni,
  input  logic                       ll_clear_i,
  input  logic                       phy_up_i,
  input  logic                       wr_valid_i,
  input  logic [FlitWidth-1:0]       wr_flit_i,
  output logic [SeqCountWidth-1:0]   free_o,
  output logic                       replay_valid_o,
  output logic [FlitWidth-1:0]       replay_flit_o,
  input  logic                       replay_take_i,
  output logic                       retry_send_o,
  output logic [SlotWidth-1:0]       retry_slot_o,
  input  logic                       retry_take_i,
  input  logic                       rx_retryable_good_i,
  input  logic                       rx_crc_error_i,
  input  logic                       rx_retry_valid_i,
  input  logic [SlotWidth-1:0]       rx_retry_slot_i,
  output logic                       rx_discard_o,
  input  logic                       rx_wrap_valid_i,
  input  logic [SeqWidth-1:0]        rx_wrap_i,
  input  logic                       ack_rcvd_valid_i,
  input  logic [AckWidth-1:0]        ack_rcvd_count_i,
  output logic                       normal_o,
  output logic                       phy_reinit_req_o,
  output logic [RetryCountWidth-1:0] num_retry_rcvd_o,
  output logic [RetryCountWidth-1:0] num_phy_reinit_rcvd_o,
  output logic [SeqWidth-1:0]        wr_ptr_rcvd_o,
  output logic [SeqWidth-1:0]        echo_eseq_rcvd_o,
  output logic [SeqWidth-1:0]        num_free_buf_rcvd_o,
  output logic [SeqWidth-1:0]        consumed_o,
  output corr_events_t               corr_events_o,
  output uncorr_event_t              uncorr_event_o
);
endmodule
