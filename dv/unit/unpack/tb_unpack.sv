// Packer to unpacker testbench

module tb_unpack;
  import jy_pkg::*;

  localparam int unsigned PhaseCycles = 4000;
  localparam int unsigned Phases = 6;
  localparam int unsigned DrainCycles = 3000;
  localparam int unsigned WatchdogCycles = PhaseCycles * Phases + DrainCycles + 1000;
  localparam int unsigned GearboxPeriod = 33;
  localparam int unsigned QueueDepth[NumClasses] = '{32, 64, 64, 128, 128};

  // Phase settings
  typedef struct {
    string       name;
    int unsigned valid_pct[NumClasses];
    int unsigned ready_pct;
    int unsigned go_pct;
    bit          gearbox;
    int unsigned full_pct;
    int unsigned be_pct;
    bit          alternate;
    bit          clear;
  } phase_t;

  logic clk = 1'b0;
  logic rst_n;
  logic ll_clear;
  logic [NumClasses-1:0] tx_valid;
  logic [NumClasses-1:0] tx_ready;
  link_msg_t [NumClasses-1:0] tx_msg;
  logic [NumClasses-1:0][3:0] credit_ge;
  logic [NumClasses-1:0][2:0] credit_take;
  logic go;
  logic pack_valid;
  logic [PayloadWidth-1:0] pack_payload;
  logic pack_all_data;
  logic owed_zero;
  logic up_valid;
  logic [PayloadWidth-1:0] up_payload;
  logic up_all_data;
  logic [OwedWidth-1:0] up_owed;
  logic flit256;
  slot_fmt_e [SlotsPerBeat-1:0] up_fmt;
  logic up_sz;
  logic up_be;
  logic [BeatIndexWidth-1:0] go_beat;
  slot_fmt_e [SlotsPerBeat-1:0] pack_fmt;
  logic pack_sz;
  logic pack_be;
  logic [NumClasses-1:0] rx_valid;
  logic [NumClasses-1:0] rx_ready;
  link_msg_t [NumClasses-1:0] rx_msg;
  logic [NumClasses-1:0] free;
  logic overflow;

  always #1 clk = ~clk;

  jy_pack #(
      .Role   (ROLE_DEVICE),
      .CacheEn(1'b1)
  ) u_pack (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .ll_clear_i     (ll_clear),
      .mdh_disable_i  (1'b0),
      .port_en_i      (1'b1),
      .tx_valid_i     (tx_valid),
      .tx_ready_o     (tx_ready),
      .tx_msg_i       (tx_msg),
      .credit_ge_i    (credit_ge),
      .credit_take_o  (credit_take),
      .llr_free_i     (SeqCountWidth'(256)),
      .ide_hold_i     (1'b0),
      .ide_msg_ok_i   (1'b1),
      .ide_data_ok_i  (1'b1),
      .go_i           (go),
      .flit256_i      (flit256),
      .go_beat_i      (go_beat),
      .flit_valid_o   (pack_valid),
      .flit_payload_o (pack_payload),
      .flit_all_data_o(pack_all_data),
      .beat_fmt_o     (pack_fmt),
      .flit_sz_o      (pack_sz),
      .flit_be_o      (pack_be),
      .owed_zero_o    (owed_zero)
  );

  jy_unpack #(
      .Role   (ROLE_HOST),
      .CacheEn(1'b1)
  ) u_unpack (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .ll_clear_i     (ll_clear),
      .flit256_i      (flit256),
      .flit_valid_i   (up_valid),
      .flit_payload_i (up_payload),
      .flit_fmt_i     (up_fmt),
      .flit_sz_i      (up_sz),
      .flit_be_i      (up_be),
      .flit_all_data_i(up_all_data),
      .flit_owed_i    (up_owed),
      .rx_valid_o     (rx_valid),
      .rx_ready_i     (rx_ready),
      .rx_msg_o       (rx_msg),
      .free_o         (free),
      .overflow_o     (overflow)
  );

  // Reference state
  link_msg_t   expect_q               [NumClasses] [$];
  int unsigned credit                 [NumClasses];
  int unsigned owed;
  int unsigned cycle;
  int unsigned errors;
  phase_t      phase;
  int unsigned phase_index;
  bit          next_full              [NumClasses];

  // Statistics
  int unsigned stat_flits;
  int unsigned stat_all_data;
  int unsigned stat_delivered         [NumClasses];
  int unsigned stat_four_header_flits;
  int unsigned stat_two_data_flits;
  int unsigned stat_fifth_all_data;
  int unsigned stat_lines;
  int unsigned stat_line_cycles;
  int unsigned since_all_data;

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
  function automatic int unsigned chunks_of(logic full, logic be_en);
    return (full ? 4 : 2) + (be_en ? 1 : 0);
  endfunction

  // Owed count after a flit, from its flit header
  function automatic int unsigned owed_after(int unsigned start, logic [PayloadWidth-1:0] payload,
                                             logic all_data);
    flit_hdr_t hdr;
    msg_t lo;
    msg_t hi;
    int unsigned run;
    int unsigned n;
    if (all_data) return start - SlotsPerFlit;
    hdr = flit_hdr_t'(payload[FlitHdrWidth-1:0]);
    n   = chunks_of(hdr.sz, hdr.be);
    run = start;
    hi  = msg_t'(payload[SlotWidth-1:MsgWidth]);
    if (hdr.fmt[0] == SF_MSG && class_has_data(hi.cls)) run += n;
    for (int s = 1; s < SlotsPerFlit; s++) begin
      if (hdr.fmt[s] == SF_DATA || hdr.fmt[s] == SF_BE) begin
        run--;
      end else if (hdr.fmt[s] == SF_MSG) begin
        lo = msg_t'(payload[SlotWidth*s+:MsgWidth]);
        hi = msg_t'(payload[SlotWidth*s+MsgWidth+:MsgWidth]);
        if (class_has_data(lo.cls)) run += n;
        if (class_has_data(hi.cls)) run += n;
      end
    end
    return run;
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
      m.hdr.poison = ($urandom_range(99, 0) < 10);
      m.hdr.flag   = $urandom_range(1, 0);
      if (phase.alternate) begin
        m.full = next_full[c];
        next_full[c] = !next_full[c];
      end else begin
        m.full = ($urandom_range(99, 0) < phase.full_pct);
      end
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
    for (int c = 0; c < NumClasses; c++) p.valid_pct[c] = 35;
    p.ready_pct = 70;
    p.go_pct = 90;
    p.gearbox = 1'b0;
    p.full_pct = 50;
    p.be_pct = 30;
    p.alternate = 1'b0;
    p.clear = 1'b0;
    case (index)
      1: begin
        p.name = "flits packed full of one class";
        for (int c = 0; c < NumClasses; c++) p.valid_pct[c] = 0;
        p.valid_pct[CiMemReqRsp] = 100;
        p.valid_pct[CiCacheReq] = 100;
        p.ready_pct = 60;
        p.go_pct = 30;
      end
      2: begin
        p.name = "32-byte writes after 64-byte lines";
        for (int c = 0; c < NumClasses; c++) p.valid_pct[c] = 0;
        p.valid_pct[CiMemData] = 100;
        p.valid_pct[CiCacheData] = 50;
        p.alternate = 1'b1;
        p.be_pct = 20;
        p.ready_pct = 80;
        p.go_pct = 100;
      end
      3: begin
        p.name = "64-byte reads, every fifth flit all-data";
        for (int c = 0; c < NumClasses; c++) p.valid_pct[c] = 0;
        p.valid_pct[CiMemData] = 100;
        p.full_pct = 100;
        p.be_pct = 0;
        p.ready_pct = 100;
        p.gearbox = 1'b1;
        p.go_pct = 100;
      end
      4: begin
        p.name = "link layer clear in traffic";
        for (int c = 0; c < NumClasses; c++) p.valid_pct[c] = 60;
        p.clear = 1'b1;
      end
      5: begin
        p.name = "slow receiver";
        for (int c = 0; c < NumClasses; c++) p.valid_pct[c] = 80;
        p.ready_pct = 10;
      end
      default: ;
    endcase
    return p;
  endfunction

  // Compare one delivered message with the oldest sent
  function automatic void check_delivery(int unsigned c, link_msg_t got);
    link_msg_t want;
    logic [LineBytes-1:0] carried;
    logic [LineWidth-1:0] mask;
    stat_delivered[c]++;
    if (expect_q[c].size() == 0) begin
      fail($sformatf("class %0d delivered a message never sent", c));
      return;
    end
    want = expect_q[c].pop_front();
    if (got.hdr !== want.hdr) begin
      fail($sformatf("class %0d header %h, want %h", c, got.hdr, want.hdr));
    end
    if (!index_has_data(c)) begin
      if (got.data !== '0 || got.be !== '0 || got.full !== 1'b0 || got.be_en !== 1'b0) begin
        fail($sformatf("class %0d header-only message carries data fields", c));
      end
      return;
    end
    if (phase_index == 3) stat_lines++;
    carried = want.full ? '1 : want.hdr.flag ? {{32{1'b1}}, {32{1'b0}}} : {{32{1'b0}}, {32{1'b1}}};
    for (int b = 0; b < LineBytes; b++) mask[8*b+:8] = {8{carried[b]}};
    if (got.full !== want.full || got.be_en !== want.be_en) begin
      fail($sformatf("class %0d size or byte-enable flag wrong", c));
    end
    if (got.data !== (want.data & mask)) begin
      fail($sformatf("class %0d tag %0h data wrong", c, want.hdr.tag));
    end
    if (got.be !== (want.be_en ? (want.be & carried) : carried)) begin
      fail($sformatf(
           "class %0d tag %0h byte enables %h, want %h",
           c,
           want.hdr.tag,
           got.be,
           want.be_en ? (want.be & carried) : carried
           ));
    end
  endfunction

  // Per-cycle reference and stimulus
  int unsigned gearbox_count;
  int unsigned clear_count;

  always @(posedge clk) begin
    if (!rst_n) begin
      cycle <= cycle + 1;
    end else if (flit256) begin
      beat_cycle();
      cycle <= cycle + 1;
    end else begin
      // Messages accepted by the packer
      for (int c = 0; c < NumClasses; c++) begin
        if (tx_valid[c] && tx_ready[c]) expect_q[c].push_back(tx_msg[c]);
      end

      // Messages delivered by the unpacker
      for (int c = 0; c < NumClasses; c++) begin
        if (rx_valid[c] && rx_ready[c]) check_delivery(c, rx_msg[c]);
      end
      if (overflow) fail("receive queue overflow");

      // Coverage of the multi-write cases
      if (up_valid) begin
        for (int c = 0; c < NumClasses; c++) begin
          if (u_unpack.hdr_count[c] == 3'(MaxHdrPerClass)) stat_four_header_flits++;
        end
        if (u_unpack.data_count[0] == 2'd2 || u_unpack.data_count[1] == 2'd2) stat_two_data_flits++;
      end

      // Carry the packed flit one cycle, as the link layer does
      if (pack_valid && !ll_clear) begin
        stat_flits++;
        if (pack_all_data) begin
          stat_all_data++;
          if (phase_index == 3 && since_all_data == 4) stat_fifth_all_data++;
          since_all_data = 0;
        end else begin
          since_all_data++;
        end
        up_valid <= 1'b1;
        up_payload <= pack_payload;
        up_all_data <= pack_all_data;
        up_owed <= OwedWidth'(owed);
        owed = owed_after(owed, pack_payload, pack_all_data);
      end else begin
        up_valid <= 1'b0;
      end

      // Credits return as entries are freed
      for (int c = 0; c < NumClasses; c++) begin
        int unsigned next;
        if (credit_take[c] > credit[c]) fail($sformatf("class %0d took more credits than held", c));
        next = credit[c] - credit_take[c] + free[c];
        credit[c] <= next;
      end

      // Clear both ends now and then
      if (ll_clear) begin
        for (int c = 0; c < NumClasses; c++) begin
          expect_q[c].delete();
          credit[c] <= QueueDepth[c];
        end
        owed = 0;
        up_valid <= 1'b0;
      end
      if (phase.clear && clear_count == 0 && $urandom_range(999, 0) < 3) clear_count = 2;
      ll_clear <= (clear_count != 0);
      if (clear_count != 0) clear_count--;

      // Go, backpressure and producers
      gearbox_count <= (gearbox_count == GearboxPeriod - 1) ? 0 : gearbox_count + 1;
      go <= (phase.gearbox ? (gearbox_count != GearboxPeriod - 2) : 1'b1) && ($urandom_range(
          99, 0
      ) < phase.go_pct);
      if (phase_index == 3) stat_line_cycles++;
      for (int c = 0; c < NumClasses; c++) begin
        rx_ready[c] <= ($urandom_range(99, 0) < phase.ready_pct);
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

  // Generate beats of 256-byte flits by the packing rules
  localparam int unsigned BeatPhases = 8;
  localparam int unsigned BeatPhaseCycles = 2500;
  localparam int unsigned PackPhaseCycles = 2000;
  localparam int unsigned BeatDrainCycles = 2000;
  localparam int unsigned SizeKinds = 4;
  localparam int unsigned BeatWatchdogCycles = BeatPhases * (BeatPhaseCycles + PackPhaseCycles) +
                                               2 * BeatDrainCycles + 1000;

  typedef struct {
    string       name;
    int unsigned valid_pct[NumClasses];
    int unsigned ready_pct;
    int unsigned beat_pct;
    int unsigned slot_pct;
    int unsigned full_pct;
    int unsigned be_pct;
    bit          every_other;
    bit          loose_size;
    bit          clear;
  } beat_phase_t;

  // A data message whose chunks are still owed
  typedef struct {
    link_msg_t   msg;
    int unsigned class_index;
    int unsigned chunks;
    int unsigned sent;
    int unsigned beat_serial;
    int unsigned flit_serial;
    int unsigned rank_in_beat;
  } line_t;

  beat_phase_t beat_phase;
  line_t       owed_lines         [$];
  int unsigned beat_index;
  int unsigned beat_serial;
  int unsigned flit_serial;
  logic        flit_sz;
  logic        flit_be;
  bit          beat_gap;
  bit          beats_from_packer;
  bit          flit_from_packer;
  int unsigned pack_owed;

  // Beat mode statistics
  int unsigned stat_beats;
  int unsigned stat_empty_beats;
  int unsigned stat_eight_beats;
  int unsigned stat_two_full_beats;
  int unsigned stat_second_line_beats;
  int unsigned stat_beat_spans        [SizeKinds];
  int unsigned stat_flit_spans        [SizeKinds];
  int unsigned stat_pack_beats;
  int unsigned stat_pack_four_header;
  int unsigned stat_pack_two_data;

  // Beat mode phase table
  function automatic beat_phase_t beat_phase_setting(int unsigned index);
    beat_phase_t p;
    p.name = "random";
    for (int c = 0; c < NumClasses; c++) p.valid_pct[c] = 40;
    p.ready_pct = 70;
    p.beat_pct = 80;
    p.slot_pct = 60;
    p.full_pct = 50;
    p.be_pct = 30;
    p.every_other = 1'b0;
    p.loose_size = 1'b0;
    p.clear = 1'b0;
    case (index)
      1: begin
        p.name = "beats packed full of one class";
        for (int c = 0; c < NumClasses; c++) p.valid_pct[c] = 0;
        p.valid_pct[CiMemReqRsp] = 100;
        p.ready_pct = 100;
        p.beat_pct = 25;
        p.slot_pct = 100;
      end
      2: begin
        p.name = "beats packed full of two classes";
        for (int c = 0; c < NumClasses; c++) p.valid_pct[c] = 0;
        p.valid_pct[CiCacheReq] = 100;
        p.valid_pct[CiCacheRsp] = 100;
        p.ready_pct = 100;
        p.beat_pct = 25;
        p.slot_pct = 100;
      end
      3: begin
        p.name = "data of one class across beats and flits";
        for (int c = 0; c < NumClasses; c++) p.valid_pct[c] = 0;
        p.valid_pct[CiMemData] = 100;
        p.ready_pct = 100;
        p.beat_pct = 100;
        p.slot_pct = 100;
        p.full_pct = 40;
        p.be_pct = 50;
      end
      4: begin
        p.name = "data of both classes among headers";
        for (int c = 0; c < NumClasses; c++) p.valid_pct[c] = 20;
        p.valid_pct[CiCacheData] = 100;
        p.valid_pct[CiMemData] = 100;
        p.ready_pct = 90;
        p.beat_pct = 90;
        p.slot_pct = 90;
        p.full_pct = 50;
        p.be_pct = 50;
      end
      5: begin
        p.name = "link layer clear in traffic";
        for (int c = 0; c < NumClasses; c++) p.valid_pct[c] = 60;
        p.clear = 1'b1;
      end
      6: begin
        p.name = "slow receiver";
        for (int c = 0; c < NumClasses; c++) p.valid_pct[c] = 80;
        p.ready_pct = 10;
        p.slot_pct = 80;
      end
      7: begin
        p.name = "beats every other cycle, size and byte enables loose without new data";
        for (int c = 0; c < NumClasses; c++) p.valid_pct[c] = 50;
        p.every_other = 1'b1;
        p.loose_size = 1'b1;
        p.beat_pct = 100;
        p.slot_pct = 80;
      end
      default: ;
    endcase
    return p;
  endfunction

  // Start the generator empty
  function automatic void beat_setup();
    owed_lines.delete();
    beat_index = 0;
    beat_serial = 0;
    flit_serial = 0;
    flit_sz = 1'b0;
    flit_be = 1'b0;
    beat_gap = 1'b0;
    beats_from_packer = 1'b0;
    flit_from_packer = 1'b0;
    pack_owed = 0;
    go_beat = '0;
    stat_pack_beats = 0;
    stat_pack_four_header = 0;
    stat_pack_two_data = 0;
    beat_phase = beat_phase_setting(0);
    stat_beats = 0;
    stat_empty_beats = 0;
    stat_eight_beats = 0;
    stat_two_full_beats = 0;
    stat_second_line_beats = 0;
    for (int k = 0; k < SizeKinds; k++) begin
      stat_beat_spans[k] = 0;
      stat_flit_spans[k] = 0;
    end
  endfunction

  // Chunks still owed by the lines in flight
  function automatic int unsigned owed_chunks();
    int unsigned total;
    total = 0;
    foreach (owed_lines[i]) total += owed_lines[i].chunks - owed_lines[i].sent;
    return total;
  endfunction

  // Pick a class for one message position, or -1 for none
  function automatic int beat_pick_class(int unsigned taken[NumClasses]);
    int eligible[$];
    for (int c = 0; c < NumClasses; c++) begin
      if (credit[c] > 0 && taken[c] < MaxHdrPerClass &&
          $urandom_range(99, 0) < beat_phase.valid_pct[c]) begin
        eligible.push_back(c);
      end
    end
    if (eligible.size() == 0) return -1;
    return eligible[$urandom_range(eligible.size() - 1, 0)];
  endfunction

  // Draw a message of class c with the size and byte enables of the flit
  function automatic link_msg_t beat_msg(int unsigned c);
    link_msg_t m;
    m = random_msg(c);
    if (index_has_data(c)) begin
      m.full  = flit_sz;
      m.be_en = flit_be;
      m.be    = flit_be ? {$urandom, $urandom} : '0;
    end
    return m;
  endfunction

  // Build the next beat of the flit, and return the formats and slots
  function automatic void build_beat(output slot_fmt_e [SlotsPerBeat-1:0] formats,
                                     output logic [PayloadWidth-1:0] payload,
                                     output bit new_data);
    int unsigned taken[NumClasses];
    int unsigned slots;
    int unsigned new_lines;
    int unsigned messages;
    int unsigned full_classes;
    formats = {SlotsPerBeat{SF_EMPTY}};
    payload = '0;
    new_data = 1'b0;
    new_lines = 0;
    messages = 0;
    foreach (taken[c]) taken[c] = 0;

    // Set the flit's size and byte enables at its first beat
    if (beat_index == 0) begin
      flit_sz = ($urandom_range(99, 0) < beat_phase.full_pct);
      flit_be = ($urandom_range(99, 0) < beat_phase.be_pct);
    end
    slots = (beat_index == BeatsPerFlit256 - 1) ? SlotsLastBeat : SlotsPerBeat;

    for (int s = 0; s < slots; s++) begin
      line_t arrived[$];
      if (owed_lines.size() != 0) begin
        // Place the next chunk owed
        line_t line;
        int unsigned position;
        line = owed_lines[0];
        if (line.msg.be_en && line.sent == line.chunks - 1) begin
          formats[s] = SF_BE;
          payload[SlotWidth*s+:SlotWidth] = SlotWidth'(line.msg.be);
        end else begin
          formats[s] = SF_DATA;
          position = line.msg.full ? line.sent : 2 * line.msg.hdr.flag + line.sent;
          payload[SlotWidth*s+:SlotWidth] = line.msg.data[ChunkWidth*position+:ChunkWidth];
        end
        if (line.beat_serial == beat_serial && line.rank_in_beat == 1) stat_second_line_beats++;
        line.sent++;
        if (line.sent == line.chunks) begin
          int unsigned kind;
          kind = 2 * line.msg.full + line.msg.be_en;
          if (line.beat_serial != beat_serial) stat_beat_spans[kind]++;
          if (line.flit_serial != flit_serial) stat_flit_spans[kind]++;
          expect_q[line.class_index].push_back(line.msg);
          void'(owed_lines.pop_front());
        end else begin
          owed_lines[0] = line;
        end
      end else if ($urandom_range(99, 0) < beat_phase.slot_pct) begin
        // Fill a message slot, low half first
        for (int h = 0; h < MsgsPerSlot; h++) begin
          int c;
          link_msg_t m;
          c = beat_pick_class(taken);
          if (c < 0) continue;
          m = beat_msg(c);
          taken[c]++;
          messages++;
          credit[c]--;
          formats[s] = SF_MSG;
          payload[SlotWidth*s+MsgWidth*h+:MsgWidth] = m.hdr;
          if (index_has_data(c)) begin
            line_t line;
            line.msg = m;
            line.class_index = c;
            line.chunks = chunks_of(m.full, m.be_en);
            line.sent = 0;
            line.beat_serial = beat_serial;
            line.flit_serial = flit_serial;
            line.rank_in_beat = new_lines;
            new_lines++;
            new_data = 1'b1;
            arrived.push_back(line);
          end else begin
            expect_q[c].push_back(m);
          end
        end
      end
      // Owe the chunks of the slot's data headers once the slot is read
      foreach (arrived[i]) owed_lines.push_back(arrived[i]);
    end

    // Note full beats
    full_classes = 0;
    foreach (taken[c]) if (taken[c] == MaxHdrPerClass) full_classes++;
    if (messages == MsgsPerBeat) stat_eight_beats++;
    if (full_classes >= 2) stat_two_full_beats++;
    if (formats == {SlotsPerBeat{SF_EMPTY}}) stat_empty_beats++;
  endfunction

  // Per-cycle reference and stimulus of the beat mode
  task automatic beat_cycle();
    if (beats_from_packer) begin
      pack_beat_cycle();
      return;
    end

    // Messages delivered by the unpacker
    for (int c = 0; c < NumClasses; c++) begin
      if (rx_valid[c] && rx_ready[c]) check_delivery(c, rx_msg[c]);
    end
    if (overflow) fail("receive queue overflow");

    // Coverage of the multi-write cases
    if (up_valid) begin
      for (int c = 0; c < NumClasses; c++) begin
        if (u_unpack.hdr_count[c] == 3'(MaxHdrPerClass)) stat_four_header_flits++;
      end
      if (u_unpack.data_count[0] == 2'd2 || u_unpack.data_count[1] == 2'd2) stat_two_data_flits++;
    end

    // Credits return as entries are freed
    for (int c = 0; c < NumClasses; c++) credit[c] += free[c];

    // Send a beat now and then
    if (ll_clear) begin
      for (int c = 0; c < NumClasses; c++) begin
        expect_q[c].delete();
        credit[c] = QueueDepth[c];
      end
      owed_lines.delete();
      beat_index = 0;
      up_valid <= 1'b0;
    end else if (!beat_gap && $urandom_range(99, 0) < beat_phase.beat_pct) begin
      slot_fmt_e [SlotsPerBeat-1:0] formats;
      logic [PayloadWidth-1:0] payload;
      bit new_data;
      up_owed <= OwedWidth'(owed_chunks());
      build_beat(formats, payload, new_data);
      up_valid <= 1'b1;
      up_payload <= payload;
      up_fmt <= formats;
      up_all_data <= 1'b0;
      if (beat_phase.loose_size && !new_data) begin
        up_sz <= 1'($urandom_range(1, 0));
        up_be <= 1'($urandom_range(1, 0));
      end else begin
        up_sz <= flit_sz;
        up_be <= flit_be;
      end
      stat_beats++;
      beat_serial++;
      if (beat_index == BeatsPerFlit256 - 1) begin
        beat_index = 0;
        flit_serial++;
      end else begin
        beat_index++;
      end
      beat_gap = beat_phase.every_other;
    end else begin
      up_valid <= 1'b0;
      beat_gap = 1'b0;
    end

    // Clear now and then
    if (beat_phase.clear && clear_count == 0 && $urandom_range(999, 0) < 3) clear_count = 2;
    ll_clear <= (clear_count != 0);
    if (clear_count != 0) clear_count--;

    // Backpressure
    for (int c = 0; c < NumClasses; c++) rx_ready[c] <= ($urandom_range(99, 0) < beat_phase.ready_pct);
  endtask

  // Owed count after a beat, from its formats and the flit's size and byte enables
  function automatic int unsigned beat_owed_after(int unsigned start,
                                                  slot_fmt_e [SlotsPerBeat-1:0] formats,
                                                  logic [PayloadWidth-1:0] payload, logic sz,
                                                  logic be);
    int unsigned run;
    run = start;
    for (int s = 0; s < SlotsPerBeat; s++) begin
      if (formats[s] == SF_DATA || formats[s] == SF_BE) begin
        run--;
      end else if (formats[s] == SF_MSG) begin
        for (int h = 0; h < MsgsPerSlot; h++) begin
          msg_t m;
          m = msg_t'(payload[SlotWidth*s+MsgWidth*h+:MsgWidth]);
          if (class_has_data(m.cls)) run += chunks_of(sz, be);
        end
      end
    end
    return run;
  endfunction

  // Per-cycle reference and stimulus with beats from the packer
  task automatic pack_beat_cycle();
    // Messages accepted by the packer
    for (int c = 0; c < NumClasses; c++) begin
      if (tx_valid[c] && tx_ready[c]) expect_q[c].push_back(tx_msg[c]);
    end

    // Messages delivered by the unpacker
    for (int c = 0; c < NumClasses; c++) begin
      if (rx_valid[c] && rx_ready[c]) check_delivery(c, rx_msg[c]);
    end
    if (overflow) fail("receive queue overflow");

    // Coverage of the multi-write cases
    if (up_valid) begin
      for (int c = 0; c < NumClasses; c++) begin
        if (u_unpack.hdr_count[c] == 3'(MaxHdrPerClass)) stat_pack_four_header++;
      end
      if (u_unpack.data_count[0] == 2'd2 || u_unpack.data_count[1] == 2'd2) stat_pack_two_data++;
    end

    // Carry the packed beat one cycle, as the link layer does
    if (pack_valid && !ll_clear) begin
      if (pack_all_data) fail("packer marked a beat all-data");
      stat_pack_beats++;
      up_valid <= 1'b1;
      up_payload <= pack_payload;
      up_fmt <= pack_fmt;
      up_sz <= pack_sz;
      up_be <= pack_be;
      up_all_data <= 1'b0;
      up_owed <= OwedWidth'(pack_owed);
      pack_owed = beat_owed_after(pack_owed, pack_fmt, pack_payload, pack_sz, pack_be);
    end else begin
      up_valid <= 1'b0;
    end

    // Credits return as entries are freed
    for (int c = 0; c < NumClasses; c++) begin
      if (credit_take[c] > credit[c]) fail($sformatf("class %0d took more credits than held", c));
      credit[c] = credit[c] - credit_take[c] + free[c];
    end

    // Clear both ends now and then
    if (ll_clear) begin
      for (int c = 0; c < NumClasses; c++) begin
        expect_q[c].delete();
        credit[c] = QueueDepth[c];
      end
      pack_owed = 0;
      beat_index = 0;
      beat_gap = 1'b0;
      up_valid <= 1'b0;
    end
    if (beat_phase.clear && clear_count == 0 && $urandom_range(999, 0) < 3) clear_count = 2;
    ll_clear <= (clear_count != 0);
    if (clear_count != 0) clear_count--;

    // Build beats in order, a whole flit from the packer or none, with a beat left out now and then
    if (beat_gap || ll_clear) begin
      go <= 1'b0;
      beat_gap = 1'b0;
    end else begin
      if (beat_index == 0) flit_from_packer = ($urandom_range(99, 0) < beat_phase.beat_pct);
      go <= flit_from_packer && (beat_index == 0 || $urandom_range(99, 0) < 90);
      go_beat <= BeatIndexWidth'(beat_index);
      beat_index = (beat_index + 1) % BeatsPerFlit256;
      beat_gap = beat_phase.every_other;
    end

    // Backpressure and producers
    for (int c = 0; c < NumClasses; c++) begin
      rx_ready[c] <= ($urandom_range(99, 0) < beat_phase.ready_pct);
      if (!tx_valid[c] || tx_ready[c]) begin
        if ($urandom_range(99, 0) < beat_phase.valid_pct[c]) begin
          tx_valid[c] <= 1'b1;
          tx_msg[c]   <= random_msg(c);
        end else begin
          tx_valid[c] <= 1'b0;
        end
      end
    end
  endtask

  // Drain with the receiver always ready and the owed chunks sent, and check that all arrived
  task automatic drain_beats();
    $display("drain");
    for (int c = 0; c < NumClasses; c++) beat_phase.valid_pct[c] = 0;
    beat_phase.ready_pct = 100;
    beat_phase.beat_pct = 100;
    beat_phase.every_other = 1'b0;
    beat_phase.clear = 1'b0;
    repeat (BeatDrainCycles) @(posedge clk);
    if (owed_lines.size() != 0) fail($sformatf("%0d lines still owe chunks", owed_lines.size()));
    if (pack_owed != 0) fail($sformatf("the packer still owes %0d chunks", pack_owed));
    for (int c = 0; c < NumClasses; c++) begin
      if (expect_q[c].size() != 0) begin
        fail($sformatf("class %0d: %0d messages never delivered", c, expect_q[c].size()));
      end
      if (credit[c] != QueueDepth[c]) begin
        fail($sformatf("class %0d: %0d of %0d credits back", c, credit[c], QueueDepth[c]));
      end
    end
    $display("delivered per class %0d %0d %0d %0d %0d", stat_delivered[0], stat_delivered[1],
             stat_delivered[2], stat_delivered[3], stat_delivered[4]);
  endtask

  // Run the beat mode phases from the generator, then from the packer
  task automatic run_beats();
    phase_index = Phases;
    $display("256-byte flits, beats from the testbench's generator");
    for (int p = 0; p < BeatPhases; p++) begin
      beat_phase = beat_phase_setting(p);
      $display("beat phase %0d: %s", p, beat_phase.name);
      repeat (BeatPhaseCycles) @(posedge clk);
      $display("  beats %0d, flits %0d, errors %0d", stat_beats, flit_serial, errors);
    end
    drain_beats();
    $display("beats %0d, empty %0d, with eight messages %0d, with two classes at four %0d",
             stat_beats, stat_empty_beats, stat_eight_beats, stat_two_full_beats);
    $display("beats with four headers of a class %0d, with two data messages of a class %0d",
             stat_four_header_flits, stat_two_data_flits);
    $display("beats that pass chunks to their second new line %0d", stat_second_line_beats);
    for (int k = 0; k < SizeKinds; k++) begin
      $display("%0d-byte lines %s byte enables: %0d across beats, %0d across flits",
               (k >= 2) ? 64 : 32, k[0] ? "with" : "without", stat_beat_spans[k],
               stat_flit_spans[k]);
      if (stat_flit_spans[k] == 0) fail("no line of this kind spanned two flits");
      if (stat_beat_spans[k] == 0) fail("no line of this kind spanned two beats");
    end
    if (stat_four_header_flits == 0) fail("no beat carried four headers of one class");
    if (stat_two_data_flits == 0) fail("no beat finished two data messages of one class");
    if (stat_two_full_beats == 0) fail("no beat carried four messages of each of two classes");
    if (stat_second_line_beats == 0) fail("no beat passed chunks to its second new line");

    // Switch to the packer's beats on the drained link
    $display("256-byte flits, beats from the packer");
    beats_from_packer = 1'b1;
    beat_index = 0;
    for (int p = 0; p < BeatPhases; p++) begin
      beat_phase = beat_phase_setting(p);
      phase.full_pct = beat_phase.full_pct;
      phase.be_pct = beat_phase.be_pct;
      phase.alternate = 1'b0;
      $display("packer phase %0d: %s", p, beat_phase.name);
      repeat (PackPhaseCycles) @(posedge clk);
      $display("  beats %0d, errors %0d", stat_pack_beats, errors);
    end
    drain_beats();
    $display("packer beats %0d, with four headers of a class %0d, with two data messages of a class %0d",
             stat_pack_beats, stat_pack_four_header, stat_pack_two_data);
    if (stat_pack_four_header == 0) fail("no packed beat carried four headers of one class");
    if (stat_pack_two_data == 0) fail("no packed beat finished two data messages of one class");
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
  endtask

  // Stop a run that never finishes
  always @(posedge clk) begin
    if (cycle > (flit256 ? BeatWatchdogCycles : WatchdogCycles)) begin
      $fatal(1, "watchdog expired after %0d cycles", cycle);
    end
  end

  initial begin
    rst_n = 1'b0;
    errors = 0;
    cycle = 0;
    owed = 0;
    gearbox_count = 0;
    clear_count = 0;
    since_all_data = 0;
    phase_index = 0;
    phase = phase_setting(0);
    for (int c = 0; c < NumClasses; c++) begin
      credit[c] = QueueDepth[c];
      stat_delivered[c] = 0;
      next_full[c] = 1'b1;
    end
    ll_clear = 1'b0;
    tx_valid = '0;
    tx_msg = '0;
    rx_ready = '0;
    go = 1'b0;
    up_valid = 1'b0;
    up_payload = '0;
    up_all_data = 1'b0;
    up_owed = '0;
    flit256 = $test$plusargs("flit256");
    up_fmt = {SlotsPerBeat{SF_EMPTY}};
    up_sz = 1'b0;
    up_be = 1'b0;
    beat_setup();
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    // Run the beat mode on its own
    if (flit256) begin
      run_beats();
      $finish;
    end

    // Run every phase
    for (int p = 0; p < Phases; p++) begin
      phase = phase_setting(p);
      phase_index = p;
      $display("phase %0d: %s", p, phase.name);
      repeat (PhaseCycles) @(posedge clk);
      $display("  flits %0d, all-data %0d, errors %0d", stat_flits, stat_all_data, errors);
      if (p == 3) begin
        $display("  64-byte lines delivered %0d in %0d cycles: 0.%03d lines per cycle", stat_lines,
                 stat_line_cycles, stat_lines * 1000 / stat_line_cycles);
        $display("  all-data flits after four protocol flits: %0d", stat_fifth_all_data);
        if (stat_lines * 1000 < stat_line_cycles * 684) begin
          fail("64-byte reads below 0.684 lines per cycle");
        end
      end
    end

    // Drain with the receiver always ready
    $display("drain");
    for (int c = 0; c < NumClasses; c++) phase.valid_pct[c] = 0;
    phase.ready_pct = 100;
    phase.go_pct = 100;
    phase.gearbox = 1'b0;
    phase.clear = 1'b0;
    phase_index = Phases;
    repeat (DrainCycles) @(posedge clk);
    for (int c = 0; c < NumClasses; c++) begin
      if (expect_q[c].size() != 0) begin
        fail($sformatf("class %0d: %0d messages never delivered", c, expect_q[c].size()));
      end
      if (credit[c] != QueueDepth[c]) begin
        fail($sformatf("class %0d: %0d of %0d credits back", c, credit[c], QueueDepth[c]));
      end
    end

    $display("delivered per class %0d %0d %0d %0d %0d", stat_delivered[0], stat_delivered[1],
             stat_delivered[2], stat_delivered[3], stat_delivered[4]);
    $display("flits with four headers of a class %0d, with two data messages of a class %0d",
             stat_four_header_flits, stat_two_data_flits);
    if (stat_four_header_flits == 0) fail("no flit carried four headers of one class");
    if (stat_two_data_flits == 0) fail("no flit finished two data messages of one class");
    if (stat_fifth_all_data == 0) fail("no all-data flit after four protocol flits");
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
