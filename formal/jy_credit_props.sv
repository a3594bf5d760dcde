// Credit counter and return properties

module jy_credit_props
  import jy_pkg::*;
#(
  parameter bit CacheEn = 1'b1
) (
  input logic                                      clk_i,
  input logic                                      rst_ni,
  input logic                                      ll_clear_i,
  input logic [NumClasses-1:0][   CreditWidth-1:0] rx_credits_i,
  input logic                                      grant_i,
  input logic [NumClasses-1:0][               3:0] tx_ge_o,
  input logic [NumClasses-1:0][               2:0] tx_take_i,
  input logic                                      rx_valid_i,
  input logic [NumClasses-1:0][   CreditWidth-1:0] rx_credit_i,
  input logic [NumClasses-1:0]                     free_i,
  input logic [NumClasses-1:0][HdrCreditWidth-1:0] ret_hdr_o,
  input logic [NumClasses-1:0][   CreditWidth-1:0] ret_llcrd_o,
  input logic                                      ret_pending_o,
  input logic                                      ret_hdr_take_i,
  input logic                                      ret_llcrd_take_i,
  input logic [NumClasses-1:0][   CreditWidth-1:0] tx_count_o,
  input logic [NumClasses-1:0][   CreditWidth-1:0] rx_return_o
);

  // Widen the shadow sums so they saturate far above the counters
  localparam int unsigned ShadowWidth = CreditWidth + 2;
  localparam logic [CreditWidth-1:0] CreditMax = '1;
  localparam logic [ShadowWidth-1:0] ShadowMax = '1;

  function automatic logic [CreditWidth-1:0] clamp(logic [ShadowWidth:0] value);
    return (value > (ShadowWidth + 1)'(CreditMax)) ? CreditMax : CreditWidth'(value);
  endfunction

  function automatic logic [ShadowWidth-1:0] clamp_shadow(logic [ShadowWidth:0] value);
    return (value > (ShadowWidth + 1)'(ShadowMax)) ? ShadowMax : ShadowWidth'(value);
  endfunction

  logic [NumClasses-1:0]                  present;
  logic [NumClasses-1:0][CreditWidth-1:0] added;
  logic [NumClasses-1:0][CreditWidth-1:0] freed;
  logic [NumClasses-1:0][CreditWidth-1:0] granted;
  logic [NumClasses-1:0][ShadowWidth-1:0] returned;
  logic [NumClasses-1:0][CreditWidth-1:0] tx_expect_q;
  logic [NumClasses-1:0][CreditWidth-1:0] ret_expect_q;
  logic [NumClasses-1:0][ShadowWidth-1:0] balance_q;
  logic [NumClasses-1:0][ShadowWidth-1:0] owed_q;

  // Split each cycle's changes by class
  always_comb begin
    for (int c = 0; c < NumClasses; c++) begin
      present[c] = CacheEn || !index_is_cache(c);
      added[c] = (rx_valid_i && present[c]) ? rx_credit_i[c] : '0;
      freed[c] = CreditWidth'(free_i[c] && present[c]);
      granted[c] = (grant_i && present[c]) ? rx_credits_i[c] : '0;
      returned[c] = '0;
      if (ret_hdr_take_i) returned[c] = returned[c] + ShadowWidth'(ret_hdr_o[c]);
      if (ret_llcrd_take_i) returned[c] = returned[c] + ShadowWidth'(ret_llcrd_o[c]);
    end
  end

  // Track the expected counters and the credit balances of the session
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tx_expect_q <= '0;
      ret_expect_q <= '0;
      balance_q <= '0;
      owed_q <= '0;
    end else if (ll_clear_i) begin
      tx_expect_q <= '0;
      ret_expect_q <= '0;
      balance_q <= '0;
      owed_q <= '0;
    end else begin
      for (int c = 0; c < NumClasses; c++) begin
        tx_expect_q[c] <= clamp(
          (ShadowWidth + 1)'(tx_count_o[c]) - (ShadowWidth + 1)'(tx_take_i[c]) +
                                (ShadowWidth + 1)'(added[c])
        );
        ret_expect_q[c] <= clamp(
          (ShadowWidth + 1)'(rx_return_o[c]) + (ShadowWidth + 1)'(freed[c]) +
                                 (ShadowWidth + 1)'(granted[c]) - (ShadowWidth + 1)'(returned[c])
        );
        balance_q[c] <= clamp_shadow(
          (ShadowWidth + 1)'(balance_q[c]) -
                                     (ShadowWidth + 1)'(tx_take_i[c]) +
                                     (ShadowWidth + 1)'(added[c])
        );
        owed_q[c] <= clamp_shadow(
          (ShadowWidth + 1)'(owed_q[c]) + (ShadowWidth + 1)'(freed[c]) +
                                  (ShadowWidth + 1)'(granted[c]) -
                                  (ShadowWidth + 1)'(returned[c])
        );
      end
    end
  end

  for (genvar c = 0; c < NumClasses; c++) begin : g_class
    logic [               3:0] flags;
    logic [HdrCreditWidth-1:0] hdr_offer;
    logic                      absent_idle;

    for (genvar k = 0; k < 4; k++) begin : g_flag
      assign flags[k] = (tx_count_o[c] > CreditWidth'(k));
    end

    assign hdr_offer = (rx_return_o[c] > 15) ? 4'd15 : HdrCreditWidth'(rx_return_o[c]);
    assign absent_idle = present[c] || (tx_count_o[c] == '0 && rx_return_o[c] == '0 &&
                                        ret_hdr_o[c] == '0 && ret_llcrd_o[c] == '0);

`ifdef FORMAL
    always @(posedge clk_i) if (rst_ni) assert (tx_count_o[c] == tx_expect_q[c]);
    always @(posedge clk_i) if (rst_ni) assert (tx_ge_o[c] == flags);
    always @(posedge clk_i) if (rst_ni) assert (ShadowWidth'(tx_count_o[c]) <= balance_q[c]);
    always @(posedge clk_i) if (rst_ni) assert (rx_return_o[c] == ret_expect_q[c]);
    always @(posedge clk_i) if (rst_ni) assert (ShadowWidth'(rx_return_o[c]) <= owed_q[c]);
    always @(posedge clk_i) if (rst_ni) assert (returned[c] <= owed_q[c]);
    always @(posedge clk_i)
      if (rst_ni)
        assert (ret_llcrd_o[c] == rx_return_o[c] && ret_hdr_o[c] == hdr_offer);
    always @(posedge clk_i) if (rst_ni) assert (absent_idle);
`else
    tx_step_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !ll_clear_i |=> (tx_count_o[c] == clamp(
      (ShadowWidth + 1)'($past(
        tx_count_o[c]
      )) - (ShadowWidth + 1)'($past(
        tx_take_i[c]
      )) + (ShadowWidth + 1)'($past(
        added[c]))
    )))
    else $error("assertion %m failed");
    tx_clear_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) ll_clear_i |=> (tx_count_o[c] == '0))
    else $error("assertion %m failed");
    tx_flags_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) tx_ge_o[c] == flags)
    else $error("assertion %m failed");
    tx_within_grant_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      ShadowWidth'(tx_count_o[c]) <= balance_q[c])
    else $error("assertion %m failed");
    ret_step_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !ll_clear_i |=> (rx_return_o[c] == clamp(
      (ShadowWidth + 1)'($past(
        rx_return_o[c]
      )) + (ShadowWidth + 1)'($past(
        freed[c]
      )) + (ShadowWidth + 1)'($past(
        granted[c]
      )) - (ShadowWidth + 1)'($past(
        returned[c]))
    )))
    else $error("assertion %m failed");
    ret_within_owed_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      ShadowWidth'(rx_return_o[c]) <= owed_q[c])
    else $error("assertion %m failed");
    ret_covered_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) returned[c] <= owed_q[c])
    else $error("assertion %m failed");
    ret_offer_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (ret_llcrd_o[c] == rx_return_o[c]) && (ret_hdr_o[c] == hdr_offer))
    else $error("assertion %m failed");
    absent_idle_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) absent_idle)
    else $error("assertion %m failed");
`endif
  end

`ifdef FORMAL
  always @(posedge clk_i) if (rst_ni) assert (ret_pending_o == (rx_return_o != '0));
  always @(posedge clk_i)
    if (rst_ni)
      cover (tx_count_o[CiMemData] == CreditMax && tx_take_i[CiMemData] == 3'd4 &&
                       added[CiMemData] == CreditMax);
  always @(posedge clk_i)
    if (rst_ni)
      cover (ret_llcrd_take_i && rx_return_o[CiMemData] == CreditMax && free_i[CiMemData]);
`else
  ret_pending_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ret_pending_o == (rx_return_o != '0))
  else $error("assertion %m failed");
`endif

endmodule

`ifndef FORMAL
bind jy_credit jy_credit_props #(.CacheEn(CacheEn)) u_props (.*);
`endif
