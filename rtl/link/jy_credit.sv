// Credit counters and returns

`include "jy_assert.svh"

module jy_credit
  import jy_pkg::*;
#(
  parameter bit CacheEn = 1'b1
) (
  input  logic                                      clk_i,
  input  logic                                      rst_ni,
  input  logic                                      ll_clear_i,
  input  logic [NumClasses-1:0][CreditWidth-1:0]    rx_credits_i,
  input  logic                                      grant_i,
  output logic [NumClasses-1:0][3:0]                tx_ge_o,
  input  logic [NumClasses-1:0][2:0]                tx_take_i,
  input  logic                                      rx_valid_i,
  input  logic [NumClasses-1:0][CreditWidth-1:0]    rx_credit_i,
  input  logic [NumClasses-1:0]                     free_i,
  output logic [NumClasses-1:0][HdrCreditWidth-1:0] ret_hdr_o,
  output logic [NumClasses-1:0][CreditWidth-1:0]    ret_llcrd_o,
  output logic                                      ret_pending_o,
  input  logic                                      ret_hdr_take_i,
  input  logic                                      ret_llcrd_take_i,
  output logic [NumClasses-1:0][CreditWidth-1:0]    tx_count_o,
  output logic [NumClasses-1:0][CreditWidth-1:0]    rx_return_o
);
endmodule
