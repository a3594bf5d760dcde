// Link layer control

`include "jy_assert.svh"

// Only some register controls are used here
/* verilator lint_off UNUSEDSIGNAL */
module jy_llctl
  import jy_pkg::*;
  import jy_reg_pkg::*;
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
    output uncorr_event_t                                         uncorr_event_o
);

  /* verilator lint_on UNUSEDSIGNAL */

  logic [SeqWidth-1:0] wrap_rcvd_q;
  logic                retrain_q;
  logic                await_phy_q;
  logic                uncorr_any;
  logic                far_restart;
  logic                reset_start;

  localparam logic [SeqWidth-1:0] OwnWrap = SeqWidth'(LlrbDepth - 1);
  localparam int unsigned Flits256 = LlrbDepth / BeatsPerFlit256;
  localparam logic [SeqWidth-1:0] OwnWrap256 = (Flits256 > Flit256Wrap) ? SeqWidth'(Flit256Wrap) :
                                               SeqWidth'((Flits256 > 0) ? Flits256 - 1 : 0);
  localparam logic [SeqCountWidth-1:0] AckPerAkCount = SeqCountWidth'(AckPerAk);
  localparam logic [SeqCountWidth-1:0] AckFlushMin = SeqCountWidth'(1);
  localparam int unsigned FlushWidth = 10;

  // Free entries that each control flit needs
  localparam logic [SeqCountWidth-1:0] FreeForAckLlcrd = SeqCountWidth'(2);
  localparam logic [SeqCountWidth-1:0] FreeForCreditLlcrd = SeqCountWidth'(1 + LlcrdReserve + 1);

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
  logic                              pack_go_q;
  logic                              tx_valid_q;
  logic          [    FlitWidth-1:0] tx_flit_q;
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
      .uncorr_event_o  (rx_uncorr)
  );

  // Show the received wrap value, zero until an INIT.Param arrives
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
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

  // Choose the transmit source
  logic       sending;
  logic       committed;
  logic       load;
  logic       init_want;
  logic       ack_force;
  logic       flush_due;
  logic       llcrd_want;
  logic       control_ok;
  logic       ak_send;
  tx_source_e source;
  logic       send_idle;

  assign sending = phy_up_i && (state_q == LL_INIT || state_q == LL_ACTIVE);
  assign committed = pack_go_q && prot_valid_i && !ll_clear_o;
  assign load = !flit256_i && tx_take_i[1] && (sending || committed);

  assign init_want = (state_q == LL_INIT) && good_seen_q && !init_sent_q &&
                     !csr_ctrl_i.ll_init_stall && (llr_free_i >= FreeForCreditLlcrd);
  assign ack_force = (ack_count_q >= SeqCountWidth'(csr_ctrl_i.ack_force_threshold));
  assign flush_due = (flush_count_q >= csr_ctrl_i.flush_timer) &&
                     ((ack_count_q > AckFlushMin) || credit_ret_pending_i);
  assign llcrd_want = (state_q == LL_ACTIVE) && tx_owed_zero_i &&
                      (ack_count_q != '0 || credit_ret_pending_i) && (ack_force || flush_due) &&
                      ((ack_count_q != '0) ? (llr_free_i >= FreeForAckLlcrd) :
                                             (llr_free_i >= FreeForCreditLlcrd));
  assign control_ok = init_want || llcrd_want;

  always_comb begin
    send_idle = 1'b0;
    if (committed) source = SRC_PROTOCOL;
    else if (retry_send_i) source = SRC_RETRY;
    else if (replay_valid_i) source = SRC_REPLAY;
    else if (control_ok) source = SRC_CONTROL;
    else begin
      source = SRC_RETRY;
      send_idle = 1'b1;
    end
  end

  assign ak_send = (source == SRC_PROTOCOL) && !prot_all_data_i && (ack_count_q >= AckPerAkCount);

  // Build the payload of the chosen source
  logic [PayloadWidth-1:0] tx_payload;
  logic [    CrcWidth-1:0] tx_crc_plain;
  logic [    CrcWidth-1:0] tx_crc;
  logic [   FlitWidth-1:0] tx_flit;
  always_comb begin
    flit_hdr_t                      hdr;
    llcrd_slot_t                    llcrd;
    init_slot_t                     init;
    retry_req_slot_t                idle;
    logic            [AckWidth-1:0] full;

    hdr = flit_hdr_t'(prot_payload_i[FlitHdrWidth-1:0]);
    hdr.ak = ak_send;
    hdr.crd = credit_ret_hdr_i;

    full = ack_count_q[AckWidth-1:0];
    llcrd = '0;
    llcrd.ftype = 1'b1;
    llcrd.ctype = CT_LLCRD;
    llcrd.subtype = LlcrdSubAck;
    llcrd.marker = CtlMarker;
    llcrd.ak = full[3];
    llcrd.ack = {full[7:4], 1'b0, full[2:0]};
    llcrd.crd = credit_ret_llcrd_i;

    init = '0;
    init.ftype = 1'b1;
    init.ctype = CT_INIT;
    init.subtype = InitSubParam;
    init.marker = CtlMarker;
    init.version = LinkVersion;
    init.wrap = OwnWrap;

    idle = '0;
    idle.ftype = 1'b1;
    idle.ctype = CT_RETRY;
    idle.subtype = RT_IDLE;
    idle.marker = CtlMarker;

    tx_payload = '0;
    unique case (source)
      SRC_PROTOCOL: begin
        tx_payload = prot_payload_i;
        if (!prot_all_data_i) tx_payload[FlitHdrWidth-1:0] = hdr;
      end
      SRC_CONTROL: tx_payload[SlotWidth-1:0] = init_want ? SlotWidth'(init) : SlotWidth'(llcrd);
      SRC_REPLAY: tx_payload = replay_flit_i[PayloadWidth-1:0];
      default: tx_payload[SlotWidth-1:0] = send_idle ? SlotWidth'(idle) : retry_slot_i;
    endcase
  end

  jy_crc16 u_tx_crc (
      .payload_i(tx_payload),
      .crc_o    (tx_crc_plain)
  );

  // Replayed flits keep the CRC they were stored with
  always_comb begin
    tx_crc = tx_crc_plain;
    if (source == SRC_RETRY) tx_crc = tx_crc_plain ^ RetryCrcMark;
    if (source == SRC_REPLAY) tx_crc = replay_flit_i[FlitWidth-1:PayloadWidth];
  end
  assign tx_flit = {tx_crc, tx_payload};

  // Step the beats of 256-byte flits
  // A flit that the stream stops in the middle is finished at one beat per cycle with no take,
  // and its beats are never offered, because the lane transmitter has dropped the flit. Two
  // cycles without a take announced mean the stream has stopped, since x8 takes every other cycle.
  localparam logic [BeatIndexWidth-1:0] LastBeat = '1;

  logic                                      pack_go_first;
  logic                                      stream_stopped;
  logic                                      step_take;
  logic                                      step_finish;
  logic                                      step;
  logic        [        BeatIndexWidth-1:0]  step_beat;
  logic        [        BeatIndexWidth-1:0]  next_beat_q;
  logic                                      finish_q;
  logic        [        BeatIndexWidth-1:0]  load_beat_q;
  logic                                      beat_step;
  logic                                      beat_first;
  logic                                      beat_last;
  logic                                      beat_load;
  logic                                      beat_offer;
  logic                                      beat_go;
  logic                                      flit_open_q;
  tx_source_e                                flit_source_q;
  logic                                      flit_idle_q;
  logic                                      flit_content_q;
  logic                                      flit_sz_q;
  logic                                      flit_be_q;
  slot_fmt_e   [Flit256Slots-SlotsLastBeat-1:0] flit_fmt_q;
  tx_source_e                                first_source;
  logic                                      first_idle;
  tx_source_e                                beat_source;
  logic                                      beat_idle;
  logic                                      beat_protocol;
  logic                                      beat_retryable;
  logic                                      beat_marked;
  logic        [             BeatWidth-1:0]  beat_data;
  logic                                      beat_write;
  logic                                      beat_commit;
  logic                                      beat_retry_take;
  logic                                      beat_replay_take;
  logic                                      beat_init_send;
  logic                                      trailer_send;
  logic        [        BeatIndexWidth-1:0]  tx_beat_q;
  logic                                      tx_retry_q;

  assign stream_stopped = !tx_take_i[2] && !tx_take_i[1];
  assign step_take = flit256_i && tx_take_i[2];
  assign step_finish = flit256_i && stream_stopped && flit_open_q && (next_beat_q != '0);
  assign step = step_take || step_finish;
  assign step_beat = step_take ? tx_take_beat_i : next_beat_q;

  // Let the packer fill every beat of a protocol flit, and begin one only at a take
  assign beat_protocol = (beat_load && beat_first) ? (first_source == SRC_PROTOCOL) :
                         (flit_open_q && flit_source_q == SRC_PROTOCOL);
  assign beat_go = (step_beat == '0) ? step_take && pack_go_first : step && beat_protocol;

  // Load the beat announced in the cycle before
  assign beat_step = flit256_i && (tx_take_i[1] || finish_q);
  assign beat_first = (load_beat_q == '0);
  assign beat_last = (load_beat_q == LastBeat);
  assign beat_load = beat_step &&
                     (beat_first ? (!ll_clear_o && (pack_go_q || sending)) : flit_open_q);
  assign beat_offer = beat_load && tx_take_i[1];

  // Choose the source at the first beat
  always_comb begin
    first_idle = 1'b0;
    if (pack_go_q) first_source = SRC_PROTOCOL;
    else if (retry_send_i) first_source = SRC_RETRY;
    else if (replay_valid_i) first_source = SRC_REPLAY;
    else if (init_want) first_source = SRC_CONTROL;
    else begin
      first_source = SRC_RETRY;
      first_idle = 1'b1;
    end
  end

  assign beat_source = beat_first ? first_source : flit_source_q;
  assign beat_idle = beat_first ? first_idle : flit_idle_q;

  // Decide the kind of a protocol flit at its last beat
  // A flit with only acknowledgments or credits takes an LLCRD entry of the reserve, so it is
  // sent only when one is free and no chunk is owed, and goes as Retry.Idle otherwise.
  logic flit_content;
  logic returns_due;
  logic returns_room;
  assign flit_content = flit_content_q || prot_valid_i;
  assign returns_due = (ack_count_q != '0 || credit_ret_pending_i) && (ack_force || flush_due) &&
                       tx_owed_zero_i && !ll_clear_o;
  assign returns_room = (ack_count_q != '0) ? (llr_free_i >= FreeForAckLlcrd) :
                                              (llr_free_i >= FreeForCreditLlcrd);
  assign beat_retryable = flit_content || (returns_due && returns_room);

  // Build the beat of the chosen source
  always_comb begin
    flit256_hdr_t    hdr;
    init_slot_t      init;
    retry_req_slot_t idle;
    logic [SlotWidth-1:0] trailer;

    hdr = '0;
    hdr.sz = prot_valid_i ? prot_sz_i : flit_sz_q;
    hdr.be = prot_valid_i ? prot_be_i : flit_be_q;
    hdr.ack = ll_clear_o ? '0 : ack_count_q[AckWidth-1:0];
    hdr.fmt[Flit256Slots-SlotsLastBeat-1:0] = flit_fmt_q;
    for (int i = 0; i < SlotsLastBeat; i++) begin
      hdr.fmt[Flit256Slots-SlotsLastBeat+i] = prot_valid_i ? prot_fmt_i[i] : SF_EMPTY;
    end
    hdr.crd = ll_clear_o ? '0 : credit_ret_llcrd_i;

    init = '0;
    init.ftype = 1'b1;
    init.ctype = CT_INIT;
    init.subtype = InitSubParam;
    init.marker = CtlMarker;
    init.version = LinkVersion;
    init.wrap = OwnWrap256;

    idle = '0;
    idle.ftype = 1'b1;
    idle.ctype = CT_RETRY;
    idle.subtype = RT_IDLE;
    idle.marker = CtlMarker;

    // Finish a flit that the link layer left for down or error with no acknowledgment, credit,
    // INIT.Param or Retry message, because those belong to the session that has ended
    unique case (beat_source)
      SRC_PROTOCOL: trailer = beat_retryable ? SlotWidth'(hdr) : SlotWidth'(idle);
      SRC_CONTROL:  trailer = ll_clear_o ? SlotWidth'(idle) : SlotWidth'(init);
      default:      trailer = (retry_send_i && !beat_idle && !ll_clear_o) ? retry_slot_i :
                                                                           SlotWidth'(idle);
    endcase

    beat_data = '0;
    beat_marked = 1'b0;
    unique case (beat_source)
      SRC_PROTOCOL: begin
        if (prot_valid_i) beat_data = prot_payload_i[BeatWidth-1:0];
        beat_marked = !beat_retryable;
      end
      SRC_REPLAY: beat_data = replay_flit_i[BeatWidth-1:0];
      SRC_CONTROL: beat_marked = ll_clear_o;
      default: beat_marked = 1'b1;
    endcase

    // Put the trailer behind slots 12 and 13 and leave the CRC and check bytes to the FEC
    if (beat_last && beat_source != SRC_REPLAY) begin
      beat_data[BeatWidth-1:SlotsLastBeat*SlotWidth] = '0;
      beat_data[(TrailerUnit%SlotsPerBeat)*SlotWidth+:SlotWidth] = trailer;
    end
  end

  // Write no rows once the link layer has left, and take nothing from the cleared units
  assign beat_write = beat_load && !ll_clear_o &&
                      (beat_source == SRC_PROTOCOL || beat_source == SRC_CONTROL);
  assign beat_commit = beat_write && beat_last &&
                       (beat_source == SRC_CONTROL || beat_retryable);
  assign trailer_send = beat_write && beat_last && beat_source == SRC_PROTOCOL && beat_retryable;
  assign beat_init_send = beat_write && beat_last && beat_source == SRC_CONTROL;
  assign beat_retry_take = beat_load && !ll_clear_o && beat_last && beat_source == SRC_RETRY &&
                           !beat_idle && retry_send_i;
  assign beat_replay_take = beat_load && beat_source == SRC_REPLAY;

  // Track the flit in progress
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_beat_q <= '0;
      finish_q <= 1'b0;
      load_beat_q <= '0;
      flit_open_q <= 1'b0;
      flit_source_q <= SRC_RETRY;
      flit_idle_q <= 1'b1;
      flit_content_q <= 1'b0;
      flit_sz_q <= 1'b0;
      flit_be_q <= 1'b0;
      flit_fmt_q <= '0;
      tx_beat_q <= '0;
      tx_retry_q <= 1'b0;
    end else begin
      finish_q <= step_finish;
      if (step) begin
        next_beat_q <= step_beat + 1'b1;
        load_beat_q <= step_beat;
      end else if (stream_stopped && !flit_open_q) begin
        next_beat_q <= '0;
      end
      if (beat_load) begin
        flit_open_q <= !beat_last;
        tx_beat_q <= load_beat_q;
        tx_retry_q <= beat_last && beat_marked;
        if (beat_first) begin
          flit_source_q <= first_source;
          flit_idle_q <= first_idle;
          flit_content_q <= 1'b0;
          flit_sz_q <= 1'b0;
          flit_be_q <= 1'b0;
        end
        if (beat_source == SRC_PROTOCOL && prot_valid_i) begin
          flit_content_q <= 1'b1;
          flit_sz_q <= prot_sz_i;
          flit_be_q <= prot_be_i;
        end
        for (int k = 0; k < BeatsPerFlit256 - 1; k++) begin
          for (int i = 0; i < SlotsPerBeat; i++) begin
            if (load_beat_q == BeatIndexWidth'(k)) begin
              flit_fmt_q[k*SlotsPerBeat+i] <=
                  (beat_source == SRC_PROTOCOL && prot_valid_i) ? prot_fmt_i[i] : SF_EMPTY;
            end
          end
        end
      end
    end
  end

  assign tx_beat_o = tx_beat_q;
  assign tx_retry_o = tx_retry_q;

  logic init_send;
  logic llcrd_send;
  assign init_send = load && (source == SRC_CONTROL) && init_want;
  assign llcrd_send = load && (source == SRC_CONTROL) && !init_want;

  assign llr_wr_valid_o = flit256_i ? beat_write :
                          load && (source == SRC_PROTOCOL || source == SRC_CONTROL);
  assign llr_wr_flit_o = flit256_i ? FlitWidth'(beat_data) : tx_flit;
  assign llr_wr_commit_o = beat_commit;
  assign retry_take_o = flit256_i ? beat_retry_take : load && (source == SRC_RETRY) && !send_idle;
  assign replay_take_o = flit256_i ? beat_replay_take : load && (source == SRC_REPLAY);
  assign credit_ret_hdr_take_o = load && (source == SRC_PROTOCOL) && !prot_all_data_i;
  assign credit_ret_llcrd_take_o = llcrd_send || trailer_send;

  // Let the packer build for the next take
  assign pack_go_first = phy_up_i && (state_q == LL_ACTIVE) && !retry_send_i && !replay_valid_i;
  assign pack_go_o = flit256_i ? beat_go : tx_take_i[2] && pack_go_first;
  assign pack_beat_o = step_beat;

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
    fresh_d = fresh_q && !init_send && !beat_init_send;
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
      pack_go_q <= 1'b0;
      tx_valid_q <= 1'b0;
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
      pack_go_q <= pack_go_o;
      tx_valid_q <= load || beat_offer;
      uncorr_q <= uncorr_d;
    end
  end

  // Load the transmit flit register
  always_ff @(posedge clk_i) begin
    if (load) tx_flit_q <= tx_flit;
    else if (beat_load) tx_flit_q <= FlitWidth'(beat_data);
  end

  assign tx_flit_valid_o = tx_valid_q;
  assign tx_flit_o = tx_flit_q;
  assign ll_clear_o = (state_q == LL_DOWN) || (state_q == LL_ERROR);

  // Clear the receive side only on entry to DOWN, because the far end may send INIT.Param
  // as soon as it sees the PHY's filler flits, before the drain here has finished.
  assign rx_clear_o = (state_q == LL_ERROR) || down_entry_q;

  // Hold the packer and the replay buffer out of their clear until the flit in progress is
  // finished, because its later beats still need the owed chunks or the replayed rows.
  assign tx_clear_o = ll_clear_o && !flit_open_q;
  assign llr_clear_o = (rx_clear_o || llr_clear_wait_q) && !flit_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) llr_clear_wait_q <= 1'b0;
    else llr_clear_wait_q <= (rx_clear_o || llr_clear_wait_q) && flit_open_q;
  end

  assign link_down_o = (state_q != LL_ACTIVE);
  assign ll_active_o = (state_q == LL_ACTIVE);
  assign ll_fresh_o = fresh_q;
  assign ll_reset_busy_o = reset_busy_q;
  assign drain_busy_o = (state_q == LL_DOWN) && phy_up_i && !drained_i;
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

  // Check the transmit contract
  `JY_ASSERT(prot_only_when_go_a, prot_valid_i |-> pack_go_q)
  `JY_ASSERT(prot_taken_a,
             (!flit256_i && prot_valid_i && !ll_clear_o) |-> load && (source == SRC_PROTOCOL))
  `JY_ASSERT(go_then_take_a, (pack_go_o && !step_finish) |=> tx_take_i[1])
  `JY_ASSERT(offer_taken_a, tx_flit_valid_o |-> tx_take_i[0])
  `JY_ASSERT(control_no_owed_a, (load && source == SRC_CONTROL) |-> tx_owed_zero_i)
  `JY_ASSERT(one_write_a, llr_wr_valid_o |-> !(retry_take_o || replay_take_o))
  `JY_ASSERT(llcrd_reserve_a, llcrd_send |-> (llr_free_i >= FreeForAckLlcrd))
  `JY_ASSERT(credit_llcrd_reserve_a,
             (llcrd_send && ack_count_q == '0) |-> (llr_free_i >= FreeForCreditLlcrd))
  `JY_ASSERT(one_init_a, init_send |-> !init_sent_q)
  `JY_ASSERT(ack_bound_a, ack_count_q <= SeqCountWidth'({AckWidth{1'b1}}))
  `JY_ASSERT(ack_pick_a, ack_count_d == ((llcrd_send || trailer_send) ? SeqCountWidth'(rx_accept) :
             ack_count_q - ((load && ak_send) ? SeqCountWidth'(AckPerAkCount) : '0)
             + SeqCountWidth'(rx_accept)))

  // Check the beats of 256-byte flits
  logic [BeatIndexWidth-1:0] expect_beat_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) expect_beat_q <= '0;
    else if (beat_load) expect_beat_q <= load_beat_q + 1'b1;
  end

  `JY_ASSERT(take_beat_in_step_a, step_take |-> (tx_take_beat_i == next_beat_q))
  `JY_ASSERT(no_take_while_finishing_a, finish_q |-> !tx_take_i[1])
  `JY_ASSERT(beats_in_order_a, beat_load |-> (load_beat_q == expect_beat_q))
  `JY_ASSERT(flit_finishes_a, $rose(flit_open_q) |-> ##[1:7] !flit_open_q)
  `JY_ASSERT(commit_last_beat_a, llr_wr_commit_o |-> beat_load && beat_last)
  `JY_ASSERT(commit_not_idle_a, llr_wr_commit_o |-> !beat_marked)
  `JY_ASSERT(no_llcrd_in_mode_a, flit256_i |-> !llcrd_send && !credit_ret_hdr_take_o)
  `JY_ASSERT(returns_reserve_a, (trailer_send && !flit_content && ack_count_q != '0) |->
                                (llr_free_i >= FreeForAckLlcrd))
  `JY_ASSERT(credit_reserve_a, (trailer_send && !flit_content && ack_count_q == '0) |->
                               (llr_free_i >= FreeForCreditLlcrd))
  `JY_ASSERT(replay_rows_ready_a, beat_replay_take |-> replay_valid_i)
  `JY_ASSERT(prot_beat_taken_a, (flit256_i && prot_valid_i && !ll_clear_o) |->
                                beat_load && (beat_source == SRC_PROTOCOL))
  `JY_ASSERT(mode_stable_a, !$stable(flit256_i) |-> ll_clear_o && !flit_open_q)

  // Check the receive side
  `JY_ASSERT(accept_in_normal_a, rx_accept |-> llr_normal_i)
  `JY_ASSERT(no_traffic_when_cleared_a, ll_clear_o |-> !(llr_wr_valid_o || up_valid_o))
  `JY_ASSERT(down_accepts_init_only_a, (rx_accept && state_q == LL_DOWN) |=> !up_valid_o)
  `JY_ASSERT_KNOWN(tx_valid_known_a, tx_flit_valid_o)
  `JY_ASSERT_KNOWN(pack_go_known_a, pack_go_o)
  `JY_ASSERT_KNOWN(state_known_a, state_q)

endmodule
