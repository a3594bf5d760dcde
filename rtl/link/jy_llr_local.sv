// Local retry state machine

`include "jy_assert.svh"

module jy_llr_local
  import jy_pkg::*;
  import jy_llr_pkg::*;
(
  input  logic                                clk_i,
  input  logic                                rst_ni,
  input  logic                                ll_clear_i,
  input  logic                                ll_clear_far_i,
  input  logic                                phy_up_i,
  input  logic                                retrain_i,
  input  logic                                rx_retryable_good_i,
  input  logic                                rx_crc_error_i,
  input  logic                                rx_retry_valid_i,
  input  logic          [      SlotWidth-1:0] rx_retry_slot_i,
  input  logic                                after_frame_i,
  input  logic                                rx_wrap_valid_i,
  input  logic          [       SeqWidth-1:0] rx_wrap_i,
  input  logic          [  SeqCountWidth-1:0] ack_owed_i,
  input  logic                                req_sent_i,
  input  corr_events_t                        corr_events_i,
  input  uncorr_event_t                       uncorr_event_i,
  output logic                                rx_discard_o,
  output logic                                normal_o,
  output logic                                request_o,
  output logic                                ack_taken_o,
  output logic          [       SeqWidth-1:0] eseq_o,
  output logic          [RetryCountWidth-1:0] num_retry_o,
  output logic          [RetryCountWidth-1:0] num_phy_reinit_o,
  output logic                                phy_reinit_req_o,
  output logic          [       SeqWidth-1:0] wr_ptr_rcvd_o,
  output logic          [       SeqWidth-1:0] echo_eseq_rcvd_o,
  output logic          [       SeqWidth-1:0] num_free_buf_rcvd_o,
  output corr_events_t                        corr_events_o,
  output uncorr_event_t                       uncorr_event_o
);

  // Spans stop at 256, above any wrap value, which keeps their compares exact
  localparam int unsigned SeqLimit = 1 << SeqWidth;
  localparam logic [SeqCountWidth-1:0] SpanLimit = SeqCountWidth'(1 << SeqWidth);
  localparam int unsigned TimerWidth = $clog2(RetryTimeout);
  localparam logic [TimerWidth-1:0] TimerLast = TimerWidth'(RetryTimeout - 1);
  localparam logic [RetryCountWidth-1:0] RetryMax = RetryCountWidth'(RetryLimit);
  localparam logic [RetryCountWidth-1:0] ReinitMax = RetryCountWidth'(PhyReinitLimit);

  // Signed bounds wide enough for a sum of three sequence numbers
  typedef logic signed [SeqWidth+2:0] ack_bound_t;

  typedef enum logic [1:0] {
    LOCAL_NORMAL = 2'd0,
    LOCAL_REQ    = 2'd1,
    LOCAL_WAIT   = 2'd2
  } local_state_e;

  // Local retry state
  local_state_e                          local_d;
  local_state_e                          local_q;
  logic            [       SeqWidth-1:0] eseq_d;
  logic            [       SeqWidth-1:0] eseq_q;
  logic            [       SeqWidth-1:0] rx_wrap_d;
  logic            [       SeqWidth-1:0] rx_wrap_q;
  logic                                  wrap_known_d;
  logic                                  wrap_known_q;
  logic            [  SeqCountWidth-1:0] span_d;
  logic            [  SeqCountWidth-1:0] span_q;
  logic            [  SeqCountWidth-1:0] req_span_d;
  logic            [  SeqCountWidth-1:0] req_span_q;
  logic            [       SeqWidth-1:0] discard_d;
  logic            [       SeqWidth-1:0] discard_q;
  logic            [     TimerWidth-1:0] timer_d;
  logic            [     TimerWidth-1:0] timer_q;
  logic            [RetryCountWidth-1:0] num_retry_d;
  logic            [RetryCountWidth-1:0] num_retry_q;
  logic            [RetryCountWidth-1:0] num_reinit_d;
  logic            [RetryCountWidth-1:0] num_reinit_q;
  logic                                  reinit_req_d;
  logic                                  reinit_req_q;

  // Received Retry.Ack values for the registers
  logic                                  ack_took_q;
  logic            [       SeqWidth-1:0] ack_wr_ptr_q;
  logic            [       SeqWidth-1:0] ack_echo_q;
  logic            [       SeqWidth-1:0] ack_free_buf_q;
  logic            [       SeqWidth-1:0] wr_ptr_rcvd;
  logic            [       SeqWidth-1:0] wr_ptr_rcvd_q;
  logic            [       SeqWidth-1:0] echo_rcvd;
  logic            [       SeqWidth-1:0] echo_rcvd_q;
  logic            [       SeqWidth-1:0] free_buf_rcvd;
  logic            [       SeqWidth-1:0] free_buf_rcvd_q;

  // Fixed bits of received retry flits were checked by the receive decode
  /* verilator lint_off UNUSEDSIGNAL */
  retry_ack_slot_t                       rx_ack;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                  ack_valid;
  logic            [       SeqWidth-1:0] ack_discard;
  logic            [       SeqWidth-1:0] ack_ahead;
  logic                                  ack_bad;
  ack_bound_t                            echo_over_low;
  ack_bound_t                            echo_over_high;
  ack_bound_t                            echo_under_low;
  ack_bound_t                            echo_under_high;
  ack_bound_t                            fill_over_low;
  ack_bound_t                            fill_over_high;
  ack_bound_t                            fill_over_wrapped;
  ack_bound_t                            ptr_wrap_low;
  logic                                  ack_taken;
  logic                                  timeout;
  logic                                  escalate;
  corr_events_t                          corr_d;
  corr_events_t                          corr_q;
  uncorr_event_t                         uncorr_d;
  uncorr_event_t                         uncorr_q;

  assign rx_ack = retry_ack_slot_t'(rx_retry_slot_i);
  assign ack_valid = rx_retry_valid_i && after_frame_i && (rx_ack.subtype == RT_ACK);

  // Check a Retry.Ack
  assign ack_discard = seq_dist(eseq_q, rx_ack.echo_eseq, rx_wrap_q);
  assign ack_ahead = seq_dist(rx_ack.wr_ptr, eseq_q, rx_wrap_q);

  // Move the Retry.Ack bounds onto the received fields
  // The span and fill limits are turned into bounds on Echo_Eseq and on Num_Free_Buf + Wr_Ptr,
  // formed from registers alone, so the flit only meets one compare per bound. Both branches of
  // the wrap are bounded and the order of the field against Eseq picks one. The sums are exact
  // whenever the field is within the wrap, and a field beyond it is refused either way. A Wr_Ptr
  // far below an Eseq beyond the wrap has its distance taken modulo 256, as in seq_dist.
  always_comb begin
    ack_bound_t eseq;
    ack_bound_t wrap;
    ack_bound_t owed;
    eseq = ack_bound_t'(eseq_q);
    wrap = ack_bound_t'(rx_wrap_q);
    owed = ack_bound_t'(ack_owed_i);
    echo_over_low = eseq - ack_bound_t'(span_q);
    echo_over_high = eseq + wrap + 1'b1 - ack_bound_t'(span_q);
    echo_under_low = eseq - ack_bound_t'(req_span_q);
    echo_under_high = eseq + wrap + 1'b1 - ack_bound_t'(req_span_q);
    ptr_wrap_low = eseq - wrap - 1'b1;
    fill_over_low = wrap + eseq - owed;
    fill_over_high = eseq - owed - 1'b1;
    fill_over_wrapped = eseq - owed - ack_bound_t'(SeqLimit + 1);
  end

  // Sign of a three-term sum, with the terms reduced to two first so one carry chain is left
  // One bit is added so that no bound can overflow the sum.
  function automatic logic sum_negative(ack_bound_t a, ack_bound_t b, ack_bound_t c);
    logic signed [SeqWidth+3:0] wide_a;
    logic signed [SeqWidth+3:0] wide_b;
    logic signed [SeqWidth+3:0] wide_c;
    logic signed [SeqWidth+3:0] sum;
    logic signed [SeqWidth+3:0] carry;
    wide_a = (SeqWidth + 4)'(a);
    wide_b = (SeqWidth + 4)'(b);
    wide_c = (SeqWidth + 4)'(c);
    sum = wide_a ^ wide_b ^ wide_c;
    carry = ((wide_a & wide_b) | (wide_a & wide_c) | (wide_b & wide_c)) <<< 1;
    sum = sum + carry;
    return sum[SeqWidth+3];
  endfunction

  // Compare the fields with the bounds
  // Every bound is compared in parallel and the order of the field against Eseq only picks a
  // result. Written as a select of bounds, synthesis shared one comparator behind the order. The
  // fill test Num_Free_Buf + Wr_Ptr > bound is taken as the sign of Num_Free_Buf + Wr_Ptr + ~bound,
  // so the sum of the two fields needs no carry chain of its own.
  always_comb begin
    ack_bound_t echo;
    ack_bound_t free;
    ack_bound_t ptr;
    logic echo_low;
    logic ptr_low;
    logic ptr_wrapped;
    logic echo_out_low;
    logic echo_out_high;
    logic fill_out_low;
    logic fill_out_high;
    logic fill_out_wrapped;
    echo = ack_bound_t'(rx_ack.echo_eseq);
    free = ack_bound_t'(rx_ack.num_free_buf);
    ptr = ack_bound_t'(rx_ack.wr_ptr);
    echo_low = (rx_ack.echo_eseq <= eseq_q);
    ptr_low = (rx_ack.wr_ptr < eseq_q);
    ptr_wrapped = (ack_bound_t'(rx_ack.wr_ptr) < ptr_wrap_low);
    echo_out_low = (echo < echo_over_low) || (echo > echo_under_low);
    echo_out_high = (echo < echo_over_high) || (echo > echo_under_high);
    fill_out_low = !sum_negative(free, ptr, ~fill_over_low);
    fill_out_high = !sum_negative(free, ptr, ~fill_over_high);
    fill_out_wrapped = !sum_negative(free, ptr, ~fill_over_wrapped);
    ack_bad = (rx_ack.echo_eseq > rx_wrap_q) || (echo_low && echo_out_low) ||
              (!echo_low && echo_out_high);
    ack_bad = ack_bad || (wrap_known_q && (rx_ack.wr_ptr > rx_wrap_q)) ||
              (wrap_known_q && ptr_wrapped && fill_out_wrapped) ||
              (wrap_known_q && !ptr_wrapped && ptr_low && fill_out_high) ||
              (wrap_known_q && !ptr_wrapped && !ptr_low && fill_out_low);
  end
  assign ack_taken = ack_valid && !ack_bad;
  // Check a Retry.Ack directly for the assertions
  logic ack_bad_direct;
  always_comb begin
    logic [SeqCountWidth:0] held;
    held = (SeqCountWidth + 1)'(rx_ack.num_free_buf) + (SeqCountWidth + 1)'(ack_ahead) +
           (SeqCountWidth + 1)'(ack_owed_i);
    ack_bad_direct = (rx_ack.echo_eseq > rx_wrap_q) || (SeqCountWidth'(ack_discard) > span_q) ||
                     (SeqCountWidth'(ack_discard) < req_span_q);
    if (wrap_known_q) begin
      ack_bad_direct = ack_bad_direct || (rx_ack.wr_ptr > rx_wrap_q) ||
                       (held > (SeqCountWidth + 1)'(rx_wrap_q));
    end
  end
  // Form the next spans ahead of the flit
  // Each candidate is built without the CRC, which then only picks one. A span never passes the
  // limit, so its top bit alone marks it full.
  always_comb begin
    logic [SeqCountWidth-1:0] span_step;
    logic [SeqCountWidth-1:0] span_ack;
    logic [SeqCountWidth-1:0] req_span_step;
    logic [SeqCountWidth-1:0] req_span_hold;
    span_step = span_q[SeqWidth] ? span_q : span_q + 1'b1;
    span_ack = (after_frame_i && (rx_ack.subtype == RT_ACK) && !ack_bad) ?
               SeqCountWidth'(ack_discard) : span_q;
    req_span_step = req_span_q[SeqWidth] ? req_span_q : req_span_q + 1'b1;
    req_span_hold = req_span_q;
    if (req_sent_i) begin
      req_span_step = '0;
      req_span_hold = '0;
    end

    // Pick by the received flit
    span_d = span_q;
    req_span_d = req_span_hold;
    if (rx_retryable_good_i && !rx_discard_o) begin
      span_d = span_step;
      req_span_d = req_span_step;
    end else if (rx_retry_valid_i) begin
      span_d = span_ack;
    end
  end

  assign timeout  = (local_q == LOCAL_WAIT) && phy_up_i && (timer_q == TimerLast) && !ack_valid;
  assign escalate = timeout && (num_retry_q == RetryMax);

  always_comb begin
    local_d = local_q;
    eseq_d = eseq_q;
    rx_wrap_d = rx_wrap_q;
    wrap_known_d = wrap_known_q;
    discard_d = discard_q;
    timer_d = timer_q;
    num_retry_d = num_retry_q;
    num_reinit_d = num_reinit_q;
    reinit_req_d = reinit_req_q && phy_up_i;
    corr_d = corr_events_i;
    uncorr_d = uncorr_event_i;

    // Accept or discard retryable flits
    if (rx_retryable_good_i && !rx_discard_o) eseq_d = seq_next(eseq_q, rx_wrap_q);
    if (rx_retryable_good_i && local_q == LOCAL_NORMAL && discard_q != '0) begin
      discard_d = discard_q - 1'b1;
    end
    if (rx_wrap_valid_i) begin
      rx_wrap_d = rx_wrap_i;
      wrap_known_d = 1'b1;
    end

    // Leave the normal state on a CRC error
    if (rx_crc_error_i && local_q == LOCAL_NORMAL) local_d = LOCAL_REQ;

    // Wait for Retry.Ack once Retry.Req is out
    if (req_sent_i) begin
      local_d = LOCAL_WAIT;
      timer_d = '0;
      corr_d.retry_req_sent = 1'b1;
    end
    if (local_q == LOCAL_WAIT && phy_up_i) timer_d = timer_q + 1'b1;

    // Resend on timeout, then ask for PHY reinitialization
    if (timeout) begin
      corr_d.retry_timeout = 1'b1;
      local_d = LOCAL_REQ;
      num_retry_d = num_retry_q + 1'b1;
      if (escalate) begin
        num_retry_d = '0;
        if (num_reinit_q == ReinitMax) begin
          uncorr_d.valid = 1'b1;
          uncorr_d.cause = UE_REINIT_LIMIT;
          uncorr_d.info  = 32'(num_reinit_q);
        end else begin
          num_reinit_d = num_reinit_q + 1'b1;
          reinit_req_d = 1'b1;
          corr_d.phy_reinit = 1'b1;
          // Wait for the retrain, which moves to REQ, and keep the timer in case it never comes
          local_d = LOCAL_WAIT;
          timer_d = '0;
        end
      end
    end

    // Refuse a Retry.Ack out of range and change nothing
    if (ack_valid && ack_bad) begin
      uncorr_d.valid = 1'b1;
      uncorr_d.cause = UE_RETRY_ACK;
      uncorr_d.info  = {rx_ack.num_free_buf, rx_ack.echo_eseq, rx_ack.wr_ptr, eseq_q};
    end

    // Return to normal on Retry.Ack and skip what was already taken
    if (ack_taken) begin
      discard_d = ack_discard;
      if (local_q != LOCAL_NORMAL) begin
        local_d = LOCAL_NORMAL;
        num_retry_d = '0;
        num_reinit_d = '0;
      end
    end

    // Request again after a retrain, since flits in flight are lost
    if (retrain_i) local_d = LOCAL_REQ;
  end

  assign rx_discard_o = (local_q != LOCAL_NORMAL) || (discard_q != '0);

  // Keep the request owed after a retrain through a clear of this end alone, whether the clear
  // comes with the fall of the PHY or while it is down. The far end then keeps its session and
  // must replay its INIT.Param. A clear after a far restart drops the request.
  logic request_kept;

  assign request_kept = !ll_clear_far_i && (retrain_i || (!phy_up_i && local_q == LOCAL_REQ));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      local_q <= LOCAL_NORMAL;
      eseq_q <= '0;
      rx_wrap_q <= SeqWidth'(DefaultWrap);
      wrap_known_q <= 1'b0;
      span_q <= '0;
      req_span_q <= SpanLimit;
      discard_q <= '0;
      timer_q <= '0;
      num_retry_q <= '0;
      num_reinit_q <= '0;
      reinit_req_q <= 1'b0;
      corr_q <= '0;
      uncorr_q <= '0;
    end else if (ll_clear_i) begin
      local_q <= request_kept ? LOCAL_REQ : LOCAL_NORMAL;
      eseq_q <= '0;
      rx_wrap_q <= SeqWidth'(DefaultWrap);
      wrap_known_q <= 1'b0;
      span_q <= '0;
      req_span_q <= SpanLimit;
      discard_q <= '0;
      timer_q <= '0;
      num_retry_q <= '0;
      num_reinit_q <= '0;
      reinit_req_q <= 1'b0;
      corr_q <= '0;
      uncorr_q <= '0;
    end else begin
      local_q <= local_d;
      eseq_q <= eseq_d;
      rx_wrap_q <= rx_wrap_d;
      wrap_known_q <= wrap_known_d;
      span_q <= span_d;
      req_span_q <= req_span_d;
      discard_q <= discard_d;
      timer_q <= timer_d;
      num_retry_q <= num_retry_d;
      num_reinit_q <= num_reinit_d;
      reinit_req_q <= reinit_req_d;
      corr_q <= corr_d;
      uncorr_q <= uncorr_d;
    end
  end

  // Hold the received Retry.Ack values
  // The fields of every flit are registered beside a taken bit and picked after the register, so
  // the Retry.Ack check drives one register bit instead of the enables of 24.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ack_took_q <= 1'b0;
      ack_wr_ptr_q <= '0;
      ack_echo_q <= '0;
      ack_free_buf_q <= '0;
      wr_ptr_rcvd_q <= '0;
      echo_rcvd_q <= '0;
      free_buf_rcvd_q <= '0;
    end else begin
      ack_took_q <= ack_taken && !ll_clear_i;
      ack_wr_ptr_q <= rx_ack.wr_ptr;
      ack_echo_q <= rx_ack.echo_eseq;
      ack_free_buf_q <= rx_ack.num_free_buf;
      wr_ptr_rcvd_q <= ll_clear_i ? '0 : wr_ptr_rcvd;
      echo_rcvd_q <= ll_clear_i ? '0 : echo_rcvd;
      free_buf_rcvd_q <= ll_clear_i ? '0 : free_buf_rcvd;
    end
  end

  assign wr_ptr_rcvd = ack_took_q ? ack_wr_ptr_q : wr_ptr_rcvd_q;
  assign echo_rcvd = ack_took_q ? ack_echo_q : echo_rcvd_q;
  assign free_buf_rcvd = ack_took_q ? ack_free_buf_q : free_buf_rcvd_q;

  assign normal_o = (local_q == LOCAL_NORMAL);
  assign request_o = (local_q == LOCAL_REQ);
  assign ack_taken_o = ack_taken;
  assign eseq_o = eseq_q;
  assign num_retry_o = num_retry_q;
  assign num_phy_reinit_o = num_reinit_q;
  assign phy_reinit_req_o = reinit_req_q;
  assign wr_ptr_rcvd_o = wr_ptr_rcvd;
  assign echo_eseq_rcvd_o = echo_rcvd;
  assign num_free_buf_rcvd_o = free_buf_rcvd;
  assign corr_events_o = corr_q;
  assign uncorr_event_o = uncorr_q;

  // Request after every retrain unless the far end restarted
  `JY_ASSERT(retrain_requests_a, (retrain_i && !(ll_clear_i && ll_clear_far_i)) |=> request_o)
  `JY_ASSERT(clear_keeps_request_a,
             (ll_clear_i && !ll_clear_far_i && !phy_up_i && request_o) |=> request_o)
  `JY_ASSERT(far_clear_drops_request_a, (ll_clear_i && ll_clear_far_i) |=> normal_o)

  // Receive state
  `JY_ASSERT(local_state_legal_a, local_q inside {LOCAL_NORMAL, LOCAL_REQ, LOCAL_WAIT})
  `JY_ASSERT(discard_in_range_a, discard_q <= rx_wrap_q)
  `JY_ASSERT(discard_within_span_a, SeqCountWidth'(discard_q) <= span_q)
  `JY_ASSERT(
    ack_between_spans_a,
    ack_taken |-> (SeqCountWidth'(ack_discard) >= req_span_q) && (SeqCountWidth'(ack_discard) <= span_q))
  `JY_ASSERT(ack_bad_as_before_a, ack_valid |-> (ack_bad == ack_bad_direct))
  `JY_ASSERT(span_bound_a, (span_q <= SpanLimit) && (req_span_q <= SpanLimit))
  `JY_ASSERT(bad_ack_changes_nothing_a, (ack_valid && ack_bad && !ll_clear_i) |=> $stable
                                        ({discard_q, eseq_q, span_q, num_retry_q, num_reinit_q,
                                          wr_ptr_rcvd, echo_rcvd, free_buf_rcvd}))
  // Check the received Retry.Ack values against their direct form
  logic [3*SeqWidth-1:0] ack_rcvd;
  logic [3*SeqWidth-1:0] ack_rcvd_direct;
  assign ack_rcvd = {wr_ptr_rcvd, echo_rcvd, free_buf_rcvd};
  always_comb begin
    ack_rcvd_direct = ack_rcvd;
    if (ack_taken) ack_rcvd_direct = {rx_ack.wr_ptr, rx_ack.echo_eseq, rx_ack.num_free_buf};
    if (ll_clear_i) ack_rcvd_direct = '0;
  end
  `JY_ASSERT(ack_rcvd_as_before_a, 1'b1 |=> (ack_rcvd == $past(ack_rcvd_direct)))

endmodule
