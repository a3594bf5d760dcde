// Receive lane PHY testbench

`timescale 1ns / 1ps

`define TB_ERROR(args) \
  begin \
    errors++; \
    $error args; \
  end

module tb_lphy_rx;
  import jy_pkg::*;
  import jy_fec_pkg::retry_idle_flit256;

  localparam int unsigned SpareLanes = 2;
  localparam int unsigned PhyLanes = Lanes + SpareLanes;
  localparam int unsigned HistoryDepth = 16;
  localparam int unsigned LatencyBound = 2;
  localparam longint WatchdogCycles = 400_000;

  // Training words and scrambler as the PHY description gives them
  localparam logic [15:0] LockSymbol = 16'hB38F;
  localparam logic [15:0] DeskewSymbol = 16'hC6A5;
  localparam logic [5:0] LockFill = 6'h2C;
  localparam logic [31:0] SodWord = 32'h7E3C_4DB2;
  localparam logic [31:0] IdleWord = 32'h0;
  localparam logic [22:0] Poly = 23'h210125;
  localparam logic [22:0] SeedBase = 23'h1DBFBC;
  localparam logic [22:0] SeedStep = 23'h0A1B3;
  localparam int unsigned AlignConfirm = 4;
  localparam int unsigned AlignMisses = 16;

  typedef enum int {
    P_IDLE,
    P_LOCK,
    P_DESKEW,
    P_SOD,
    P_DATA
  } pattern_e;

  typedef struct {
    logic [FlitWidth-1:0] flit;
    longint               last_word;
    int                   beat_index;
  } expect_t;

  // Lane word that the transmitter must send, and the cycle of its take
  typedef struct {
    logic [WordWidth-1:0] word;
    longint               due;
  } lane_word_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;
  int unsigned errors = 0;

  // Receiver ports
  logic [PhyLanes-1:0][LaneWidth-1:0] lane_data = '0;
  logic [PhyLanes-1:0] lane_lock = '0;
  logic align_enable = 1'b0;
  logic [Lanes-1:0][LaneIdWidth-1:0] lane_map = '1;
  logic width_x8 = 1'b0;
  logic deskew_start = 1'b0;
  logic [PhyLanes-1:0] lane_aligned;
  logic [PhyLanes-1:0][LaneIdWidth-1:0] lane_id;
  logic deskew_done;
  logic deskew_fail;
  logic sod;
  logic flit_valid;
  logic [FlitWidth-1:0] flit;
  logic flit256 = 1'b0;
  logic [BeatIndexWidth-1:0] beat;

  // Reference transmitter and lane model
  pattern_e pattern = P_IDLE;
  bit x8 = 1'b0;
  int unsigned select_of[PhyLanes];
  bit dead[PhyLanes];
  int unsigned wiring_of[PhyLanes];
  int unsigned skew[PhyLanes];
  int unsigned offset[PhyLanes];
  int unsigned marker_count = 0;
  logic [22:0] lfsr[Lanes];
  bit stream[$];
  longint data_words = 0;
  longint push_cycle[longint];
  logic [LaneWidth-1:0] history[PhyLanes][HistoryDepth];
  expect_t expected[$];
  bit checking = 1'b0;
  int unsigned max_delay = 0;
  longint flits_checked = 0;
  int unsigned sod_count = 0;
  int unsigned latency_worst = 0;

  // Lane faults for the alignment session
  int unsigned burst_left[PhyLanes];
  logic [LaneWidth-1:0] burst_mask[PhyLanes];
  bit stuck[PhyLanes];
  logic [LaneWidth-1:0] stuck_word[PhyLanes];
  bit random_errors = 1'b0;
  longint bit_errors = 0;
  int unsigned drops[PhyLanes];
  logic [PhyLanes-1:0] aligned_before = '0;

  // Loopback through the lane transmitter with 256-byte flits
  bit loopback = 1'b0;
  tx_pattern_e tx_pattern = TP_IDLE;
  tx_pattern_e tx_pattern_seen[5];
  logic tx_valid = 1'b0;
  logic [FlitWidth-1:0] tx_flit = '0;
  logic [2:0] take;
  logic [BeatIndexWidth-1:0] take_beat;
  logic [PhyLanes-1:0][LaneIdWidth-1:0] lane_select;
  logic [PhyLanes-1:0][LaneWidth-1:0] tx_lanes;
  logic [Flit256Width-1:0] filler_flit;
  logic [BeatsPerFlit256-1:0][BeatWidth-1:0] flit_beats;
  bit flit_sent = 1'b0;
  int unsigned take_count = 0;
  int unsigned data_cycles_seen = 0;
  int unsigned announced[$];
  lane_word_t lane_words[$];
  longint words_queued = 0;
  longint beats_checked = 0;
  longint filler_beats = 0;
  longint lane_words_checked = 0;

  always #1.25 clk = ~clk;

  jy_lphy_rx #(
      .SpareLanes(SpareLanes)
  ) u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .flit256_i     (flit256),
      .lane_data_i   (lane_data),
      .lane_lock_i   (lane_lock),
      .align_enable_i(align_enable),
      .lane_map_i    (lane_map),
      .width_x8_i    (width_x8),
      .deskew_start_i(deskew_start),
      .lane_aligned_o(lane_aligned),
      .lane_id_o     (lane_id),
      .deskew_done_o (deskew_done),
      .deskew_fail_o (deskew_fail),
      .sod_o         (sod),
      .flit_valid_o  (flit_valid),
      .flit_o        (flit),
      .beat_o        (beat)
  );

  jy_lphy_tx #(
      .SpareLanes(SpareLanes)
  ) u_tx (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .flit256_i    (flit256),
      .flit_valid_i (tx_valid),
      .flit_i       (tx_flit),
      .take_o       (take),
      .take_beat_o  (take_beat),
      .pattern_i    (tx_pattern),
      .width_x8_i   (width_x8),
      .lane_select_i(lane_select),
      .lane_data_o  (tx_lanes)
  );

  always_comb begin
    for (int lane = 0; lane < PhyLanes; lane++) lane_select[lane] = LaneIdWidth'(select_of[lane]);
  end

  function automatic logic [31:0] lock_word(int unsigned lane);
    logic [4:0] id = 5'(lane);
    return {LockSymbol, LockFill, ~id, id};
  endfunction

  function automatic logic [31:0] deskew_word(int unsigned seq, int unsigned lane);
    logic [4:0] id = 5'(lane);
    return {DeskewSymbol, 6'(seq), ~id, id};
  endfunction

  function automatic logic [22:0] seed(int unsigned lane);
    return SeedBase ^ 23'(lane * SeedStep);
  endfunction

  function automatic int unsigned lanes_used();
    return x8 ? LanesX8 : Lanes;
  endfunction

  // Scramble one lane word bit by bit
  function automatic logic [31:0] scramble(int unsigned lane, logic [31:0] plain);
    logic [31:0] out;
    logic key;
    for (int i = 0; i < 32; i++) begin
      key = lfsr[lane][22];
      lfsr[lane] = {lfsr[lane][21:0], 1'b0} ^ (key ? Poly : 23'h0);
      out[i] = plain[i] ^ key;
    end
    return out;
  endfunction

  // Build the next data word from the bit stream, pushing a new flit when short
  task automatic next_data_word(output logic [Lanes-1:0][LaneWidth-1:0] words);
    int unsigned width;
    logic [WordWidth-1:0] word;
    width = lanes_used() * LaneWidth;
    if (stream.size() < width) begin
      expect_t entry;
      for (int i = 0; i < FlitWidth / 16; i++) entry.flit[i*16+:16] = 16'($urandom());
      entry.last_word = data_words + longint'((stream.size() + int'(FlitWidth) - 1) / int'(width));
      entry.beat_index = -1;
      for (int i = 0; i < FlitWidth; i++) stream.push_back(entry.flit[i]);
      if (checking) expected.push_back(entry);
    end
    word = '0;
    for (int i = 0; i < width; i++) word[i] = stream.pop_front();
    for (int lane = 0; lane < Lanes; lane++) begin
      words[lane] = (lane < lanes_used()) ? scramble(lane, word[lane*32+:32]) : IdleWord;
    end
    push_cycle[data_words] = cycle;
    data_words++;
  endtask

  // Check flits, then drive the next lane words
  always @(posedge clk) begin
    logic [Lanes-1:0][LaneWidth-1:0] data;
    logic [LaneWidth-1:0] word;
    cycle++;

    if (rst_n && flit_valid) begin
      if (!checking || expected.size() == 0) begin
        `TB_ERROR(("unexpected flit in cycle %0d", cycle - 1));
      end else begin
        expect_t entry;
        longint  latency;
        entry   = expected.pop_front();
        latency = (cycle - 1) - (push_cycle[entry.last_word] + longint'(max_delay));
        if (entry.flit !== flit) begin
          `TB_ERROR(("flit %0d differs", flits_checked));
          if (flits_checked < 2)
            $display(
                "  expected %h\n  received %h\n  xor      %h", entry.flit, flit, entry.flit ^ flit
            );
        end
        if (entry.last_word >= data_words)
          `TB_ERROR(("flit %0d delivered before it was sent", flits_checked));
        if (entry.beat_index >= 0 && int'(beat) != entry.beat_index)
          `TB_ERROR(("beat %0d has index %0d, sent as %0d", flits_checked, beat, entry.beat_index));
        if (latency > longint'(LatencyBound) || latency < 0) begin
          `TB_ERROR(("flit %0d latency %0d cycles beyond the skew", flits_checked, latency));
        end
        if (int'(latency) > int'(latency_worst)) latency_worst = int'(latency);
        if (entry.beat_index >= 0) beats_checked++;
        flits_checked++;
      end
    end
    if (rst_n && sod) sod_count++;

    if (pattern == P_DATA) next_data_word(data);
    if (loopback) loopback_step();
    if (pattern == P_DESKEW) marker_count++;
    for (int phy = 0; phy < PhyLanes; phy++) begin
      bit active;
      active = select_of[phy] < lanes_used();
      unique case (pattern)
        P_LOCK:  word = lock_word(phy);
        P_DESKEW: begin
          if (!active) word = IdleWord;
          else if (marker_count % 16 == 0) word = deskew_word(marker_count / 16, select_of[phy]);
          else word = lock_word(phy);
        end
        P_SOD:   word = active ? SodWord : IdleWord;
        P_DATA:  word = active ? data[select_of[phy]] : IdleWord;
        default: word = IdleWord;
      endcase
      if (burst_left[phy] != 0) begin
        word = word ^ burst_mask[phy];
        burst_left[phy]--;
      end
      if (loopback) word = tx_lanes[phy];
      if (stuck[phy]) word = stuck_word[phy];
      if (dead[phy]) word = '0;
      for (int stage = HistoryDepth - 1; stage > 0; stage--)
      history[phy][stage] = history[phy][stage-1];
      history[phy][0] = word;
    end

    begin
      logic [PhyLanes-1:0][LaneWidth-1:0] received;
      for (int rx = 0; rx < PhyLanes; rx++) begin
        int unsigned tx;
        logic [LaneWidth-1:0] newer;
        logic [LaneWidth-1:0] older;
        tx = wiring_of[rx];
        newer = history[tx][skew[tx]];
        older = history[tx][skew[tx]+1];
        received[rx] = (offset[tx] == 0) ? newer :
            ((newer << offset[tx]) | (older >> (LaneWidth - offset[tx])));
        lane_lock[rx] <= !dead[tx];
      end

      // Flip one bit a cycle on a random lane, the highest rate of the top-level lane model
      if (random_errors) begin
        received[$urandom_range(PhyLanes-1)][$urandom_range(LaneWidth-1)] ^= 1'b1;
        bit_errors++;
      end
      lane_data <= received;
    end
  end

  // Check the transmitter's takes, offer it whole flits, and check its lane words against the
  // striping and scrambler of the specification
  task automatic loopback_step();
    for (int stage = 4; stage > 0; stage--) tx_pattern_seen[stage] = tx_pattern_seen[stage-1];
    tx_pattern_seen[0] = tx_pattern;

    // Take cadence and beat index
    if (tx_pattern == TP_DATA) begin
      bit due;
      due = !x8 || (data_cycles_seen % 2 == 0);
      if (take[2] !== due) `TB_ERROR(("take announced %b in data cycle %0d", take[2], data_cycles_seen));
      if (take[2]) begin
        if (take_beat !== BeatIndexWidth'(take_count % BeatsPerFlit256))
          `TB_ERROR(("take %0d announced as beat %0d", take_count, take_beat));
        announced.push_back(take_count % BeatsPerFlit256);
        take_count++;
      end
      data_cycles_seen++;
    end else begin
      if (take[2] !== 1'b0) `TB_ERROR(("take announced outside data"));
      take_count = 0;
      data_cycles_seen = 0;
    end

    // Lane words leave three cycles after the pattern, and a take's words two cycles after it is
    // offered
    if (tx_pattern_seen[3] == TP_SOD) begin
      for (int lane = 0; lane < Lanes; lane++) lfsr[lane] = seed(lane);
    end
    if (tx_pattern_seen[3] == TP_DATA) begin
      lane_word_t next;
      logic [Lanes-1:0][LaneWidth-1:0] scrambled;
      next = '{word: '0, due: cycle};
      if (lane_words.size() == 0) `TB_ERROR(("data word with no beat taken"))
      else next = lane_words.pop_front();
      if (next.due != cycle)
        `TB_ERROR(("lane word sent %0d cycles after the take, expected 0", cycle - next.due));
      for (int lane = 0; lane < Lanes; lane++) begin
        scrambled[lane] = (lane < lanes_used()) ? scramble(lane, next.word[lane*32+:32]) : IdleWord;
      end
      for (int phy = 0; phy < PhyLanes; phy++) begin
        logic [LaneWidth-1:0] want;
        want = (select_of[phy] < lanes_used()) ? scrambled[select_of[phy]] : IdleWord;
        if (tx_lanes[phy] !== want)
          `TB_ERROR(("data word %0d: physical lane %0d sends %h, expected %h", data_words, phy,
                     tx_lanes[phy], want));
      end
      lane_words_checked++;
      push_cycle[data_words] = cycle;
      data_words++;
    end else if (tx_pattern_seen[4] == TP_DATA) begin
      // The end of data drops at most the upper half of an x8 beat
      if (lane_words.size() > (x8 ? 1 : 0))
        `TB_ERROR(("%0d taken lane words dropped at the end of data", lane_words.size()));
      lane_words.delete();
    end

    // Offer a beat for the take one cycle ahead, a whole flit or a whole gap at a time
    tx_valid <= 1'b0;
    tx_flit  <= {17{$urandom()}};
    if (take[1]) begin
      int unsigned index;
      logic [BeatWidth-1:0] sent;
      expect_t entry;
      index = 0;
      if (announced.size() == 0) `TB_ERROR(("take without an announcement"))
      else index = announced.pop_front();
      if (index == 0) begin
        flit_sent = ($urandom_range(5) != 0);
        for (int b = 0; b < BeatsPerFlit256; b++) begin
          for (int w = 0; w < BeatWidth / 32; w++) flit_beats[b][32*w+:32] = $urandom();
        end
      end
      sent = flit_sent ? flit_beats[index] : filler_flit[BeatWidth*index+:BeatWidth];
      if (!flit_sent) filler_beats++;
      if (flit_sent) begin
        tx_valid <= 1'b1;
        tx_flit  <= FlitWidth'(sent);
      end
      if (x8) begin
        lane_words.push_back('{word: WordWidth'(sent[BeatWidth/2-1:0]), due: cycle + 2});
        lane_words.push_back('{word: WordWidth'(sent[BeatWidth-1:BeatWidth/2]), due: cycle + 3});
      end else begin
        lane_words.push_back('{word: sent, due: cycle + 2});
      end
      entry.flit = FlitWidth'(sent);
      entry.beat_index = int'(index);
      entry.last_word = words_queued + (x8 ? 1 : 0);
      words_queued += x8 ? 2 : 1;
      if (checking) expected.push_back(entry);
    end

  endtask

  // Count lost alignments while the search runs
  always @(posedge clk) begin
    if (rst_n && align_enable) begin
      for (int rx = 0; rx < PhyLanes; rx++) begin
        if (aligned_before[rx] && !lane_aligned[rx]) begin
          drops[rx]++;
        end
      end
    end
    aligned_before <= lane_aligned;
  end

  // Watchdog
  always @(posedge clk) begin
    if (cycle > WatchdogCycles) $fatal(1, "watchdog: no end after %0d cycles", WatchdogCycles);
  end

  task automatic wait_cycles(int unsigned count);
    repeat (count) @(negedge clk);
  endtask

  // Random wiring, skew, offsets and dead lanes
  task automatic set_channel(int unsigned wiring, int unsigned dead_count, int unsigned skew_max);
    int unsigned order[PhyLanes];
    for (int lane = 0; lane < PhyLanes; lane++) begin
      order[lane]  = lane;
      dead[lane]   = 1'b0;
      skew[lane]   = $urandom_range(skew_max);
      offset[lane] = $urandom_range(LaneWidth - 1);
    end
    for (int lane = PhyLanes - 1; lane > 0; lane--) begin
      int unsigned other;
      int unsigned keep;
      other = $urandom_range(lane);
      keep = order[lane];
      order[lane] = order[other];
      order[other] = keep;
    end
    for (int lane = 0; lane < int'(dead_count); lane++) dead[order[lane]] = 1'b1;
    for (int rx = 0; rx < PhyLanes; rx++) begin
      unique case (wiring)
        0: wiring_of[rx] = rx;
        1: wiring_of[rx] = PhyLanes - 1 - rx;
        default: wiring_of[rx] = order[(rx+7)%PhyLanes];
      endcase
    end
  endtask

  // Map logical lanes onto the live far lanes in ascending order
  task automatic set_map();
    int unsigned logical;
    logical = 0;
    for (int tx = 0; tx < PhyLanes; tx++) begin
      select_of[tx] = 31;
      if (!dead[tx] && logical < lanes_used()) begin
        select_of[tx] = logical;
        logical++;
      end
    end
    lane_map  = '1;
    max_delay = 0;
    for (int rx = 0; rx < PhyLanes; rx++) begin
      int unsigned tx;
      tx = wiring_of[rx];
      if (select_of[tx] < lanes_used()) begin
        int unsigned delay;
        lane_map[select_of[tx]] = LaneIdWidth'(rx);
        delay = skew[tx] + ((offset[tx] != 0) ? 1 : 0);
        if (delay > max_delay) max_delay = delay;
      end
    end
  endtask

  task automatic check_alignment();
    for (int rx = 0; rx < PhyLanes; rx++) begin
      if (dead[wiring_of[rx]] || stuck[wiring_of[rx]]) begin
        if (lane_aligned[rx]) `TB_ERROR(("dead or stuck lane %0d reports alignment", rx));
      end else if (!lane_aligned[rx] || lane_id[rx] != LaneIdWidth'(wiring_of[rx])) begin
        `TB_ERROR(
            ("lane %0d: aligned %0b id %0d, expected id %0d", rx, lane_aligned[rx], lane_id[rx],
               wiring_of[rx]));
      end
    end
  endtask

  // One training and data session
  task automatic run_session(int unsigned index, bit want_x8, int unsigned wiring,
                             int unsigned dead_count, bit expect_fail, bit reset_mid);
    int unsigned data_cycles;
    int unsigned waited;
    int unsigned sod_before;
    longint complete;
    string note;

    note = "";
    if (expect_fail) note = ", skew over the limit";
    if (reset_mid) note = ", reset in traffic";
    $display("session %0d: x%0d, wiring %0d, %0d dead lanes%s", index, want_x8 ? 8 : 16, wiring,
             dead_count, note);
    x8 = want_x8;
    width_x8 = 1'b0;
    pattern = P_LOCK;
    set_channel(wiring, dead_count, MaxSkew);
    align_enable = 1'b1;
    wait_cycles(40);
    check_alignment();
    align_enable = 1'b0;

    // Deskew
    set_map();
    if (expect_fail) begin
      int unsigned late;
      for (int lane = 0; lane < PhyLanes; lane++) skew[lane] = 0;
      do late = $urandom_range(PhyLanes - 1); while (select_of[late] >= lanes_used());
      skew[late] = 9;
    end
    width_x8 = x8;
    marker_count = $urandom_range(200);
    pattern = P_DESKEW;
    wait_cycles($urandom_range(20));
    deskew_start = 1'b1;
    wait_cycles(1);
    deskew_start = 1'b0;
    waited = 0;
    while (!deskew_done && !deskew_fail && waited < 200) begin
      wait_cycles(1);
      waited++;
    end
    if (expect_fail) begin
      if (!deskew_fail) `TB_ERROR(("deskew passed a skew of 9 cycles"));
      pattern = P_LOCK;
      wait_cycles(20);
      return;
    end
    if (!deskew_done) `TB_ERROR(("deskew did not finish (fail %0b)", deskew_fail));
    $display("  deskew done in %0d cycles, latest lane %0d cycles late", waited, max_delay);

    // Start of data and flits
    wait_cycles($urandom_range(30));
    sod_before = sod_count;
    pattern = P_SOD;
    wait_cycles(1);
    for (int lane = 0; lane < Lanes; lane++) lfsr[lane] = seed(lane);
    stream.delete();
    expected.delete();
    data_words = 0;
    checking = 1'b1;
    pattern = P_DATA;
    data_cycles = 200 + $urandom_range(400);
    if (reset_mid) begin
      wait_cycles($urandom_range(data_cycles));
      checking = 1'b0;
      rst_n = 1'b0;
      wait_cycles(3);
      rst_n = 1'b1;
      expected.delete();
      wait_cycles(1);
      if (flit_valid || sod || deskew_done || lane_aligned != '0) begin
        `TB_ERROR(("receiver not idle in the first cycle after reset"));
      end
      pattern = P_LOCK;
      wait_cycles(20);
      return;
    end
    wait_cycles(data_cycles);

    // Back to lock words, as in a retrain
    pattern = P_LOCK;
    wait_cycles(20);
    if (sod_count != sod_before + 1)
      `TB_ERROR(("expected one start of data, saw %0d", sod_count - sod_before));
    complete = 0;
    foreach (expected[i]) if (expected[i].last_word < data_words) complete++;
    if (complete != 0) `TB_ERROR(("%0d complete flits were not delivered", complete));
    checking = 1'b0;
    expected.delete();
    $display("  %0d data words, %0d flits checked so far", data_words, flits_checked);
  endtask

  // Deskew, start of data and one data run through the lane transmitter, stopped just after the
  // take of the cut beat
  task automatic loopback_data_run(int unsigned cut_beat);
    int unsigned waited;
    int unsigned sod_before;
    longint complete;
    tx_pattern = TP_DESKEW;
    wait_cycles(5 + $urandom_range(20));
    deskew_start = 1'b1;
    wait_cycles(1);
    deskew_start = 1'b0;
    waited = 0;
    while (!deskew_done && !deskew_fail && waited < 200) begin
      wait_cycles(1);
      waited++;
    end
    if (!deskew_done) `TB_ERROR(("deskew did not finish (fail %0b)", deskew_fail));
    $display("  deskew done in %0d cycles, latest lane %0d cycles late", waited, max_delay);

    wait_cycles($urandom_range(30));
    sod_before = sod_count;
    expected.delete();
    announced.delete();
    data_words = 0;
    words_queued = 0;
    checking = 1'b1;
    tx_pattern = TP_SOD;
    wait_cycles(1);
    tx_pattern = TP_DATA;
    wait_cycles(200 + $urandom_range(400));
    while (!(take[2] && take_beat == BeatIndexWidth'(cut_beat))) wait_cycles(1);
    wait_cycles(1);
    tx_pattern = TP_LOCK;
    wait_cycles(30);

    if (sod_count != sod_before + 1)
      `TB_ERROR(("expected one start of data, saw %0d", sod_count - sod_before));
    complete = 0;
    foreach (expected[i]) if (expected[i].last_word < data_words) complete++;
    if (complete != 0) `TB_ERROR(("%0d complete beats were not delivered", complete));
    checking = 1'b0;
    expected.delete();
    $display("  %0d data words, stopped after beat %0d, %0d beats checked so far", data_words,
             cut_beat, beats_checked);
  endtask

  // Lane transmitter to receiver with 256-byte flits, two data runs on one channel
  task automatic run_loopback_session(int unsigned index, bit want_x8, int unsigned wiring,
                                      int unsigned dead_count, int unsigned cut_beat);
    $display("loopback session %0d: x%0d, wiring %0d, %0d dead lanes, 256-byte flits", index,
             want_x8 ? 8 : 16, wiring, dead_count);
    x8 = want_x8;
    width_x8 = 1'b0;
    pattern = P_IDLE;
    flit256 = 1'b1;
    loopback = 1'b1;
    tx_pattern = TP_LOCK;
    set_channel(wiring, dead_count, MaxSkew);
    align_enable = 1'b1;
    wait_cycles(40);
    check_alignment();
    align_enable = 1'b0;
    set_map();
    width_x8 = x8;
    loopback_data_run(cut_beat);
    loopback_data_run($urandom_range(BeatsPerFlit256 - 1));
  endtask

  function automatic int unsigned receiver_of(int unsigned tx);
    for (int rx = 0; rx < PhyLanes; rx++) if (wiring_of[rx] == tx) return rx;
    return 0;
  endfunction

  function automatic int unsigned total_drops();
    int unsigned total;
    total = 0;
    for (int rx = 0; rx < PhyLanes; rx++) total += drops[rx];
    return total;
  endfunction

  task automatic clear_drops();
    for (int rx = 0; rx < PhyLanes; rx++) drops[rx] = 0;
  endtask

  // Corrupt a number of consecutive lock words on one far lane
  task automatic lock_burst(int unsigned tx, int unsigned count, logic [LaneWidth-1:0] mask);
    burst_mask[tx] = mask;
    burst_left[tx] = count;
    wait_cycles(count + MaxSkew + 30);
  endtask

  // Alignment under bit errors, bursts, a moved offset, and stuck and dead lanes
  task automatic run_alignment();
    int unsigned tx;
    int unsigned rx;
    int unsigned waited;
    longint started;

    $display("alignment: one bit error a cycle on a random lane");
    x8 = 1'b0;
    width_x8 = 1'b0;
    pattern = P_LOCK;
    set_channel(2, 0, MaxSkew);
    align_enable = 1'b1;
    wait_cycles(40);
    check_alignment();
    clear_drops();
    random_errors = 1'b1;
    wait_cycles(20_000);
    random_errors = 1'b0;
    wait_cycles(4);
    if (total_drops() != 0) `TB_ERROR(("%0d alignments lost to isolated bit errors", total_drops()));
    check_alignment();
    $display("  %0d bit errors, %0d alignments lost", bit_errors, total_drops());

    $display("alignment: bursts of corrupted and missing lock words");
    tx = $urandom_range(PhyLanes - 1);
    rx = receiver_of(tx);
    lock_burst(tx, AlignMisses - 1, 32'h0001_0000 << $urandom_range(15));
    if (drops[rx] != 0) `TB_ERROR(("lane %0d lost its alignment to 15 corrupted lock words", rx));
    lock_burst(tx, AlignMisses - 1, lock_word(tx));
    if (drops[rx] != 0) `TB_ERROR(("lane %0d lost its alignment to 15 idle words", rx));
    lock_burst(tx, AlignMisses, 32'h0000_0400);
    if (drops[rx] != 1) `TB_ERROR(("lane %0d lost its alignment %0d times to 16 corrupted words",
                                   rx, drops[rx]));
    check_alignment();
    lock_burst(tx, AlignMisses, lock_word(tx));
    if (drops[rx] != 2) `TB_ERROR(("lane %0d lost its alignment %0d times to 16 idle words", rx,
                                   drops[rx] - 1));
    check_alignment();
    if (total_drops() != 2) `TB_ERROR(("bursts on lane %0d cost other lanes", rx));
    $display("  lane %0d kept its alignment through 15 bad words and realigned after 16", rx);

    $display("alignment: a moved bit offset is found again after 16 misses");
    clear_drops();
    tx = $urandom_range(PhyLanes - 1);
    rx = receiver_of(tx);
    offset[tx] = (offset[tx] + 1 + $urandom_range(LaneWidth - 2)) % LaneWidth;
    wait_cycles(AlignMisses + AlignConfirm + 10);
    if (drops[rx] != 1 || total_drops() != 1)
      `TB_ERROR(("moved offset on lane %0d: %0d drops, %0d in all", rx, drops[rx], total_drops()));
    check_alignment();

    $display("alignment: lanes stuck at ones and zeros, and a dead lane, while aligned");
    clear_drops();
    tx = $urandom_range(PhyLanes - 1);
    stuck_word[tx] = '1;
    stuck[tx] = 1'b1;
    stuck_word[(tx+6)%PhyLanes] = '0;
    stuck[(tx+6)%PhyLanes] = 1'b1;
    started = cycle;
    waited = 0;
    while (lane_aligned[receiver_of(tx)] && waited < 100) begin
      wait_cycles(1);
      waited++;
    end
    if (waited < AlignMisses || waited > AlignMisses + MaxSkew + 4)
      `TB_ERROR(("stuck lane %0d lost its alignment after %0d cycles", receiver_of(tx), waited));
    $display("  stuck lane lost its alignment %0d cycles after the first stuck word was sent",
             waited);
    dead[(tx+12)%PhyLanes] = 1'b1;
    wait_cycles(3);
    if (lane_aligned[receiver_of((tx+12)%PhyLanes)]) `TB_ERROR(("dead lane still aligned"));
    wait_cycles(30);
    check_alignment();

    $display("alignment: a new search finds no stuck or dead lane");
    align_enable = 1'b0;
    wait_cycles(5);
    align_enable = 1'b1;
    wait_cycles(1);
    if (lane_aligned != '0) `TB_ERROR(("alignment kept across a new search: %h", lane_aligned));
    wait_cycles(40);
    check_alignment();
    align_enable = 1'b0;
    for (int lane = 0; lane < PhyLanes; lane++) begin
      stuck[lane] = 1'b0;
      dead[lane]  = 1'b0;
    end
  endtask

  initial begin
    int seed_value;
    if ($value$plusargs("seed=%d", seed_value)) process::self().srandom(seed_value);
    for (int lane = 0; lane < PhyLanes; lane++) begin
      select_of[lane] = 31;
      dead[lane] = 1'b0;
      wiring_of[lane] = lane;
      skew[lane] = 0;
      offset[lane] = 0;
      burst_left[lane] = 0;
      burst_mask[lane] = '0;
      stuck[lane] = 1'b0;
      stuck_word[lane] = '0;
      drops[lane] = 0;
      for (int stage = 0; stage < HistoryDepth; stage++) history[lane][stage] = '0;
    end
    for (int lane = 0; lane < Lanes; lane++) lfsr[lane] = '0;
    for (int stage = 0; stage < 5; stage++) tx_pattern_seen[stage] = TP_IDLE;
    filler_flit = retry_idle_flit256();

    wait_cycles(4);
    rst_n = 1'b1;
    wait_cycles(2);

    // Alignment only in this run
    if ($test$plusargs("alignment")) begin
      run_alignment();
      if (errors != 0) $fatal(1, "%0d errors", errors);
      $display("TEST PASSED");
      $finish;
    end

    // 256-byte flits only in this run
    if ($test$plusargs("flit256")) begin
      run_loopback_session(0, 1'b0, 1, 1, 1);
      run_loopback_session(1, 1'b1, 2, 3, 2);
      run_loopback_session(2, 1'b0, 2, 2, 0);
      run_loopback_session(3, 1'b1, 1, 0, 1);
      run_loopback_session(4, 1'b0, 0, 0, 2);
      run_loopback_session(5, 1'b1, 0, 10, 0);
      $display("%0d beats checked, %0d of them filler, %0d lane words checked", beats_checked,
               filler_beats, lane_words_checked);
      $display("worst latency %0d cycles after the latest lane word", latency_worst);
      if (beats_checked < 2000) `TB_ERROR(("too few beats checked"));
      if (filler_beats == 0) `TB_ERROR(("no filler beat sent"));
      if (errors != 0) $fatal(1, "%0d errors", errors);
      $display("TEST PASSED");
      $finish;
    end

    run_session(0, 1'b0, 0, 0, 1'b0, 1'b0);
    run_session(1, 1'b0, 1, 0, 1'b0, 1'b0);
    run_session(2, 1'b0, 2, 2, 1'b0, 1'b0);
    run_session(3, 1'b1, 1, 5, 1'b0, 1'b0);
    run_session(4, 1'b1, 0, 0, 1'b0, 1'b0);
    run_session(5, 1'b0, 2, 1, 1'b0, 1'b1);
    run_session(6, 1'b0, 2, 0, 1'b1, 1'b0);
    run_session(7, 1'b1, 2, 10, 1'b0, 1'b0);
    run_session(8, 1'b0, 2, 2, 1'b0, 1'b0);

    $display("%0d flits checked, worst latency %0d cycles after the latest lane word",
             flits_checked, latency_worst);
    if (flits_checked < 1000) `TB_ERROR(("too few flits checked"));
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
