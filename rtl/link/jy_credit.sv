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
  localparam int unsigned TakeValues = 8;
  localparam logic [CreditWidth-1:0] CreditMax = '1;
  localparam logic [HdrCreditWidth-1:0] HdrMax = '1;
  localparam int unsigned ReturnKinds = 3;
  localparam int unsigned RetNone = 0;
  localparam int unsigned RetHdr = 1;
  localparam int unsigned RetLlcrd = 2;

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

  // Decode the return kind taken
  logic [ReturnKinds-1:0] kind_hot;

  always_comb begin
    kind_hot = '0;
    kind_hot[RetNone] = !ret_hdr_take_i && !ret_llcrd_take_i;
    kind_hot[RetHdr] = ret_hdr_take_i && !ret_llcrd_take_i;
    kind_hot[RetLlcrd] = ret_llcrd_take_i;
  end

  // Update transmit counters and return accumulators
  always_comb begin
    logic [SumWidth-1:0] sum;
    logic [SumWidth-1:0] added;
    logic [SumWidth-1:0] granted;
    logic [ReturnKinds-1:0][SumWidth-1:0] sum_by_kind;
    logic [ReturnKinds-1:0][CreditWidth-1:0] kept_by_kind;
    logic [ReturnKinds-1:0][CreditWidth-1:0] freed_by_kind;
    logic [TakeValues-1:0][CreditWidth-1:0] count_by_take;
    logic [SumWidth-1:0] sum_freed;
    logic [CreditWidth-1:0] pending_kept;
    logic [CreditWidth-1:0] pending_freed;
    logic [TakeValues-1:0][3:0] ge_by_take;
    for (int c = 0; c < NumClasses; c++) begin
      // The take comes late from the packer, so the count and its compares are formed for
      // every take value and the take only picks one
      added = (rx_valid_i && class_present[c]) ? SumWidth'(rx_credit_i[c]) : '0;
      tx_count_d[c] = '0;
      tx_ge_d[c] = '0;
      for (int t = 0; t < TakeValues; t++) begin
        sum = SumWidth'(tx_count_q[c]) - SumWidth'(t) + added;
        count_by_take[t] = (sum > SumWidth'(CreditMax)) ? CreditMax : sum[CreditWidth-1:0];
        for (int k = 0; k < 4; k++) ge_by_take[t][k] = (count_by_take[t] > CreditWidth'(k));
      end
      tx_count_d[c] = count_by_take[tx_take_i[c]];
      tx_ge_d[c] = ge_by_take[tx_take_i[c]];

      // The return takes and a freed entry come late from the transmit side and the receive
      // queue, so the count is formed for every return kind, with and without the free, and they
      // only pick one. An LLCRD returns the whole count, which leaves only the new grant.
      sum = SumWidth'(pending_q[c]);
      granted = '0;
      granted_d[c] = granted_q[c];
      if (grant_i && class_present[c]) begin
        sum = sum + SumWidth'(rx_credits_i[c]);
        granted = SumWidth'(rx_credits_i[c]);
        granted_d[c] = rx_credits_i[c];
      end
      sum_by_kind[RetNone] = sum;
      sum_by_kind[RetHdr] = sum - SumWidth'(ret_hdr_o[c]);
      sum_by_kind[RetLlcrd] = granted;
      for (int k = 0; k < ReturnKinds; k++) begin
        sum = sum_by_kind[k];
        sum_freed = sum + 1'b1;
        kept_by_kind[k] = (sum > SumWidth'(CreditMax)) ? CreditMax : sum[CreditWidth-1:0];
        freed_by_kind[k] = (sum_freed > SumWidth'(CreditMax)) ? CreditMax :
            sum_freed[CreditWidth-1:0];
      end
      pending_kept = '0;
      pending_freed = '0;
      for (int k = 0; k < ReturnKinds; k++) begin
        if (kind_hot[k]) begin
          pending_kept = pending_kept | kept_by_kind[k];
          pending_freed = pending_freed | freed_by_kind[k];
        end
      end
      pending_d[c] = (free_i[c] && class_present[c]) ? pending_freed : pending_kept;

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
  // Check the pick against the take
  for (genvar c = 0; c < NumClasses; c++) begin : gen_take_check
    `JY_ASSERT(take_pick_a, ll_clear_i || !class_present[c] || (tx_count_d[c] ==
               CreditWidth'(((SumWidth'(tx_count_q[c]) - SumWidth'(tx_take_i[c]) +
               (rx_valid_i ? SumWidth'(rx_credit_i[c]) : '0)) > SumWidth'(CreditMax)) ?
               SumWidth'(CreditMax) : (SumWidth'(tx_count_q[c]) - SumWidth'(tx_take_i[c]) +
               (rx_valid_i ? SumWidth'(rx_credit_i[c]) : '0)))))
  end
  // Check the return pick against the direct sum
  for (genvar c = 0; c < NumClasses; c++) begin : gen_return_check
    logic [SumWidth-1:0] direct_sum;
    assign direct_sum = SumWidth'(pending_q[c])
                        - (ret_hdr_take_i ? SumWidth'(ret_hdr_o[c]) : '0)
                        - (ret_llcrd_take_i ? SumWidth'(ret_llcrd_o[c]) : '0)
                        + ((grant_i && class_present[c]) ? SumWidth'(rx_credits_i[c]) : '0)
                        + ((free_i[c] && class_present[c]) ? SumWidth'(1) : '0);
    `JY_ASSERT(return_pick_a, ll_clear_i || (pending_d[c] == ((direct_sum > SumWidth'(CreditMax)) ?
               CreditMax : direct_sum[CreditWidth-1:0])))
  end
  `JY_ASSERT(one_take_kind_a, !(ret_hdr_take_i && ret_llcrd_take_i))
  `JY_ASSERT_KNOWN(tx_ge_known_a, tx_ge_o)
  `JY_ASSERT_KNOWN(ret_known_a, ret_llcrd_o)

endmodule
