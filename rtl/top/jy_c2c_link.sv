// Link stack below the trackers

`include "jy_assert.svh"

module jy_c2c_link
  import jy_pkg::*;
  import jy_reg_pkg::*;
  import jy_crypto_pkg::*;
  import jy_ide_pkg::*;
#(
  parameter role_e       Role = ROLE_DEVICE,
  parameter bit          CacheEn = 1'b1,
  parameter int unsigned SpareLanes = 2,
  parameter int unsigned LlrbDepth = 256,
  localparam int unsigned PhyLanes = Lanes + SpareLanes
) (
  input  logic                                   clk_i,
  input  logic                                   rst_ni,

  // Lanes
  input  logic [PhyLanes-1:0][LaneWidth-1:0]     lane_data_i,
  input  logic [PhyLanes-1:0]                    lane_lock_i,
  output logic [PhyLanes-1:0][LaneWidth-1:0]     lane_data_o,

  // Sideband
  input  logic                                   sb_rx_i,
  output logic                                   sb_tx_o,

  // Transmit classes from the trackers
  input  logic [NumClasses-1:0]                  tx_valid_i,
  output logic [NumClasses-1:0]                  tx_ready_o,
  input  link_msg_t [NumClasses-1:0]             tx_msg_i,

  // Receive classes to the trackers
  output logic [NumClasses-1:0]                  rx_valid_o,
  input  logic [NumClasses-1:0]                  rx_ready_i,
  output link_msg_t [NumClasses-1:0]             rx_msg_o,

  // Link state
  input  logic                                   port_en_i,
  output logic                                   link_down_o,
  input  logic                                   drained_i,

  // Registers and events
  input  csr_ctrl_t                              csr_ctrl_i,
  input  ide_ctrl_t                              ide_ctrl_i = '0,
  output ll_status_t                             ll_status_o,
  output ide_status_t                            ide_status_o,
  output phy_status_t                            phy_status_o,
  output corr_events_t                           corr_events_o,
  output uncorr_event_t                          uncorr_event_o,
  output fec_event_t                             fec_event_o,
  output logic                                   class_absent_o
);

  // The mode needs a wrap value of at least the least one a far end may announce
  localparam bit Flit256Cap = (LlrbDepth / BeatsPerFlit256 - 1) >= MinWrap;

  // Lane PHY and training
  logic                                   rx_flit_valid;
  logic [FlitWidth-1:0]                   rx_flit;
  logic                                   tx_flit_valid;
  logic [FlitWidth-1:0]                   tx_flit;
  logic [2:0]                             tx_take;
  logic                                   align_enable;
  logic [Lanes-1:0][LaneIdWidth-1:0]      rx_lane_map;
  logic [PhyLanes-1:0][LaneIdWidth-1:0]   tx_lane_select;
  logic                                   width_x8;
  logic                                   deskew_start;
  logic                                   deskew_done;
  logic                                   deskew_fail;
  logic                                   rx_sod;
  logic [PhyLanes-1:0]                    lane_aligned;
  logic [PhyLanes-1:0][LaneIdWidth-1:0]   lane_id;
  tx_pattern_e                            tx_pattern;
  logic                                   phy_up;
  logic                                   phy_reinit_req;
  logic                                   ll_fresh;
  logic                                   ll_retrain;
  logic                                   far_fresh;
  corr_events_t                           phy_corr_events;
  uncorr_event_t                          phy_uncorr_event;
  logic                                   flit256;
  logic [BeatIndexWidth-1:0]              tx_take_beat;
  logic [BeatIndexWidth-1:0]              rx_beat;

  // Link layer
  logic                                   ll_clear;
  logic                                   llr_clear;
  logic                                   llr_clear_far;
  logic                                   rx_clear;
  logic                                   tx_clear;
  logic [NumClasses-1:0]                  pack_valid;
  logic [NumClasses-1:0]                  pack_ready;
  logic [NumClasses-1:0][3:0]             pack_credit_ge;
  logic                                   pack_go;

  // 256-byte flits
  logic [BeatIndexWidth-1:0]              tx_beat;
  logic                                   tx_retry;
  logic [BeatWidth-1:0]                   tx_sealed;
  logic [FlitWidth-1:0]                   tx_lane_flit;
  logic [BeatIndexWidth-1:0]              pack_beat;
  slot_fmt_e [SlotsPerBeat-1:0]           up_fmt;
  logic                                   up_sz;
  logic                                   up_be;
  logic                                   llr_wr_commit;
  logic                                   rx_beat_valid;
  logic [BeatIndexWidth-1:0]              rx_beat_index;
  logic                                   rx_beat_last;
  logic [BeatWidth-1:0]                   rx_beat_data;
  logic [SlotWidth-1:0]                   rx_beat_trailer;
  logic                                   rx_beat_retry;
  logic                                   rx_beat_slots_zero;
  logic                                   rx_beat_bad;
  logic [Flit256Slots*SlotWidth-1:0]      rx_beat_slots;
  logic [Flit256Slots*SlotWidth-1:0]      rx_beat_cipher;
  logic                                   fec_corrected;
  logic                                   prot_valid;
  logic [PayloadWidth-1:0]                prot_payload;
  logic                                   prot_all_data;
  logic                                   tx_owed_zero;
  slot_fmt_e [SlotsPerBeat-1:0]           prot_fmt;
  logic                                   prot_sz;
  logic                                   prot_be;
  logic [SeqCountWidth-1:0]               llr_free;
  logic                                   up_valid;
  logic [PayloadWidth-1:0]                up_payload;
  logic                                   up_all_data;
  logic [OwedWidth-1:0]                   up_owed;
  logic [NumClasses-1:0]                  rx_free;
  logic                                   rx_overflow;
  logic [NumClasses-1:0][3:0]             tx_credit_ge;
  logic [NumClasses-1:0][2:0]             tx_credit_take;
  logic                                   credit_rx_valid;
  logic [NumClasses-1:0][CreditWidth-1:0] credit_rx;
  logic [NumClasses-1:0][HdrCreditWidth-1:0] credit_ret_hdr;
  logic [NumClasses-1:0][CreditWidth-1:0] credit_ret_llcrd;
  logic                                   credit_ret_pending;
  logic                                   credit_ret_hdr_take;
  logic                                   credit_ret_llcrd_take;
  logic                                   credit_grant;
  logic [NumClasses-1:0][CreditWidth-1:0] tx_credit_count;
  logic [NumClasses-1:0][CreditWidth-1:0] rx_credit_return;

  // Replay buffer
  logic                                   llr_wr_valid;
  logic [FlitWidth-1:0]                   llr_wr_flit;
  logic                                   replay_valid;
  logic [FlitWidth-1:0]                   replay_flit;
  logic                                   replay_take;
  logic                                   retry_send;
  logic [SlotWidth-1:0]                   retry_slot;
  logic                                   retry_take;
  logic                                   rx_retryable_good;
  logic                                   rx_crc_error;
  logic                                   rx_retry_valid;
  logic [SlotWidth-1:0]                   rx_retry_slot;
  logic                                   rx_discard;
  logic                                   rx_wrap_valid;
  logic [SeqWidth-1:0]                    rx_wrap;
  logic                                   ack_rcvd_valid;
  logic [AckWidth-1:0]                    ack_rcvd_count;
  logic [SeqCountWidth-1:0]               ack_room;
  logic [SeqCountWidth-1:0]               ack_owed;
  logic                                   llr_normal;
  corr_events_t                           llr_corr_events;
  uncorr_event_t                          llr_uncorr_event;
  corr_events_t                           llctl_corr_events;
  uncorr_event_t                          llctl_uncorr_event;
  logic [SeqWidth-1:0]                    llr_consumed;

  // Link encryption
  logic                                   ll_active;
  logic                                   ll_clear_start;
  logic [KeySlots-1:0]                    ide_tx_fresh;
  logic [KeySlots-1:0]                    ide_rx_fresh;
  logic [KeySlots-1:0]                    ide_tx_busy;
  logic [KeySlots-1:0]                    ide_rx_busy;
  logic                                   ide_tx_use;
  logic                                   ide_tx_use_slot;
  logic                                   ide_tx_select;
  logic                                   ide_rx_use;
  logic                                   ide_rx_use_slot;
  logic                                   ide_rx_select;
  round_keys_t                            ide_tx_round_keys;
  h_powers_t                              ide_tx_h_powers;
  round_keys_t                            ide_rx_round_keys;
  h_powers_t                              ide_rx_h_powers;
  logic                                   ide_tx_active;
  logic                                   ide_pack_hold;
  logic                                   ide_pack_msg_ok;
  logic                                   ide_pack_data_ok;
  logic                                   ide_returns_ok;
  logic                                   ide_tx_ks_ready;
  block_t [GroupsPerFlit256-1:0][GroupBlocks-1:0] ide_tx_ks;
  logic [SlotsPerFlit-1:0][CrcWidth-1:0]  ide_tx_ks_crc;
  logic                                   ide_epoch_start;
  logic                                   ide_mac_req;
  mac_t                                   ide_mac;
  logic                                   ide_start_flit_req;
  logic                                   ide_start_flit_slot;
  logic                                   ide_idle_flit_req;
  logic                                   ide_owed_zero;
  logic                                   ide_sent_valid;
  logic [BeatIndexWidth-1:0]              ide_sent_beat;
  logic                                   ide_sent_last;
  logic                                   ide_sent_protected;
  logic                                   ide_sent_protocol;
  logic [PayloadWidth-1:0]                ide_sent_data;
  logic                                   ide_sent_mac;
  logic                                   ide_sent_start;
  logic                                   ide_sent_idle;
  logic                                   ide_rx_unverified;
  uncorr_event_t                          ide_late_event;

  // Link encryption of received flits, at the receive decode
  logic                                   ide_rx_active;
  logic                                   ide_rx_ks_ready;
  block_t [GroupsPerFlit256-1:0][GroupBlocks-1:0] ide_rx_ks;
  logic                                   ide_acc_valid;
  logic                                   ide_acc_protocol;
  logic                                   ide_acc_all_data;
  logic                                   ide_acc_ide;
  ide_sub_e                               ide_acc_ide_sub;
  logic                                   ide_acc_es;
  logic                                   ide_acc_returns;
  logic [HashBlocks256-1:0][SlotWidth-1:0] ide_acc_units;
  logic                                   ide_acc_refused;
  logic                                   ide_acc_malformed;
  ide_error_t                             ide_acc_error;
  ide_error_t                             ide_rx_error;

  jy_lphy_rx #(
    .SpareLanes(SpareLanes)
  ) u_lphy_rx (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .flit256_i      (flit256),
    .lane_data_i    (lane_data_i),
    .lane_lock_i    (lane_lock_i),
    .align_enable_i (align_enable),
    .lane_map_i     (rx_lane_map),
    .width_x8_i     (width_x8),
    .deskew_start_i (deskew_start),
    .lane_aligned_o (lane_aligned),
    .lane_id_o      (lane_id),
    .deskew_done_o  (deskew_done),
    .deskew_fail_o  (deskew_fail),
    .sod_o          (rx_sod),
    .flit_valid_o   (rx_flit_valid),
    .flit_o         (rx_flit),
    .beat_o         (rx_beat)
  );

  jy_lphy_tx #(
    .SpareLanes(SpareLanes)
  ) u_lphy_tx (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .flit256_i     (flit256),
    .flit_valid_i  (tx_flit_valid),
    .flit_i        (tx_lane_flit),
    .take_o        (tx_take),
    .take_beat_o   (tx_take_beat),
    .pattern_i     (tx_pattern),
    .width_x8_i    (width_x8),
    .lane_select_i (tx_lane_select),
    .lane_data_o   (lane_data_o)
  );

  jy_train #(
    .SpareLanes(SpareLanes),
    .Flit256Cap(Flit256Cap)
  ) u_train (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .sb_rx_i           (sb_rx_i),
    .sb_tx_o           (sb_tx_o),
    .lane_lock_i       (lane_lock_i),
    .lane_aligned_i    (lane_aligned),
    .lane_id_i         (lane_id),
    .deskew_done_i     (deskew_done),
    .deskew_fail_i     (deskew_fail),
    .sod_i             (rx_sod),
    .align_enable_o    (align_enable),
    .rx_lane_map_o     (rx_lane_map),
    .deskew_start_o    (deskew_start),
    .width_x8_o        (width_x8),
    .tx_pattern_o      (tx_pattern),
    .tx_lane_select_o  (tx_lane_select),
    .phy_reinit_req_i  (phy_reinit_req || ll_retrain),
    .ll_fresh_i        (ll_fresh),
    .far_fresh_o       (far_fresh),
    .flit256_en_i      (csr_ctrl_i.flit256_en),
    .flit256_o         (flit256),
    .phy_up_o          (phy_up),
    .retrain_request_i (csr_ctrl_i.retrain_request),
    .lane_disable_i    (csr_ctrl_i.lane_disable),
    .phy_status_o      (phy_status_o),
    .corr_events_o     (phy_corr_events),
    .uncorr_event_o    (phy_uncorr_event)
  );

  jy_llctl #(
    .Role     (Role),
    .CacheEn  (CacheEn),
    .LlrbDepth(LlrbDepth)
  ) u_llctl (
    .clk_i                  (clk_i),
    .rst_ni                 (rst_ni),
    .phy_up_i               (phy_up),
    .flit256_i              (flit256),
    .far_fresh_i            (far_fresh),
    .ll_fresh_o             (ll_fresh),
    .phy_retrain_o          (ll_retrain),
    .ll_clear_o             (ll_clear),
    .llr_clear_o            (llr_clear),
    .llr_clear_far_o        (llr_clear_far),
    .rx_clear_o             (rx_clear),
    .tx_clear_o             (tx_clear),
    .link_down_o            (link_down_o),
    .drained_i              (drained_i),
    .rx_flit_valid_i        (rx_flit_valid),
    .rx_flit_i              (rx_flit),
    .rx_beat_valid_i        (rx_beat_valid),
    .rx_beat_index_i        (rx_beat_index),
    .rx_beat_last_i         (rx_beat_last),
    .rx_beat_data_i         (rx_beat_data),
    .rx_beat_trailer_i      (rx_beat_trailer),
    .rx_beat_retry_i        (rx_beat_retry),
    .rx_beat_slots_zero_i   (rx_beat_slots_zero),
    .rx_beat_bad_i          (rx_beat_bad),
    .rx_beat_slots_i        (rx_beat_slots),
    .rx_beat_cipher_i       (rx_beat_cipher),
    .tx_flit_valid_o        (tx_flit_valid),
    .tx_flit_o              (tx_flit),
    .tx_beat_o              (tx_beat),
    .tx_retry_o             (tx_retry),
    .tx_take_i              (tx_take),
    .tx_take_beat_i         (tx_take_beat),
    .pack_go_o              (pack_go),
    .pack_beat_o            (pack_beat),
    .prot_valid_i           (prot_valid),
    .prot_payload_i         (prot_payload),
    .prot_all_data_i        (prot_all_data),
    .prot_fmt_i             (prot_fmt),
    .prot_sz_i              (prot_sz),
    .prot_be_i              (prot_be),
    .tx_owed_zero_i         (tx_owed_zero),
    .ide_tx_active_i        (ide_tx_active),
    .ide_ks_ready_i         (ide_tx_ks_ready),
    .ide_ks_i               (ide_tx_ks),
    .ide_ks_crc_i           (ide_tx_ks_crc),
    .ide_epoch_start_i      (ide_epoch_start),
    .ide_pack_hold_i        (ide_pack_hold),
    .ide_returns_ok_i       (ide_returns_ok),
    .ide_mac_req_i          (ide_mac_req),
    .ide_mac_i              (ide_mac),
    .ide_start_req_i        (ide_start_flit_req),
    .ide_start_slot_i       (ide_start_flit_slot),
    .ide_idle_req_i         (ide_idle_flit_req),
    .ide_owed_zero_o        (ide_owed_zero),
    .ide_sent_valid_o       (ide_sent_valid),
    .ide_sent_beat_o        (ide_sent_beat),
    .ide_sent_last_o        (ide_sent_last),
    .ide_sent_protected_o   (ide_sent_protected),
    .ide_sent_protocol_o    (ide_sent_protocol),
    .ide_sent_data_o        (ide_sent_data),
    .ide_sent_mac_o         (ide_sent_mac),
    .ide_sent_start_o       (ide_sent_start),
    .ide_sent_idle_o        (ide_sent_idle),
    .ll_clear_start_o       (ll_clear_start),
    .up_valid_o             (up_valid),
    .up_payload_o           (up_payload),
    .up_all_data_o          (up_all_data),
    .up_owed_o              (up_owed),
    .up_fmt_o               (up_fmt),
    .up_sz_o                (up_sz),
    .up_be_o                (up_be),
    .credit_rx_valid_o      (credit_rx_valid),
    .credit_rx_o            (credit_rx),
    .credit_ret_hdr_i       (credit_ret_hdr),
    .credit_ret_llcrd_i     (credit_ret_llcrd),
    .credit_ret_pending_i   (credit_ret_pending),
    .credit_ret_hdr_take_o  (credit_ret_hdr_take),
    .credit_ret_llcrd_take_o(credit_ret_llcrd_take),
    .credit_grant_o         (credit_grant),
    .llr_wr_valid_o         (llr_wr_valid),
    .llr_wr_commit_o        (llr_wr_commit),
    .llr_wr_flit_o          (llr_wr_flit),
    .llr_free_i             (llr_free),
    .replay_valid_i         (replay_valid),
    .replay_flit_i          (replay_flit),
    .replay_take_o          (replay_take),
    .retry_send_i           (retry_send),
    .retry_slot_i           (retry_slot),
    .retry_take_o           (retry_take),
    .rx_retryable_good_o    (rx_retryable_good),
    .rx_crc_error_o         (rx_crc_error),
    .rx_retry_valid_o       (rx_retry_valid),
    .rx_retry_slot_o        (rx_retry_slot),
    .rx_discard_i           (rx_discard),
    .rx_wrap_valid_o        (rx_wrap_valid),
    .rx_wrap_o              (rx_wrap),
    .ack_rcvd_valid_o       (ack_rcvd_valid),
    .ack_rcvd_count_o       (ack_rcvd_count),
    .ack_room_i             (ack_room),
    .ack_owed_o             (ack_owed),
    .llr_normal_i           (llr_normal),
    .rx_overflow_i          (rx_overflow),
    .uncorr_other_i         (llr_uncorr_event.valid || phy_uncorr_event.valid ||
                             ide_late_event.valid),
    .csr_ctrl_i             (csr_ctrl_i),
    .init_state_o           (ll_status_o.init_state),
    .version_rcvd_o         (ll_status_o.version_rcvd),
    .wrap_rcvd_o            (ll_status_o.wrap_rcvd),
    .ll_reset_busy_o        (ll_status_o.ll_reset_busy),
    .ll_active_o            (ll_active),
    .drain_busy_o           (ll_status_o.drain_busy),
    .class_absent_o         (class_absent_o),
    .corr_events_o          (llctl_corr_events),
    .uncorr_event_o         (llctl_uncorr_event),
    .ide_rx_active_i        (ide_rx_active),
    .ide_rx_ks_ready_i      (ide_rx_ks_ready),
    .ide_rx_ks_i            (ide_rx_ks[0]),
    .ide_acc_valid_o        (ide_acc_valid),
    .ide_acc_protocol_o     (ide_acc_protocol),
    .ide_acc_all_data_o     (ide_acc_all_data),
    .ide_acc_ide_o          (ide_acc_ide),
    .ide_acc_ide_sub_o      (ide_acc_ide_sub),
    .ide_acc_es_o           (ide_acc_es),
    .ide_acc_returns_o      (ide_acc_returns),
    .ide_acc_units_o        (ide_acc_units),
    .ide_acc_refused_o      (ide_acc_refused),
    .ide_acc_malformed_i    (ide_acc_malformed),
    .ide_acc_error_i        (ide_acc_error)
  );

  jy_llr #(
    .LlrbDepth(LlrbDepth)
  ) u_llr (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .ll_clear_i          (llr_clear),
    .ll_clear_far_i      (llr_clear_far),
    .phy_up_i            (phy_up),
    .flit256_i           (flit256),
    .wr_valid_i          (llr_wr_valid),
    .wr_commit_i         (llr_wr_commit),
    .wr_flit_i           (llr_wr_flit),
    .free_o              (llr_free),
    .replay_valid_o      (replay_valid),
    .replay_flit_o       (replay_flit),
    .replay_take_i       (replay_take),
    .retry_send_o        (retry_send),
    .retry_slot_o        (retry_slot),
    .retry_take_i        (retry_take),
    .rx_retryable_good_i (rx_retryable_good),
    .rx_crc_error_i      (rx_crc_error),
    .rx_retry_valid_i    (rx_retry_valid),
    .rx_retry_slot_i     (rx_retry_slot),
    .rx_discard_o        (rx_discard),
    .rx_wrap_valid_i     (rx_wrap_valid),
    .rx_wrap_i           (rx_wrap),
    .ack_rcvd_valid_i    (ack_rcvd_valid),
    .ack_rcvd_count_i    (ack_rcvd_count),
    .ack_owed_i          (ack_owed),
    .ack_room_o          (ack_room),
    .normal_o            (llr_normal),
    .phy_reinit_req_o    (phy_reinit_req),
    .num_retry_rcvd_o    (ll_status_o.num_retry_rcvd),
    .num_phy_reinit_rcvd_o(ll_status_o.num_phy_reinit_rcvd),
    .wr_ptr_rcvd_o       (ll_status_o.wr_ptr_rcvd),
    .echo_eseq_rcvd_o    (ll_status_o.echo_eseq_rcvd),
    .num_free_buf_rcvd_o (ll_status_o.num_free_buf_rcvd),
    .consumed_o          (llr_consumed),
    .corr_events_o       (llr_corr_events),
    .uncorr_event_o      (llr_uncorr_event)
  );

  jy_credit #(
    .CacheEn(CacheEn)
  ) u_credit (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .ll_clear_i         (ll_clear),
    .rx_credits_i       (csr_ctrl_i.rx_credits),
    .grant_i            (credit_grant),
    .tx_ge_o            (tx_credit_ge),
    .tx_take_i          (tx_credit_take),
    .rx_valid_i         (credit_rx_valid),
    .rx_credit_i        (credit_rx),
    .free_i             (rx_free),
    .ret_hdr_o          (credit_ret_hdr),
    .ret_llcrd_o        (credit_ret_llcrd),
    .ret_pending_o      (credit_ret_pending),
    .ret_hdr_take_i     (credit_ret_hdr_take),
    .ret_llcrd_take_i   (credit_ret_llcrd_take),
    .tx_count_o         (tx_credit_count),
    .rx_return_o        (rx_credit_return)
  );

  jy_pack #(
    .Role   (Role),
    .CacheEn(CacheEn)
  ) u_pack (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .ll_clear_i     (tx_clear),
    .mdh_disable_i  (csr_ctrl_i.mdh_disable),
    .port_en_i      (port_en_i && !ll_clear),
    .tx_valid_i     (pack_valid),
    .tx_ready_o     (pack_ready),
    .tx_msg_i       (tx_msg_i),
    .credit_ge_i    (pack_credit_ge),
    .credit_take_o  (tx_credit_take),
    .llr_free_i     (llr_free),
    .ide_hold_i     (ide_pack_hold),
    .ide_msg_ok_i   (ide_pack_msg_ok),
    .ide_data_ok_i  (ide_pack_data_ok),
    .go_i           (pack_go),
    .flit_valid_o   (prot_valid),
    .flit_payload_o (prot_payload),
    .flit256_i      (flit256),
    .go_beat_i      (pack_beat),
    .flit_all_data_o(prot_all_data),
    .beat_fmt_o     (prot_fmt),
    .flit_sz_o      (prot_sz),
    .flit_be_o      (prot_be),
    .owed_zero_o    (tx_owed_zero)
  );

  jy_unpack #(
    .Role   (Role),
    .CacheEn(CacheEn)
  ) u_unpack (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .ll_clear_i    (ll_clear),
    .flit_valid_i  (up_valid),
    .flit_payload_i(up_payload),
    .flit_all_data_i(up_all_data),
    .flit_owed_i   (up_owed),
    .flit256_i     (flit256),
    .flit_fmt_i    (up_fmt),
    .flit_sz_i     (up_sz),
    .flit_be_i     (up_be),
    .rx_valid_o    (rx_valid_o),
    .rx_ready_i    (rx_ready_i),
    .rx_msg_o      (rx_msg_o),
    .free_o        (rx_free),
    .overflow_o    (rx_overflow)
  );

  // Take and place no message while the packer only finishes a flit for a link layer that has
  // gone down. The credits of the cycle in which it leaves are not yet cleared.
  assign pack_valid = tx_valid_i & {NumClasses{!ll_clear}};
  assign tx_ready_o = pack_ready & {NumClasses{!ll_clear}};
  assign pack_credit_ge = ll_clear ? '0 : tx_credit_ge;

  // Seal 256-byte flits on their way to the lanes
  jy_fec_tx u_fec_tx (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .clear_i     (!flit256),
    .beat_valid_i(tx_flit_valid && flit256),
    .beat_i      (tx_beat),
    .retry_i     (tx_retry),
    .data_i      (tx_flit[BeatWidth-1:0]),
    .data_o      (tx_sealed)
  );

  assign tx_lane_flit = flit256 ? FlitWidth'(tx_sealed) : tx_flit;

  // Check and correct 256-byte flits from the lanes
  // Clear it with the receive decode, so that the decode never meets the later beats of a flit
  // that the clear cut.
  jy_fec_rx u_fec_rx (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .clear_i         (!flit256 || rx_clear),
    .beat_valid_i    (rx_flit_valid && flit256),
    .beat_i          (rx_beat),
    .data_i          (rx_flit[BeatWidth-1:0]),
    .ks_en_i         (ide_rx_active && ide_rx_ks_ready),
    .ks_i            (ide_rx_ks),
    .out_valid_o     (rx_beat_valid),
    .out_beat_o      (rx_beat_index),
    .out_last_o      (rx_beat_last),
    .out_data_o      (rx_beat_data),
    .out_trailer_o   (rx_beat_trailer),
    .out_retry_o     (rx_beat_retry),
    .out_slots_zero_o(rx_beat_slots_zero),
    .out_slots_o     (rx_beat_slots),
    .out_cipher_o    (rx_beat_cipher),
    .bad_o           (rx_beat_bad),
    .fec_event_o     (fec_event_o),
    .corrected_o     (fec_corrected)
  );

  // Hold the key slots. They are cleared in the first cycle of each link layer clear only, so
  // that a key written while the link layer is down is kept for the next session.
  jy_ide_key u_ide_key (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .clear_i        (ll_clear_start),
    .wr_valid_i     (ide_ctrl_i.key_wr_valid),
    .wr_bank_i      (key_bank_e'(ide_ctrl_i.key_wr_bank)),
    .wr_slot_i      (ide_ctrl_i.key_wr_slot),
    .wr_word_i      (ide_ctrl_i.key_wr_word),
    .wr_data_i      (ide_ctrl_i.key_wr_data),
    .wr_full_i      (ide_ctrl_i.key_wr_full),
    .wr_refused_o   (ide_status_o.write_refused),
    .tx_busy_i      (ide_tx_busy),
    .tx_use_i       (ide_tx_use),
    .tx_use_slot_i  (ide_tx_use_slot),
    .tx_fresh_o     (ide_tx_fresh),
    .rx_busy_i      (ide_rx_busy),
    .rx_use_i       (ide_rx_use),
    .rx_use_slot_i  (ide_rx_use_slot),
    .rx_fresh_o     (ide_rx_fresh),
    .tx_select_i    (ide_tx_select),
    .tx_round_keys_o(ide_tx_round_keys),
    .tx_h_powers_o  (ide_tx_h_powers),
    .rx_select_i    (ide_rx_select),
    .rx_round_keys_o(ide_rx_round_keys),
    .rx_h_powers_o  (ide_rx_h_powers)
  );

  // Encrypt the sent flits, held clear for the whole of every link layer clear
  jy_ide_tx #(
    .Role(Role)
  ) u_ide_tx (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .clear_i          (ll_clear),
    .flit256_i        (flit256),
    .phy_up_i         (phy_up),
    .ll_active_i      (ll_active),
    .retry_busy_i     (retry_send || replay_valid),
    .owed_zero_i      (ide_owed_zero),
    .start_req_i      (ide_ctrl_i.tx_start),
    .start_slot_i     (ide_ctrl_i.tx_slot),
    .required_i       (ide_ctrl_i.required),
    .epoch_len_i      (ide_ctrl_i.epoch_len),
    .idle_close_i     (ide_ctrl_i.idle_close),
    .start_refused_o  (ide_status_o.start_refused),
    .active_o         (ide_tx_active),
    .key_slot_o       (ide_status_o.tx_key_slot),
    .starting_o       (ide_status_o.tx_starting),
    .key_busy_o       (ide_tx_busy),
    .key_use_o        (ide_tx_use),
    .key_use_slot_o   (ide_tx_use_slot),
    .key_select_o     (ide_tx_select),
    .key_fresh_i      (ide_tx_fresh),
    .round_keys_i     (ide_tx_round_keys),
    .h_powers_i       (ide_tx_h_powers),
    .pack_hold_o      (ide_pack_hold),
    .pack_msg_ok_o    (ide_pack_msg_ok),
    .pack_data_ok_o   (ide_pack_data_ok),
    .returns_ok_o     (ide_returns_ok),
    .ks_ready_o       (ide_tx_ks_ready),
    .ks_o             (ide_tx_ks),
    .ks_crc_o         (ide_tx_ks_crc),
    .epoch_start_o    (ide_epoch_start),
    .mac_req_o        (ide_mac_req),
    .mac_o            (ide_mac),
    .start_flit_req_o (ide_start_flit_req),
    .start_flit_slot_o(ide_start_flit_slot),
    .idle_flit_req_o  (ide_idle_flit_req),
    .sent_valid_i     (ide_sent_valid),
    .sent_beat_i      (ide_sent_beat),
    .sent_last_i      (ide_sent_last),
    .sent_protected_i (ide_sent_protected),
    .sent_protocol_i  (ide_sent_protocol),
    .sent_data_i      (ide_sent_data),
    .sent_mac_i       (ide_sent_mac),
    .sent_start_i     (ide_sent_start),
    .sent_idle_i      (ide_sent_idle)
  );

  // Decrypt and check the received flits, held clear for the whole of every link layer clear
  jy_ide_rx #(
    .Role(Role)
  ) u_ide_rx (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .clear_i        (ll_clear),
    .flit256_i      (flit256),
    .required_i     (ide_ctrl_i.required),
    .active_o       (ide_rx_active),
    .key_slot_o     (ide_status_o.rx_key_slot),
    .unverified_o   (ide_rx_unverified),
    .tag_match_o    (ide_status_o.tag_match),
    .key_busy_o     (ide_rx_busy),
    .key_use_o      (ide_rx_use),
    .key_use_slot_o (ide_rx_use_slot),
    .key_select_o   (ide_rx_select),
    .key_fresh_i    (ide_rx_fresh),
    .round_keys_i   (ide_rx_round_keys),
    .h_powers_i     (ide_rx_h_powers),
    .ks_ready_o     (ide_rx_ks_ready),
    .ks_o           (ide_rx_ks),
    .acc_valid_i    (ide_acc_valid),
    .acc_protocol_i (ide_acc_protocol),
    .acc_all_data_i (ide_acc_all_data),
    .acc_ide_i      (ide_acc_ide),
    .acc_ide_sub_i  (ide_acc_ide_sub),
    .acc_es_i       (ide_acc_es),
    .acc_returns_i  (ide_acc_returns),
    .acc_units_i    (ide_acc_units),
    .acc_refused_i  (ide_acc_refused),
    .acc_malformed_o(ide_acc_malformed),
    .acc_error_o    (ide_acc_error),
    .error_o        (ide_rx_error)
  );

  // Report encryption status
  assign ide_status_o.tx_active = ide_tx_active;
  assign ide_status_o.rx_active = ide_rx_active;
  assign ide_status_o.tx_fresh = ide_tx_fresh;
  assign ide_status_o.rx_fresh = ide_rx_fresh;
  assign ide_status_o.unverified = ll_clear_start && ide_rx_unverified;

  // Clear the key slots only inside a link layer clear
  `JY_ASSERT(key_clear_in_clear_a, ll_clear_start |-> ll_clear)

  // Accept a protected flit only with its keystream at the head
  `JY_ASSERT(rx_keystream_ready_a,
             (ide_acc_valid && !ide_acc_refused && ide_rx_active &&
              (ide_acc_protocol || ide_acc_all_data)) |-> ide_rx_ks_ready)

  // Log a tag mismatch found after its flit was accepted as an IDE event
  always_comb begin
    ide_late_event = '0;
    ide_late_event.valid = ide_rx_error.valid;
    ide_late_event.cause = UE_IDE;
    ide_late_event.info = {ide_rx_error.info, ide_rx_error.cause};
  end

  // Status gathering
  assign ll_status_o.retry_buffer_consumed = llr_consumed;
  assign ll_status_o.rx_credit_return = rx_credit_return;
  assign ll_status_o.tx_credit = tx_credit_count;
  assign ll_status_o.link_up = phy_up;
  assign ll_status_o.ll_active = ll_active;

  always_comb begin
    corr_events_o = phy_corr_events | llr_corr_events | llctl_corr_events;
    corr_events_o.fec_corrected = fec_corrected;
  end

  // Pick one uncorrectable event per cycle, link layer first
  always_comb begin
    uncorr_event_o = llctl_uncorr_event;
    if (!llctl_uncorr_event.valid) begin
      if (ide_late_event.valid) uncorr_event_o = ide_late_event;
      else if (llr_uncorr_event.valid) uncorr_event_o = llr_uncorr_event;
      else uncorr_event_o = phy_uncorr_event;
    end
  end

endmodule
