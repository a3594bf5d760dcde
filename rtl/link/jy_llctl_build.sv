// Link layer transmit build

`include "jy_assert.svh"

module jy_llctl_build
  import jy_pkg::*;
  import jy_reg_pkg::*;
#(
  parameter int unsigned LlrbDepth  = 256,
  parameter int unsigned FlushWidth = 10
) (
  input  logic                                               clk_i,
  input  logic                                               rst_ni,
  input  logic                                               phy_up_i,
  input  logic                                               flit256_i,
  input  logic                                               ll_init_i,
  input  logic                                               ll_active_i,
  input  logic                                               ll_clear_i,
  input  logic                                               good_seen_i,
  input  logic                                               init_sent_i,
  input  logic      [ SeqCountWidth-1:0]                     ack_count_i,
  input  logic      [    FlushWidth-1:0]                     flush_count_i,
  // Only some register controls are used here
  /* verilator lint_off UNUSEDSIGNAL */
  input  csr_ctrl_t                                          csr_ctrl_i,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic                                               tx_flit_valid_o,
  output logic      [     FlitWidth-1:0]                     tx_flit_o,
  output logic      [BeatIndexWidth-1:0]                     tx_beat_o,
  output logic                                               tx_retry_o,
  input  logic      [               2:0]                     tx_take_i,
  input  logic      [BeatIndexWidth-1:0]                     tx_take_beat_i,
  output logic                                               pack_go_o,
  output logic      [BeatIndexWidth-1:0]                     pack_beat_o,
  input  logic                                               prot_valid_i,
  input  logic      [  PayloadWidth-1:0]                     prot_payload_i,
  input  logic                                               prot_all_data_i,
  input  slot_fmt_e [  SlotsPerBeat-1:0]                     prot_fmt_i,
  input  logic                                               prot_sz_i,
  input  logic                                               prot_be_i,
  input  logic                                               tx_owed_zero_i,
  input  logic      [    NumClasses-1:0][HdrCreditWidth-1:0] credit_ret_hdr_i,
  input  logic      [    NumClasses-1:0][   CreditWidth-1:0] credit_ret_llcrd_i,
  input  logic                                               credit_ret_pending_i,
  output logic                                               credit_ret_hdr_take_o,
  output logic                                               credit_ret_llcrd_take_o,
  output logic                                               llr_wr_valid_o,
  output logic                                               llr_wr_commit_o,
  output logic      [     FlitWidth-1:0]                     llr_wr_flit_o,
  input  logic      [ SeqCountWidth-1:0]                     llr_free_i,
  input  logic                                               replay_valid_i,
  input  logic      [     FlitWidth-1:0]                     replay_flit_i,
  output logic                                               replay_take_o,
  input  logic                                               retry_send_i,
  input  logic      [     SlotWidth-1:0]                     retry_slot_i,
  output logic                                               retry_take_o,
  output logic                                               load_o,
  output logic                                               ak_send_o,
  output logic                                               init_send_o,
  output logic                                               llcrd_send_o,
  output logic                                               beat_init_send_o,
  output logic                                               trailer_send_o,
  output logic                                               flit_open_o
);

  localparam logic [SeqWidth-1:0] OwnWrap = SeqWidth'(LlrbDepth - 1);
  localparam int unsigned Flits256 = LlrbDepth / BeatsPerFlit256;
  localparam logic [SeqWidth-1:0] OwnWrap256 = (Flits256 > Flit256Wrap) ? SeqWidth'(Flit256Wrap) :
                                               SeqWidth'((Flits256 > 0) ? Flits256 - 1 : 0);
  localparam logic [SeqCountWidth-1:0] AckPerAkCount = SeqCountWidth'(AckPerAk);
  localparam logic [SeqCountWidth-1:0] AckFlushMin = SeqCountWidth'(1);

  // Free entries that each control flit needs
  localparam logic [SeqCountWidth-1:0] FreeForAckLlcrd = SeqCountWidth'(2);
  localparam logic [SeqCountWidth-1:0] FreeForCreditLlcrd = SeqCountWidth'(1 + LlcrdReserve + 1);

  logic                       pack_go_q;
  logic                       tx_valid_q;
  logic       [FlitWidth-1:0] tx_flit_q;

  // Choose the transmit source
  logic                       sending;
  logic                       committed;
  logic                       load;
  logic                       init_want;
  logic                       ack_force;
  logic                       flush_due;
  logic                       llcrd_want;
  logic                       control_ok;
  logic                       ak_send;
  tx_source_e                 source;
  logic                       send_idle;

  assign sending = phy_up_i && (ll_init_i || ll_active_i);
  assign committed = pack_go_q && prot_valid_i && !ll_clear_i;
  assign load = !flit256_i && tx_take_i[1] && (sending || committed);

  assign init_want = ll_init_i && good_seen_i && !init_sent_i &&
                     !csr_ctrl_i.ll_init_stall && (llr_free_i >= FreeForCreditLlcrd);
  assign ack_force = (ack_count_i >= SeqCountWidth'(csr_ctrl_i.ack_force_threshold));
  assign flush_due = (flush_count_i >= csr_ctrl_i.flush_timer) &&
                     ((ack_count_i > AckFlushMin) || credit_ret_pending_i);
  assign llcrd_want = ll_active_i && tx_owed_zero_i &&
                      (ack_count_i != '0 || credit_ret_pending_i) && (ack_force || flush_due) &&
                      ((ack_count_i != '0) ? (llr_free_i >= FreeForAckLlcrd) :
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

  assign ak_send = (source == SRC_PROTOCOL) && !prot_all_data_i && (ack_count_i >= AckPerAkCount);

  // Build the control slots of both modes
  llcrd_slot_t     llcrd;
  init_slot_t      init;
  init_slot_t      init256;
  retry_req_slot_t idle;

  always_comb begin
    logic [AckWidth-1:0] full;

    full = ack_count_i[AckWidth-1:0];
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
    init256 = init;
    init256.wrap = OwnWrap256;

    idle = '0;
    idle.ftype = 1'b1;
    idle.ctype = CT_RETRY;
    idle.subtype = RT_IDLE;
    idle.marker = CtlMarker;
  end

  // Build the payload of the chosen source
  logic [PayloadWidth-1:0] tx_payload;
  logic [    CrcWidth-1:0] tx_crc_plain;
  logic [    CrcWidth-1:0] tx_crc;
  logic [   FlitWidth-1:0] tx_flit;
  always_comb begin
    flit_hdr_t hdr;

    hdr = flit_hdr_t'(prot_payload_i[FlitHdrWidth-1:0]);
    hdr.ak = ak_send;
    hdr.crd = credit_ret_hdr_i;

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

  logic                                        pack_go_first;
  logic                                        stream_stopped;
  logic                                        step_take;
  logic                                        step_finish;
  logic                                        step;
  logic       [            BeatIndexWidth-1:0] step_beat;
  logic       [            BeatIndexWidth-1:0] next_beat_q;
  logic                                        finish_q;
  logic       [            BeatIndexWidth-1:0] load_beat_q;
  logic                                        beat_step;
  logic                                        beat_first;
  logic                                        beat_last;
  logic                                        beat_load;
  logic                                        beat_offer;
  logic                                        beat_go;
  logic                                        flit_open_q;
  tx_source_e                                  flit_source_q;
  logic                                        flit_idle_q;
  logic                                        flit_content_q;
  logic                                        flit_sz_q;
  logic                                        flit_be_q;
  slot_fmt_e  [Flit256Slots-SlotsLastBeat-1:0] flit_fmt_q;
  tx_source_e                                  first_source;
  logic                                        first_idle;
  tx_source_e                                  beat_source;
  logic                                        beat_idle;
  logic                                        beat_protocol;
  logic                                        beat_retryable;
  logic                                        beat_marked;
  logic       [                 BeatWidth-1:0] beat_data;
  logic                                        beat_write;
  logic                                        beat_commit;
  logic                                        beat_retry_take;
  logic                                        beat_replay_take;
  logic                                        beat_init_send;
  logic                                        trailer_send;
  logic       [            BeatIndexWidth-1:0] tx_beat_q;
  logic                                        tx_retry_q;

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
                     (beat_first ? (!ll_clear_i && (pack_go_q || sending)) : flit_open_q);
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
      first_idle   = 1'b1;
    end
  end

  assign beat_source = beat_first ? first_source : flit_source_q;
  assign beat_idle   = beat_first ? first_idle : flit_idle_q;

  // Decide the kind of a protocol flit at its last beat
  // A flit with only acknowledgments or credits takes an LLCRD entry of the reserve, so it is
  // sent only when one is free and no chunk is owed, and goes as Retry.Idle otherwise.
  logic flit_content;
  logic returns_due;
  logic returns_room;
  assign flit_content = flit_content_q || prot_valid_i;
  assign returns_due = (ack_count_i != '0 || credit_ret_pending_i) && (ack_force || flush_due) &&
                       tx_owed_zero_i && !ll_clear_i;
  assign returns_room = (ack_count_i != '0) ? (llr_free_i >= FreeForAckLlcrd) :
                                              (llr_free_i >= FreeForCreditLlcrd);
  assign beat_retryable = flit_content || (returns_due && returns_room);

  // Build the beat of the chosen source
  always_comb begin
    flit256_hdr_t                 hdr;
    logic         [SlotWidth-1:0] trailer;

    hdr = '0;
    hdr.sz = prot_valid_i ? prot_sz_i : flit_sz_q;
    hdr.be = prot_valid_i ? prot_be_i : flit_be_q;
    hdr.ack = ll_clear_i ? '0 : ack_count_i[AckWidth-1:0];
    hdr.fmt[Flit256Slots-SlotsLastBeat-1:0] = flit_fmt_q;
    for (int i = 0; i < SlotsLastBeat; i++) begin
      hdr.fmt[Flit256Slots-SlotsLastBeat+i] = prot_valid_i ? prot_fmt_i[i] : SF_EMPTY;
    end
    hdr.crd = ll_clear_i ? '0 : credit_ret_llcrd_i;

    // Finish a flit that the link layer left for down or error with no acknowledgment, credit,
    // INIT.Param or Retry message, because those belong to the session that has ended
    unique case (beat_source)
      SRC_PROTOCOL: trailer = beat_retryable ? SlotWidth'(hdr) : SlotWidth'(idle);
      SRC_CONTROL:  trailer = ll_clear_i ? SlotWidth'(idle) : SlotWidth'(init256);
      default: begin
        trailer = (retry_send_i && !beat_idle && !ll_clear_i) ? retry_slot_i : SlotWidth'(idle);
      end
    endcase

    beat_data   = '0;
    beat_marked = 1'b0;
    unique case (beat_source)
      SRC_PROTOCOL: begin
        if (prot_valid_i) beat_data = prot_payload_i[BeatWidth-1:0];
        beat_marked = !beat_retryable;
      end
      SRC_REPLAY: beat_data = replay_flit_i[BeatWidth-1:0];
      SRC_CONTROL: beat_marked = ll_clear_i;
      default: beat_marked = 1'b1;
    endcase

    // Put the trailer behind slots 12 and 13 and leave the CRC and check bytes to the FEC
    if (beat_last && beat_source != SRC_REPLAY) begin
      beat_data[BeatWidth-1:SlotsLastBeat*SlotWidth] = '0;
      beat_data[(TrailerUnit%SlotsPerBeat)*SlotWidth+:SlotWidth] = trailer;
    end
  end

  // Write no rows once the link layer has left, and take nothing from the cleared units
  assign beat_write = beat_load && !ll_clear_i &&
                      (beat_source == SRC_PROTOCOL || beat_source == SRC_CONTROL);
  assign beat_commit = beat_write && beat_last && (beat_source == SRC_CONTROL || beat_retryable);
  assign trailer_send = beat_write && beat_last && beat_source == SRC_PROTOCOL && beat_retryable;
  assign beat_init_send = beat_write && beat_last && beat_source == SRC_CONTROL;
  assign beat_retry_take = beat_load && !ll_clear_i && beat_last && beat_source == SRC_RETRY &&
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
        tx_beat_q   <= load_beat_q;
        tx_retry_q  <= beat_last && beat_marked;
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

  assign tx_beat_o  = tx_beat_q;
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
  assign pack_go_first = phy_up_i && ll_active_i && !retry_send_i && !replay_valid_i;
  assign pack_go_o = flit256_i ? beat_go : tx_take_i[2] && pack_go_first;
  assign pack_beat_o = step_beat;

  // Register the go and the offer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pack_go_q  <= 1'b0;
      tx_valid_q <= 1'b0;
    end else begin
      pack_go_q  <= pack_go_o;
      tx_valid_q <= load || beat_offer;
    end
  end

  // Load the transmit flit register
  always_ff @(posedge clk_i) begin
    if (load) tx_flit_q <= tx_flit;
    else if (beat_load) tx_flit_q <= FlitWidth'(beat_data);
  end

  assign tx_flit_valid_o = tx_valid_q;
  assign tx_flit_o = tx_flit_q;

  // Pass the sends to the acknowledgment count and the state
  assign load_o = load;
  assign ak_send_o = ak_send;
  assign init_send_o = init_send;
  assign llcrd_send_o = llcrd_send;
  assign beat_init_send_o = beat_init_send;
  assign trailer_send_o = trailer_send;
  assign flit_open_o = flit_open_q;

  // Check the transmit contract
  `JY_ASSERT(prot_only_when_go_a, prot_valid_i |-> pack_go_q)
  `JY_ASSERT(prot_taken_a,
             (!flit256_i && prot_valid_i && !ll_clear_i) |-> load && (source == SRC_PROTOCOL))
  `JY_ASSERT(go_then_take_a, (pack_go_o && !step_finish) |=> tx_take_i[1])
  `JY_ASSERT(offer_taken_a, tx_flit_valid_o |-> tx_take_i[0])
  `JY_ASSERT(control_no_owed_a, (load && source == SRC_CONTROL) |-> tx_owed_zero_i)
  `JY_ASSERT(one_write_a, llr_wr_valid_o |-> !(retry_take_o || replay_take_o))
  `JY_ASSERT(llcrd_reserve_a, llcrd_send |-> (llr_free_i >= FreeForAckLlcrd))
  `JY_ASSERT(credit_llcrd_reserve_a,
             (llcrd_send && ack_count_i == '0) |-> (llr_free_i >= FreeForCreditLlcrd))
  `JY_ASSERT(one_init_a, init_send |-> !init_sent_i)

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
  `JY_ASSERT(
    returns_reserve_a,
    (trailer_send && !flit_content && ack_count_i != '0) |-> (llr_free_i >= FreeForAckLlcrd))
  `JY_ASSERT(
    credit_reserve_a,
    (trailer_send && !flit_content && ack_count_i == '0) |-> (llr_free_i >= FreeForCreditLlcrd))
  `JY_ASSERT(replay_rows_ready_a, beat_replay_take |-> replay_valid_i)
  `JY_ASSERT(
    prot_beat_taken_a,
    (flit256_i && prot_valid_i && !ll_clear_i) |-> beat_load && (beat_source == SRC_PROTOCOL))
  `JY_ASSERT(mode_stable_a, !$stable(flit256_i) |-> ll_clear_i && !flit_open_q)


endmodule
