// Link encryption transmit control testbench

`timescale 1ns / 1ps

`define TB_ERROR(args) \
  begin \
    errors++; \
    if (errors <= MaxErrorsShown) $error args; \
  end

module tb_ide_tx;
  import jy_pkg::*;
  import jy_crypto_pkg::*;
  import jy_ide_pkg::*;

  // Figures of the specification, typed in here rather than taken from the design's package
  localparam int unsigned BoundB = 8;
  localparam int unsigned LeastEpochLen = 8;
  localparam int unsigned Gap528 = 32;
  localparam int unsigned Gap256 = 8;
  localparam int unsigned Slots528 = 4;
  localparam int unsigned Slots256 = 14;
  localparam int unsigned Longest528 = 257;
  localparam int unsigned Longest256 = 255;
  localparam int unsigned BitsPerFlit528 = 512;
  localparam int unsigned BitsPerFlit256 = 1920;
  localparam int unsigned EsBit528 = 36;
  localparam int unsigned EsBit256 = 256 + 4;
  localparam int unsigned TagLimit528 = 7;
  localparam int unsigned LanePeriod = 33;
  localparam block_t ExampleBlock = 128'ha500_0000_0000_0000_0000_0000_0000_0009;
  localparam int unsigned MaxErrorsShown = 30;
  localparam longint WatchdogCycles = 4_000_000;

  // The packer sees the bound flags two cycles after the unit shows them, so up to two 528-bit
  // flits or one 256-byte flit go between the count and the flit it governs
  localparam int unsigned PackerLag = 2;
  localparam int unsigned LagFlits528 = 2;
  localparam int unsigned LagFlits256 = 1;

`ifdef TB_HOST
  localparam role_e Role = ROLE_HOST;
  localparam logic Dir = 1'b1;
`else
  localparam role_e Role = ROLE_DEVICE;
  localparam logic Dir = 1'b0;
