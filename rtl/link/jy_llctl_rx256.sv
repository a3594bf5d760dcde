// Link layer receive decode of 256-byte flits

`include "jy_assert.svh"

module jy_llctl_rx256
  import jy_pkg::*;
#(
  parameter bit CacheEn = 1'b1
) (
  input  logic                                                clk_i,
  input  logic                                                rst_ni,
  input  logic                                                clear_i,
  input  logic                                                enable_i,
  input  logic                                                init_only_i,
  input  logic                                                flit256_i,
  input  logic                                                beat_valid_i,
  input  logic          [BeatIndexWidth-1:0]                  beat_index_i,
  input  logic                                                beat_last_i,
  input  logic          [     BeatWidth-1:0]                  beat_data_i,
  input  logic          [     SlotWidth-1:0]                  beat_trailer_i,
  input  logic                                                beat_retry_i,
  input  logic                                                beat_slots_zero_i,
  input  logic                                                beat_bad_i,
  input  logic          [   MsgsPerBeat-1:0]                  beat_msg_allowed_i,
  input  logic                                                discard_i,
  input  logic          [ SeqCountWidth-1:0]                  ack_room_i,
  output logic                                                good_o,
  output logic                                                retryable_good_o,
  output logic                                                accept_o,
  output logic                                                crc_error_o,
  output logic                                                retry_valid_o,
  output logic                                                init_rcvd_o,
  output logic                                                wrap_valid_o,
  output logic          [      SeqWidth-1:0]                  wrap_o,
  output logic          [               3:0]                  version_o,
  output logic                                                last_beat_o,
  output logic                                                ack_valid_o,
  output logic          [      AckWidth-1:0]                  ack_count_o,
  output logic                                                credit_valid_o,
  output logic          [    NumClasses-1:0][CreditWidth-1:0] credit_o,
  output logic                                                next_load_o,
  output logic                                                next_valid_o,
  output logic          [     BeatWidth-1:0]                  next_payload_o,
  output slot_fmt_e     [  SlotsPerBeat-1:0]                  next_fmt_o,
  output logic                                                next_sz_o,
  output logic                                                next_be_o,
  output logic          [     OwedWidth-1:0]                  next_owed_o,
  output logic                                                class_absent_o,
  output logic                                                crc_event_o,
  output uncorr_event_t                                       uncorr_event_o
);

  localparam int unsigned LastBeat = BeatsPerFlit256 - 1;
  localparam int unsigned HoldStages = BeatsPerFlit256 - 1;
  localparam int unsigned ClassCountWidth = $clog2(MsgsPerBeat + 1);
  localparam logic [OwedWidth-1:0] MaxOwedAtEnd = OwedWidth'(10);

  flit256_hdr_t hdr;
  logic         is_control;
  logic         last_beat;
  logic         verdict;

  assign hdr = flit256_hdr_t'(beat_trailer_i);
  assign is_control = hdr.ftype;
  assign last_beat = flit256_i && beat_valid_i && beat_last_i;
  assign verdict = last_beat && !is_control;

  // Owed state at the start of the flit, from the last accepted protocol flit
  logic                      init_rcvd_q;
  logic [     OwedWidth-1:0] owed_q;
  logic                      owed_be_q;
  logic                      owed_sz_q;

  // Running state of the flit in progress, at the start of the next beat
  logic [     OwedWidth-1:0] run_old_q;
  logic [     OwedWidth-1:0] run_new_q;
  logic [     OwedWidth-1:0] run_used_q;
  logic                      run_malformed_q;
  logic                      run_field_bad_q;
  logic [              31:0] run_field_info_q;
  logic                      run_absent_q;
  logic [BeatIndexWidth-1:0] expect_q;

  // Pick the state at the start of this beat
  logic                      first_beat;
  logic [     OwedWidth-1:0] old_left;
  logic [     OwedWidth-1:0] new_left;
  logic [     OwedWidth-1:0] new_used;
  logic                      prior_malformed;
  logic                      prior_field_bad;
  logic                      prior_absent;

  assign first_beat = (beat_index_i == '0);
  assign old_left = first_beat ? owed_q : run_old_q;
  assign new_left = first_beat ? '0 : run_new_q;
  assign new_used = first_beat ? '0 : run_used_q;
  assign prior_malformed = !first_beat && run_malformed_q;
  assign prior_field_bad = !first_beat && run_field_bad_q;
  assign prior_absent = !first_beat && run_absent_q;

  // Formats of the slots in this beat
  // Beat 3 carries slots 12 and 13 only, and its upper half is the trailer.
  slot_fmt_e [SlotsPerBeat-1:0] beat_fmt;
  logic      [   BeatWidth-1:0] beat_payload;
  always_comb begin
    beat_fmt = '{default: SF_EMPTY};
    unique case (beat_index_i)
      2'd0: for (int k = 0; k < SlotsPerBeat; k++) beat_fmt[k] = hdr.fmt[k];
      2'd1: for (int k = 0; k < SlotsPerBeat; k++) beat_fmt[k] = hdr.fmt[SlotsPerBeat+k];
      2'd2: for (int k = 0; k < SlotsPerBeat; k++) beat_fmt[k] = hdr.fmt[2*SlotsPerBeat+k];
      default: for (int k = 0; k < SlotsLastBeat; k++) beat_fmt[k] = hdr.fmt[3*SlotsPerBeat+k];
    endcase
    beat_payload = beat_data_i;
    if (beat_last_i) beat_payload[BeatWidth-1:SlotsLastBeat*SlotWidth] = '0;
  end

  // Chunks of a number of data headers
  function automatic logic [OwedWidth-1:0] owed_chunks(logic [OwedWidth-1:0] count, logic sz,
                                                       logic be);
    return (sz ? (count << 2) : (count << 1)) + (be ? count : '0);
  endfunction

  // A chunk of an earlier flit is its message's byte-enable chunk, counted from the last one
  function automatic logic be_from_end(logic [OwedWidth-1:0] left, logic sz, logic be);
    return be && (sz ? (left inside {6'd1, 6'd6}) : (left inside {6'd1, 6'd4, 6'd7, 6'd10}));
  endfunction

  // A chunk of this flit is its message's byte-enable chunk, counted from the first one
  function automatic logic be_from_start(logic [OwedWidth-1:0] index, logic sz, logic be);
    return be && (sz ? (index inside {6'd4, 6'd9, 6'd14}) :
                  (index inside {6'd2, 6'd5, 6'd8, 6'd11, 6'd14}));
  endfunction

  // Check the slots of this beat against the chunks owed ahead of each
  // As in the 528-bit decode, each slot counts the data slots and data headers ahead of it from
  // the format codes, so the slots are checked side by side. The first wrong slot sees the count
  // of a walk in slot order, and the flit is malformed whatever the later slots see.
  logic                 beat_malformed;
  logic                 beat_absent;
  logic [OwedWidth-1:0] beat_data_slots;
  logic [OwedWidth-1:0] beat_data_msgs;
  always_comb begin
    logic      [OwedWidth-1:0] data_slots;
    logic      [OwedWidth-1:0] data_msgs;
    logic      [OwedWidth-1:0] left;
    logic      [OwedWidth-1:0] chunk_index;
    logic      [SlotWidth-1:0] slot;
    logic                      expect_be;
    logic                      present;
    logic                      any_half;
    msg_t                      msg;
    slot_fmt_e                 expect_fmt;

    beat_malformed = 1'b0;
    beat_absent = 1'b0;
    data_slots = '0;
    data_msgs = '0;
    any_half = 1'b0;
    msg = '0;
    for (int k = 0; k < SlotsPerBeat; k++) begin
      slot = beat_payload[k*SlotWidth+:SlotWidth];
      present = !beat_last_i || (k < SlotsLastBeat);
      left = old_left + new_left + owed_chunks(data_msgs, hdr.sz, hdr.be) - data_slots;
      chunk_index = new_used + data_slots - old_left;
      if (data_slots < old_left)
        expect_be = be_from_end(old_left - data_slots, owed_sz_q, owed_be_q);
      else expect_be = be_from_start(chunk_index, hdr.sz, hdr.be);
      expect_fmt = expect_be ? SF_BE : SF_DATA;
      if (!present) begin
        any_half = 1'b0;
      end else if (left != '0) begin
        if (beat_fmt[k] != expect_fmt) beat_malformed = 1'b1;
        if (expect_be && slot[SlotWidth-1:MsgWidth] != '0) beat_malformed = 1'b1;
      end else if (beat_fmt[k] == SF_EMPTY) begin
        if (slot != '0) beat_malformed = 1'b1;
      end else if (beat_fmt[k] == SF_MSG) begin
        any_half = 1'b0;
        for (int h = 0; h < MsgsPerSlot; h++) begin
          msg = msg_t'(slot[h*MsgWidth+:MsgWidth]);
          if (msg.cls == MC_NONE) begin
            if (msg != '0) beat_malformed = 1'b1;
          end else if (int'(msg.cls) > NumClasses) begin
            beat_malformed = 1'b1;
          end else begin
            any_half = 1'b1;
          end
        end
        if (!any_half) beat_malformed = 1'b1;
      end else begin
        beat_malformed = 1'b1;
      end

      // Count the data slots and data headers for the slots after this one
      if (beat_fmt[k] == SF_DATA || beat_fmt[k] == SF_BE) data_slots = data_slots + 1'b1;
      if (beat_fmt[k] == SF_MSG) begin
        for (int h = 0; h < MsgsPerSlot; h++) begin
          msg = msg_t'(slot[h*MsgWidth+:MsgWidth]);
          if (class_has_data(msg.cls)) data_msgs = data_msgs + 1'b1;
          if (!CacheEn && msg.cls != MC_NONE && msg.cls <= MC_CACHE_DATA) beat_absent = 1'b1;
        end
      end
    end
    beat_data_slots = data_slots;
    beat_data_msgs  = data_msgs;
  end

  // Count headers per class in this beat
  logic class_over;
  always_comb begin
    logic [NumClasses-1:0][ClassCountWidth-1:0] class_count;
    // Only the class of each message is read here
    /* verilator lint_off UNUSEDSIGNAL */
    msg_t                                       msg;
    /* verilator lint_on UNUSEDSIGNAL */
    class_count = '0;
    for (int p = 0; p < MsgsPerBeat; p++) begin
      msg = msg_t'(beat_payload[p*MsgWidth+:MsgWidth]);
      for (int c = 0; c < NumClasses; c++) begin
        if (beat_fmt[p/MsgsPerSlot] == SF_MSG && msg.cls == msg_class_e'(c + 1)) begin
          class_count[c] = class_count[c] + 1'b1;
        end
      end
    end
    class_over = 1'b0;
    for (int c = 0; c < NumClasses; c++) begin
      if (class_count[c] > ClassCountWidth'(MaxHdrPerClass)) class_over = 1'b1;
    end
  end

  // Find the first refused message of this beat
  logic                   beat_field_bad;
  logic [           31:0] beat_field_info;
  logic [MsgsPerBeat-1:0] beat_refused;
  always_comb begin
    for (int p = 0; p < MsgsPerBeat; p++) begin
      beat_refused[p] = (beat_fmt[p/MsgsPerSlot] == SF_MSG) && !beat_msg_allowed_i[p];
    end
    beat_field_info = '0;
    for (int p = MsgsPerBeat - 1; p >= 0; p--) begin
      if (beat_refused[p]) beat_field_info = beat_payload[p*MsgWidth+:32];
    end
    beat_field_bad = (beat_refused != '0);
  end

  // Carry the owed count to the next beat
  // The chunks of earlier flits come first, and a flit that passes finishes all of them.
  logic [OwedWidth-1:0] next_old;
  logic [OwedWidth-1:0] next_new;
  logic [OwedWidth-1:0] next_used;
  always_comb begin
    logic [OwedWidth-1:0] old_taken;
    old_taken = (beat_data_slots < old_left) ? beat_data_slots : old_left;
    next_old = old_left - old_taken;
    next_new = new_left + owed_chunks(beat_data_msgs, hdr.sz, hdr.be) -
      (beat_data_slots - old_taken);
    next_used = new_used + beat_data_slots - old_taken;
  end

  // Check the trailer and the flit as a whole
  logic proto_malformed;
  logic field_bad;
  logic [31:0] field_info;
  logic absent_seen;
  assign proto_malformed = prior_malformed || beat_malformed || class_over || hdr.rsvd_lo ||
                           (hdr.rsvd_hi != '0) || (hdr.rsvd_fmt != '0) || (hdr.rsvd_top != '0);
  assign field_bad = !is_control && (prior_field_bad || beat_field_bad);
  assign field_info = prior_field_bad ? run_field_info_q : beat_field_info;
  assign absent_seen = prior_absent || beat_absent;

  // Check the fixed bits of a Retry flit in unit 14
  logic retry_fixed_ok;
  always_comb begin
    // Each view checks only the reserved bits of its own subtype
    /* verilator lint_off UNUSEDSIGNAL */
    retry_req_slot_t req;
    retry_ack_slot_t ack;
    /* verilator lint_on UNUSEDSIGNAL */
    req = retry_req_slot_t'(beat_trailer_i);
    ack = retry_ack_slot_t'(beat_trailer_i);
    retry_fixed_ok = beat_slots_zero_i && req.ftype && !req.ak && (req.rsvd_lo == '0) &&
                     (req.ctype == CT_RETRY) && (req.rsvd_hi == '0) && (req.marker == CtlMarker);
    unique case (req.subtype)
      RT_IDLE, RT_FRAME: retry_fixed_ok = retry_fixed_ok && (beat_trailer_i[111:16] == '0);
      RT_REQ: retry_fixed_ok = retry_fixed_ok && (req.rsvd == '0);
      RT_ACK: retry_fixed_ok = retry_fixed_ok && (ack.rsvd == '0);
      default: retry_fixed_ok = 1'b0;
    endcase
  end

  // Check the fields of a control flit
  llcrd_slot_t llcrd;
  // The common control fields are checked through the LLCRD view
  /* verilator lint_off UNUSEDSIGNAL */
  init_slot_t  init;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        is_init;
  logic        is_llcrd;
  logic        ctl_unknown;
  logic        ctl_malformed;
  assign llcrd = llcrd_slot_t'(beat_trailer_i);
  assign init  = init_slot_t'(beat_trailer_i);

  always_comb begin
    logic common_ok;
    common_ok = beat_slots_zero_i && (llcrd.rsvd_lo == '0) && (llcrd.rsvd_hi == '0) &&
                (llcrd.marker == CtlMarker);
    is_init = 1'b0;
    is_llcrd = 1'b0;
    ctl_unknown = 1'b0;
    unique case (llcrd.ctype)
      CT_LLCRD: begin
        is_llcrd = 1'b1;
        ctl_unknown = (llcrd.subtype != LlcrdSubAck);
        common_ok = common_ok && (llcrd.rsvd == '0) && !llcrd.ack[3];
      end
      CT_INIT: begin
        is_init = 1'b1;
        ctl_unknown = (init.subtype != InitSubParam);
        common_ok = common_ok && (init.rsvd == '0) && !init.ak;
      end
      // A Retry slot with the plain CRC is malformed, whatever its subtype
      CT_RETRY: ctl_unknown = 1'b0;
      default:  ctl_unknown = 1'b1;
    endcase
    ctl_malformed = !common_ok || (owed_q != '0) || (llcrd.ctype == CT_RETRY);
    if (!is_control) ctl_unknown = 1'b0;
  end

  logic malformed;
  assign malformed = is_control ? ctl_malformed : proto_malformed;

  // Gather acknowledgments and credits
  logic [AckWidth-1:0] ack_count;
  assign ack_count = is_control ? full_ack(llcrd) : hdr.ack;
  assign ack_count_o = ack_count;
  assign credit_o = is_control ? llcrd.crd : hdr.crd;

  // Classify the flit for the retry logic
  logic init_flit;
  logic wrap_bad;
  logic ack_over;
  assign init_flit = is_control && is_init && !ctl_malformed && !ctl_unknown;
  assign wrap_bad = (init.wrap < SeqWidth'(MinWrap)) || (init.wrap > SeqWidth'(Flit256Wrap));
  assign ack_over = (SeqCountWidth'(ack_count) > ack_room_i) && (!is_control || is_llcrd);

  assign good_o = enable_i && last_beat && (!beat_retry_i || retry_fixed_ok);
  assign retryable_good_o = enable_i && last_beat && !beat_retry_i && (!init_only_i || init_flit);
  assign retry_valid_o = enable_i && last_beat && beat_retry_i && retry_fixed_ok;
  assign crc_error_o = enable_i && flit256_i &&
                       (beat_bad_i || (beat_valid_i && beat_last_i && beat_retry_i &&
                                       !retry_fixed_ok));
  assign accept_o = retryable_good_o && !discard_i;

  // Refuse the flit with the causes of the 528-bit mode, in the same order
  logic          flit_refused;
  uncorr_event_t uncorr_d;
  always_comb begin
    uncorr_d = '0;
    uncorr_d.info = beat_trailer_i[31:0];
    if (accept_o) begin
      uncorr_d.valid = 1'b1;
      if (!init_rcvd_q && !init_flit) begin
        uncorr_d.cause = UE_EARLY_PROTO;
      end else if (init_rcvd_q && is_control && is_init) begin
        uncorr_d.cause = UE_SECOND_INIT;
      end else if (ctl_unknown) begin
        uncorr_d.cause = UE_UNKNOWN_CTL;
      end else if (malformed) begin
        uncorr_d.cause = UE_MALFORMED;
      end else if (is_control && is_init && wrap_bad) begin
        uncorr_d.cause = UE_WRAP_VALUE;
      end else if (field_bad) begin
        uncorr_d.cause = UE_MSG_FIELD;
        uncorr_d.info  = field_info;
      end else if (ack_over) begin
        uncorr_d.cause = UE_ACK_RANGE;
        uncorr_d.info  = {15'd0, is_control, ack_count, ack_room_i[SeqWidth-1:0]};
      end else begin
        uncorr_d.valid = 1'b0;
      end
    end
  end

  assign flit_refused = uncorr_d.valid;

  logic take_data;
  logic take_control;
  logic pass;
  logic init_take;
  assign take_data = accept_o && !is_control && init_rcvd_q && !flit_refused;
  assign take_control = accept_o && is_control && is_llcrd && init_rcvd_q && !flit_refused;
  assign pass = verdict && take_data;
  assign init_take = accept_o && init_flit && !init_rcvd_q && !wrap_bad;

  // Hold the beats until their flit is checked
  logic      [HoldStages-1:0]                   valid_q;
  logic      [HoldStages-1:0]                   pass_q;
  logic      [HoldStages-1:0][   BeatWidth-1:0] payload_q;
  slot_fmt_e [HoldStages-1:0][SlotsPerBeat-1:0] fmt_q;
  logic      [HoldStages-1:0]                   sz_q;
  logic      [HoldStages-1:0]                   be_q;
  logic      [HoldStages-1:0][   OwedWidth-1:0] owed_at_q;
  logic                                         hold_in;

  assign hold_in = flit256_i && beat_valid_i && !is_control;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      pass_q  <= '0;
    end else if (clear_i) begin
      valid_q <= '0;
      pass_q  <= '0;
    end else begin
      valid_q <= {valid_q[HoldStages-2:0], hold_in};
      // Mark every held beat of the flit at its last beat, as they are all of that flit
      if (verdict) pass_q <= {HoldStages{pass}};
      else pass_q <= {pass_q[HoldStages-2:0], 1'b0};
    end
  end

  // Held beats without reset
  always_ff @(posedge clk_i) begin
    payload_q <= {payload_q[HoldStages-2:0], beat_payload};
    fmt_q <= {fmt_q[HoldStages-2:0], beat_fmt};
    sz_q <= {sz_q[HoldStages-2:0], hdr.sz};
    be_q <= {be_q[HoldStages-2:0], hdr.be};
    owed_at_q <= {owed_at_q[HoldStages-2:0], old_left + new_left};
  end

  assign next_load_o = valid_q[HoldStages-1];
  assign next_valid_o = valid_q[HoldStages-1] && (verdict ? pass : pass_q[HoldStages-1]) &&
                        !clear_i;
  assign next_payload_o = payload_q[HoldStages-1];
  assign next_fmt_o = fmt_q[HoldStages-1];
  assign next_sz_o = sz_q[HoldStages-1];
  assign next_be_o = be_q[HoldStages-1];
  assign next_owed_o = owed_at_q[HoldStages-1];

  // Track the flit in progress
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expect_q <= '0;
      run_old_q <= '0;
      run_new_q <= '0;
      run_used_q <= '0;
      run_malformed_q <= 1'b0;
      run_field_bad_q <= 1'b0;
      run_field_info_q <= '0;
      run_absent_q <= 1'b0;
    end else if (clear_i) begin
      expect_q <= '0;
    end else if (hold_in) begin
      expect_q <= beat_last_i ? '0 : beat_index_i + 1'b1;
      run_old_q <= next_old;
      run_new_q <= next_new;
      run_used_q <= next_used;
      run_malformed_q <= prior_malformed || beat_malformed || class_over;
      run_field_bad_q <= prior_field_bad || beat_field_bad;
      if (!prior_field_bad) run_field_info_q <= beat_field_info;
      run_absent_q <= absent_seen;
    end
  end

  // Register the outcome of the flit
  logic                         wrap_valid_q;
  logic          [SeqWidth-1:0] wrap_q;
  logic          [         3:0] version_q;
  logic                         ack_valid_q;
  logic                         credit_valid_q;
  logic                         class_absent_q;
  logic                         crc_event_q;
  uncorr_event_t                uncorr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_rcvd_q <= 1'b0;
      owed_q <= '0;
      owed_be_q <= 1'b0;
      owed_sz_q <= 1'b0;
      wrap_valid_q <= 1'b0;
      wrap_q <= SeqWidth'(DefaultWrap);
      version_q <= '0;
      ack_valid_q <= 1'b0;
      credit_valid_q <= 1'b0;
      class_absent_q <= 1'b0;
      crc_event_q <= 1'b0;
      uncorr_q <= '0;
    end else begin
      wrap_valid_q <= 1'b0;
      ack_valid_q <= 1'b0;
      credit_valid_q <= 1'b0;
      class_absent_q <= 1'b0;
      crc_event_q <= crc_error_o;
      uncorr_q <= uncorr_d;
      if (clear_i) begin
        init_rcvd_q <= 1'b0;
        owed_q <= '0;
        owed_be_q <= 1'b0;
        owed_sz_q <= 1'b0;
      end else begin
        if (init_take) begin
          init_rcvd_q <= 1'b1;
          wrap_q <= init.wrap;
          version_q <= init.version;
        end
        if (take_data) begin
          owed_q <= next_old + next_new;
          owed_be_q <= hdr.be;
          owed_sz_q <= hdr.sz;
        end
        wrap_valid_q <= init_take;
        ack_valid_q <= (take_data || take_control) && (ack_count != '0);
        credit_valid_q <= take_data || take_control;
        class_absent_q <= take_data && absent_seen;
      end
    end
  end

  assign init_rcvd_o = init_rcvd_q;
  assign wrap_valid_o = wrap_valid_q;
  assign wrap_o = wrap_q;
  assign version_o = version_q;
  assign last_beat_o = last_beat;
  assign ack_valid_o = ack_valid_q;
  assign credit_valid_o = credit_valid_q;
  assign class_absent_o = class_absent_q;
  assign crc_event_o = crc_event_q;
  assign uncorr_event_o = uncorr_q;

  // Beats in order, each flit whole and on consecutive cycles
  `JY_ASSERT(beat_order_a,
             (flit256_i && beat_valid_i && !is_control) |-> (beat_index_i == expect_q))
  `JY_ASSERT(beat_last_a,
             (flit256_i && beat_valid_i) |-> (beat_last_i == (beat_index_i == 2'(LastBeat))))
  `JY_ASSERT(beat_next_a,
             (flit256_i && beat_valid_i && !beat_last_i && !clear_i) |=> beat_valid_i)
  `JY_ASSERT(control_alone_a,
             (flit256_i && beat_valid_i && is_control) |-> (beat_last_i && expect_q == '0))
  `JY_ASSERT(bad_between_flits_a, (flit256_i && beat_bad_i) |-> (!beat_valid_i && expect_q == '0))

  // One outcome per flit, given once
  `JY_ASSERT(one_outcome_a, $onehot0({retryable_good_o, retry_valid_o, crc_error_o}))
  `JY_ASSERT(
    outcome_per_flit_a,
    (enable_i && (last_beat || (flit256_i && beat_bad_i))) |-> (retryable_good_o || retry_valid_o || crc_error_o || (init_only_i && !beat_retry_i)))
  `JY_ASSERT(outcome_at_end_a,
             (retryable_good_o || retry_valid_o || crc_error_o) |-> (last_beat || beat_bad_i))

  // Nothing of a refused, discarded or bad flit reaches the unpacker
  `JY_ASSERT(
    refused_passes_nothing_a,
    (verdict && !pass) |-> (!next_valid_o ##1 !next_valid_o ##1 !next_valid_o ##1
                                        !next_valid_o))
  `JY_ASSERT(passed_beats_whole_a, pass |-> (valid_q == '1))
  `JY_ASSERT(pass_needs_accept_a, pass |-> (accept_o && !uncorr_d.valid && !discard_i))
  `JY_ASSERT(passed_after_init_a, next_valid_o |-> init_rcvd_q)
  `JY_ASSERT(no_control_held_a, (flit256_i && beat_valid_i && is_control) |=> !valid_q[0])
  `JY_ASSERT(refused_passes_no_credit_a,
             uncorr_d.valid |=> !(ack_valid_o || credit_valid_o || wrap_valid_o || class_absent_o))

  // Owed count within the limits of the format
  `JY_ASSERT(owed_small_a, pass |-> ((next_old == '0) && (next_new <= MaxOwedAtEnd)))
  `JY_ASSERT(control_no_owed_a, (accept_o && is_control && !malformed) |-> (owed_q == '0))
  `JY_ASSERT(
    wrap_allowed_a,
    wrap_valid_o |-> ((wrap_q >= SeqWidth'(MinWrap)) && (wrap_q <= SeqWidth'(Flit256Wrap))))
  `JY_ASSERT(ack_within_room_a, ack_valid_o |-> $past(SeqCountWidth'(ack_count) <= ack_room_i))
  `JY_ASSERT(mode_quiet_a, !flit256_i |-> !(good_o || next_valid_o || uncorr_d.valid))
  `JY_ASSERT_KNOWN(beat_events_known_a, {retryable_good_o, crc_error_o, retry_valid_o, next_valid_o
                   })

endmodule
