// Credit proof harness

module jy_credit_formal
  import jy_pkg::*;
#(
  parameter bit CacheEn = 1'b1
) (
  input logic                                   clk_i,
  input logic                                   rst_ni,
  input logic                                   ll_clear_i,
  input logic [NumClasses-1:0][CreditWidth-1:0] rx_credits_i,
  input logic                                   grant_i,
  input logic [NumClasses-1:0][            2:0] tx_take_i,
  input logic                                   rx_valid_i,
  input logic [NumClasses-1:0][CreditWidth-1:0] rx_credit_i,
  input logic [NumClasses-1:0]                  free_i,
  input logic                                   ret_hdr_take_i,
  input logic                                   ret_llcrd_take_i
);

  logic [NumClasses-1:0][               3:0] tx_ge;
  logic [NumClasses-1:0][HdrCreditWidth-1:0] ret_hdr;
  logic [NumClasses-1:0][   CreditWidth-1:0] ret_llcrd;
  logic                                      ret_pending;
  logic [NumClasses-1:0][   CreditWidth-1:0] tx_count;
  logic [NumClasses-1:0][   CreditWidth-1:0] rx_return;
  logic                                      first_q = 1'b1;

  // Start in reset
  always_ff @(posedge clk_i) first_q <= 1'b0;
  always_comb if (first_q) assume (!rst_ni);

  // Take only counted credits, at most four a cycle, and send one return kind at a time
  for (genvar c = 0; c < NumClasses; c++) begin : g_take
    always_comb assume (tx_take_i[c] <= 3'd4 && 10'(tx_take_i[c]) <= tx_count[c]);
  end
  always_comb assume (!(ret_hdr_take_i && ret_llcrd_take_i));

  jy_credit #(
    .CacheEn(CacheEn)
  ) u_dut (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .ll_clear_i      (ll_clear_i),
    .rx_credits_i    (rx_credits_i),
    .grant_i         (grant_i),
    .tx_ge_o         (tx_ge),
    .tx_take_i       (tx_take_i),
    .rx_valid_i      (rx_valid_i),
    .rx_credit_i     (rx_credit_i),
    .free_i          (free_i),
    .ret_hdr_o       (ret_hdr),
    .ret_llcrd_o     (ret_llcrd),
    .ret_pending_o   (ret_pending),
    .ret_hdr_take_i  (ret_hdr_take_i),
    .ret_llcrd_take_i(ret_llcrd_take_i),
    .tx_count_o      (tx_count),
    .rx_return_o     (rx_return)
  );

  jy_credit_props #(
    .CacheEn(CacheEn)
  ) u_props (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .ll_clear_i      (ll_clear_i),
    .rx_credits_i    (rx_credits_i),
    .grant_i         (grant_i),
    .tx_ge_o         (tx_ge),
    .tx_take_i       (tx_take_i),
    .rx_valid_i      (rx_valid_i),
    .rx_credit_i     (rx_credit_i),
    .free_i          (free_i),
    .ret_hdr_o       (ret_hdr),
    .ret_llcrd_o     (ret_llcrd),
    .ret_pending_o   (ret_pending),
    .ret_hdr_take_i  (ret_hdr_take_i),
    .ret_llcrd_take_i(ret_llcrd_take_i),
    .tx_count_o      (tx_count),
    .rx_return_o     (rx_return)
  );

endmodule
