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
  input  logic [NumClasses-1:0][   CreditWidth-1:0] rx_credits_i,
  input  logic                                      grant_i,
  output logic [NumClasses-1:0][               3:0] tx_ge_o,
  input  logic [NumClasses-1:0][               2:0] tx_take_i,
  input  logic                                      rx_valid_i,
  input  logic [NumClasses-1:0][   CreditWidth-1:0] rx_credit_i,
  input  logic [NumClasses-1:0]                     free_i,
  output logic [NumClasses-1:0][HdrCreditWidth-1:0] ret_hdr_o,
  output logic [NumClasses-1:0][   CreditWidth-1:0] ret_llcrd_o,
  output logic                                      ret_pending_o,
  input  logic                                      ret_hdr_take_i,
  input  logic                                      ret_llcrd_take_i,
  output logic [NumClasses-1:0][   CreditWidth-1:0] tx_count_o,
  output logic [NumClasses-1:0][   CreditWidth-1:0] rx_return_o
);

  localparam int unsigned SumWidth = CreditWidth + 1;
  localparam logic [CreditWidth-1:0] CreditMax = '1;
  localparam logic [HdrCreditWidth-1:0] HdrMax = '1;

  logic [NumClasses-1:0]                  class_present;
  logic [NumClasses-1:0][CreditWidth-1:0] tx_count_d;
  logic [NumClasses-1:0][CreditWidth-1:0] tx_count_q;
  logic [NumClasses-1:0][            3:0] tx_ge_d;
  logic [NumClasses-1:0][            3:0] tx_ge_q;
  logic [NumClasses-1:0][CreditWidth-1:0] pending_d;
  logic [NumClasses-1:0][CreditWidth-1:0] pending_q;
  logic [NumClasses-1:0][CreditWidth-1:0] granted_d;
  logic [NumClasses-1:0][CreditWidth-1:0] granted_q;

  // Mark the classes this build carries
  always_comb begin
    for (int c = 0; c < NumClasses; c++) begin
      class_present[c] = CacheEn || !index_is_cache(c);
    end
  end

  // Offer returns from the pending counts
  always_comb begin
    ret_pending_o = 1'b0;
    for (int c = 0; c < NumClasses; c++) begin
      ret_hdr_o[c] = (pending_q[c] > CreditWidth'(HdrMax)) ? HdrMax : pending_q[c][HdrCreditWidth-1:0];
      ret_llcrd_o[c] = pending_q[c];
      ret_pending_o = ret_pending_o || (pending_q[c] != '0);
    end
  end

  // Update transmit counters and return accumulators
  always_comb begin
    logic [SumWidth-1:0] sum;
    logic [SumWidth-1:0] added;
    logic [SumWidth-1:0] returned;
    for (int c = 0; c < NumClasses; c++) begin
      added = (rx_valid_i && class_present[c]) ? SumWidth'(rx_credit_i[c]) : '0;
      sum = SumWidth'(tx_count_q[c]) - SumWidth'(tx_take_i[c]) + added;
      tx_count_d[c] = (sum > SumWidth'(CreditMax)) ? CreditMax : sum[CreditWidth-1:0];
      for (int k = 0; k < 4; k++) tx_ge_d[c][k] = (tx_count_d[c] > CreditWidth'(k));

      returned = '0;
      if (ret_hdr_take_i) returned = returned + SumWidth'(ret_hdr_o[c]);
      if (ret_llcrd_take_i) returned = returned + SumWidth'(ret_llcrd_o[c]);
      sum = SumWidth'(pending_q[c]) + SumWidth'(free_i[c] && class_present[c]) - returned;
      granted_d[c] = granted_q[c];
      if (grant_i && class_present[c]) begin
        sum = sum + SumWidth'(rx_credits_i[c]);
        granted_d[c] = rx_credits_i[c];
      end
      pending_d[c] = (sum > SumWidth'(CreditMax)) ? CreditMax : sum[CreditWidth-1:0];

      if (ll_clear_i) begin
        tx_count_d[c] = '0;
        tx_ge_d[c] = '0;
        pending_d[c] = '0;
        granted_d[c] = '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tx_count_q <= '0;
      tx_ge_q <= '0;
      pending_q <= '0;
      granted_q <= '0;
    end else begin
      tx_count_q <= tx_count_d;
      tx_ge_q <= tx_ge_d;
      pending_q <= pending_d;
      granted_q <= granted_d;
    end
  end

  assign tx_ge_o = tx_ge_q;
  assign tx_count_o = tx_count_q;
  assign rx_return_o = pending_q;

  // Check credit use and return bounds
  for (genvar c = 0; c < NumClasses; c++) begin : gen_check
    `JY_ASSERT(take_covered_a, SumWidth'(tx_take_i[c]) <= SumWidth'(tx_count_q[c]))
    `JY_ASSERT(take_bound_a, tx_take_i[c] <= 3'd4)
    `JY_ASSERT(pending_bound_a, pending_q[c] <= granted_q[c])
    `JY_ASSERT(absent_idle_a, class_present[c] || (tx_count_q[c] == '0 && pending_q[c] == '0))
  end
  `JY_ASSERT(one_take_kind_a, !(ret_hdr_take_i && ret_llcrd_take_i))
  `JY_ASSERT_KNOWN(tx_ge_known_a, tx_ge_o)
  `JY_ASSERT_KNOWN(ret_known_a, ret_llcrd_o)

endmodule
