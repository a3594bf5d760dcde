// Packer unit testbench

module tb_pack
  import jy_pkg::*;
#(
    parameter bit CacheEn = 1'b1
);

  localparam int unsigned PhaseCycles = 3000;
  localparam int unsigned Phases = 9;
  localparam int unsigned BeatPhases = 10;
  localparam int unsigned DrainCycles = 3000;
  localparam int unsigned FillCycles = 300;
  localparam int unsigned WatchdogCycles = PhaseCycles * BeatPhases + DrainCycles + FillCycles + 1000;
  localparam int unsigned LlrEntries = 256;
  localparam int unsigned FinishFree = 3;
  localparam int unsigned HeaderFree = 5;
  localparam int unsigned DataFree = 8;
  localparam int unsigned GearboxPeriod = 33;
  localparam int unsigned LlrFlits = LlrEntries / BeatsPerFlit256;
  localparam int unsigned BeatFinishFree = 2;
  localparam int unsigned BeatHeaderFree = 4;
  localparam int unsigned BeatDataFree = 5;
  // Starvation bound plus four older starving classes plus the rest of a flit whose sz and be
  // a starving data class does not match
  localparam int unsigned BeatPassBound = StarveBound + NumClasses - 1 + BeatsPerFlit256 - 1;

  // Phase settings
  typedef struct {
    string       name;
    int unsigned valid_pct[NumClasses];
    int unsigned credit_pct;
    int unsigned credit_max;
    int unsigned go_pct;
    bit          gearbox;
    int unsigned ack_pct;
    int unsigned ack_max;
    bit          mdh;
    int unsigned full_pct;
    int unsigned be_pct;
    bit          clear;
    bit          x8;
    int unsigned flit_low_pct;
    int unsigned ide_pct;
  } phase_t;

  // Build-cycle snapshot
  typedef struct {
    bit          valid;
    bit          go;
    bit          clear;
    bit          mdh;
    int unsigned llr_free;
    int unsigned llr_view;
    int unsigned credit[NumClasses];
    int unsigned take[NumClasses];
    int unsigned queued[NumClasses];
    int unsigned head_cycle[NumClasses];
    int unsigned owed;
    bit          eligible[NumClasses];
    int unsigned group_run[NumClasses][2][2];
    bit          beat_slot;
    int unsigned beat;
    int unsigned go_beat;
    int unsigned flit_id;
    bit          new_flit;
    bit          pending;
    bit          grp_set;
    bit          grp_full;
    bit          grp_be;
    int unsigned flit_data;
    bit          placeable[NumClasses];
    bit          fresh[NumClasses];
    bit          ide_msg;
    bit          ide_data;
  } snap_t;

  logic clk = 1'b0;
  logic rst_n;
  logic ll_clear;
  logic mdh_disable;
  logic [NumClasses-1:0] tx_valid;
  logic [NumClasses-1:0] tx_ready;
  link_msg_t [NumClasses-1:0] tx_msg;
  logic [NumClasses-1:0][3:0] credit_ge;
  logic [NumClasses-1:0][2:0] credit_take;
  logic [SeqCountWidth-1:0] llr_free;
  logic ide_hold;
  logic ide_msg_ok;
  logic ide_data_ok;
  logic go;
  logic flit_valid;
  logic [PayloadWidth-1:0] flit_payload;
  logic flit_all_data;
  logic owed_zero;
  logic flit256;
  logic [BeatIndexWidth-1:0] go_beat;
  slot_fmt_e [SlotsPerBeat-1:0] beat_fmt;
  logic flit_sz;
  logic flit_be;
  logic beat_slot;
  int unsigned beat_true;
  int unsigned beat_flit;

  always #1 clk = ~clk;

  jy_pack #(
      .Role   (ROLE_DEVICE),
      .CacheEn(CacheEn)
  ) u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .ll_clear_i     (ll_clear),
      .mdh_disable_i  (mdh_disable),
      .port_en_i      (1'b1),
      .tx_valid_i     (tx_valid),
      .tx_ready_o     (tx_ready),
      .tx_msg_i       (tx_msg),
      .credit_ge_i    (credit_ge),
      .credit_take_o  (credit_take),
      .llr_free_i     (llr_free),
      .ide_hold_i     (ide_hold),
      .ide_msg_ok_i   (ide_msg_ok),
      .ide_data_ok_i  (ide_data_ok),
      .go_i           (go),
      .flit256_i      (flit256),
      .go_beat_i      (go_beat),
      .flit_valid_o   (flit_valid),
      .flit_payload_o (flit_payload),
      .flit_all_data_o(flit_all_data),
      .beat_fmt_o     (beat_fmt),
      .flit_sz_o      (flit_sz),
      .flit_be_o      (flit_be),
      .owed_zero_o    (owed_zero)
  );

  // Reference state
  link_msg_t   expect_q              [NumClasses] [$];
  int unsigned expect_cycle          [NumClasses] [$];
  link_msg_t   stream_q              [         $];
  int unsigned stream_sent;
  int unsigned owed;
  bit          filling;
  int unsigned fill_count;
  int unsigned pass_count            [NumClasses];
  int unsigned credit                [NumClasses];
  int unsigned cycle;
  int unsigned errors;
  snap_t       snap;
  int unsigned llr_view;
  bit          ide_run;
  bit          ide_msg_view;
  bit          ide_data_view;
  int unsigned stat_ide_blocks;
  phase_t      phase;
  int unsigned phase_index;

  // Statistics
  int unsigned stat_flits;
  int unsigned stat_all_data;
  int unsigned stat_msgs             [NumClasses];
  int unsigned stat_max_pass;
  int unsigned stat_full_class_flits;
  int unsigned stat_idle_latency;
  int unsigned stat_starved_headers;
  int unsigned stat_reserve_blocks;
  int unsigned stat_lines;
  int unsigned stat_line_cycles;

  // Beat reference state
  bit          grp_set;
  bit          grp_full;
  bit          grp_be;
  int unsigned ref_last_beat;
  int unsigned flit_data_headers;
  bit          flit_content;
  int unsigned completed             [NumClasses];
  int unsigned beat_next;
  bit          x8_toggle;
  bit          flit_low;
  int unsigned true_flit;
  int unsigned go_flit;

  // Beat statistics
  int unsigned stat_beats;
  int unsigned stat_chunk_beats;
  int unsigned stat_line_beats;
  int unsigned stat_idle_beat        [BeatsPerFlit256];
  int unsigned stat_resume;
  int unsigned stat_commits;
  int unsigned stat_hidden_boundary;
  int unsigned stat_two_done;

  always_comb begin
    for (int c = 0; c < NumClasses; c++) begin
      for (int k = 0; k < 4; k++) credit_ge[c][k] = credit[c] >= k + 1;
    end
  end

  // Count an error and go on
  function automatic void fail(string text);
    errors++;
    $error("cycle %0d: %s", cycle, text);
  endfunction

  // Chunks a data message needs
  function automatic int unsigned chunks_of(link_msg_t m);
    return (m.full ? 4 : 2) + (m.be_en ? 1 : 0);
  endfunction

  // Expected contents of chunk k of a message
  function automatic logic [ChunkWidth-1:0] expected_chunk(link_msg_t m, int unsigned k);
    int unsigned position;
    if (m.be_en && k == chunks_of(m) - 1) return {{(ChunkWidth - LineBytes) {1'b0}}, m.be};
    position = m.full ? k : 2 * m.hdr.flag + k;
    return m.data[ChunkWidth*position+:ChunkWidth];
  endfunction

  // Largest opcode each class sends in the device role
  function automatic int unsigned max_opcode(int unsigned c);
    case (c)
      CiCacheReq: return 3;
      CiCacheRsp: return 4;
      CiCacheData: return 1;
      CiMemReqRsp: return 1;
      default: return 0;
    endcase
  endfunction

  // Draw a random message of class c
  function automatic link_msg_t random_msg(int unsigned c);
    link_msg_t m;
    m = '0;
    m.hdr.cls = msg_class_e'(c + 1);
    m.hdr.opcode = OpcodeWidth'($urandom_range(max_opcode(c), 0));
    m.hdr.tag = TagWidth'($urandom);
    m.hdr.id = IdWidth'($urandom);
    m.hdr.addr = {$urandom, $urandom};
    if (index_has_data(c)) begin
      m.hdr.poison = ($urandom_range(99, 0) < 5);
      m.hdr.flag = $urandom_range(1, 0);
      m.full = ($urandom_range(99, 0) < phase.full_pct);
      m.be_en = ($urandom_range(99, 0) < phase.be_pct);
      for (int w = 0; w < LineWidth / 32; w++) m.data[32*w+:32] = $urandom;
      if (m.be_en) m.be = {$urandom, $urandom};
    end
    return m;
  endfunction

  // Phase table
  function automatic phase_t phase_setting(int unsigned index);
    phase_t p;
    p.name = "random";
    for (int c = 0; c < NumClasses; c++) p.valid_pct[c] = 30;
    p.credit_pct = 20;
    p.credit_max = 4;
    p.go_pct = 85;
    p.gearbox = 1'b0;
    p.ack_pct = 90;
    p.ack_max = LlrEntries;
    p.mdh = 1'b0;
    p.full_pct = 50;
    p.be_pct = 30;
    p.clear = 1'b0;
    p.x8 = 1'b0;
    p.flit_low_pct = 0;
    p.ide_pct = 0;
    case (index)
      1: begin
        p.name = "one class, four headers per flit";
        for (int c = 0; c < NumClasses; c++) p.valid_pct[c] = 0;
        p.valid_pct[CiMemReqRsp] = 100;
        p.credit_pct = 100;
        p.go_pct = 40;
      end
      2: begin
        p.name = "64-byte reads at the gearbox rate";
        for (int c = 0; c < NumClasses; c++) p.valid_pct[c] = 0;
        p.valid_pct[CiMemData] = 100;
        p.credit_pct = 100;
        p.gearbox = 1'b1;
        p.go_pct = 100;
        p.full_pct = 100;
        p.be_pct = 0;
      end
      3: begin
        p.name = "tight replay buffer";
        for (int c = 0; c < NumClasses; c++) p.valid_pct[c] = 50;
        p.credit_pct = 60;
        p.ack_pct = 40;
        p.ack_max = 2;
        p.go_pct = 95;
      end
      4: begin
        p.name = "scarce credits";
        for (int c = 0; c < NumClasses; c++) p.valid_pct[c] = 70;
        p.credit_pct = 5;
        p.credit_max = 2;
        p.go_pct = 100;
      end
      5: begin
        p.name = "mixed sizes and byte enables";
        for (int c = 0; c < NumClasses; c++) p.valid_pct[c] = 20;
        p.valid_pct[CiCacheData] = 90;
        p.valid_pct[CiMemData] = 90;
        p.credit_pct = 100;
        p.go_pct = 100;
      end
      6: begin
        p.name = "one data header per flit";
        for (int c = 0; c < NumClasses; c++) p.valid_pct[c] = 60;
        p.credit_pct = 60;
        p.mdh = 1'b1;
        p.gearbox = 1'b1;
      end
      7: begin
        p.name = "link layer clear in traffic";
        for (int c = 0; c < NumClasses; c++) p.valid_pct[c] = 60;
        p.credit_pct = 50;
        p.clear = 1'b1;
      end
      8: begin
        p.name = "32-byte writes";
        for (int c = 0; c < NumClasses; c++) p.valid_pct[c] = 10;
        p.valid_pct[CiMemData] = 100;
        p.credit_pct = 100;
        p.go_pct = 100;
        p.full_pct = 0;
        p.be_pct = 50;
      end
      default: ;
    endcase
    return p;
  endfunction

  // Phase table of the 256-byte mode, where go_pct is the share of beats with go high
  function automatic phase_t beat_phase_setting(int unsigned index);
    phase_t p;
    p = phase_setting(index);
    p.gearbox = 1'b0;
    p.ack_max = LlrFlits;
    p.flit_low_pct = 5;
    case (index)
      1: p.name = "one class, four messages per beat";
      2: begin
        p.name = "64-byte reads, a beat every cycle";
        p.flit_low_pct = 0;
      end
      3: p.ack_max = 1;
      6: begin
        p.name = "one data header per flit, a beat every other cycle";
        p.x8 = 1'b1;
      end
      8: p.be_pct = 30;
      9: begin
        p.name = "a beat every other cycle, go low for flits and beats";
        p.x8 = 1'b1;
        p.go_pct = 80;
        p.flit_low_pct = 25;
      end
      default: ;
    endcase
    return p;
  endfunction

  // Check one decoded message against the class queue
  function automatic void take_message(msg_t m, logic flit_be, logic flit_sz,
                                       ref int count[NumClasses]);
    int unsigned c;
    link_msg_t   want;
    if (m.cls == MC_NONE || int'(m.cls) > NumClasses) begin
      fail($sformatf("message with class %0d", m.cls));
      return;
    end
    c = class_index(m.cls);
    count[c]++;
    stat_msgs[c]++;
    if (expect_q[c].size() == 0) begin
      fail($sformatf("class %0d message never sent to the packer", c));
      return;
    end
    want = expect_q[c].pop_front();
    void'(expect_cycle[c].pop_front());
    if (m !== want.hdr) begin
      fail($sformatf("class %0d message out of order: got %h want %h", c, m, want.hdr));
    end
    if (index_has_data(c)) begin
      if (want.full != flit_sz || want.be_en != flit_be) begin
        fail($sformatf(
             "class %0d data header grouped with sz %0d be %0d, message has %0d %0d",
             c,
             flit_sz,
             flit_be,
             want.full,
             want.be_en
             ));
      end
      stream_q.push_back(want);
      owed += chunks_of(want);
      if (phase_index == 2) stat_lines++;
    end
  endfunction

  // Check one chunk slot against the owed stream
  function automatic void take_chunk(slot_fmt_e fmt, logic [SlotWidth-1:0] slot, bit all_data);
    link_msg_t m;
    bit want_be;
    if (stream_q.size() == 0) begin
      fail("chunk with nothing owed");
      return;
    end
    m = stream_q[0];
    want_be = m.be_en && (stream_sent == chunks_of(m) - 1);
    if (!all_data && fmt != (want_be ? SF_BE : SF_DATA)) begin
      fail($sformatf("owed slot has format %0d, want %0d", fmt, want_be ? SF_BE : SF_DATA));
    end
    if (slot !== expected_chunk(m, stream_sent)) begin
      fail($sformatf(
           "chunk %0d of class %0d tag %0h wrong: got %h want %h full %0d flag %0d",
           stream_sent,
           m.hdr.cls,
           m.hdr.tag,
           slot,
           expected_chunk(
               m, stream_sent
           ),
           m.full,
           m.hdr.flag
           ));
    end
    stream_sent++;
    owed--;
    if (stream_sent == chunks_of(m)) begin
      void'(stream_q.pop_front());
      stream_sent = 0;
      completed[class_index(m.hdr.cls)]++;
    end
  endfunction

  // Oldest eligible class, starving classes first
  function automatic int header_choice(snap_t s);
    int best;
    bit any_starving;
    best = -1;
    any_starving = 1'b0;
    for (int c = 0; c < NumClasses; c++) begin
      if (s.eligible[c] && pass_count[c] >= StarveBound) any_starving = 1'b1;
    end
    for (int c = 0; c < NumClasses; c++) begin
      if (!s.eligible[c]) continue;
      if (any_starving && pass_count[c] < StarveBound) continue;
      if (best < 0 || s.head_cycle[c] < s.head_cycle[best]) best = c;
    end
    return best;
  endfunction

  // Place no message against the encryption hold or the IDE.MAC bound
  function automatic void check_ide_flags(snap_t s, int unsigned c, int count);
    if (count != 0 && !s.ide_msg) begin
      fail($sformatf("class %0d placed while the hold or the bound refuses messages", c));
    end
    if (count != 0 && index_has_data(c) && !s.ide_data) begin
      fail($sformatf("data class %0d placed while the bound refuses data headers", c));
    end
  endfunction

  // Decode and check a flit built in the snapshot cycle
  function automatic void check_flit(snap_t s);
    flit_hdr_t hdr;
    int count[NumClasses];
    int data_headers;
    bit free_position;
    bit any_message;
    int unsigned owed_start;
    int want_header;
    int unsigned need;
    msg_t slot0_msg;

    stat_flits++;
    owed_start = owed;
    for (int c = 0; c < NumClasses; c++) count[c] = 0;
    data_headers  = 0;
    free_position = 1'b0;
    any_message   = 1'b0;

    if (!s.valid || !s.go || s.clear) fail("flit built without go or during a clear");
    if (flit_all_data != (owed >= SlotsPerFlit)) begin
      fail($sformatf("all-data flag %0d with %0d chunks owed", flit_all_data, owed));
    end

    if (flit_all_data) begin
      stat_all_data++;
      if (s.llr_free < FinishFree) fail($sformatf("all-data flit with %0d free", s.llr_free));
      for (int i = 0; i < SlotsPerFlit; i++) begin
        take_chunk(SF_DATA, flit_payload[SlotWidth*i+:SlotWidth], 1'b1);
      end
      for (int c = 0; c < NumClasses; c++) begin
        if (s.take[c] != 0) fail("credit taken for an all-data flit");
      end
      return;
    end

    // Flit header
    hdr = flit_hdr_t'(flit_payload[FlitHdrWidth-1:0]);
    if (hdr.ftype !== 1'b0 || hdr.ak !== 1'b0 || hdr.crd !== '0 || hdr.rsvd !== '0) begin
      fail($sformatf("flit header fields wrong: %h", hdr));
    end

    // Header slot
    slot0_msg = msg_t'(flit_payload[SlotWidth-1:MsgWidth]);
    if (hdr.fmt[0] == SF_MSG) begin
      any_message = 1'b1;
      if (index_has_data(class_index(slot0_msg.cls))) data_headers++;
      take_message(slot0_msg, hdr.be, hdr.sz, count);
    end else if (hdr.fmt[0] == SF_EMPTY) begin
      free_position = 1'b1;
      if (slot0_msg !== '0) fail("empty header slot not zero");
    end else begin
      fail($sformatf("header slot format %0d", hdr.fmt[0]));
    end

    // Generic slots in order
    for (int i = 1; i < SlotsPerFlit; i++) begin
      logic [SlotWidth-1:0] slot;
      slot = flit_payload[SlotWidth*i+:SlotWidth];
      if (owed > 0) begin
        take_chunk(slot_fmt_e'(hdr.fmt[i]), slot, 1'b0);
        continue;
      end
      case (hdr.fmt[i])
        SF_EMPTY: begin
          free_position = 1'b1;
          if (slot !== '0) fail("empty slot not zero");
        end
        SF_MSG: begin
          msg_t lo;
          msg_t hi;
          lo = msg_t'(slot[MsgWidth-1:0]);
          hi = msg_t'(slot[SlotWidth-1:MsgWidth]);
          if (lo.cls == MC_NONE && hi.cls == MC_NONE) fail("message slot with no message");
          if (lo.cls == MC_NONE && lo !== '0) fail("empty low half not zero");
          if (hi.cls == MC_NONE && hi !== '0) fail("empty high half not zero");
          if (lo.cls == MC_NONE || hi.cls == MC_NONE) free_position = 1'b1;
          if (lo.cls != MC_NONE) begin
            any_message = 1'b1;
            if (index_has_data(class_index(lo.cls))) data_headers++;
            take_message(lo, hdr.be, hdr.sz, count);
          end
          if (hi.cls != MC_NONE) begin
            any_message = 1'b1;
            if (index_has_data(class_index(hi.cls))) data_headers++;
            take_message(hi, hdr.be, hdr.sz, count);
          end
        end
        default: fail($sformatf("slot %0d format %0d with nothing owed", i, hdr.fmt[i]));
      endcase
    end

    // Counts and credits
    for (int c = 0; c < NumClasses; c++) begin
      if (count[c] > MaxHdrPerClass) fail($sformatf("%0d headers of class %0d", count[c], c));
      if (count[c] != s.take[c]) begin
        fail($sformatf("class %0d: %0d headers, %0d credits taken", c, count[c], s.take[c]));
      end
      if (count[c] > s.credit[c]) fail($sformatf("class %0d sent beyond its credits", c));
      if (count[c] == MaxHdrPerClass) stat_full_class_flits++;
      check_ide_flags(s, c, count[c]);
    end
    if (s.mdh && data_headers > 1) fail("several data headers with multiple data headers off");

    // Replay buffer reserve
    need = any_message ? HeaderFree + (owed + SlotsPerFlit - 1) / SlotsPerFlit : FinishFree;
    if (s.llr_free < need) begin
      fail($sformatf("flit built with %0d free entries, needs %0d", s.llr_free, need));
    end
    if (!any_message && owed_start == 0) fail("protocol flit with nothing to carry");

    // Header slot choice
    want_header = header_choice(s);
    if (want_header >= 0) begin
      if (hdr.fmt[0] != SF_MSG) begin
        fail($sformatf("class %0d eligible but header slot empty", want_header));
      end else if (class_index(slot0_msg.cls) != want_header) begin
        fail($sformatf(
             "header slot went to class %0d, oldest eligible is %0d",
             class_index(
                 slot0_msg.cls
             ),
             want_header
             ));
      end
      if (pass_count[want_header] >= StarveBound) stat_starved_headers++;
      if (s.queued[want_header] == 1 && s.owed == 0 && count[want_header] == 1) stat_idle_latency++;
    end

    // Nothing left behind while a position is free
    if (free_position) begin
      for (int c = 0; c < NumClasses; c++) begin
        int unsigned room;
        if (!s.eligible[c]) continue;
        room = s.queued[c];
        if (s.credit[c] < room) room = s.credit[c];
        if (room > MaxHdrPerClass) room = MaxHdrPerClass;
        if (!index_has_data(c)) begin
          if (count[c] != room) begin
            fail($sformatf("class %0d sent %0d of %0d with a free position", c, count[c], room));
          end
        end else if (s.mdh) begin
          if (data_headers == 0) fail("data class eligible, none sent, a position free");
        end else if (data_headers == 0) begin
          fail($sformatf("data class %0d eligible, none sent, a position free", c));
        end else begin
          room = s.group_run[c][hdr.sz][hdr.be];
          if (s.credit[c] < room) room = s.credit[c];
          if (room > MaxHdrPerClass) room = MaxHdrPerClass;
          if (count[c] != room) begin
            fail($sformatf("data class %0d sent %0d of %0d matching", c, count[c], room));
          end
        end
      end
    end

    // Starvation counts
    for (int c = 0; c < NumClasses; c++) begin
      if (count[c] > 0) pass_count[c] = 0;
      else if (s.eligible[c]) pass_count[c]++;
      if (pass_count[c] > stat_max_pass) stat_max_pass = pass_count[c];
      if (pass_count[c] > StarveBound + NumClasses - 1) begin
        fail($sformatf("class %0d passed over %0d flits", c, pass_count[c]));
      end
    end
  endfunction

  // First class in fill order that can place a message in the beat
  function automatic int beat_choice(snap_t s);
    int best;
    bit any_starving;
    best = -1;
    any_starving = 1'b0;
    for (int c = 0; c < NumClasses; c++) begin
      if (s.placeable[c] && pass_count[c] >= StarveBound) any_starving = 1'b1;
    end
    for (int c = 0; c < NumClasses; c++) begin
      if (!s.placeable[c]) continue;
      if (any_starving && pass_count[c] < StarveBound) continue;
      if (best < 0 || s.head_cycle[c] < s.head_cycle[best]) best = c;
    end
    return best;
  endfunction

  // Follow the flit that a beat belongs to, as the packer sees it
  function automatic void enter_beat(snap_t s);
    ref_last_beat = s.go_beat;
    grp_set = s.grp_set;
    grp_full = s.grp_full;
    grp_be = s.grp_be;
    flit_data_headers = s.flit_data;
  endfunction

  // Take one message of a beat, setting the flit's sz and be at its first data header
  function automatic void take_beat_message(msg_t m, ref int count[NumClasses],
                                            ref int data_headers, ref int first_class);
    int unsigned c;
    if (m.cls == MC_NONE || int'(m.cls) > NumClasses) begin
      fail($sformatf("message with class %0d", m.cls));
      return;
    end
    c = class_index(m.cls);
    if (first_class < 0) first_class = c;
    if (index_has_data(c)) begin
      data_headers++;
      flit_data_headers++;
      if (!grp_set && expect_q[c].size() != 0) begin
        grp_set  = 1'b1;
        grp_full = expect_q[c][0].full;
        grp_be   = expect_q[c][0].be_en;
      end
    end
    take_message(m, grp_be, grp_full, count);
  endfunction

  // Decode and check a beat built in the snapshot cycle
  function automatic void check_beat(snap_t s);
    int count[NumClasses];
    int data_headers;
    int first_class;
    int want;
    bit free_position;
    bit any_message;
    bit any_chunk;
    bit chunk_seen;
    int unsigned owed_start;
    int unsigned slots;
    int unsigned need;
    int unsigned true_free;

    stat_beats++;
    enter_beat(s);
    owed_start = owed;
    slots = (s.go_beat == BeatsPerFlit256 - 1) ? SlotsLastBeat : SlotsPerBeat;
    for (int c = 0; c < NumClasses; c++) begin
      count[c] = 0;
      completed[c] = 0;
    end
    data_headers = 0;
    first_class = -1;
    free_position = 1'b0;
    any_message = 1'b0;
    any_chunk = 1'b0;
    chunk_seen = 1'b0;

    if (!s.valid || !s.go || s.clear) fail("beat built without go or during a clear");
    if (flit_all_data) fail("all-data flag in a beat");
    if (owed_start >= slots) stat_chunk_beats++;

    // Slots in order
    for (int i = 0; i < SlotsPerBeat; i++) begin
      logic [SlotWidth-1:0] slot;
      slot = flit_payload[SlotWidth*i+:SlotWidth];
      if (i >= slots) begin
        if (beat_fmt[i] != SF_EMPTY || slot !== '0) fail($sformatf("slot %0d used in the last beat", i));
        continue;
      end
      if (owed > 0) begin
        take_chunk(beat_fmt[i], slot, 1'b0);
        any_chunk = 1'b1;
        chunk_seen = 1'b1;
        continue;
      end
      case (beat_fmt[i])
        SF_EMPTY: begin
          free_position = 1'b1;
          if (slot !== '0) fail("empty slot not zero");
        end
        SF_MSG: begin
          msg_t lo;
          msg_t hi;
          lo = msg_t'(slot[MsgWidth-1:0]);
          hi = msg_t'(slot[SlotWidth-1:MsgWidth]);
          if (lo.cls == MC_NONE && hi.cls == MC_NONE) fail("message slot with no message");
          if (lo.cls == MC_NONE && lo !== '0) fail("empty low half not zero");
          if (hi.cls == MC_NONE && hi !== '0) fail("empty high half not zero");
          if (lo.cls == MC_NONE || hi.cls == MC_NONE) free_position = 1'b1;
          if (chunk_seen && owed_start == 0) stat_resume++;
          if (lo.cls != MC_NONE) begin
            any_message = 1'b1;
            take_beat_message(lo, count, data_headers, first_class);
          end
          if (hi.cls != MC_NONE) begin
            any_message = 1'b1;
            take_beat_message(hi, count, data_headers, first_class);
          end
        end
        default: fail($sformatf("slot %0d format %0d with nothing owed", i, beat_fmt[i]));
      endcase
    end
    if (!any_message && !any_chunk) fail("beat built with nothing to carry");

    // Counts, credits and completions
    for (int c = 0; c < NumClasses; c++) begin
      if (count[c] > MaxHdrPerClass) fail($sformatf("%0d messages of class %0d in a beat", count[c], c));
      if (count[c] != s.take[c]) begin
        fail($sformatf("class %0d: %0d messages, %0d credits taken", c, count[c], s.take[c]));
      end
      if (count[c] > s.credit[c]) fail($sformatf("class %0d sent beyond its credits", c));
      if (count[c] == MaxHdrPerClass) stat_full_class_flits++;
      check_ide_flags(s, c, count[c]);
      if (completed[c] > 2) fail($sformatf("%0d data messages of class %0d completed in a beat", completed[c], c));
      if (completed[c] == 2) stat_two_done++;
    end
    if (s.mdh && (data_headers > 1 || (data_headers == 1 && s.flit_data != 0))) begin
      fail("several data headers in a flit with multiple data headers off");
    end

    // The flit's sz and be so far
    if (flit_sz !== (grp_set && grp_full) || flit_be !== (grp_set && grp_be)) begin
      fail($sformatf("flit sz %0d be %0d, first data header gives %0d %0d (set %0d)", flit_sz, flit_be,
                     grp_full, grp_be, grp_set));
    end

    // Replay buffer thresholds, in flits
    true_free = s.llr_free - s.pending;
    need = (data_headers > 0) ? BeatDataFree : any_message ? BeatHeaderFree : BeatFinishFree;
    if (true_free < need) fail($sformatf("beat built with %0d free flits, needs %0d", true_free, need));

    // First message of the beat
    if (owed_start < slots) begin
      want = beat_choice(s);
      if (want >= 0) begin
        if (first_class < 0) begin
          fail($sformatf("class %0d can place but the beat holds no message", want));
        end else if (first_class != want) begin
          fail($sformatf("first message of class %0d, first in fill order is %0d", first_class, want));
        end
        if (pass_count[want] >= StarveBound) stat_starved_headers++;
      end
      for (int c = 0; c < NumClasses; c++) begin
        if (s.fresh[c] && count[c] != 0 && s.owed == 0) stat_idle_beat[s.go_beat]++;
      end
    end

    // Nothing left behind while a message position is free
    if (free_position) begin
      for (int c = 0; c < NumClasses; c++) begin
        int unsigned room;
        if (!s.eligible[c]) continue;
        room = s.queued[c];
        if (s.credit[c] < room) room = s.credit[c];
        if (room > MaxHdrPerClass) room = MaxHdrPerClass;
        if (!index_has_data(c)) begin
          if (count[c] != room) begin
            fail($sformatf("class %0d sent %0d of %0d with a free position", c, count[c], room));
          end
        end else if (s.mdh) begin
          if (!s.grp_set && data_headers == 0) fail("data class eligible, none sent, a position free");
        end else if (!grp_set) begin
          fail($sformatf("data class %0d eligible, none sent, a position free", c));
        end else begin
          room = s.group_run[c][grp_full][grp_be];
          if (s.credit[c] < room) room = s.credit[c];
          if (room > MaxHdrPerClass) room = MaxHdrPerClass;
          if (count[c] != room) begin
            fail($sformatf("data class %0d sent %0d of %0d matching", c, count[c], room));
          end
        end
      end
    end

    // Starvation counts, over beats with message positions
    if (owed_start < slots) begin
      for (int c = 0; c < NumClasses; c++) begin
        if (count[c] > 0) pass_count[c] = 0;
        else if (s.eligible[c]) pass_count[c]++;
        if (pass_count[c] > stat_max_pass) stat_max_pass = pass_count[c];
        if (pass_count[c] > BeatPassBound) begin
          fail($sformatf("class %0d passed over %0d beats", c, pass_count[c]));
        end
      end
    end
  endfunction

  // Something to carry in the beat of the snapshot cycle
  function automatic bit must_build_beat(snap_t s);
    bit any;
    if (!s.valid || !s.go || s.clear) return 1'b0;
    if (s.owed > 0) return s.llr_view >= BeatFinishFree;
    any = 1'b0;
    for (int c = 0; c < NumClasses; c++) any |= s.placeable[c];
    return any;
  endfunction

  // Record the state a flit is built from
  function automatic snap_t take_snapshot();
    snap_t s;
    s.valid = rst_n;
    s.go = go;
    s.clear = ll_clear;
    s.mdh = mdh_disable;
    s.llr_free = llr_free;
    s.llr_view = llr_view;
    s.ide_msg = ide_msg_view;
    s.ide_data = ide_data_view;
    s.owed = owed;
    for (int c = 0; c < NumClasses; c++) begin
      s.credit[c] = credit[c];
      s.take[c] = credit_take[c];
      s.queued[c] = 0;
      s.head_cycle[c] = 0;
      for (int i = 0; i < expect_q[c].size(); i++) begin
        if (expect_cycle[c][i] < cycle) s.queued[c]++;
      end
      if (s.queued[c] != 0) s.head_cycle[c] = expect_cycle[c][0] * NumClasses + c;
      if (flit256) begin
        s.eligible[c] = (s.queued[c] != 0) && (credit[c] != 0) && (llr_view >= BeatHeaderFree) &&
                        (!index_has_data(c) || llr_view >= BeatDataFree);
      end else begin
        s.eligible[c] = (s.queued[c] != 0) && (credit[c] != 0) && (llr_view >= HeaderFree) &&
                        (!index_has_data(c) || llr_view >= DataFree);
      end
      s.eligible[c] = s.eligible[c] && ide_msg_view && (!index_has_data(c) || ide_data_view);
      s.fresh[c] = (s.queued[c] == 1) && (expect_cycle[c][0] + 1 == cycle);
      for (int f = 0; f < 2; f++) begin
        for (int b = 0; b < 2; b++) begin
          s.group_run[c][f][b] = 0;
          for (int i = 0; i < s.queued[c]; i++) begin
            if (expect_q[c][i].full != f || expect_q[c][i].be_en != b) break;
            s.group_run[c][f][b]++;
          end
        end
      end
    end

    // Beat position and the flit's data group as the packer sees them
    s.beat_slot = beat_slot;
    s.beat = beat_true;
    s.go_beat = go_beat;
    s.flit_id = beat_flit;
    s.pending = 1'b0;
    s.new_flit = (s.flit_id != go_flit);
    s.grp_set = !s.new_flit && grp_set;
    s.grp_full = s.grp_set && grp_full;
    s.grp_be = s.grp_set && grp_be;
    s.flit_data = s.new_flit ? 0 : flit_data_headers;
    for (int c = 0; c < NumClasses; c++) begin
      s.placeable[c] = s.eligible[c];
      if (index_has_data(c) && s.eligible[c]) begin
        if (s.mdh) s.placeable[c] = !s.grp_set;
        else if (s.grp_set) begin
          s.placeable[c] = (expect_q[c][0].full == s.grp_full) && (expect_q[c][0].be_en == s.grp_be);
        end
      end
    end
    return s;
  endfunction

  // Something to carry in the snapshot cycle
  function automatic bit must_build(snap_t s);
    bit any;
    if (!s.valid || !s.go || s.clear) return 1'b0;
    if (s.owed >= SlotsPerFlit) return s.llr_view >= FinishFree;
    any = (s.owed > 0) && (s.llr_view >= FinishFree);
    for (int c = 0; c < NumClasses; c++) any |= s.eligible[c];
    return any;
  endfunction

  // Drop the reference state on a clear
  function automatic void flush_model();
    for (int c = 0; c < NumClasses; c++) begin
      expect_q[c].delete();
      expect_cycle[c].delete();
      pass_count[c] = 0;
    end
    stream_q.delete();
    stream_sent = 0;
    owed = 0;
    grp_set = 1'b0;
    grp_full = 1'b0;
    grp_be = 1'b0;
    ref_last_beat = BeatsPerFlit256 - 1;
    flit_data_headers = 0;
    go_flit = 0;
  endfunction

  // Per-cycle reference and stimulus
  int unsigned gearbox_count;
  int unsigned clear_count;
  bit          commit_now;

  always @(posedge clk) begin
    if (!rst_n) begin
      cycle <= cycle + 1;
    end else begin
      // Accepted messages
      for (int c = 0; c < NumClasses; c++) begin
        if (tx_valid[c] && tx_ready[c]) begin
          expect_q[c].push_back(tx_msg[c]);
          expect_cycle[c].push_back(cycle);
          if (filling && c == CiMemReqRsp) fill_count++;
        end
      end

      // Flit or beat built last cycle
      commit_now = 1'b0;
      if (flit256) begin
        if (snap.valid && snap.go && !snap.clear) begin
          if (snap.new_flit && snap.go_beat > ref_last_beat) stat_hidden_boundary++;
          go_flit = snap.flit_id;
        end
        if (flit_valid) begin
          check_beat(snap);
        end else begin
          if (must_build_beat(snap)) fail("packer held a beat that had something to carry");
          if (snap.valid && snap.go && !snap.clear) begin
            enter_beat(snap);
            if (flit_sz !== (grp_set && grp_full) || flit_be !== (grp_set && grp_be)) begin
              fail($sformatf("flit sz %0d be %0d after a beat with nothing built, want %0d %0d",
                             flit_sz, flit_be, grp_set && grp_full, grp_set && grp_be));
            end
          end
        end

        // A flit's sz and be never reach past its end
        if (snap.valid && !snap.clear && snap.beat_slot && snap.beat == 0 && !snap.go &&
            (flit_sz !== 1'b0 || flit_be !== 1'b0)) begin
          fail($sformatf("flit sz %0d be %0d after beat 0 of a flit with go low", flit_sz, flit_be));
        end
        if (!flit_valid && snap.valid && snap.go && !snap.clear && snap.llr_free < BeatDataFree) begin
          stat_reserve_blocks++;
        end

        // Commit a flit with anything in it at its last beat
        if (snap.beat_slot) begin
          if (snap.beat == BeatsPerFlit256 - 1) begin
            commit_now = flit_content || flit_valid;
            flit_content = 1'b0;
          end else begin
            flit_content = flit_content || flit_valid;
          end
        end else if (flit_valid) begin
          fail("beat built outside a beat slot");
        end
      end else begin
        if (flit_valid) check_flit(snap);
        else if (must_build(snap)) fail("packer held a flit that had something to carry");
        if (!flit_valid && snap.valid && snap.go && !snap.clear && snap.llr_free < DataFree) begin
          stat_reserve_blocks++;
        end
      end
      if (owed_zero != (owed == 0)) fail($sformatf("owed_zero %0d with %0d owed", owed_zero, owed));

      // This cycle's build state, seeing last cycle's replay space less one
      snap = take_snapshot();
      snap.pending = commit_now;
      llr_view = (llr_free > 0) ? llr_free - 1 : 0;
      ide_msg_view = ide_msg_ok && !ide_hold;
      ide_data_view = ide_data_ok;
      if (ll_clear) flush_model();

      // Encryption flags, each turning now and then
      if (phase.ide_pct != 0) begin
        if ($urandom_range(99, 0) < phase.ide_pct) ide_hold <= !ide_hold;
        if ($urandom_range(99, 0) < phase.ide_pct) ide_msg_ok <= !ide_msg_ok;
        if ($urandom_range(99, 0) < phase.ide_pct) ide_data_ok <= !ide_data_ok;
        if (!ide_msg_view || !ide_data_view) stat_ide_blocks++;
      end else begin
        ide_hold <= 1'b0;
        ide_msg_ok <= 1'b1;
        ide_data_ok <= 1'b1;
      end

      // Credits, replay buffer and go
      for (int c = 0; c < NumClasses; c++) begin
        int unsigned next;
        if (credit_take[c] > credit[c]) fail($sformatf("class %0d took more credits than held", c));
        next = credit[c] - credit_take[c];
        if ($urandom_range(99, 0) < phase.credit_pct) next += $urandom_range(phase.credit_max, 1);
        if (next > 1023) next = 1023;
        credit[c] <= next;
      end
      if (flit256) begin
        int unsigned unacked;
        int unsigned ack;
        bit slot;
        bit high;
        int unsigned index;

        // Replay buffer in flits: a flit takes its entry when its last beat is out
        unacked = LlrFlits - llr_free;
        ack = 0;
        if ($urandom_range(99, 0) < phase.ack_pct) begin
          ack = $urandom_range((unacked < phase.ack_max) ? unacked : phase.ack_max, 0);
        end
        if (commit_now && llr_free < 2) fail("replay buffer overwritten");
        if (commit_now) stat_commits++;
        llr_free <= SeqCountWidth'(llr_free - commit_now + ack);

        // Beats every cycle or every other cycle, go low for whole flits or single beats
        x8_toggle = phase.x8 ? !x8_toggle : 1'b1;
        slot = x8_toggle;
        index = beat_next;
        high = 1'b0;
        if (slot) begin
          if (index == 0) begin
            flit_low = ($urandom_range(99, 0) < phase.flit_low_pct);
            true_flit++;
          end
          high = !flit_low && ($urandom_range(99, 0) < phase.go_pct);
          beat_next = (index + 1) % BeatsPerFlit256;
        end
        beat_slot <= slot;
        beat_true <= index;
        beat_flit <= true_flit;
        go <= high;
        // Between beats the index shows the next beat or stays, as a link layer may give it
        if (slot) go_beat <= BeatIndexWidth'(index);
        else if ($urandom_range(1, 0) == 1) go_beat <= BeatIndexWidth'(beat_next);
        if (phase_index == 2 && slot) stat_line_beats++;
      end else begin
        begin
          int unsigned unacked;
          int unsigned ack;
          unacked = LlrEntries - llr_free + flit_valid;
          ack = 0;
          if ($urandom_range(99, 0) < phase.ack_pct) begin
            ack = $urandom_range((unacked < phase.ack_max) ? unacked : phase.ack_max, 0);
          end
          llr_free <= SeqCountWidth'(llr_free - flit_valid + ack);
        end
        if (llr_free < 1 + flit_valid) fail("replay buffer overwritten");
        gearbox_count <= (gearbox_count == GearboxPeriod - 1) ? 0 : gearbox_count + 1;
        go <= (phase.gearbox ? (gearbox_count != GearboxPeriod - 2) : 1'b1) && ($urandom_range(
            99, 0
        ) < phase.go_pct);
      end
      mdh_disable <= phase.mdh;
      if (phase_index == 2) stat_line_cycles++;

      // Link layer clear now and then
      if (phase.clear && clear_count == 0 && $urandom_range(999, 0) < 4) clear_count = 3;
      ll_clear <= (clear_count != 0);
      if (clear_count != 0) clear_count--;

      // Producers hold valid until accepted
      for (int c = 0; c < NumClasses; c++) begin
        if (!tx_valid[c] || tx_ready[c]) begin
          if ($urandom_range(99, 0) < phase.valid_pct[c]) begin
            tx_valid[c] <= 1'b1;
            tx_msg[c]   <= random_msg(c);
          end else begin
            tx_valid[c] <= 1'b0;
          end
        end
      end
      cycle <= cycle + 1;
    end
  end

  // Stop a run that never finishes
  always @(posedge clk) begin
    if (cycle > WatchdogCycles) $fatal(1, "watchdog expired after %0d cycles", cycle);
  end

  initial begin
    rst_n = 1'b0;
    errors = 0;
    cycle = 0;
    owed = 0;
    llr_view = 0;
    ide_run = $test$plusargs("ide");
    ide_msg_view = 1'b1;
    ide_data_view = 1'b1;
    ide_hold = 1'b0;
    ide_msg_ok = 1'b1;
    ide_data_ok = 1'b1;
    stat_ide_blocks = 0;
    stream_sent = 0;
    gearbox_count = 0;
    clear_count = 0;
    phase_index = 0;
    flit256 = $test$plusargs("flit256");
    phase = flit256 ? beat_phase_setting(0) : phase_setting(0);
    grp_set = 1'b0;
    grp_full = 1'b0;
    grp_be = 1'b0;
    ref_last_beat = BeatsPerFlit256 - 1;
    flit_data_headers = 0;
    flit_content = 1'b0;
    beat_next = 0;
    x8_toggle = 1'b0;
    flit_low = 1'b0;
    true_flit = 0;
    go_flit = 0;
    beat_slot = 1'b0;
    beat_true = 0;
    beat_flit = 0;
    go_beat = '0;
    for (int b = 0; b < BeatsPerFlit256; b++) stat_idle_beat[b] = 0;
    snap = '{default: 0};
    for (int c = 0; c < NumClasses; c++) begin
      credit[c] = 0;
      pass_count[c] = 0;
      stat_msgs[c] = 0;
    end
    ll_clear = 1'b0;
    mdh_disable = 1'b0;
    tx_valid = '0;
    tx_msg = '0;
    llr_free = SeqCountWidth'(flit256 ? LlrFlits : LlrEntries);
    go = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    // Fill one queue right after reset, before any clear, when asked
    if ($test$plusargs("fill_first")) begin
      $display("fill Mem Req_Rsp with go low after reset");
      phase = flit256 ? beat_phase_setting(0) : phase_setting(0);
      for (int c = 0; c < NumClasses; c++) phase.valid_pct[c] = 0;
      phase.clear = 1'b0;
      phase.go_pct = 0;
      fill_count = 0;
      filling = 1'b1;
      phase.valid_pct[CiMemReqRsp] = 100;
      repeat (20) @(posedge clk);
      phase.valid_pct[CiMemReqRsp] = 0;
      repeat (10) @(posedge clk);
      filling = 1'b0;
      if (fill_count != 4) begin
        fail($sformatf("Mem Req_Rsp queue took %0d messages after reset, expected 4", fill_count));
      end
    end

    // Run every phase
    if (!CacheEn) $display("cache classes left out of the build");
    if (flit256) $display("256-byte flits, one beat per build");
    for (int p = 0; p < (flit256 ? BeatPhases : Phases); p++) begin
      phase = flit256 ? beat_phase_setting(p) : phase_setting(p);
      if (ide_run) phase.ide_pct = 20;
      phase_index = p;
      $display("phase %0d: %s", p, phase.name);
      repeat (PhaseCycles) @(posedge clk);
      if (flit256) begin
        $display("  beats %0d, beats of chunks only %0d, errors %0d", stat_beats, stat_chunk_beats,
                 errors);
      end else begin
        $display("  flits %0d, all-data %0d, errors %0d", stat_flits, stat_all_data, errors);
      end
      if (p == 2 && flit256) begin
        $display("  64-byte lines %0d in %0d beats and %0d cycles: %0d.%03d lines per beat, %0d.%03d per cycle",
                 stat_lines, stat_line_beats, stat_line_cycles, stat_lines / stat_line_beats,
                 (stat_lines * 1000 / stat_line_beats) % 1000, stat_lines / stat_line_cycles,
                 (stat_lines * 1000 / stat_line_cycles) % 1000);
        if (!ide_run && stat_lines * 1000 < stat_line_cycles * 684) begin
          fail("64-byte reads below 0.684 lines per cycle");
        end
      end else if (p == 2) begin
        $display("  64-byte lines %0d in %0d cycles: %0d.%03d lines per cycle", stat_lines,
                 stat_line_cycles, stat_lines / stat_line_cycles,
                 (stat_lines * 1000 / stat_line_cycles) % 1000);
        if (!ide_run && stat_lines * 1000 < stat_line_cycles * 684) begin
          fail("64-byte reads below 0.684 lines per cycle");
        end
      end
    end

    // Drain with every credit and go
    $display("drain");
    phase.name = "drain";
    for (int c = 0; c < NumClasses; c++) phase.valid_pct[c] = 0;
    phase.credit_pct = 100;
    phase.credit_max = 8;
    phase.go_pct = 100;
    phase.gearbox = 1'b0;
    phase.ack_pct = 100;
    phase.ack_max = LlrEntries;
    phase.clear = 1'b0;
    phase.x8 = 1'b0;
    phase.flit_low_pct = 0;
    phase.ide_pct = 0;
    phase_index = flit256 ? BeatPhases : Phases;
    repeat (DrainCycles) @(posedge clk);
    for (int c = 0; c < NumClasses; c++) begin
      if (expect_q[c].size() != 0)
        fail($sformatf("class %0d: %0d messages never sent", c, expect_q[c].size()));
    end
    if (owed != 0) fail($sformatf("%0d chunks never sent", owed));

    // Fill one queue with the packer stopped, which must take exactly four messages
    $display("fill Mem Req_Rsp with go low");
    phase.go_pct = 0;
    repeat (4) @(posedge clk);
    fill_count = 0;
    filling = 1'b1;
    phase.valid_pct[CiMemReqRsp] = 100;
    repeat (20) @(posedge clk);
    phase.valid_pct[CiMemReqRsp] = 0;
    repeat (10) @(posedge clk);
    filling = 1'b0;
    if (fill_count != 4) fail($sformatf("Mem Req_Rsp queue took %0d messages, expected 4", fill_count));
    phase.go_pct = 100;
    repeat (FillCycles - 34) @(posedge clk);
    if (expect_q[CiMemReqRsp].size() != 0) fail("Mem Req_Rsp queue not drained after the fill");

    if (flit256) begin
      $display("beats %0d, chunk-only beats %0d, four-message beats %0d, starved first positions %0d",
               stat_beats, stat_chunk_beats, stat_full_class_flits, stat_starved_headers);
      $display("flits committed %0d, beats with two data messages of one class completed %0d",
               stat_commits, stat_two_done);
      $display("beats taking messages again after a data header's chunks %0d", stat_resume);
      $display("beats held by the replay reserve %0d", stat_reserve_blocks);
      $display("idle messages sent in the next beat, by beat 0 to 3: %0d %0d %0d %0d",
               stat_idle_beat[0], stat_idle_beat[1], stat_idle_beat[2], stat_idle_beat[3]);
      $display("flits begun above the index of the last beat built %0d", stat_hidden_boundary);
      $display("messages per class %0d %0d %0d %0d %0d, longest run of beats passing a class %0d",
               stat_msgs[0], stat_msgs[1], stat_msgs[2], stat_msgs[3], stat_msgs[4], stat_max_pass);
      for (int b = 0; b < BeatsPerFlit256; b++) begin
        if (stat_idle_beat[b] == 0) fail($sformatf("no idle message sent in beat %0d", b));
      end
      if (stat_resume == 0) fail("no beat took messages after a data header's chunks");
      if (stat_hidden_boundary == 0) fail("no flit begun above the index of the last beat built");
    end else begin
      $display("flits %0d, all-data %0d, four-header flits %0d, starved header slots %0d",
               stat_flits, stat_all_data, stat_full_class_flits, stat_starved_headers);
      $display("flits held by the replay reserve %0d", stat_reserve_blocks);
    end
    if (!flit256) begin
      $display("messages per class %0d %0d %0d %0d %0d, longest pass %0d, idle sends %0d",
               stat_msgs[0], stat_msgs[1], stat_msgs[2], stat_msgs[3], stat_msgs[4], stat_max_pass,
               stat_idle_latency);
    end
    if (stat_full_class_flits == 0) fail("no flit carried four headers of one class");
    // Only the two memory classes are left without the cache classes, and they never pass each
    // other over long enough to starve in these phases
    if (CacheEn && stat_starved_headers == 0) fail("starvation bound never exercised");
    if (errors != 0) $fatal(1, "%0d errors", errors);
    if (ide_run) begin
      $display("cycles with messages or data headers refused by the encryption flags %0d",
               stat_ide_blocks);
      if (stat_ide_blocks == 0) fail("encryption flags never refused a message");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
