// Link layer control

`include "jy_assert.svh"

// Only some register controls are used here
/* verilator lint_off UNUSEDSIGNAL */
module jy_llctl
  import jy_pkg::*;
  import jy_reg_pkg::*;
  import jy_crypto_pkg::*;
  import jy_ide_pkg::*;
#(
    parameter role_e       Role      = ROLE_DEVICE,
    parameter bit          CacheEn   = 1'b1,
    parameter int unsigned LlrbDepth = 256
) (
    input  logic                                                  clk_i,
    input  logic                                                  rst_ni,
    input  logic                                                  phy_up_i,
    input  logic                                                  flit256_i,
    input  logic                                                  far_fresh_i,
    output logic                                                  ll_fresh_o,
    output logic                                                  phy_retrain_o,
    output logic                                                  ll_clear_o,
    output logic                                                  llr_clear_o,
    output logic                                                  llr_clear_far_o,
    output logic                                                  rx_clear_o,
    output logic                                                  tx_clear_o,
    output logic                                                  link_down_o,
    input  logic                                                  drained_i,
    input  logic                                                  rx_flit_valid_i,
    input  logic          [    FlitWidth-1:0]                     rx_flit_i,
    input  logic                                                  rx_beat_valid_i,
    input  logic          [ BeatIndexWidth-1:0]                   rx_beat_index_i,
    input  logic                                                  rx_beat_last_i,
    input  logic          [      BeatWidth-1:0]                   rx_beat_data_i,
    input  logic          [      SlotWidth-1:0]                   rx_beat_trailer_i,
    input  logic                                                  rx_beat_retry_i,
    input  logic                                                  rx_beat_slots_zero_i,
    input  logic                                                  rx_beat_bad_i,
    input  logic          [Flit256Slots*SlotWidth-1:0]            rx_beat_slots_i,
    input  logic          [Flit256Slots*SlotWidth-1:0]            rx_beat_cipher_i,
    output logic                                                  tx_flit_valid_o,
    output logic          [    FlitWidth-1:0]                     tx_flit_o,
    output logic          [ BeatIndexWidth-1:0]                   tx_beat_o,
    output logic                                                  tx_retry_o,
    input  logic          [              2:0]                     tx_take_i,
    input  logic          [ BeatIndexWidth-1:0]                   tx_take_beat_i,
    output logic                                                  pack_go_o,
    output logic          [ BeatIndexWidth-1:0]                   pack_beat_o,
    input  logic                                                  prot_valid_i,
    input  logic          [ PayloadWidth-1:0]                     prot_payload_i,
    input  logic                                                  prot_all_data_i,
    input  slot_fmt_e     [   SlotsPerBeat-1:0]                   prot_fmt_i,
    input  logic                                                  prot_sz_i,
    input  logic                                                  prot_be_i,
    input  logic                                                  tx_owed_zero_i,

    // Link encryption of sent flits
    input  logic                                                  ide_tx_active_i,
    input  logic                                                  ide_ks_ready_i,
    input  block_t        [GroupsPerFlit256-1:0][GroupBlocks-1:0] ide_ks_i,
    input  logic          [ SlotsPerFlit-1:0][      CrcWidth-1:0] ide_ks_crc_i,
    input  logic                                                  ide_epoch_start_i,
    input  logic                                                  ide_pack_hold_i,
    input  logic                                                  ide_returns_ok_i,
    input  logic                                                  ide_mac_req_i,
    input  mac_t                                                  ide_mac_i,
    input  logic                                                  ide_start_req_i,
    input  logic                                                  ide_start_slot_i,
    input  logic                                                  ide_idle_req_i,
    output logic                                                  ide_owed_zero_o,
    output logic                                                  ide_sent_valid_o,
    output logic          [ BeatIndexWidth-1:0]                   ide_sent_beat_o,
    output logic                                                  ide_sent_last_o,
    output logic                                                  ide_sent_protected_o,
    output logic                                                  ide_sent_protocol_o,
    output logic          [ PayloadWidth-1:0]                     ide_sent_data_o,
    output logic                                                  ide_sent_mac_o,
    output logic                                                  ide_sent_start_o,
    output logic                                                  ide_sent_idle_o,
    output logic                                                  ll_clear_start_o,

    output logic                                                  up_valid_o,
    output logic          [ PayloadWidth-1:0]                     up_payload_o,
    output logic                                                  up_all_data_o,
    output logic          [    OwedWidth-1:0]                     up_owed_o,
    output slot_fmt_e     [   SlotsPerBeat-1:0]                   up_fmt_o,
    output logic                                                  up_sz_o,
    output logic                                                  up_be_o,
    output logic                                                  credit_rx_valid_o,
    output logic          [   NumClasses-1:0][   CreditWidth-1:0] credit_rx_o,
    input  logic          [   NumClasses-1:0][HdrCreditWidth-1:0] credit_ret_hdr_i,
    input  logic          [   NumClasses-1:0][   CreditWidth-1:0] credit_ret_llcrd_i,
    input  logic                                                  credit_ret_pending_i,
    output logic                                                  credit_ret_hdr_take_o,
    output logic                                                  credit_ret_llcrd_take_o,
    output logic                                                  credit_grant_o,
    output logic                                                  llr_wr_valid_o,
    output logic                                                  llr_wr_commit_o,
    output logic          [    FlitWidth-1:0]                     llr_wr_flit_o,
    input  logic          [SeqCountWidth-1:0]                     llr_free_i,
    input  logic                                                  replay_valid_i,
    input  logic          [    FlitWidth-1:0]                     replay_flit_i,
    output logic                                                  replay_take_o,
    input  logic                                                  retry_send_i,
    input  logic          [    SlotWidth-1:0]                     retry_slot_i,
    output logic                                                  retry_take_o,
    output logic                                                  rx_retryable_good_o,
    output logic                                                  rx_crc_error_o,
    output logic                                                  rx_retry_valid_o,
    output logic          [    SlotWidth-1:0]                     rx_retry_slot_o,
    input  logic                                                  rx_discard_i,
    output logic                                                  rx_wrap_valid_o,
    output logic          [     SeqWidth-1:0]                     rx_wrap_o,
    output logic                                                  ack_rcvd_valid_o,
    output logic          [     AckWidth-1:0]                     ack_rcvd_count_o,
    input  logic          [SeqCountWidth-1:0]                     ack_room_i,
    output logic          [SeqCountWidth-1:0]                     ack_owed_o,
    input  logic                                                  llr_normal_i,
    input  logic                                                  rx_overflow_i,
    input  logic                                                  uncorr_other_i,
    input  csr_ctrl_t                                             csr_ctrl_i,
    output init_state_e                                           init_state_o,
    output logic          [              3:0]                     version_rcvd_o,
    output logic          [     SeqWidth-1:0]                     wrap_rcvd_o,
    output logic                                                  ll_reset_busy_o,
    output logic                                                  ll_active_o,
    output logic                                                  drain_busy_o,
    output logic                                                  class_absent_o,
    output corr_events_t                                          corr_events_o,
    output uncorr_event_t                                         uncorr_event_o,

    // Link encryption of received flits
    input  logic                                                  ide_rx_active_i,
    input  logic                                                  ide_rx_ks_ready_i,
    input  logic          [ SlotsPerFlit-1:0][     SlotWidth-1:0] ide_rx_ks_i,
    output logic                                                  ide_acc_valid_o,
    output logic                                                  ide_acc_protocol_o,
    output logic                                                  ide_acc_all_data_o,
    output logic                                                  ide_acc_ide_o,
    output ide_sub_e                                              ide_acc_ide_sub_o,
    output logic                                                  ide_acc_es_o,
    output logic                                                  ide_acc_returns_o,
    output logic          [HashBlocks256-1:0][     SlotWidth-1:0] ide_acc_units_o,
    output logic                                                  ide_acc_refused_o,
    input  logic                                                  ide_acc_malformed_i,
    input  ide_error_t                                            ide_acc_error_i
);

  /* verilator lint_on UNUSEDSIGNAL */

  logic [SeqWidth-1:0] wrap_rcvd_q;
  logic                retrain_q;
  logic                await_phy_q;
  logic                uncorr_any;
  logic                far_restart;
  logic                reset_start;

  localparam logic [SeqCountWidth-1:0] AckPerAkCount = SeqCountWidth'(AckPerAk);
  localparam logic [SeqCountWidth-1:0] AckFlushMin = SeqCountWidth'(1);
  localparam int unsigned FlushWidth = 10;

  typedef enum logic [1:0] {
    LL_DOWN   = 2'd0,
    LL_INIT   = 2'd1,
    LL_ACTIVE = 2'd2,
    LL_ERROR  = 2'd3
  } ll_state_e;

  ll_state_e                         state_d;

  ll_state_e                         state_q;
  logic                              init_sent_d;
  logic                              init_sent_q;
  logic                              good_seen_d;
  logic                              good_seen_q;
  logic                              granted_d;
  logic                              granted_q;
  logic                              fresh_d;
  logic                              fresh_q;
  logic                              reset_busy_d;
  logic                              reset_busy_q;
  logic                              far_fresh_q;
  logic                              down_entry_q;
  logic                              llr_clear_wait_q;
  logic                              reset_seen_q;
  logic          [SeqCountWidth-1:0] ack_count_d;
  logic          [SeqCountWidth-1:0] ack_count_q;
  logic          [   FlushWidth-1:0] flush_count_d;
  logic          [   FlushWidth-1:0] flush_count_q;
  uncorr_event_t                     uncorr_d;
  uncorr_event_t                     uncorr_q;

  // Receive decode
  logic                              rx_good;
  logic                              rx_up_valid;
  logic                              rx_accept;
  logic                              rx_init_rcvd;
  logic                              rx_ack_valid;
  logic          [     AckWidth-1:0] rx_ack_count;
  logic                              rx_crc_event;
  uncorr_event_t                     rx_uncorr;

  jy_llctl_rx #(
      .Role   (Role),
      .CacheEn(CacheEn)
  ) u_rx (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .clear_i         (rx_clear_o),
      .enable_i        (state_q != LL_ERROR && !down_entry_q),
      .init_only_i     (state_q == LL_DOWN),
      .flit256_i       (flit256_i),
      .flit_valid_i    (rx_flit_valid_i),
      .flit_i          (rx_flit_i),
      .beat_valid_i    (rx_beat_valid_i),
      .beat_index_i    (rx_beat_index_i),
      .beat_last_i     (rx_beat_last_i),
      .beat_data_i     (rx_beat_data_i),
      .beat_trailer_i  (rx_beat_trailer_i),
      .beat_retry_i    (rx_beat_retry_i),
      .beat_slots_zero_i(rx_beat_slots_zero_i),
      .beat_bad_i      (rx_beat_bad_i),
      .beat_slots_i    (rx_beat_slots_i),
      .beat_cipher_i   (rx_beat_cipher_i),
      .discard_i       (rx_discard_i),
      .ack_room_i      (ack_room_i),
      .good_o          (rx_good),
      .retryable_good_o(rx_retryable_good_o),
      .accept_o        (rx_accept),
      .crc_error_o     (rx_crc_error_o),
      .retry_valid_o   (rx_retry_valid_o),
      .retry_slot_o    (rx_retry_slot_o),
      .init_rcvd_o     (rx_init_rcvd),
      .wrap_valid_o    (rx_wrap_valid_o),
      .wrap_o          (rx_wrap_o),
      .version_o       (version_rcvd_o),
      .ack_valid_o     (rx_ack_valid),
      .ack_count_o     (rx_ack_count),
      .credit_valid_o  (credit_rx_valid_o),
      .credit_o        (credit_rx_o),
      .up_valid_o      (rx_up_valid),
      .up_payload_o    (up_payload_o),
      .up_all_data_o   (up_all_data_o),
      .up_owed_o       (up_owed_o),
      .up_fmt_o        (up_fmt_o),
      .up_sz_o         (up_sz_o),
      .up_be_o         (up_be_o),
      .class_absent_o  (class_absent_o),
      .crc_event_o     (rx_crc_event),
      .uncorr_event_o  (rx_uncorr),
      .ide_active_i       (ide_rx_active_i),
      .ide_ks_ready_i     (ide_rx_ks_ready_i),
      .ide_ks_i           (ide_rx_ks_i),
      .ide_acc_valid_o    (ide_acc_valid_o),
      .ide_acc_protocol_o (ide_acc_protocol_o),
      .ide_acc_all_data_o (ide_acc_all_data_o),
      .ide_acc_ide_o      (ide_acc_ide_o),
      .ide_acc_ide_sub_o  (ide_acc_ide_sub_o),
      .ide_acc_es_o       (ide_acc_es_o),
      .ide_acc_returns_o  (ide_acc_returns_o),
      .ide_acc_units_o    (ide_acc_units_o),
      .ide_acc_refused_o  (ide_acc_refused_o),
      .ide_acc_malformed_i(ide_acc_malformed_i),
      .ide_acc_error_i    (ide_acc_error_i)
  );

  // Show the received wrap value, zero until an INIT.Param arrives and after each clear
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wrap_rcvd_q <= '0;
    end else if (rx_clear_o) begin
      wrap_rcvd_q <= '0;
    end else if (rx_wrap_valid_o) begin
      wrap_rcvd_q <= rx_wrap_o;
    end
  end

  assign wrap_rcvd_o = wrap_rcvd_q;

  // Retrain the PHY after LL_Reset
  // Restart only once the PHY went down, because the far end learns of the fresh link layer
  // from the training hello and must see no flit of the new session before it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retrain_q   <= 1'b0;
      await_phy_q <= 1'b0;
    end else begin
      retrain_q <= reset_start || (retrain_q && phy_up_i);
      if (reset_start) begin
        await_phy_q <= 1'b1;
      end else if (!phy_up_i) begin
        await_phy_q <= 1'b0;
      end
    end
  end

  assign phy_retrain_o = retrain_q;

  // Drop a flit accepted just before the link went down
  assign up_valid_o = rx_up_valid && !ll_clear_o;
  assign ack_rcvd_valid_o = rx_ack_valid;
  assign ack_rcvd_count_o = rx_ack_count;
  assign ack_owed_o = ack_count_q;

  // Build the transmit flits of both modes
  logic load;
  logic ak_send;
  logic init_send;
  logic llcrd_send;
  logic beat_init_send;
  logic trailer_send;
  logic flit_open;

  jy_llctl_build #(
      .LlrbDepth (LlrbDepth),
      .FlushWidth(FlushWidth)
  ) u_build (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .phy_up_i               (phy_up_i),
      .flit256_i              (flit256_i),
      .ll_init_i              (state_q == LL_INIT),
      .ll_active_i            (state_q == LL_ACTIVE),
      .ll_clear_i             (ll_clear_o),
      .good_seen_i            (good_seen_q),
      .init_sent_i            (init_sent_q),
      .ack_count_i            (ack_count_q),
      .flush_count_i          (flush_count_q),
      .csr_ctrl_i             (csr_ctrl_i),
      .tx_flit_valid_o        (tx_flit_valid_o),
      .tx_flit_o              (tx_flit_o),
      .tx_beat_o              (tx_beat_o),
      .tx_retry_o             (tx_retry_o),
      .tx_take_i              (tx_take_i),
      .tx_take_beat_i         (tx_take_beat_i),
      .pack_go_o              (pack_go_o),
      .pack_beat_o            (pack_beat_o),
      .prot_valid_i           (prot_valid_i),
      .prot_payload_i         (prot_payload_i),
      .prot_all_data_i        (prot_all_data_i),
      .prot_fmt_i             (prot_fmt_i),
      .prot_sz_i              (prot_sz_i),
      .prot_be_i              (prot_be_i),
      .tx_owed_zero_i         (tx_owed_zero_i),
      .credit_ret_hdr_i       (credit_ret_hdr_i),
      .credit_ret_llcrd_i     (credit_ret_llcrd_i),
      .credit_ret_pending_i   (credit_ret_pending_i),
      .credit_ret_hdr_take_o  (credit_ret_hdr_take_o),
      .credit_ret_llcrd_take_o(credit_ret_llcrd_take_o),
      .llr_wr_valid_o         (llr_wr_valid_o),
      .llr_wr_commit_o        (llr_wr_commit_o),
      .llr_wr_flit_o          (llr_wr_flit_o),
      .llr_free_i             (llr_free_i),
      .replay_valid_i         (replay_valid_i),
      .replay_flit_i          (replay_flit_i),
      .replay_take_o          (replay_take_o),
      .retry_send_i           (retry_send_i),
      .retry_slot_i           (retry_slot_i),
      .retry_take_o           (retry_take_o),
      .load_o                 (load),
      .ak_send_o              (ak_send),
      .init_send_o            (init_send),
      .llcrd_send_o           (llcrd_send),
      .beat_init_send_o       (beat_init_send),
      .trailer_send_o         (trailer_send),
      .flit_open_o            (flit_open),
      .ide_active_i           (ide_tx_active_i),
      .ide_ks_ready_i         (ide_ks_ready_i),
      .ide_ks_i               (ide_ks_i),
      .ide_ks_crc_i           (ide_ks_crc_i),
      .ide_epoch_start_i      (ide_epoch_start_i),
      .ide_pack_hold_i        (ide_pack_hold_i),
      .ide_returns_ok_i       (ide_returns_ok_i),
      .ide_mac_req_i          (ide_mac_req_i),
      .ide_mac_i              (ide_mac_i),
      .ide_start_req_i        (ide_start_req_i),
      .ide_start_slot_i       (ide_start_slot_i),
      .ide_idle_req_i         (ide_idle_req_i),
      .ide_owed_zero_o        (ide_owed_zero_o),
      .ide_sent_valid_o       (ide_sent_valid_o),
      .ide_sent_beat_o        (ide_sent_beat_o),
      .ide_sent_last_o        (ide_sent_last_o),
      .ide_sent_protected_o   (ide_sent_protected_o),
      .ide_sent_protocol_o    (ide_sent_protocol_o),
      .ide_sent_data_o        (ide_sent_data_o),
      .ide_sent_mac_o         (ide_sent_mac_o),
      .ide_sent_start_o       (ide_sent_start_o),
      .ide_sent_idle_o        (ide_sent_idle_o)
  );

  // Count acknowledgments owed to the far end. An accepted flit comes late from the receive
  // checks, so the count is formed with and without it and the accept only picks.
  logic [SeqCountWidth-1:0] ack_count_kept;
  logic [SeqCountWidth-1:0] ack_count_added;

  always_comb begin
    ack_count_kept = ack_count_q;
    if (load && ak_send) ack_count_kept = ack_count_kept - AckPerAkCount;
    if (llcrd_send || trailer_send) ack_count_kept = '0;
    ack_count_added = ack_count_kept + 1'b1;
    ack_count_d = rx_accept ? ack_count_added : ack_count_kept;

    flush_count_d = flush_count_q;
    if ((ack_count_q > AckFlushMin) || credit_ret_pending_i) begin
      if (flush_count_q != '1) flush_count_d = flush_count_q + 1'b1;
    end else begin
      flush_count_d = '0;
    end
    if (credit_ret_hdr_take_o || llcrd_send || trailer_send) flush_count_d = '0;
  end

  // Step the link layer state
  assign reset_start = csr_ctrl_i.ll_reset && !reset_seen_q;
  assign far_restart = far_fresh_i && !far_fresh_q && (state_q != LL_ERROR);
  assign uncorr_any  = rx_uncorr.valid || rx_overflow_i || uncorr_other_i;

  always_comb begin
    state_d = state_q;
    init_sent_d = init_sent_q || init_send || beat_init_send;
    good_seen_d = good_seen_q || rx_good;
    granted_d = granted_q;
    fresh_d = fresh_q || (state_q == LL_DOWN);
    reset_busy_d = reset_start || (reset_busy_q && (state_q != LL_DOWN));
    credit_grant_o = 1'b0;
    uncorr_d = rx_uncorr;
    if (!rx_uncorr.valid && rx_overflow_i) begin
      uncorr_d.valid = 1'b1;
      uncorr_d.cause = UE_NO_CREDIT;
      uncorr_d.info  = '0;
    end

    // Grant receive credits once both INIT.Params are through
    if (state_q == LL_ACTIVE && !granted_q && !csr_ctrl_i.ll_crd_stall) begin
      credit_grant_o = 1'b1;
      granted_d = 1'b1;
    end

    unique case (state_q)
      LL_DOWN: begin
        if (phy_up_i && drained_i && !csr_ctrl_i.ll_reset && !await_phy_q) state_d = LL_INIT;
      end
      LL_INIT: begin
        if (init_sent_q && rx_init_rcvd) state_d = LL_ACTIVE;
      end
      LL_ACTIVE: ;
      default:   ;
    endcase

    // Leave for error, LL_Reset or a fresh far end
    if (state_q != LL_ERROR && uncorr_any) state_d = LL_ERROR;
    if (far_restart && !uncorr_any) begin
      state_d = LL_DOWN;
      fresh_d = 1'b1;
      if (state_q != LL_DOWN) begin
        uncorr_d.valid = 1'b1;
        uncorr_d.cause = UE_FAR_RESET;
        uncorr_d.info  = '0;
      end
    end
    if (reset_start) begin
      state_d = LL_DOWN;
      fresh_d = 1'b1;
    end
    if (state_q == LL_ERROR) uncorr_d = '0;

    // Drop the flag for every INIT.Param that leaves, also in a cycle that restarts the link
    // layer. DOWN raises it in the next cycle, so the far end still hears a fall and a rise.
    if (init_send || beat_init_send) fresh_d = 1'b0;

    if (state_d != state_q && (state_d == LL_DOWN || state_d == LL_ERROR)) begin
      init_sent_d = 1'b0;
      good_seen_d = 1'b0;
      granted_d   = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= LL_DOWN;
      init_sent_q <= 1'b0;
      good_seen_q <= 1'b0;
      granted_q <= 1'b0;
      fresh_q <= 1'b1;
      reset_busy_q <= 1'b0;
      far_fresh_q <= 1'b0;
      down_entry_q <= 1'b0;
      reset_seen_q <= 1'b0;
      ack_count_q <= '0;
      flush_count_q <= '0;
      uncorr_q <= '0;
    end else begin
      state_q <= state_d;
      init_sent_q <= init_sent_d;
      good_seen_q <= good_seen_d;
      granted_q <= granted_d;
      fresh_q <= fresh_d;
      reset_busy_q <= reset_busy_d;
      far_fresh_q <= far_fresh_i;
      down_entry_q <= (state_d == LL_DOWN) && (state_q != LL_DOWN || reset_start || far_restart);
      reset_seen_q <= csr_ctrl_i.ll_reset;
      ack_count_q <= llr_clear_o ? '0 : ack_count_d;
      flush_count_q <= llr_clear_o ? '0 : flush_count_d;
      uncorr_q <= uncorr_d;
    end
  end

  assign ll_clear_o = (state_q == LL_DOWN) || (state_q == LL_ERROR);

  // Mark the first cycle of each link layer clear that ends a session: entry to ERROR, entry to
  // DOWN, and LL_Reset while down. A fresh far end seen while already down ends no session here,
  // and it comes at every bring-up, so it leaves the key slots loaded since.
  logic clear_start_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_start_q <= 1'b0;
    end else begin
      clear_start_q <= ((state_d == LL_ERROR) && (state_q != LL_ERROR)) ||
                       ((state_d == LL_DOWN) && (state_q != LL_DOWN || reset_start));
    end
  end

  assign ll_clear_start_o = clear_start_q;

  // Clear the receive side only on entry to DOWN, because the far end may send INIT.Param
  // as soon as it sees the PHY's filler flits, before the drain here has finished.
  assign rx_clear_o = (state_q == LL_ERROR) || down_entry_q;

  // Hold the packer and the replay buffer out of their clear until the flit in progress is
  // finished, because its later beats still need the owed chunks or the replayed rows.
  assign tx_clear_o = ll_clear_o && !flit_open;
  assign llr_clear_o = (rx_clear_o || llr_clear_wait_q) && !flit_open;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) llr_clear_wait_q <= 1'b0;
    else llr_clear_wait_q <= (rx_clear_o || llr_clear_wait_q) && flit_open;
  end

  // Mark a replay buffer clear that follows a far restart. Only such a clear drops the Retry.Req
  // owed after a retrain, because the far end has started a new session and has nothing to replay.
  logic far_entry_q;
  logic far_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      far_entry_q <= 1'b0;
      far_wait_q  <= 1'b0;
    end else begin
      far_entry_q <= far_restart;
      far_wait_q  <= (far_entry_q || far_wait_q) && flit_open;
    end
  end

  assign llr_clear_far_o = (far_entry_q || far_wait_q) && !flit_open;

  assign link_down_o = (state_q != LL_ACTIVE);
  assign ll_active_o = (state_q == LL_ACTIVE);
  assign ll_fresh_o = fresh_q;
  assign ll_reset_busy_o = reset_busy_q;
  assign drain_busy_o = (state_q != LL_ACTIVE) && !drained_i;
  assign uncorr_event_o = uncorr_q;

  // Report the initialization step
  always_comb begin
    if (!init_sent_q) init_state_o = INIT_NOT_RDY;
    else if (state_q != LL_ACTIVE) init_state_o = INIT_PARAM_EX;
    else if (!granted_q && csr_ctrl_i.ll_crd_stall) init_state_o = INIT_CRD_STALL;
    else init_state_o = INIT_DONE;
  end

  always_comb begin
    corr_events_o = '0;
    corr_events_o.crc_error = rx_crc_event;
  end

  // Check the acknowledgment count
  `JY_ASSERT(ack_bound_a, ack_count_q <= SeqCountWidth'({AckWidth{1'b1}}))
  `JY_ASSERT(ack_pick_a, ack_count_d == ((llcrd_send || trailer_send) ? SeqCountWidth'(rx_accept) :
             ack_count_q - ((load && ak_send) ? SeqCountWidth'(AckPerAkCount) : '0)
             + SeqCountWidth'(rx_accept)))

  // Check the fresh flag
  `JY_ASSERT(init_drops_fresh_a, (init_send || beat_init_send) |=> !ll_fresh_o)
  `JY_ASSERT(down_raises_fresh_a, (state_q == LL_DOWN) |=> ll_fresh_o)
  `JY_ASSERT(far_clear_in_clear_a, llr_clear_far_o |-> llr_clear_o)

