// One link end for the link layer unit test

`timescale 1ns / 1ps

module llctl_end
  import jy_pkg::*;
  import jy_reg_pkg::*;
#(
  parameter int unsigned LlrbDepth = 256,
  parameter int unsigned EndId = 0,
  parameter bit          Flit256 = 1'b0,
  parameter bit          CacheEn = 1'b1
) (
  input  logic                      clk_i,
  input  logic                      rst_ni,
  input  logic                      phy_up_i,
  input  logic                      drained_i,
  input  logic                      far_fresh_i,
  input  logic      [          2:0] take_i,
  input  logic [BeatIndexWidth-1:0] take_beat_i,
  output logic                      tx_valid_o,
  output logic      [FlitWidth-1:0] tx_flit_o,
  output logic [BeatIndexWidth-1:0] tx_beat_o,
  output logic                      tx_retry_o,
  input  logic                      rx_valid_i,
  input  logic      [FlitWidth-1:0] rx_flit_i,
  input  logic                      rx_beat_valid_i,
  input  logic [BeatIndexWidth-1:0] rx_beat_index_i,
  input  logic                      rx_beat_last_i,
  input  logic      [BeatWidth-1:0] rx_beat_data_i,
  input  logic      [SlotWidth-1:0] rx_beat_trailer_i,
  input  logic                      rx_beat_retry_i,
  input  logic                      rx_beat_slots_zero_i,
  input  logic                      rx_beat_bad_i,
  input  logic [Flit256Slots*SlotWidth-1:0] rx_beat_slots_i,
  input  csr_ctrl_t                 csr_ctrl_i
);

  localparam int unsigned NumTbClasses = 4;
  localparam int unsigned TbClass[NumTbClasses] = '{
    CiCacheReq,
    CiCacheData,
    CiMemReqRsp,
    CiMemData
  };

  typedef struct packed {
    logic        is_be;
    logic [2:0]  cls;
    logic [31:0] id;
    logic [1:0]  k;
  } chunk_t;

  // Transmit encryption, off unless the test asks for it
  logic                                                  ide_active;
  logic                                                  ide_ks_ready;
  jy_crypto_pkg::block_t [jy_ide_pkg::GroupsPerFlit256-1:0][jy_ide_pkg::GroupBlocks-1:0] ide_ks;
  logic          [  SlotsPerFlit-1:0][     CrcWidth-1:0] ide_ks_crc;
  logic                                                  ide_epoch_start;
  logic                                                  ide_hold;
  logic                                                  ide_returns_ok;
  logic                                                  ide_mac_req;
  jy_ide_pkg::mac_t                                      ide_mac;
  logic                                                  ide_start_req;
  logic                                                  ide_start_slot;
  logic                                                  ide_idle_req;
  logic                                                  ide_owed_zero;
  logic                                                  ide_sent_valid;
  logic          [BeatIndexWidth-1:0]                    ide_sent_beat;
  logic                                                  ide_sent_last;
  logic                                                  ide_sent_protected;
  logic                                                  ide_sent_protocol;
  logic          [  PayloadWidth-1:0]                    ide_sent_data;
  logic                                                  ide_sent_mac;
  logic                                                  ide_sent_start;
  logic                                                  ide_sent_idle;

  // Link layer under test
  logic                                                  ll_clear;
  logic                                                  llr_clear;
  logic                                                  llr_clear_far;
  logic                                                  tx_clear;
  logic                                                  link_down;
  logic                                                  pack_go;
  logic                                                  prot_valid;
  logic          [ PayloadWidth-1:0]                     prot_payload;
  logic                                                  prot_all_data;
  logic                                                  owed_zero;
  logic          [BeatIndexWidth-1:0]                    pack_beat;
  slot_fmt_e     [  SlotsPerBeat-1:0]                    prot_fmt;
  logic                                                  prot_sz;
  logic                                                  prot_be;
  logic                                                  llr_wr_commit;
  logic                                                  up_valid;
  logic          [ PayloadWidth-1:0]                     up_payload;
  logic                                                  up_all_data;
  logic          [    OwedWidth-1:0]                     up_owed;
  slot_fmt_e     [ SlotsPerBeat-1:0]                     up_fmt;
  logic                                                  up_sz;
  logic                                                  up_be;
  logic                                                  credit_rx_valid;
  logic          [   NumClasses-1:0][   CreditWidth-1:0] credit_rx;
  logic          [   NumClasses-1:0][HdrCreditWidth-1:0] ret_hdr;
  logic          [   NumClasses-1:0][   CreditWidth-1:0] ret_llcrd;
  logic                                                  ret_pending;
  logic                                                  ret_hdr_take;
  logic                                                  ret_llcrd_take;
  logic                                                  grant;
  logic                                                  llr_wr_valid;
  logic          [    FlitWidth-1:0]                     llr_wr_flit;
  logic          [SeqCountWidth-1:0]                     llr_free;
  logic                                                  replay_valid;
  logic          [    FlitWidth-1:0]                     replay_flit;
  logic                                                  replay_take;
  logic                                                  retry_send;
  logic          [    SlotWidth-1:0]                     retry_slot;
  logic                                                  retry_take;
  logic                                                  rx_retryable_good;
  logic                                                  rx_crc_error;
  logic                                                  rx_retry_valid;
  logic          [    SlotWidth-1:0]                     rx_retry_slot;
  logic                                                  rx_discard;
  logic                                                  rx_wrap_valid;
  logic          [     SeqWidth-1:0]                     rx_wrap;
  logic                                                  ack_rcvd_valid;
  logic          [     AckWidth-1:0]                     ack_rcvd_count;
  logic          [SeqCountWidth-1:0]                     ack_room;
  logic          [SeqCountWidth-1:0]                     ack_owed;
  logic                                                  llr_normal;
  logic                                                  phy_reinit_req;
  logic          [   NumClasses-1:0][               3:0] tx_ge;
  logic          [   NumClasses-1:0][               2:0] tx_take;
  logic          [   NumClasses-1:0]                     rx_free;
  logic          [   NumClasses-1:0][   CreditWidth-1:0] tx_count;
  logic          [   NumClasses-1:0][   CreditWidth-1:0] rx_return;
  ll_status_t                                            status;
  corr_events_t                                          llctl_corr;
  corr_events_t                                          llr_corr;
  uncorr_event_t                                         llctl_uncorr;
  uncorr_event_t                                         llr_uncorr;
  logic                                                  class_absent;
  logic                                                  ll_fresh;
  logic          [     SeqWidth-1:0]                     consumed;

  jy_llctl #(
    .CacheEn  (CacheEn),
    .LlrbDepth(LlrbDepth)
  ) u_llctl (
    .clk_i                  (clk_i),
    .rst_ni                 (rst_ni),
    .phy_up_i               (phy_up_i),
    .flit256_i              (Flit256),
    .far_fresh_i            (far_fresh_i),
    .ll_fresh_o             (ll_fresh),
    .phy_retrain_o          (),
    .ll_clear_o             (ll_clear),
    .llr_clear_o            (llr_clear),
    .llr_clear_far_o        (llr_clear_far),
    .rx_clear_o             (),
    .tx_clear_o             (tx_clear),
    .link_down_o            (link_down),
    .drained_i              (drained_i),
    .rx_flit_valid_i        (rx_valid_i),
    .rx_flit_i              (rx_flit_i),
    .rx_beat_valid_i        (rx_beat_valid_i),
    .rx_beat_index_i        (rx_beat_index_i),
    .rx_beat_last_i         (rx_beat_last_i),
    .rx_beat_data_i         (rx_beat_data_i),
    .rx_beat_trailer_i      (rx_beat_trailer_i),
    .rx_beat_retry_i        (rx_beat_retry_i),
    .rx_beat_slots_zero_i   (rx_beat_slots_zero_i),
    .rx_beat_bad_i          (rx_beat_bad_i),
    .rx_beat_slots_i        (rx_beat_slots_i),
    .rx_beat_cipher_i       (rx_beat_slots_i),
    .tx_flit_valid_o        (tx_valid_o),
    .tx_flit_o              (tx_flit_o),
    .tx_beat_o              (tx_beat_o),
    .tx_retry_o             (tx_retry_o),
    .tx_take_i              (take_i),
    .tx_take_beat_i         (take_beat_i),
    .pack_go_o              (pack_go),
    .pack_beat_o            (pack_beat),
    .prot_valid_i           (prot_valid),
    .prot_payload_i         (prot_payload),
    .prot_all_data_i        (prot_all_data),
    .prot_fmt_i             (prot_fmt),
    .prot_sz_i              (prot_sz),
    .prot_be_i              (prot_be),
    .tx_owed_zero_i         (owed_zero),
    .ide_tx_active_i        (ide_active),
    .ide_ks_ready_i         (ide_ks_ready),
    .ide_ks_i               (ide_ks),
    .ide_ks_crc_i           (ide_ks_crc),
    .ide_epoch_start_i      (ide_epoch_start),
    .ide_pack_hold_i        (ide_hold),
    .ide_returns_ok_i       (ide_returns_ok),
    .ide_mac_req_i          (ide_mac_req),
    .ide_mac_i              (ide_mac),
    .ide_start_req_i        (ide_start_req),
    .ide_start_slot_i       (ide_start_slot),
    .ide_idle_req_i         (ide_idle_req),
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
    .ll_clear_start_o       (),
    .up_valid_o             (up_valid),
    .up_payload_o           (up_payload),
    .up_all_data_o          (up_all_data),
    .up_owed_o              (up_owed),
    .up_fmt_o               (up_fmt),
    .up_sz_o                (up_sz),
    .up_be_o                (up_be),
    .credit_rx_valid_o      (credit_rx_valid),
    .credit_rx_o            (credit_rx),
    .credit_ret_hdr_i       (ret_hdr),
    .credit_ret_llcrd_i     (ret_llcrd),
    .credit_ret_pending_i   (ret_pending),
    .credit_ret_hdr_take_o  (ret_hdr_take),
    .credit_ret_llcrd_take_o(ret_llcrd_take),
    .credit_grant_o         (grant),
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
    .rx_overflow_i          (1'b0),
    .uncorr_other_i         (llr_uncorr.valid),
    .csr_ctrl_i             (csr_ctrl_i),
    .init_state_o           (status.init_state),
    .version_rcvd_o         (status.version_rcvd),
    .wrap_rcvd_o            (status.wrap_rcvd),
    .ll_reset_busy_o        (status.ll_reset_busy),
    .ll_active_o            (status.ll_active),
    .drain_busy_o           (status.drain_busy),
    .class_absent_o         (class_absent),
    .corr_events_o          (llctl_corr),
    .uncorr_event_o         (llctl_uncorr),
    .ide_rx_active_i        (1'b0),
    .ide_rx_ks_ready_i      (1'b0),
    .ide_rx_ks_i            ('0),
    .ide_acc_valid_o        (),
    .ide_acc_protocol_o     (),
    .ide_acc_all_data_o     (),
    .ide_acc_ide_o          (),
    .ide_acc_ide_sub_o      (),
    .ide_acc_es_o           (),
    .ide_acc_returns_o      (),
    .ide_acc_units_o        (),
    .ide_acc_refused_o      (),
    .ide_acc_malformed_i    (1'b0),
    .ide_acc_error_i        ('0)
  );

  jy_llr #(
    .LlrbDepth(LlrbDepth)
  ) u_llr (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .ll_clear_i           (llr_clear),
    .ll_clear_far_i       (llr_clear_far),
    .phy_up_i             (phy_up_i),
    .flit256_i            (Flit256),
    .wr_valid_i           (llr_wr_valid),
    .wr_commit_i          (llr_wr_commit),
    .wr_flit_i            (llr_wr_flit),
    .free_o               (llr_free),
    .replay_valid_o       (replay_valid),
    .replay_flit_o        (replay_flit),
    .replay_take_i        (replay_take),
    .retry_send_o         (retry_send),
    .retry_slot_o         (retry_slot),
    .retry_take_i         (retry_take),
    .rx_retryable_good_i  (rx_retryable_good),
    .rx_crc_error_i       (rx_crc_error),
    .rx_retry_valid_i     (rx_retry_valid),
    .rx_retry_slot_i      (rx_retry_slot),
    .rx_discard_o         (rx_discard),
    .rx_wrap_valid_i      (rx_wrap_valid),
    .rx_wrap_i            (rx_wrap),
    .ack_rcvd_valid_i     (ack_rcvd_valid),
    .ack_rcvd_count_i     (ack_rcvd_count),
    .ack_owed_i           (ack_owed),
    .ack_room_o           (ack_room),
    .normal_o             (llr_normal),
    .phy_reinit_req_o     (phy_reinit_req),
    .num_retry_rcvd_o     (status.num_retry_rcvd),
    .num_phy_reinit_rcvd_o(status.num_phy_reinit_rcvd),
    .wr_ptr_rcvd_o        (status.wr_ptr_rcvd),
    .echo_eseq_rcvd_o     (status.echo_eseq_rcvd),
    .num_free_buf_rcvd_o  (status.num_free_buf_rcvd),
    .consumed_o           (consumed),
    .corr_events_o        (llr_corr),
    .uncorr_event_o       (llr_uncorr)
  );

  jy_credit #(
    .CacheEn(CacheEn)
  ) u_credit (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .ll_clear_i      (ll_clear),
    .rx_credits_i    (csr_ctrl_i.rx_credits),
    .grant_i         (grant),
    .tx_ge_o         (tx_ge),
    .tx_take_i       (tx_take),
    .rx_valid_i      (credit_rx_valid),
    .rx_credit_i     (credit_rx),
    .free_i          (rx_free),
    .ret_hdr_o       (ret_hdr),
    .ret_llcrd_o     (ret_llcrd),
    .ret_pending_o   (ret_pending),
    .ret_hdr_take_i  (ret_hdr_take),
    .ret_llcrd_take_i(ret_llcrd_take),
    .tx_count_o      (tx_count),
    .rx_return_o     (rx_return)
  );

  llctl_ide_tx #(
    .EndId  (EndId),
    .Flit256(Flit256)
  ) u_ide (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .ll_clear_i      (ll_clear),
    .ll_active_i     (status.ll_active),
    .active_o        (ide_active),
    .ks_ready_o      (ide_ks_ready),
    .ks_o            (ide_ks),
    .ks_crc_o        (ide_ks_crc),
    .epoch_start_o   (ide_epoch_start),
    .pack_hold_o     (ide_hold),
    .returns_ok_o    (ide_returns_ok),
    .mac_req_o       (ide_mac_req),
    .mac_o           (ide_mac),
    .start_req_o     (ide_start_req),
    .start_slot_o    (ide_start_slot),
    .idle_req_o      (ide_idle_req),
    .owed_zero_i     (ide_owed_zero),
    .sent_valid_i    (ide_sent_valid),
    .sent_beat_i     (ide_sent_beat),
    .sent_last_i     (ide_sent_last),
    .sent_protected_i(ide_sent_protected),
    .sent_protocol_i (ide_sent_protocol),
    .sent_data_i     (ide_sent_data),
    .sent_mac_i      (ide_sent_mac),
    .sent_start_i    (ide_sent_start),
    .sent_idle_i     (ide_sent_idle),
    .llr_wr_valid_i  (llr_wr_valid),
    .llr_wr_commit_i (llr_wr_commit),
    .llr_wr_flit_i   (llr_wr_flit),
    .prot_valid_i    (prot_valid),
    .prot_payload_i  (prot_payload),
    .prot_fmt_i      (prot_fmt)
  );

  // Traffic settings and results, set and read by the testbench
  int unsigned send_limit         [NumClasses];
  int unsigned sent               [NumClasses];
  int unsigned received           [NumClasses];
  int unsigned free_percent = 50;
  int unsigned errors = 0;
  int unsigned protocol_flits = 0;
  int unsigned all_data_flits = 0;
  int unsigned llcrd_sent = 0;
  int unsigned retry_reqs = 0;
  int unsigned retry_reqs_rcvd = 0;
  int unsigned retry_timeouts = 0;
  int unsigned crc_errors = 0;
  int unsigned uncorr_seen = 0;
  int unsigned wraps = 0;
  int unsigned wrap_acks = 0;
  int unsigned reinits = 0;
  int unsigned held               [NumClasses];
  bit          resync             [NumClasses];
  int unsigned far_resets = 0;
  int unsigned sessions = 0;

  chunk_t      tx_owed            [         $];
  chunk_t      rx_owed            [         $];

  // Message and chunk contents. The message number goes only into fields that the class uses,
  // so Cache Rsp and Cache Data carry its low 16 and 9 bits.
  function automatic msg_t make_msg(int unsigned c, int unsigned id, int unsigned origin, logic be);
    msg_t m;
    m = '0;
    m.cls = msg_class_e'(c + 1);
    m.tag = id[7:0];
    unique case (c)
      CiCacheRsp: m.id = id[15:8];
      CiCacheData: m.poison = id[8];
      default: m.addr = {7'(origin), id};
    endcase

    // Pair the write opcode with the flit's be, as the receiver requires
    if (c == CiMemData) m.opcode = OpcodeWidth'(be);
    return m;
  endfunction

  // Recover the message number from its fields, near the number expected
  function automatic int unsigned msg_number(msg_t m, int unsigned c, int unsigned expected);
    unique case (c)
      CiCacheRsp: return expected + 32'(16'({m.id, m.tag} - 16'(expected)));
      CiCacheData: return expected + 32'(9'({m.poison, m.tag} - 9'(expected)));
      default: return m.addr[31:0];
    endcase
  endfunction

  function automatic logic [SlotWidth-1:0] chunk_value(chunk_t ch, int unsigned origin);
    logic [31:0] word;
    word = ch.id ^ {ch.cls, 27'(origin), ch.k} ^ 32'h5A3C_0000;
    if (ch.is_be) return {64'd0, word, ~word};
    return {word, ~word, word ^ 32'hFFFF_0000, {ch.cls, ch.k, 27'(ch.id)}};
  endfunction

  // Pick a class with a message to send. Cache Data goes only in flits of 64-byte data.
  function automatic bit pick_class(ref int unsigned taken[NumClasses],
                                    input int unsigned avail[NumClasses], input logic sz,
                                    output int unsigned cls);
    int unsigned options[$];
    for (int i = 0; i < NumTbClasses; i++) begin
      int unsigned c;
      c = TbClass[i];
      if (sent[c] + taken[c] < send_limit[c] && taken[c] < avail[c] && taken[c] < MaxHdrPerClass &&
          (sz || c != CiCacheData)) begin
        options.push_back(c);
      end
    end
    if (options.size() == 0) return 1'b0;
    cls = options[$urandom_range(options.size()-1)];
    return 1'b1;
  endfunction

  // Add a header and its chunks
  function automatic void add_header(int unsigned c, int unsigned id, logic sz, logic be,
                                     ref chunk_t q[$]);
    chunk_t ch;
    if (!index_has_data(c)) return;
    for (int k = 0; k < (sz ? 4 : 2); k++) begin
      ch = '{is_be: 1'b0, cls: 3'(c), id: id, k: 2'(k)};
      q.push_back(ch);
    end
    if (be) begin
      ch = '{is_be: 1'b1, cls: 3'(c), id: id, k: 2'd0};
      q.push_back(ch);
    end
  endfunction

  // Behavioural packer: build at the falling edge, present from the next rising edge
  logic                                     build_valid;
  logic      [PayloadWidth-1:0]             build_payload;
  logic                                     build_all_data;
  slot_fmt_e [SlotsPerBeat-1:0]             build_fmt;
  logic                                     flit_sz;
  logic                                     flit_be;
  logic                                     flit_has_data;
  int unsigned                              beats_taken = 0;

  always @(negedge clk_i) begin
    tx_take = '0;
    build_valid = 1'b0;
    build_fmt = '{default: SF_EMPTY};
    if (!rst_ni || tx_clear) begin
      tx_owed.delete();
      flit_has_data = 1'b0;
    end else if (pack_go) begin
      if (Flit256) build_beat(pack_beat);
      else build_flit();
    end
  end

  // Build one beat of a 256-byte flit under the replay buffer thresholds of the mode
  task automatic build_beat(logic [BeatIndexWidth-1:0] beat);
    int unsigned             avail  [NumClasses];
    int unsigned             taken  [NumClasses];
    logic      [PayloadWidth-1:0] payload;
    int unsigned             slots;
    int unsigned             c;
    bit                      carried;

    if (beat == '0) begin
      flit_sz = 1'($urandom_range(1));
      flit_be = 1'($urandom_range(1));
      flit_has_data = 1'b0;
    end
    for (int i = 0; i < NumClasses; i++) begin
      avail[i] = 0;
      taken[i] = 0;
      for (int k = 0; k < 4; k++) avail[i] += tx_ge[i][k];
    end
    slots = (beat == BeatIndexWidth'(BeatsPerFlit256 - 1)) ? SlotsLastBeat : SlotsPerBeat;
    payload = '0;
    carried = 1'b0;
    for (int s = 0; s < slots; s++) begin
      if (tx_owed.size() != 0) begin
        chunk_t ch;
        if (llr_free < 2) break;
        ch = tx_owed.pop_front();
        build_fmt[s] = ch.is_be ? SF_BE : SF_DATA;
        payload[s*SlotWidth+:SlotWidth] = chunk_value(ch, EndId);
        carried = 1'b1;
        continue;
      end
      for (int h = 0; h < MsgsPerSlot; h++) begin
        if ($urandom_range(3) != 0 && llr_free >= 4 && !ide_hold &&
            pick_class(taken, avail, flit_sz, c)) begin
          if (index_has_data(c) && llr_free < 5) continue;
          build_fmt[s] = SF_MSG;
          payload[s*SlotWidth+h*MsgWidth+:MsgWidth] = make_msg(c, sent[c] + taken[c], EndId, flit_be);
          add_header(c, sent[c] + taken[c], flit_sz, flit_be, tx_owed);
          if (index_has_data(c)) flit_has_data = 1'b1;
          taken[c]++;
          carried = 1'b1;
        end
      end
    end
    for (int i = 0; i < NumClasses; i++) begin
      tx_take[i] = 3'(taken[i]);
      sent[i] += taken[i];
    end
    build_valid = carried;
    build_payload = payload;
    build_all_data = 1'b0;
  endtask

  task automatic build_flit();
    int unsigned                    avail   [NumClasses];
    int unsigned                    taken   [NumClasses];
    chunk_t                         q       [         $];
    flit_hdr_t                      hdr;
    logic        [PayloadWidth-1:0] payload;
    logic                           sz;
    logic                           be;
    int unsigned                    c;
    bit                             carried;
    bit                             new_hdr;
    int unsigned                    need;

    for (int i = 0; i < NumClasses; i++) begin
      avail[i] = 0;
      for (int k = 0; k < 4; k++) avail[i] += tx_ge[i][k];
    end

    // Finish owed chunks in an all-data flit
    if (tx_owed.size() >= SlotsPerFlit) begin
      for (int s = 0; s < SlotsPerFlit; s++)
      payload[s*SlotWidth+:SlotWidth] = chunk_value(tx_owed.pop_front(), EndId);
      build_valid = 1'b1;
      build_payload = payload;
      build_all_data = 1'b1;
      return;
    end

    sz = 1'($urandom_range(1));
    be = 1'($urandom_range(1));
    for (int attempt = 1; attempt >= 0; attempt--) begin
      q = tx_owed;
      for (int i = 0; i < NumClasses; i++) taken[i] = 0;
      hdr = '0;
      hdr.sz = sz;
      hdr.be = be;
      payload = '0;
      carried = 1'b0;
      new_hdr = 1'b0;
      if (attempt == 1 && !ide_hold && pick_class(taken, avail, sz, c)) begin
        hdr.fmt[0] = SF_MSG;
        payload[SlotWidth-1:FlitHdrWidth] = make_msg(c, sent[c] + taken[c], EndId, be);
        add_header(c, sent[c] + taken[c], sz, be, q);
        taken[c]++;
        new_hdr = 1'b1;
      end
      for (int s = 1; s < SlotsPerFlit; s++) begin
        if (q.size() != 0) begin
          chunk_t ch;
          ch = q.pop_front();
          hdr.fmt[s] = ch.is_be ? SF_BE : SF_DATA;
          payload[s*SlotWidth+:SlotWidth] = chunk_value(ch, EndId);
          carried = 1'b1;
        end else if (attempt == 1 && !ide_hold) begin
          for (int h = 0; h < MsgsPerSlot; h++) begin
            if ($urandom_range(3) != 0 && pick_class(taken, avail, sz, c)) begin
              hdr.fmt[s] = SF_MSG;
              payload[s*SlotWidth+h*MsgWidth+:MsgWidth] = make_msg(c, sent[c] + taken[c], EndId, be);
              add_header(c, sent[c] + taken[c], sz, be, q);
              taken[c]++;
              new_hdr = 1'b1;
            end
          end
        end
      end
      if (!carried && !new_hdr) continue;

      // Keep the replay reserve for a flit with new headers
      need = 1 + LlcrdReserve + 1 + (q.size() + 3) / 4 + 1;
      if (new_hdr && llr_free < need) continue;

      payload[FlitHdrWidth-1:0] = hdr;
      tx_owed = q;
      for (int i = 0; i < NumClasses; i++) begin
        tx_take[i] = 3'(taken[i]);
        sent[i] += taken[i];
      end
      build_valid = 1'b1;
      build_payload = payload;
      build_all_data = 1'b0;
      return;
    end
  endtask

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prot_valid <= 1'b0;
      prot_payload <= '0;
      prot_all_data <= 1'b0;
      prot_fmt <= '{default: SF_EMPTY};
      prot_sz <= 1'b0;
      prot_be <= 1'b0;
      owed_zero <= 1'b1;
    end else begin
      prot_valid <= build_valid;
      prot_payload <= build_payload;
      prot_all_data <= build_all_data;
      prot_fmt <= build_fmt;
      prot_sz <= flit_has_data && flit_sz;
      prot_be <= flit_has_data && flit_be;
      owed_zero <= (tx_owed.size() == 0);
    end
  end

  // Behavioural unpacker
  task automatic take_header(msg_t m, logic sz, logic be);
    int unsigned c;
    int unsigned id;
    c  = class_index(m.cls);
    id = msg_number(m, c, received[c]);

    // Messages in flight at a link reset are lost, so take up again from the next one seen
    if (resync[c] && id >= received[c]) received[c] = id;
    resync[c] = 1'b0;
    if (m != make_msg(c, received[c], 1 - EndId, be)) begin
      errors++;
      $error("end %0d: class %0d got message %0d, expected %0d", EndId, c, id, received[c]);
    end
    add_header(c, received[c], sz, be, rx_owed);
    received[c]++;
    held[c]++;
  endtask

  task automatic take_chunk(logic [SlotWidth-1:0] value, slot_fmt_e fmt, bit check_fmt);
    chunk_t ch;
    if (rx_owed.size() == 0) begin
      errors++;
      $error("end %0d: chunk with nothing owed", EndId);
      return;
    end
    ch = rx_owed.pop_front();
    if (value !== chunk_value(
        ch, 1 - EndId
      ) || (check_fmt && fmt != (ch.is_be ? SF_BE : SF_DATA))) begin
      errors++;
      $error("end %0d: bad chunk of class %0d message %0d", EndId, ch.cls, ch.id);
    end
  endtask

  always @(negedge clk_i) begin
    rx_free = '0;
    if (!rst_ni || ll_clear) begin
      rx_owed.delete();
      for (int i = 0; i < NumClasses; i++) begin
        held[i]   = 0;
        resync[i] = 1'b1;
      end
    end else begin
      if (up_valid && Flit256) begin
        if (int'(up_owed) != rx_owed.size()) begin
          errors++;
          $error("end %0d: owed %0d at a beat, expected %0d", EndId, up_owed, rx_owed.size());
        end
        take_beat256(up_payload, up_fmt, up_sz, up_be);
      end
      if (up_valid && !Flit256) begin
        flit_hdr_t hdr;
        hdr = flit_hdr_t'(up_payload[FlitHdrWidth-1:0]);
        if (int'(up_owed) != rx_owed.size()) begin
          errors++;
          $error("end %0d: owed %0d, expected %0d", EndId, up_owed, rx_owed.size());
        end
        if (up_all_data) begin
          all_data_flits++;
          for (int s = 0; s < SlotsPerFlit; s++)
          take_chunk(up_payload[s*SlotWidth+:SlotWidth], SF_DATA, 0);
        end else begin
          protocol_flits++;
          if (hdr.fmt[0] == SF_MSG)
            take_header(msg_t'(up_payload[SlotWidth-1:FlitHdrWidth]), hdr.sz, hdr.be);
          for (int s = 1; s < SlotsPerFlit; s++) begin
            logic [SlotWidth-1:0] slot;
            slot = up_payload[s*SlotWidth+:SlotWidth];
            if (hdr.fmt[s] == SF_DATA || hdr.fmt[s] == SF_BE) begin
              take_chunk(slot, hdr.fmt[s], 1);
            end else if (hdr.fmt[s] == SF_MSG) begin
              for (int h = 0; h < MsgsPerSlot; h++) begin
                msg_t m;
                m = msg_t'(slot[h*MsgWidth+:MsgWidth]);
                if (m.cls != MC_NONE) take_header(m, hdr.sz, hdr.be);
              end
            end
          end
        end
      end

      // Free receive entries at random
      for (int i = 0; i < NumClasses; i++) begin
        if (held[i] != 0 && $urandom_range(99) < free_percent) begin
          rx_free[i] = 1'b1;
          held[i]--;
        end
      end
    end
  end

  // Take one slot of a 256-byte flit under the owed rules
  task automatic take_slot256(logic [SlotWidth-1:0] slot, slot_fmt_e fmt, logic sz, logic be,
                              int unsigned index);
    if (rx_owed.size() != 0 && !(fmt inside {SF_DATA, SF_BE})) begin
      errors++;
      $error("end %0d: slot %0d has format %0d with %0d chunks owed", EndId, index, fmt,
             rx_owed.size());
    end
    if (fmt == SF_DATA || fmt == SF_BE) begin
      take_chunk(slot, fmt, 1);
    end else if (fmt == SF_MSG) begin
      for (int h = 0; h < MsgsPerSlot; h++) begin
        msg_t m;
        m = msg_t'(slot[h*MsgWidth+:MsgWidth]);
        if (m.cls != MC_NONE) take_header(m, sz, be);
      end
    end else if (slot != '0) begin
      errors++;
      $error("end %0d: empty slot %0d is not zero", EndId, index);
    end
  endtask

  // Take one beat that the receive decode passes on. Beats of a flit come in order, and the
  // last one holds two slots, whose neighbours must be empty and zero.
  task automatic take_beat256(logic [BeatWidth-1:0] beat, slot_fmt_e [SlotsPerBeat-1:0] fmt,
                              logic sz, logic be);
    int unsigned slots;
    slots = (beats_taken % BeatsPerFlit256 == BeatsPerFlit256 - 1) ? SlotsLastBeat : SlotsPerBeat;
    if (beats_taken % BeatsPerFlit256 == 0) protocol_flits++;
    beats_taken++;
    for (int s = 0; s < SlotsPerBeat; s++) begin
      if (s < slots) begin
        take_slot256(beat[s*SlotWidth+:SlotWidth], fmt[s], sz, be, s);
      end else if (fmt[s] != SF_EMPTY || beat[s*SlotWidth+:SlotWidth] != '0) begin
        errors++;
        $error("end %0d: unit %0d of a last beat is not empty", EndId, s);
      end
    end
  endtask

  // Count link events
  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (llr_corr.retry_req_sent) retry_reqs++;
      if (llr_corr.retry_req_rcvd) retry_reqs_rcvd++;
      if (llr_corr.retry_timeout) retry_timeouts++;
      if (llctl_corr.crc_error) crc_errors++;
      if (ret_llcrd_take) llcrd_sent++;
      if (ret_llcrd_take && u_llctl.ack_count_q > SeqCountWidth'(u_llr.u_local.eseq_q)) wrap_acks++;
      if (llr_corr.phy_reinit) reinits++;
      if (grant) sessions++;
      if (!Flit256 && llr_wr_valid && u_llr.wr_ptr_q == SeqWidth'(LlrbDepth - 1)) wraps++;
      if (Flit256 && llr_wr_commit && u_llr.wr_ptr_q == u_llr.last_seq) wraps++;
      if (llctl_uncorr.valid && llctl_uncorr.cause == UE_FAR_RESET) begin
        far_resets++;
        $display("%0t end %0d: far end announced a fresh link layer", $time, EndId);
      end else if (llctl_uncorr.valid || llr_uncorr.valid) begin
        uncorr_seen++;
        $display("%0t end %0d: uncorrectable cause %0d", $time, EndId,
                 llctl_uncorr.valid ? llctl_uncorr.cause : llr_uncorr.cause);
      end
      if (class_absent) begin
        errors++;
        $error("end %0d: class absent flagged", EndId);
      end
    end
  end

  function automatic bit done();
    for (int i = 0; i < NumClasses; i++) begin
      if (sent[i] != send_limit[i]) return 1'b0;
    end
    return tx_owed.size() == 0;
  endfunction

endmodule