`endif

  typedef logic [2*BlockWidth-1:0] key_t;
  typedef block_t [GroupsPerFlit256-1:0][GroupBlocks-1:0] stream_t;

  typedef enum int {
    M_IDLE,
    M_DRAIN,
    M_CLOSED,
    M_SEND,
    M_GAP
  } model_state_e;

  typedef enum int {
    U_NONE,
    U_PACKER,
    U_REPLAY,
    U_START,
    U_IDLE,
    U_RETRY_IDLE
  } unit_e;

  import "DPI-C" function void jy_crypto_aes(
    input  bit [2*BlockWidth-1:0] key,
    input  bit [  BlockWidth-1:0] in,
    output bit [  BlockWidth-1:0] out
  );
  import "DPI-C" function void jy_crypto_round_keys(
    input  bit [        2*BlockWidth-1:0] key,
    output bit [RoundKeys*BlockWidth-1:0] round_keys
  );
  import "DPI-C" function void jy_crypto_gf128_mul(
    input  bit [BlockWidth-1:0] x,
    input  bit [BlockWidth-1:0] y,
    output bit [BlockWidth-1:0] product
  );
  import "DPI-C" function void jy_crypto_ghash_clear();
  import "DPI-C" function void jy_crypto_ghash_block(
    input bit [BlockWidth-1:0] h,
    input bit [BlockWidth-1:0] block
  );
  import "DPI-C" function void jy_crypto_ghash_value(output bit [BlockWidth-1:0] hash);

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;
  int unsigned errors = 0;

  // Unit ports
  logic clear = 1'b0;
  logic flit256 = 1'b0;
  logic phy_up = 1'b1;
  logic ll_active = 1'b0;
  logic retry_busy = 1'b0;
  logic owed_zero = 1'b1;
  logic start_req = 1'b0;
  logic start_slot = 1'b0;
  logic required = 1'b0;
  logic [EpochLenWidth-1:0] epoch_len = 8'h20;
  logic [IdleCloseWidth-1:0] idle_close = 10'h040;
  logic start_refused;
  logic active;
  logic key_slot;
  logic starting;
  logic [KeySlots-1:0] key_busy;
  logic key_use;
  logic key_use_slot;
  logic key_select;
  logic [KeySlots-1:0] key_fresh;
  round_keys_t round_keys;
  h_powers_t h_powers;
  logic pack_hold;
  logic pack_msg_ok;
  logic pack_data_ok;
  logic returns_ok;
  logic ks_ready;
  stream_t ks;
  logic [SlotsPerFlit-1:0][CrcWidth-1:0] ks_crc;
  logic epoch_start;
  logic mac_req;
  mac_t mac;
  logic start_flit_req;
  logic start_flit_slot;
  logic idle_flit_req;
  logic sent_valid = 1'b0;
  logic [BeatIndexWidth-1:0] sent_beat = '0;
  logic sent_last = 1'b0;
  logic sent_protected = 1'b0;
  logic sent_protocol = 1'b0;
  logic [PayloadWidth-1:0] sent_data = '0;
  logic sent_mac = 1'b0;
  logic sent_start = 1'b0;
  logic sent_idle = 1'b0;

  always #1.25 clk = ~clk;

  jy_ide_tx #(
    .Role(Role)
  ) u_dut (
    .clk_i            (clk),
    .rst_ni           (rst_n),
    .clear_i          (clear),
    .flit256_i        (flit256),
    .phy_up_i         (phy_up),
    .ll_active_i      (ll_active),
    .retry_busy_i     (retry_busy),
    .owed_zero_i      (owed_zero),
    .start_req_i      (start_req),
    .start_slot_i     (start_slot),
    .required_i       (required),
    .epoch_len_i      (epoch_len),
    .idle_close_i     (idle_close),
    .start_refused_o  (start_refused),
    .active_o         (active),
    .key_slot_o       (key_slot),
    .starting_o       (starting),
    .key_busy_o       (key_busy),
    .key_use_o        (key_use),
    .key_use_slot_o   (key_use_slot),
    .key_select_o     (key_select),
    .key_fresh_i      (key_fresh),
    .round_keys_i     (round_keys),
    .h_powers_i       (h_powers),
    .pack_hold_o      (pack_hold),
    .pack_msg_ok_o    (pack_msg_ok),
    .pack_data_ok_o   (pack_data_ok),
    .returns_ok_o     (returns_ok),
    .ks_ready_o       (ks_ready),
    .ks_o             (ks),
    .ks_crc_o         (ks_crc),
    .epoch_start_o    (epoch_start),
    .mac_req_o        (mac_req),
    .mac_o            (mac),
    .start_flit_req_o (start_flit_req),
    .start_flit_slot_o(start_flit_slot),
    .idle_flit_req_o  (idle_flit_req),
    .sent_valid_i     (sent_valid),
    .sent_beat_i      (sent_beat),
    .sent_last_i      (sent_last),
    .sent_protected_i (sent_protected),
    .sent_protocol_i  (sent_protocol),
    .sent_data_i      (sent_data),
    .sent_mac_i       (sent_mac),
    .sent_start_i     (sent_start),
    .sent_idle_i      (sent_idle)
  );

  // ---------------------------------------------------------------------------------------------
  // Reference functions, written from the specification

  // Counter block: A5, direction, kind, five zero bytes, 64-bit index most significant byte first
  function automatic block_t tb_counter_block(logic dir, logic kind, logic [63:0] index);
    return {8'ha5, 7'd0, dir, 7'd0, kind, 40'd0, index};
  endfunction

  // Byte j of a slot is flit bits 8j+7:8j and byte j of the block is its bits 127-8j:120-8j
  function automatic block_t tb_swap(block_t value);
    block_t result;
    for (int j = 0; j < 16; j++) result[127-8*j-:8] = value[8*j+:8];
    return result;
  endfunction

  // CRC-16 0x8BB7, initial value all ones, bit 511 first, no reflection and no final XOR
  function automatic logic [15:0] tb_crc(logic [511:0] payload);
    logic [15:0] crc = 16'hffff;
    for (int i = 511; i >= 0; i--) begin
      logic feedback = crc[15] ^ payload[i];
      crc = {crc[14:0], 1'b0};
      if (feedback) crc = crc ^ 16'h8bb7;
    end
    return crc;
  endfunction

  logic [15:0] zero_crc;

  function automatic block_t tb_length_block(logic mode256, int unsigned flits);
    longint unsigned bits = longint'(flits) * (mode256 ? BitsPerFlit256 : BitsPerFlit528);
    return {64'd0, bits};
  endfunction

  function automatic block_t random_block();
    block_t block;
    for (int w = 0; w < 4; w++) block[32*w+:32] = $urandom();
    return block;
  endfunction

  function automatic key_t random_key();
    return {random_block(), random_block()};
  endfunction

  function automatic int unsigned draw(int unsigned low, int unsigned high);
    return $urandom_range(high, low);
  endfunction

  function automatic bit chance(int unsigned percent);
    return $urandom_range(99, 0) < percent;
  endfunction

  // Keystream of protected flit f under a key, as slot masks
  function automatic stream_t expected_stream(key_t key, logic mode256, longint unsigned flit);
    stream_t result = '0;
    int unsigned slots = mode256 ? Slots256 : Slots528;
    for (int p = 0; p < int'(slots); p++) begin
      block_t out;
      jy_crypto_aes(key, tb_counter_block(Dir, 1'b0, 64'(slots * flit + longint'(p))), out);
      result[p/4][p%4] = tb_swap(out);
    end
    return result;
  endfunction

  function automatic mac_t expected_mask(key_t key, longint unsigned epoch);
    block_t out;
    jy_crypto_aes(key, tb_counter_block(Dir, 1'b1, 64'(epoch)), out);
    return out[127-:96];
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Key unit: two transmit slots, loaded by firmware whenever they are stale and not busy

  key_t slot_key[KeySlots];
  round_keys_t slot_round_keys[KeySlots];
  h_powers_t slot_powers[KeySlots];
  bit slot_fresh[KeySlots];
  int slot_prep[KeySlots];
  bit slot_used[KeySlots];
  bit auto_keys = 1'b0;
  int unsigned keys_loaded = 0;
  int unsigned keys_rewritten = 0;

  always_comb begin
    round_keys = slot_round_keys[key_select];
    h_powers   = slot_powers[key_select];
    key_fresh  = {slot_fresh[1], slot_fresh[0]};
  end

  function automatic void load_slot(int s, key_t key);
    logic [RoundKeys*BlockWidth-1:0] expanded;
    block_t h;
    slot_key[s] = key;
    jy_crypto_round_keys(key, expanded);
    slot_round_keys[s] = expanded;
    jy_crypto_aes(key, '0, h);
    slot_powers[s][0] = h;
    for (int k = 1; k < int'(HPowers); k++) begin
      block_t power;
      jy_crypto_gf128_mul(slot_powers[s][k-1], h, power);
      slot_powers[s][k] = power;
    end
  endfunction

  function automatic void clear_slots();
    for (int s = 0; s < int'(KeySlots); s++) begin
      slot_key[s] = '0;
      slot_round_keys[s] = '0;
      slot_powers[s] = '0;
      slot_fresh[s] = 1'b0;
      slot_prep[s] = 0;
      slot_used[s] = 1'b0;
    end
  endfunction

  // One firmware access a cycle: a start request, or all eight words of a key
  bit   start_post = 1'b0;
  logic start_post_slot = 1'b0;

  function automatic bit firmware_step();
    for (int s = 0; s < int'(KeySlots); s++) begin
      if (slot_used[s]) begin
        slot_fresh[s] = 1'b0;
        slot_used[s]  = 1'b0;
      end
    end
    for (int s = 0; s < int'(KeySlots); s++) begin
      if (slot_prep[s] > 0) begin
        slot_prep[s]--;
        if (slot_prep[s] == 0) slot_fresh[s] = 1'b1;
      end
    end
    if (start_post) begin
      start_req  = 1'b1;
      start_slot = start_post_slot;
      start_post = 1'b0;
      return 1'b1;
    end
    if (!auto_keys || !ll_active) return 1'b0;
    for (int s = 0; s < int'(KeySlots); s++) begin
      bit rewrite = slot_fresh[s] && chance(1);
      if (!key_busy[s] && slot_prep[s] == 0 && (!slot_fresh[s] || rewrite) && chance(10)) begin
        load_slot(s, random_key());
        slot_fresh[s] = 1'b0;
        slot_prep[s]  = draw(2, 60);
        keys_loaded++;
        keys_rewritten += rewrite;
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Link layer: traffic settings of the current phase

  int unsigned load_percent = 50;
  int unsigned data_percent = 30;
  int unsigned returns_percent = 20;
  int unsigned retry_idle_percent = 10;
  int unsigned replay_permille = 5;
  int unsigned phy_down_permille = 1;
  int unsigned stall_permille = 10;
  int unsigned mac_delay_max = 6;
  int unsigned control_delay_max = 3;
  bit full_rate = 1'b0;
  bit traffic_on = 1'b1;

  // Bound flags as the packer sees them, newest first
  bit msg_ok_seen[PackerLag+1] = '{default: 1'b1};
  bit data_ok_seen[PackerLag+1] = '{default: 1'b1};
  bit msg_ok_late = 1'b1;
  bit data_ok_late = 1'b1;

  // Requests from the test sequence, taken by the driver at its next step
  int clear_post = 0;
  int reset_post = 0;
  bit toggle_mode_at_clear = 1'b0;

  // Link layer state
  int owed = 0;
  int replay_left = 0;
  int retry_tail = 0;
  int phy_left = 0;
  int stall_left = 0;
  int mac_wait = -1;
  int control_wait = -1;
  unit_e unit = U_NONE;
  int unit_beat = 0;
  bit flit_messages = 1'b0;
  bit flit_data_header = 1'b0;
  bit flit_owed = 1'b0;
  longint unsigned stream_flit = 0;
  key_t stream_key = '0;

  // Figures kept by the driver
  longint flits_sent = 0;
  longint protected_sent = 0;
  longint alldata_sent = 0;
  longint returns_only_sent = 0;
  longint returns_required = 0;
  longint retry_idles_from_packer = 0;
  longint beats_checked = 0;
  longint ks_waits = 0;
  longint tag_waits = 0;
  longint stale_waits = 0;
  longint crc_checked = 0;
  longint full_rate_cycles = 0;
  longint full_rate_flits = 0;
  longint full_rate_macs = 0;

  // Reference keystream of the head flit, kept until the head moves
  stream_t cached_stream;
  longint unsigned cached_flit = '1;
  key_t cached_key = '0;
  logic cached_mode = 1'b0;

  function automatic stream_t head_stream();
    if (cached_flit != stream_flit || cached_key != stream_key || cached_mode != flit256) begin
      cached_stream = expected_stream(stream_key, flit256, stream_flit);
      cached_flit = stream_flit;
      cached_key = stream_key;
      cached_mode = flit256;
    end
    return cached_stream;
  endfunction

  // Check the keystream the link layer is about to use against the reference
  function automatic void check_stream_group(int beat, bit whole_flit);
    stream_t want = head_stream();
    int last_group = whole_flit ? (flit256 ? 3 : 0) : beat;
    for (int k = beat; k <= last_group; k++) begin
      int blocks = (flit256 && k == 3) ? 2 : 4;
      for (int b = 0; b < blocks; b++) begin
        if (ks[k][b] !== want[k][b]) begin
          `TB_ERROR(
            ("cycle %0d: keystream of protected flit %0d group %0d block %0d is %h, expected %h", cycle, stream_flit, k, b, ks[k][b], want[k][b]))
        end
      end
    end
    beats_checked++;

    // CRC terms of the encrypted slots, slot 0 without the clear flit header
    if (!flit256 && whole_flit) begin
      for (int i = 0; i < 4; i++) begin
        logic [511:0] placed = '0;
        placed[128*i+:128] = want[0][i];
        if (i == 0) placed[63:0] = '0;
        if (ks_crc[i] !== (tb_crc(placed) ^ zero_crc)) begin
          `TB_ERROR(
            ("cycle %0d: CRC term of slot %0d is %h, expected %h", cycle, i, ks_crc[i], tb_crc(
              placed) ^ zero_crc))
        end
      end
      crc_checked++;
    end
  endfunction

  // A slot of a message or chunk, never zero; an empty slot is zero and sent in clear
  function automatic block_t message_slot();
    block_t value = random_block();
    value[0] = 1'b1;
    return value;
  endfunction

  // Build a 528-bit flit: protocol or all-data, plaintext then as sent
  function automatic void build_flit_528(bit protocol, bit protect, int filled);
    logic [511:0] plain = '0;
    logic [511:0] wire_flit;
    bit nonempty[4];
    if (protocol) begin
      plain[63:0] = random_block() & 128'hffff_ffe0_0000_fffe;
      plain[EsBit528] = protect && epoch_start;
      nonempty[0] = (filled > 0) && chance(60);
      if (nonempty[0]) plain[127:64] = message_slot();
      for (int i = 1; i < 4; i++) begin
        nonempty[i] = (i <= filled) || ((filled > 0) && chance(40));
        if (nonempty[i]) plain[128*i+:128] = message_slot();
      end
    end else begin
      for (int i = 0; i < 4; i++) begin
        nonempty[i] = 1'b1;
        plain[128*i+:128] = message_slot();
      end
    end
    wire_flit = plain;
    if (protect) begin
      check_stream_group(0, 1'b1);
      for (int i = 0; i < 4; i++) begin
        if (nonempty[i]) begin
          if (i == 0 && protocol) begin
            wire_flit[127:64] = plain[127:64] ^ ks[0][0][127:64];
          end else begin
            wire_flit[128*i+:128] = plain[128*i+:128] ^ ks[0][i];
          end
        end
      end
      // The flit CRC from the plaintext and the terms (slots of a protocol flit only)
      if (protocol) begin
        logic [15:0] from_terms = tb_crc(plain);
        for (int i = 0; i < 4; i++) if (nonempty[i]) from_terms ^= ks_crc[i];
        if (from_terms !== tb_crc(wire_flit)) begin
          `TB_ERROR(
            ("cycle %0d: CRC from the plaintext and the terms is %h, the flit's is %h", cycle, from_terms, tb_crc(
              wire_flit)))
        end
      end
    end
    sent_valid = 1'b1;
    sent_beat = '0;
    sent_last = 1'b1;
    sent_protected = protect;
    sent_protocol = protocol;
    sent_data = wire_flit;
    flits_sent++;
    if (protect) begin
      protected_sent++;
      stream_flit++;
    end
    if (!protocol) alldata_sent++;
  endfunction

  // New messages may be placed in this flit slot
  function automatic bit can_place();
    return traffic_on && chance(load_percent) && !pack_hold && msg_ok_late;
  endfunction

  // Would place a message, but the bound holds it while the tag is not formed yet, or the
  // late flags still hold it after the IDE.MAC went
  function automatic void note_tag_wait();
    if (traffic_on && full_rate && !pack_hold && !msg_ok_late && !mac_req && owed == 0) begin
      if (tb_ide_tx.m_pending) tag_waits++;
      else stale_waits++;
    end
  endfunction

  function automatic bit control_ready();
    if (control_wait < 0) control_wait = draw(0, control_delay_max);
    if (control_wait > 0) begin
      control_wait--;
      return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic bit mac_ready();
    if (!mac_req || owed != 0) return 1'b0;
    if (mac_wait < 0) mac_wait = full_rate ? 0 : draw(0, mac_delay_max);
    if (mac_wait > 0) begin
      mac_wait--;
      return 1'b0;
    end
    return 1'b1;
  endfunction

  // One flit slot of the 528-bit mode
  function automatic void drive_528();
    bit slot_free;
    bit place;
    owed_zero = (owed == 0);
    slot_free = phy_up && ll_active && (stall_left == 0) &&
        !(full_rate && (cycle % LanePeriod == LanePeriod - 1));
    if (!slot_free) return;
    if (replay_left > 0) begin
      replay_left--;
      return;
    end
    place = can_place();
    note_tag_wait();
    if (owed > 0 || place) begin
      if (active && !ks_ready) begin
        ks_waits++;
        return;
      end
      if (owed >= 4) begin
        owed -= 4;
        build_flit_528(1'b0, active, 4);
      end else begin
        int filled = owed;
        owed = 0;
        if (place) begin
          filled = 3;
          if (data_ok_late && chance(data_percent)) owed = draw(1, 10);
        end
        build_flit_528(1'b1, active, filled);
      end
      return;
    end
    if (mac_ready()) begin
      sent_mac = 1'b1;
      mac_wait = -1;
      if (full_rate) full_rate_macs++;
      return;
    end
    if ((start_flit_req || idle_flit_req) && owed == 0 && control_ready()) begin
      sent_start = start_flit_req;
      sent_idle = idle_flit_req;
      control_wait = -1;
    end
  endfunction

  // Beat k of a 256-byte flit that the packer began
  function automatic void packer_beat_256(int k);
    logic [511:0] plain = '0;
    logic [511:0] wire_beat;
    int slots_here = (k == 3) ? 2 : 4;
    bit nonempty[4];

    // Place messages, or the owed chunks, from this beat on
    if (!flit_messages && (!active || ks_ready) && can_place()) begin
      flit_messages = 1'b1;
      if (data_ok_late && chance(data_percent)) flit_data_header = 1'b1;
    end
    for (int b = 0; b < slots_here; b++) begin
      nonempty[b] = (flit_messages || flit_owed) && chance(50);
      if (nonempty[b]) plain[128*b+:128] = message_slot();
    end
    if (k == 3) plain[511:384] = random_block();
    wire_beat = plain;
    if (active && (flit_messages || flit_owed)) begin
      check_stream_group(k, 1'b0);
      for (int b = 0; b < slots_here; b++) begin
        if (nonempty[b]) wire_beat[128*b+:128] = plain[128*b+:128] ^ ks[k][b];
      end
    end
    sent_valid = 1'b1;
    sent_beat  = BeatIndexWidth'(k);
    sent_last  = (k == 3);
    sent_data  = wire_beat;
    if (k < 3) return;

    // The kind is decided at the last beat
    begin
      bit protocol = 1'b0;
      if (flit_messages || flit_owed) begin
        protocol = 1'b1;
      end else if (mac_ready()) begin
        sent_mac = 1'b1;
        mac_wait = -1;
        if (full_rate) full_rate_macs++;
      end else if (traffic_on && chance(returns_percent) && returns_ok) begin
        protocol = 1'b1;
      end
      if (protocol) begin
        // Returns alone go in clear, with no keystream and no epoch-start bit
        bit protect = active && (flit_messages || flit_owed);
        logic [127:0] header = random_block() & 128'h0000_0000_0000_0000_ffff_ffff_ffff_ffee;
        header[4] = protect && epoch_start;
        wire_beat[383:256] = header;
        sent_data = wire_beat;
        sent_protected = protect;
        sent_protocol = 1'b1;
        flits_sent++;
        if (protect) begin
          protected_sent++;
          stream_flit++;
        end
        if (!flit_messages && !flit_owed) begin
          returns_only_sent++;
          returns_required += required && !active;
        end
        owed = flit_data_header ? 1 : 0;
      end else if (!sent_mac) begin
        retry_idles_from_packer++;
      end
    end
  endfunction

  // One cycle of the 256-byte mode: units of four beats, chosen at beat 0
  function automatic void drive_256();
    owed_zero = (owed == 0) && !(unit == U_PACKER && flit_owed);
    if (!phy_up || !ll_active) return;
    if (unit == U_NONE && stall_left > 0) return;
    if (unit == U_NONE) begin
      bit place = can_place();
      note_tag_wait();
      if (full_rate && (cycle % LanePeriod == LanePeriod - 1)) return;
      if (replay_left > 0) begin
        replay_left--;
        unit = U_REPLAY;
      end else if (owed > 0 || place || mac_req || chance(
          retry_idle_percent
        ) || (traffic_on && returns_ok && chance(
          returns_percent
        ))) begin
        if (active && (owed > 0 || place) && !ks_ready) begin
          ks_waits++;
          unit = U_RETRY_IDLE;
        end else begin
          unit = U_PACKER;
          flit_owed = owed > 0;
          owed = 0;
          flit_messages = 1'b0;
          flit_data_header = 1'b0;
          if (place) begin
            flit_messages = 1'b1;
            if (data_ok_late && chance(data_percent)) flit_data_header = 1'b1;
          end
        end
      end else if ((start_flit_req || idle_flit_req) && control_ready()) begin
        unit = start_flit_req ? U_START : U_IDLE;
        control_wait = -1;
      end else begin
        unit = U_RETRY_IDLE;
      end
      unit_beat = 0;
    end

    // A rare pause inside a flit, as a retrain cut would make
    if (unit_beat > 0 && unit_beat < 4 && chance(1) && !full_rate) return;

    if (unit == U_PACKER) packer_beat_256(unit_beat);
    if (unit_beat == 3) begin
      if (unit == U_START) sent_start = 1'b1;
      if (unit == U_IDLE) sent_idle = 1'b1;
      if (unit == U_PACKER) begin
        flit_owed = 1'b0;
        flit_messages = 1'b0;
      end
      unit = U_NONE;
    end else begin
      unit_beat++;
    end
  endfunction

  function automatic void reset_link_layer();
    owed = 0;
    replay_left = 0;
    retry_tail = 0;
    phy_left = 0;
    mac_wait = -1;
    control_wait = -1;
    unit = U_NONE;
    unit_beat = 0;
    flit_messages = 1'b0;
    flit_data_header = 1'b0;
    flit_owed = 1'b0;
  endfunction

  // Drive every input for the next rising edge
  function automatic void drive_cycle();
    for (int k = PackerLag; k > 0; k--) begin
      msg_ok_seen[k]  = msg_ok_seen[k-1];
      data_ok_seen[k] = data_ok_seen[k-1];
    end
    msg_ok_seen[0] = pack_msg_ok;
    data_ok_seen[0] = pack_data_ok;
    msg_ok_late = msg_ok_seen[PackerLag];
    data_ok_late = data_ok_seen[PackerLag];

    sent_valid = 1'b0;
    sent_beat = '0;
    sent_last = 1'b0;
    sent_protected = 1'b0;
    sent_protocol = 1'b0;
    sent_data = {$urandom(), $urandom(), $urandom(), $urandom()};
    sent_mac = 1'b0;
    sent_start = 1'b0;
    sent_idle = 1'b0;
    start_req = 1'b0;
    start_slot = 1'($urandom());

    if (reset_post > 0) begin
      rst_n = 1'b0;
      reset_post--;
      clear = 1'b0;
      reset_link_layer();
      clear_slots();
      return;
    end
    rst_n = 1'b1;
    if (clear_post > 0) begin
      clear = 1'b1;
      clear_post--;
      reset_link_layer();
      clear_slots();
      if (clear_post == 0 && toggle_mode_at_clear) begin
        flit256 = !flit256;
        toggle_mode_at_clear = 1'b0;
      end
      return;
    end
    clear = 1'b0;

    void'(firmware_step());

    // PHY outages and replays
    if (phy_left > 0) begin
      phy_left--;
    end else if (!full_rate && ll_active && chance(
        1
      ) && ($urandom_range(
        999, 0
      ) < phy_down_permille * 10)) begin
      phy_left = draw(5, 40);
    end
    phy_up = phy_left == 0;
    if (replay_left == 0 && !full_rate && ll_active && ($urandom_range(
        999, 0
      ) < replay_permille)) begin
      replay_left = draw(1, 12);
      retry_tail  = draw(0, 4);
    end
    if (replay_left == 0 && retry_tail > 0) retry_tail--;

    // A full replay buffer stops every flit, owed chunks included, for a while
    if (stall_left > 0) begin
      stall_left--;
    end else if (!full_rate && ll_active && ($urandom_range(999, 0) < stall_permille)) begin
      stall_left = draw(1, 10);
    end
    retry_busy = (replay_left > 0) || (retry_tail > 0);

    if (flit256) drive_256();
    else drive_528();
    if (full_rate) begin
      full_rate_cycles++;
      full_rate_flits += sent_valid && sent_last && sent_protected;
    end
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Transmitter rules of the specification, step by step, for the registered outputs

  model_state_e m_state = M_IDLE;
  bit m_active = 1'b0;
  logic m_slot = 1'b0;
  logic m_new_slot = 1'b0;
  int m_count = 0;
  bit m_pending = 1'b0;
  bit m_armed = 1'b0;
  int m_timer = 0;
  bit m_flit_open = 1'b0;
  int m_gap = 0;
  bit m_hold = 1'b0;
  bit m_msg_ok = 1'b1;
  bit m_data_ok = 1'b1;
  bit m_returns_ok = 1'b1;
  bit m_es = 1'b0;
  bit m_use = 1'b0;
  logic m_use_slot = 1'b0;
  bit m_refused = 1'b0;
  int unsigned m_len_prev = 32;
  int unsigned m_idle_prev = 64;
  longint close_cycle = 0;
  bit tag_seen = 1'b0;

  // Figures kept by the model
  int unsigned closes_length = 0;
  int unsigned closes_idle = 0;
  int unsigned closes_start = 0;
  int unsigned starts_accepted = 0;
  int unsigned starts_refused = 0;
  int unsigned refused_inactive = 0;
  int unsigned refused_busy = 0;
  int unsigned refused_stale = 0;
  int unsigned switches = 0;
  int unsigned switch_owed_pending = 0;
  int unsigned drain_flit_open = 0;
  int unsigned bound_reached = 0;
  int unsigned tag_latency_max[2];
  int unsigned tag_latency_count[2];
  int unsigned clears = 0;
  int unsigned clears_mid_epoch = 0;
  int unsigned resets_mid_epoch = 0;
  int unsigned hold_required_cycles = 0;

  function automatic void model_reset(bit keep_required);
    m_state = M_IDLE;
    m_active = 1'b0;
    m_slot = 1'b0;
    m_new_slot = 1'b0;
    m_count = 0;
    m_pending = 1'b0;
    m_armed = 1'b0;
    m_timer = 0;
    m_flit_open = 1'b0;
    m_gap = 0;
    m_hold = keep_required && required;
    m_msg_ok = 1'b1;
    m_data_ok = 1'b1;
    m_returns_ok = 1'b1;
    m_es = 1'b0;
    tag_seen = 1'b0;
    if (!keep_required) begin
      m_use = 1'b0;
      m_refused = 1'b0;
      m_len_prev = 32;
      m_idle_prev = 64;
    end
  endfunction

  function automatic void expect_bit(string name, logic seen, logic want);
    if (seen !== want) begin
      `TB_ERROR(("cycle %0d: %s is %b, expected %b", cycle, name, seen, want))
    end
  endfunction

  function automatic void model_check();
    bit accept;
    logic [KeySlots-1:0] busy_want;
    expect_bit("pack_hold_o", pack_hold, m_hold);
    expect_bit("pack_msg_ok_o", pack_msg_ok, m_msg_ok);
    expect_bit("pack_data_ok_o", pack_data_ok, m_data_ok);
    expect_bit("returns_ok_o", returns_ok, m_returns_ok);
    expect_bit("epoch_start_o", epoch_start, m_es);
    expect_bit("active_o", active, m_active);
    expect_bit("starting_o", starting, m_state != M_IDLE);
    expect_bit("start_flit_req_o", start_flit_req, m_state == M_SEND);
    expect_bit("idle_flit_req_o", idle_flit_req, m_state == M_GAP);
    if (m_active) begin
      expect_bit("key_slot_o", key_slot, m_slot);
      expect_bit("key_select_o", key_select, m_slot);
    end
    if (m_state == M_SEND) expect_bit("start_flit_slot_o", start_flit_slot, m_new_slot);
    busy_want = '0;
    if (m_active) busy_want[m_slot] = 1'b1;
    if (m_state != M_IDLE) busy_want[m_new_slot] = 1'b1;
    if (key_busy !== busy_want) begin
      `TB_ERROR(("cycle %0d: key_busy_o is %b, expected %b", cycle, key_busy, busy_want))
    end

    // Start requests are answered in the next cycle
    expect_bit("key_use_o", key_use, m_use);
    expect_bit("start_refused_o", start_refused, m_refused);
    if (m_use) expect_bit("key_use_slot_o", key_use_slot, m_use_slot);
    accept = start_req && !clear && ll_active && (m_state == M_IDLE) && key_fresh[start_slot];
    m_use = accept;
    m_refused = start_req && !accept;
    m_use_slot = start_slot;

    // The tag goes out only for a pending IDE.MAC, within the bound after its close
    if (mac_req && !m_pending) `TB_ERROR(("cycle %0d: mac_req_o with no IDE.MAC pending", cycle))
    if (m_pending && !tag_seen && mac_req) begin
      int unsigned latency = int'(cycle - close_cycle);
      tag_seen = 1'b1;
      if (latency > tag_latency_max[flit256]) tag_latency_max[flit256] = latency;
      tag_latency_count[flit256]++;
      if (!flit256 && latency > TagLimit528) begin
        `TB_ERROR(
          ("cycle %0d: tag formed %0d cycles after the close, more than %0d", cycle, latency, TagLimit528))
      end
    end
    if (required && !m_active && m_hold) hold_required_cycles++;
  endfunction

  function automatic void model_step();
    bit protected_flit = sent_valid && sent_last && sent_protected;
    bit marked = protected_flit && sent_protocol && m_es;
    bit length_close = marked && (m_count != 0);
    int unsigned idle_limit = (m_idle_prev == 0) ? 1 : m_idle_prev;
    int unsigned epoch_limit = (m_len_prev < LeastEpochLen) ? LeastEpochLen : m_len_prev;
    bit run = ll_active && phy_up && !retry_busy && owed_zero && (m_count != 0) && !m_pending &&
        !protected_flit;
    bit idle_close_now = run && (m_timer + 1 >= int'(idle_limit));
    bit drain_ready = owed_zero && !m_pending && !m_flit_open && !protected_flit;
    bit start_close = (m_state == M_DRAIN) && drain_ready && (m_count != 0);
    bit close = length_close || idle_close_now || start_close;
    bit accept = start_req && ll_active && (m_state == M_IDLE) && key_fresh[start_slot];
    model_state_e next = m_state;
    int ahead;
    int lag;
    bit sealed;

    // Refusals and their reasons
    if (start_req) begin
      if (accept) begin
        starts_accepted++;
        switches += m_active;
        switch_owed_pending += m_active && (!owed_zero || m_pending);
      end else begin
        starts_refused++;
        if (!ll_active) refused_inactive++;
        else if (m_state != M_IDLE) refused_busy++;
        else refused_stale++;
      end
    end

    if (close) begin
      if (m_pending) `TB_ERROR(("cycle %0d: an epoch closes with an IDE.MAC pending", cycle))
      close_cycle = cycle;
      tag_seen = 1'b0;
      closes_length += length_close;
      closes_idle += idle_close_now && !length_close;
      closes_start += start_close && !idle_close_now;
    end
    if (m_state == M_DRAIN && owed_zero && !m_pending && m_flit_open) drain_flit_open++;

    // Start sequence
    case (m_state)
      M_IDLE: if (accept) next = M_DRAIN;
      M_DRAIN: if (drain_ready) next = (m_count != 0) ? M_CLOSED : M_SEND;
      M_CLOSED: if (!m_pending) next = M_SEND;
      M_SEND: if (sent_start) next = M_GAP;
      M_GAP: if (sent_idle && m_gap + 1 == int'(flit256 ? Gap256 : Gap528)) next = M_IDLE;
      default: next = M_IDLE;
    endcase
    if (accept) m_new_slot = start_slot;
    if (sent_start) begin
      m_slot = m_new_slot;
      m_gap  = 0;
    end else if (sent_idle) begin
      m_gap++;
    end
    m_active = m_active || sent_start;

    // Epoch count, the pending IDE.MAC and the armed bit
    if (sent_start) m_count = 0;
    else if (protected_flit) m_count = marked ? 1 : m_count + 1;
    else if (close) m_count = 0;
    m_pending = (m_pending && !sent_mac) || close;
    m_armed   = (m_armed && !marked) || idle_close_now || sent_start;
    if (protected_flit || close || sent_start) m_timer = 0;
    else if (run) m_timer++;
    if (sent_valid) m_flit_open = !sent_last;
    m_state = next;

    // Registered outputs of the next cycle
    ahead = m_pending ? m_count : 0;
    sealed = (m_state == M_CLOSED) || (m_state == M_SEND) || (m_state == M_GAP);
    m_es = m_armed || ((m_count >= int'(epoch_limit)) && !m_pending);
    m_hold = (m_state != M_IDLE) || (required && !m_active);
    lag = flit256 ? int'(LagFlits256) : int'(LagFlits528);
    m_msg_ok = ahead + lag <= int'(BoundB) - 1;
    m_data_ok = ahead + lag <= (flit256 ? int'(BoundB) - 2 : int'(BoundB) - 4);
    m_returns_ok = !sealed;
    if (ahead == int'(BoundB)) bound_reached++;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Receiver view of the flits as sent: epochs, the bound, the gap and every tag

  bit rv_active = 1'b0;
  key_t rv_key = '0;
  block_t rv_h = '0;
  longint unsigned rv_epoch = 0;
  int rv_open = 0;
  bit rv_pending = 1'b0;
  mac_t rv_tag = '0;
  int rv_ahead = 0;
  bit rv_in_gap = 1'b0;
  int rv_idles = 0;
  logic [PayloadWidth-1:0] rv_beats[BeatsPerFlit256];
  int unsigned macs_checked = 0;
  int unsigned epochs_hashed = 0;
  int unsigned longest_seen = 0;
  int unsigned ahead_max = 0;

  function automatic void rv_reset();
    rv_active = 1'b0;
    rv_open = 0;
    rv_pending = 1'b0;
    rv_ahead = 0;
    rv_in_gap = 1'b0;
    rv_idles = 0;
  endfunction

  // Close the open epoch: length block, hash, mask
  function automatic mac_t rv_close();
    block_t hash;
    jy_crypto_ghash_block(rv_h, tb_length_block(flit256, rv_open));
    jy_crypto_ghash_value(hash);
    epochs_hashed++;
    if (rv_open > int'(longest_seen)) longest_seen = rv_open;
    rv_open = 0;
    rv_epoch++;
    return hash[127-:96] ^ expected_mask(rv_key, rv_epoch - 1);
  endfunction

  function automatic void rv_flit();
    bit es = flit256 ? rv_beats[3][EsBit256] : rv_beats[0][EsBit528];
    if (!rv_active) begin
      `TB_ERROR(("cycle %0d: protected flit with no key in use", cycle))
      return;
    end
    if (rv_in_gap) begin
      if (rv_idles != int'(flit256 ? Gap256 : Gap528)) begin
        `TB_ERROR(("cycle %0d: first protected flit after %0d IDE.Idle flits", cycle, rv_idles))
      end
      rv_in_gap = 1'b0;
    end
    if (es && sent_protocol) begin
      if (rv_pending) begin
        `TB_ERROR(("cycle %0d: epoch-start bit with a tag pending (UE_IDE_BOUND)", cycle))
      end else if (rv_open > 0) begin
        rv_tag = rv_close();
        rv_pending = 1'b1;
        rv_ahead = 0;
      end
      jy_crypto_ghash_clear();
    end else if (rv_open == 0) begin
      `TB_ERROR(("cycle %0d: protected flit with no epoch open (UE_MALFORMED)", cycle))
      jy_crypto_ghash_clear();
    end

    // Hash the flit as sent
    if (flit256) begin
      for (int j = 0; j < 12; j++)
      jy_crypto_ghash_block(rv_h, tb_swap(rv_beats[j/4][128*(j%4)+:128]));
      jy_crypto_ghash_block(rv_h, tb_swap(rv_beats[3][127:0]));
      jy_crypto_ghash_block(rv_h, tb_swap(rv_beats[3][255:128]));
      jy_crypto_ghash_block(rv_h, tb_swap(rv_beats[3][383:256]));
    end else begin
      for (int i = 0; i < 4; i++) jy_crypto_ghash_block(rv_h, tb_swap(rv_beats[0][128*i+:128]));
    end
    rv_open++;
    if (rv_open > int'(flit256 ? Longest256 : Longest528)) begin
      `TB_ERROR(("cycle %0d: epoch of %0d flits, past the longest", cycle, rv_open))
    end
    if (rv_pending) begin
      rv_ahead++;
      if (rv_ahead > int'(ahead_max)) ahead_max = rv_ahead;
      if (rv_ahead > int'(BoundB)) begin
        `TB_ERROR(
          ("cycle %0d: %0d protected flits ahead of the IDE.MAC (UE_IDE_BOUND)", cycle, rv_ahead))
      end
    end
  endfunction

  function automatic void rv_mac();
    mac_t want;
    if (rv_pending) begin
      want = rv_tag;
      rv_pending = 1'b0;
      rv_ahead = 0;
    end else if (rv_open > 0) begin
      want = rv_close();
    end else begin
      `TB_ERROR(("cycle %0d: IDE.MAC with nothing to close (UE_IDE_NO_EPOCH)", cycle))
      return;
    end
    if (mac !== want) begin
      `TB_ERROR(
        ("cycle %0d: IDE.MAC of epoch %0d carries %h, expected %h", cycle, rv_epoch - 1, mac, want))
    end
    macs_checked++;
  endfunction

  function automatic void rv_start();
    if (rv_pending || rv_open > 0) begin
      `TB_ERROR(
        ("cycle %0d: IDE.Start with a tag pending or %0d flits open (UE_IDE_BOUND)", cycle, rv_open))
    end
    rv_active = 1'b1;
    rv_key = slot_key[start_flit_slot];
    jy_crypto_aes(rv_key, '0, rv_h);
    rv_epoch = 0;
    rv_open = 0;
    rv_pending = 1'b0;
    rv_ahead = 0;
    rv_in_gap = 1'b1;
    rv_idles = 0;
    stream_key = rv_key;
    stream_flit = 0;
  endfunction

  function automatic void rv_step();
    if (sent_valid) rv_beats[flit256?int'(sent_beat) : 0] = sent_data;
    if (sent_valid && sent_last && sent_protected) rv_flit();
    if (sent_mac) rv_mac();
    if (sent_start) rv_start();
    if (sent_idle) begin
      if (!rv_in_gap) `TB_ERROR(("cycle %0d: IDE.Idle outside the gap (UE_MALFORMED)", cycle))
      rv_idles++;
    end
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Clocked parts

  int unsigned queue_max = 0;
  longint mask_waits = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      model_reset(1'b0);
      rv_reset();
    end else if (clear) begin
      model_check();
      model_reset(1'b1);
      rv_reset();
    end else begin
      model_check();
      rv_step();
      model_step();
      if (int'(u_dut.write_q - u_dut.read_q) > int'(queue_max)) begin
        queue_max = int'(u_dut.write_q - u_dut.read_q);
      end
      if (u_dut.length_at_head && !u_dut.mask_held_q) mask_waits++;
    end

    // IDE_EPOCH takes effect a cycle after it is written
    if (rst_n) begin
      m_len_prev  = int'(epoch_len);
      m_idle_prev = int'(idle_close);
    end
    if (key_use) slot_used[key_use_slot] = 1'b1;
  end

  always @(negedge clk) drive_cycle();

  // ---------------------------------------------------------------------------------------------
  // Test sequence

  task automatic wait_cycles(int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  task automatic post_start(logic slot);
    @(posedge clk);
    start_post = 1'b1;
    start_post_slot = slot;
    while (start_post) @(posedge clk);
  endtask

  task automatic wait_started();
    int unsigned limit = 20000;
    repeat (2) @(negedge clk);
    while (starting && limit > 0) begin
      @(negedge clk);
      limit--;
    end
    if (starting) `TB_ERROR(("cycle %0d: start sequence did not finish", cycle))
  endtask

  task automatic wait_fresh(logic slot);
    int unsigned limit = 20000;
    while (!slot_fresh[slot] && limit > 0) begin
      @(posedge clk);
      limit--;
    end
    if (!slot_fresh[slot]) `TB_ERROR(("cycle %0d: slot %0d never became fresh", cycle, slot))
  endtask

  task automatic wait_epoch_open();
    int unsigned limit = 5000;
    while ((m_count == 0 || !m_active) && limit > 0) begin
      @(posedge clk);
      limit--;
    end
  endtask

  // Settings of one phase of random traffic
  task automatic random_settings();
    int unsigned pick = draw(0, 9);
    epoch_len = (pick == 0) ? 8'(draw(0, 7)) : (pick == 1) ? 8'hff : 8'(draw(8, 40));
    pick = draw(0, 9);
    idle_close = (pick == 0) ?
      10'd0 : (pick < 4) ? 10'(draw(1, 3)) : (pick < 8) ? 10'(draw(4, 40)) : 10'(draw(41, 200));
    load_percent = draw(0, 3) == 0 ? 100 : draw(5, 90);
    data_percent = draw(0, 60);
    returns_percent = draw(0, 40);
    retry_idle_percent = draw(0, 20);
    replay_permille = draw(0, 20);
    phy_down_permille = draw(0, 3);
    stall_permille = draw(0, 30);
    mac_delay_max = draw(0, 20);
    control_delay_max = draw(0, 5);
    required = chance(20);
  endtask

  // Phases of random traffic with switches posted at random points
  task automatic run_traffic(int unsigned phases, int unsigned cycles_each);
    for (int phase = 0; phase < int'(phases); phase++) begin
      random_settings();
      fork
        wait_cycles(cycles_each);
        begin
          wait_cycles(draw(0, cycles_each / 2));
          if (chance(70)) begin
            logic other = active ? !key_slot : 1'($urandom());
            post_start(chance(85) ? other : !other);
            if (chance(30)) begin
              wait_cycles(draw(1, 40));
              post_start(1'($urandom()));
            end
          end
        end
      join
    end
    $display("traffic: %0d phases done, %0d protected flits, %0d IDE.MAC checked, %0d starts",
             phases, protected_sent, macs_checked, starts_accepted);
  endtask

  // Back-to-back switches under load, each posted at a random point of the traffic
  task automatic run_switches(int unsigned count);
    int unsigned switches_before = switches;
    random_settings();
    required = 1'b0;
    load_percent = draw(60, 100);
    returns_percent = 30;
    for (int n = 0; n < int'(count); n++) begin
      logic other = !key_slot;
      wait_fresh(other);
      wait_cycles(draw(0, 40));
      post_start(other);
      wait_started();
    end
    $display("switches: %0d in a row, %0d cycles a start close waited for a flit in progress",
             switches - switches_before, drain_flit_open);
  endtask

  // Epochs at the largest EPOCH_LEN with data headers near their end
  task automatic run_longest();
    int unsigned closes_before = closes_length;
    int unsigned limit = 20000;
    epoch_len = 8'hff;
    idle_close = 10'h3ff;
    required = 1'b0;
    load_percent = 100;
    data_percent = 50;
    replay_permille = 0;
    phy_down_permille = 0;
    stall_permille = 0;
    mac_delay_max = 4;
    while (closes_length < closes_before + 3 && limit > 0) begin
      @(posedge clk);
      limit--;
    end
    if (longest_seen < 255)
      `TB_ERROR(("longest epoch only %0d flits at EPOCH_LEN 255", longest_seen))
    $display("longest: epochs at EPOCH_LEN 255, longest so far %0d flits", longest_seen);
  endtask

  // Full rate at the least epoch length: the bound and the tag must keep up
  task automatic run_full_rate(int unsigned cycles);
    longint flits_before = full_rate_flits;
    longint cycles_before = full_rate_cycles;
    longint macs_before = full_rate_macs;
    longint waits_before = tag_waits;
    longint stale_before = stale_waits;
    epoch_len = 8'd8;
    idle_close = 10'd64;
    required = 1'b0;
    load_percent = 100;
    data_percent = 0;
    returns_percent = 0;
    retry_idle_percent = 0;
    full_rate = 1'b1;
    wait_cycles(cycles);
    full_rate = 1'b0;
    $display(
      "full rate: %0d protected flits and %0d IDE.MAC in %0d cycles, %0d cycles held waiting for a tag, %0d held by late flags after an IDE.MAC",
      full_rate_flits - flits_before, full_rate_macs - macs_before,
      full_rate_cycles - cycles_before, tag_waits - waits_before, stale_waits - stale_before);
  endtask

  // Link layer clear in mid-epoch, then a new start once keys are loaded again
  task automatic run_clear(bit toggle_mode);
    wait_epoch_open();
    clears_mid_epoch += (m_count > 0);
    @(posedge clk);
    clear_post = draw(1, 4);
    toggle_mode_at_clear = toggle_mode;
    clears++;
    while (clear_post > 0 || clear) @(posedge clk);
    @(posedge clk);
    if (active || starting || key_busy != '0 || mac_req || epoch_start || ks_ready) begin
      `TB_ERROR(("cycle %0d: state left after a clear", cycle))
    end
    wait_fresh(1'b0);
    post_start(1'b0);
    wait_started();
    $display("clear: link layer clear in mid-epoch, %s mode after it, restarted at cycle %0d",
             flit256 ? "256-byte" : "528-bit", cycle);
  endtask

  // Reset in mid-traffic, a start request in the first cycle after it, then a start
  task automatic run_reset();
    wait_epoch_open();
    resets_mid_epoch += (m_count > 0);
    @(posedge clk);
    reset_post = draw(1, 3);
    start_post = 1'b1;
    start_post_slot = 1'b0;
    while (reset_post > 0 || !rst_n) @(posedge clk);
    @(negedge clk);
    if (!start_refused)
      `TB_ERROR(("cycle %0d: start in the first cycle after reset not refused", cycle))
    @(posedge clk);
    wait_fresh(1'b1);
    post_start(1'b1);
    wait_started();
    $display("reset: reset in mid-epoch, start refused in the first cycle after it, restarted");
  endtask

  // Let every pending IDE.MAC go and check that nothing is left
  task automatic run_drain();
    int unsigned limit = 5000;
    traffic_on = 1'b0;
    idle_close = 10'd4;
    while ((m_pending || m_count > 0 || starting) && limit > 0) begin
      @(posedge clk);
      limit--;
    end
    wait_cycles(10);
    if (m_pending || rv_pending || rv_open > 0 || mac_req) begin
      `TB_ERROR(("cycle %0d: epoch or IDE.MAC left after the drain", cycle))
    end
    traffic_on = 1'b1;
  endtask

  task automatic check_example();
    if (tb_counter_block(1'b0, 1'b0, 64'(4 * 2 + 1)) !== ExampleBlock) begin
      `TB_ERROR(("counter block of the example is %h", tb_counter_block(1'b0, 1'b0, 64'(9))))
    end
    $display("reference: counter block of the example in \"Keystream\" checked");
  endtask

  initial begin
    int seed_value;
    int mode;
    bit began_256;
    int phases;
    seed_value = 1;
    mode = 0;
    phases = 24;
    if ($value$plusargs("seed=%d", seed_value)) process::self().srandom(seed_value);
    if ($value$plusargs("flit256=%d", mode)) flit256 = mode != 0;
    began_256 = flit256;
    void'($value$plusargs("phases=%d", phases));
    tag_latency_max   = '{0, 0};
    tag_latency_count = '{0, 0};
    clear_slots();
    zero_crc = tb_crc('0);
    check_example();
    $display("start: %s mode, %s role, seed %0d", flit256 ? "256-byte" : "528-bit",
             Role == ROLE_HOST ? "host" : "device", seed_value);

    // Out of reset with the link layer not active: starts refused, REQUIRED holds the packer
    reset_post = 3;
    wait_cycles(6);
    required = 1'b1;
    returns_percent = 100;
    post_start(1'b0);
    wait_cycles(20);
    ll_active = 1'b1;
    wait_cycles(40);
    post_start(1'b0);
    required = 1'b0;
    returns_percent = 20;
    wait_cycles(200);
    $display(
      "bring-up: %0d starts refused, %0d cycles held for REQUIRED, %0d flits of returns alone",
      starts_refused, hold_required_cycles, returns_required);

    // First start, then traffic with switches, clears and a reset
    auto_keys = 1'b1;
    wait_fresh(1'b0);
    post_start(1'b0);
    post_start(1'b1);
    wait_started();
    $display("first start: slot 0 in use at cycle %0d", cycle);
    run_traffic(phases / 2, 1500);
    run_switches(12);
    run_longest();
    run_full_rate(3000);
    run_clear(1'b1);
    run_traffic(phases / 4, 1500);
    run_switches(12);
    run_longest();
    run_reset();
    run_traffic(phases / 4, 1500);
    run_full_rate(2000);
    run_drain();

    // Summary
    $display(
      "epochs: %0d closed by length, %0d by the idle timer, %0d by a start; longest %0d flits",
      closes_length, closes_idle, closes_start, longest_seen);
    $display(
      "starts: %0d accepted (%0d switches, %0d with chunks owed or an IDE.MAC pending), %0d refused (%0d inactive, %0d in progress, %0d stale)",
      starts_accepted, switches, switch_owed_pending, starts_refused, refused_inactive,
      refused_busy, refused_stale);
    $display("bound: %0d cycles at %0d flits ahead, at most %0d flits ahead of an IDE.MAC",
             bound_reached, BoundB, ahead_max);
    $display(
      "tags: %0d IDE.MAC checked over %0d epochs, latency from the close at most %0d cycles in the 528-bit mode (%0d tags) and %0d in the 256-byte mode (%0d tags)",
      macs_checked, epochs_hashed, tag_latency_max[0], tag_latency_count[0], tag_latency_max[1],
      tag_latency_count[1]);
    $display(
      "flits: %0d sent, %0d protected, %0d all-data, %0d returns only (%0d under REQUIRED with no key), %0d packer flits ended as Retry.Idle",
      flits_sent, protected_sent, alldata_sent, returns_only_sent, returns_required,
      retry_idles_from_packer);
    $display(
      "keystream: %0d groups checked, %0d CRC sets checked, %0d waits; hash queue at most %0d groups, %0d mask waits",
      beats_checked, crc_checked, ks_waits, queue_max, mask_waits);
    $display(
      "other: %0d clears (%0d mid-epoch), %0d resets mid-epoch, %0d keys loaded (%0d rewrites of a fresh slot), %0d start closes with a flit in progress",
      clears, clears_mid_epoch, resets_mid_epoch, keys_loaded, keys_rewritten, drain_flit_open);
    if (ks_waits != 0) `TB_ERROR(("the link layer waited %0d times for the keystream", ks_waits))
    if (!flit256 && tag_waits != 0) begin
      `TB_ERROR(("the packer waited %0d cycles for a tag at full rate", tag_waits))
    end
    if (closes_length == 0 || closes_idle == 0 || closes_start == 0 || switches == 0 ||
        drain_flit_open == 0 ||
        refused_inactive == 0 || refused_busy == 0 || refused_stale == 0 || macs_checked == 0 ||
        bound_reached == 0 || clears_mid_epoch == 0 || hold_required_cycles == 0 ||
        (began_256 && returns_required == 0)) begin
      `TB_ERROR(("a part of the test was never reached"))
    end
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    wait (cycle >= WatchdogCycles);
    $fatal(1, "watchdog: test still running after %0d cycles", WatchdogCycles);
  end

endmodule