`ifdef JY_ASSERT_ON
  // Follow each LL_Reset to a rise of the PHY after its retrain request
  logic phy_up_q;
  logic reset_asked_q;
  logic reset_owed_q;
  logic reset_rise;

  assign reset_rise = reset_asked_q && phy_up_i && !phy_up_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phy_up_q      <= 1'b0;
      reset_asked_q <= 1'b0;
      reset_owed_q  <= 1'b0;
    end else begin
      phy_up_q <= phy_up_i;
      if (reset_start) begin
        reset_asked_q <= 1'b0;
        reset_owed_q  <= 1'b1;
      end else begin
        if (phy_retrain_o) reset_asked_q <= 1'b1;
        if (reset_rise) reset_owed_q <= 1'b0;
      end
    end
  end

  `JY_ASSERT(reset_asks_retrain_a, reset_start |=> phy_retrain_o)
  `JY_ASSERT(reset_waits_phy_a,
             (state_q == LL_DOWN && state_d == LL_INIT) |-> !reset_owed_q || reset_rise)
`endif

  // Check the receive side
  `JY_ASSERT(accept_in_normal_a, rx_accept |-> llr_normal_i)
  `JY_ASSERT(no_traffic_when_cleared_a, ll_clear_o |-> !(llr_wr_valid_o || up_valid_o))
  `JY_ASSERT(down_accepts_init_only_a, (rx_accept && state_q == LL_DOWN) |=> !up_valid_o)
  `JY_ASSERT_KNOWN(tx_valid_known_a, tx_flit_valid_o)
  `JY_ASSERT_KNOWN(pack_go_known_a, pack_go_o)
  `JY_ASSERT_KNOWN(state_known_a, state_q)

endmodule
