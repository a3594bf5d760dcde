// Key unit testbench

`timescale 1ns / 1ps

`define TB_ERROR(args) \
  begin \
    errors++; \
    $error args; \
  end

module tb_ide_key;
  import jy_crypto_pkg::*;
  import jy_ide_pkg::*;

  localparam int unsigned Slots = 2 * KeySlots;
  localparam int unsigned Banks = 2;
  localparam longint WatchdogCycles = 2_000_000;

  typedef logic [2*BlockWidth-1:0] key_t;
  typedef logic [KeyWordWidth-1:0] word_t;

  typedef enum int {
    CONTENT_ZERO,
    CONTENT_OPEN,
    CONTENT_KEY
  } content_e;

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

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  longint cycle = 0;
  int unsigned errors = 0;

  // Unit ports
  logic clear = 1'b0;
  logic wr_valid = 1'b0;
  key_bank_e wr_bank = BANK_TX;
  logic wr_slot = 1'b0;
  logic [KeyWordIndexWidth-1:0] wr_word = '0;
  word_t wr_data = '0;
  logic wr_full = 1'b1;
  logic wr_refused;
  logic [KeySlots-1:0] tx_busy = '0;
  logic tx_use = 1'b0;
  logic tx_use_slot = 1'b0;
  logic [KeySlots-1:0] tx_fresh;
  logic [KeySlots-1:0] rx_busy = '0;
  logic rx_use = 1'b0;
  logic rx_use_slot = 1'b0;
  logic [KeySlots-1:0] rx_fresh;
  logic [Slots-1:0] fresh_now;
  logic tx_select = 1'b0;
  round_keys_t tx_round_keys;
  h_powers_t tx_h_powers;
  logic rx_select = 1'b0;
  round_keys_t rx_round_keys;
  h_powers_t rx_h_powers;

  // Reference state of each slot, entry 2b + s for slot s of bank b
  key_t key_model[Slots];
  logic [KeyWords-1:0] written_model[Slots];
  bit fresh_model[Slots];
  bit stale_due[Slots];
  content_e content_model[Slots];
  round_keys_t keys_model[Slots];
  h_powers_t powers_model[Slots];
  longint last_word_cycle[Slots];
  longint latency_model[Slots];
  bit key_seen[Slots];
  bit refused_due = 1'b0;

  // Transmitter and receiver models
  bit hold_valid[Banks];
  bit hold_slot[Banks];
  bit old_valid[Banks];
  bit old_slot[Banks];
  int unsigned old_left[Banks];
  int unsigned hold_age[Banks];
  int select_force[Banks] = '{-1, -1};

  // Counts
  longint writes_taken = 0;
  longint writes_refused = 0;
  longint refused_partial = 0;
  longint refused_held = 0;
  longint refused_clear = 0;
  longint preparations = 0;
  longint keys_checked = 0;
  longint zero_checks = 0;
  longint held_checks = 0;
  longint starts = 0;
  longint clears = 0;
  longint resets = 0;
  longint latency_max = 0;

  always #1.25 clk = ~clk;

  jy_ide_key u_key (
    .clk_i          (clk),
    .rst_ni         (rst_n),
    .clear_i        (clear),
    .wr_valid_i     (wr_valid),
    .wr_bank_i      (wr_bank),
    .wr_slot_i      (wr_slot),
    .wr_word_i      (wr_word),
    .wr_data_i      (wr_data),
    .wr_full_i      (wr_full),
    .wr_refused_o   (wr_refused),
    .tx_busy_i      (tx_busy),
    .tx_use_i       (tx_use),
    .tx_use_slot_i  (tx_use_slot),
    .tx_fresh_o     (tx_fresh),
    .rx_busy_i      (rx_busy),
    .rx_use_i       (rx_use),
    .rx_use_slot_i  (rx_use_slot),
    .rx_fresh_o     (rx_fresh),
    .tx_select_i    (tx_select),
    .tx_round_keys_o(tx_round_keys),
    .tx_h_powers_o  (tx_h_powers),
    .rx_select_i    (rx_select),
    .rx_round_keys_o(rx_round_keys),
    .rx_h_powers_o  (rx_h_powers)
  );

  assign fresh_now = {rx_fresh, tx_fresh};

  function automatic int slot_of(key_bank_e bank, logic slot);
    return KeySlots * int'(bank) + int'(slot);
  endfunction

  function automatic string slot_name(int index);
    return $sformatf("%s slot %0d", index < KeySlots ? "TX" : "RX", index % KeySlots);
  endfunction

  // Round keys and H powers of a key from the reference
  function automatic void reference(input key_t key, output round_keys_t keys,
                                    output h_powers_t powers);
    bit [RoundKeys*BlockWidth-1:0] expanded;
    bit [BlockWidth-1:0] h;
    bit [BlockWidth-1:0] power;
    jy_crypto_round_keys(key, expanded);
    keys = expanded;
    jy_crypto_aes(key, '0, h);
    powers[0] = h;
    for (int k = 1; k < HPowers; k++) begin
      jy_crypto_gf128_mul(powers[k-1], h, power);
      powers[k] = power;
    end
  endfunction

  function automatic void model_clear();
    for (int s = 0; s < Slots; s++) begin
      if (fresh_model[s]) stale_due[s] = 1'b1;
      key_model[s] = '0;
      written_model[s] = '0;
      fresh_model[s] = 1'b0;
      content_model[s] = CONTENT_ZERO;
    end
  endfunction

  // Compare a selected slot with what it must hold
  function automatic void check_selected(int index, round_keys_t keys, h_powers_t powers, bit held);
    string name = slot_name(index);
    case (content_model[index])
      CONTENT_ZERO: begin
        if (keys != '0 || powers != '0) begin
          `TB_ERROR(("cycle %0d: %s not cleared", cycle, name))
        end
        zero_checks++;
      end
      CONTENT_KEY: begin
        if (keys != keys_model[index] || powers != powers_model[index]) begin
          `TB_ERROR(
            ("cycle %0d: %s differs from the reference%s", cycle, name, held ? " while busy" : ""))
          for (int r = 0; r < RoundKeys; r++) begin
            if (keys[r] != keys_model[index][r]) begin
              $display("  round key %0d: seen %h expected %h", r, keys[r], keys_model[index][r]);
            end
          end
          for (int k = 0; k < HPowers; k++) begin
            if (powers[k] != powers_model[index][k]) begin
              $display("  H^%0d: seen %h expected %h", k + 1, powers[k], powers_model[index][k]);
            end
          end
        end
        if (!key_seen[index]) keys_checked++;
        key_seen[index] = 1'b1;
        if (held) held_checks++;
      end
      default: ;
    endcase
  endfunction

  // Check the outputs of the cycle, then take its inputs into the reference
  always @(posedge clk) begin
    logic [Slots-1:0] fresh_seen;
    logic [Slots-1:0] busy_seen;
    logic [Slots-1:0] use_seen;
    int target;
    bit take;

    cycle <= cycle + 1;
    fresh_seen = {rx_fresh, tx_fresh};
    busy_seen  = {rx_busy, tx_busy};
    use_seen   = '0;
    if (tx_use) use_seen[slot_of(BANK_TX, tx_use_slot)] = 1'b1;
    if (rx_use) use_seen[slot_of(BANK_RX, rx_use_slot)] = 1'b1;

    if (!rst_n) begin
      model_clear();
      for (int s = 0; s < Slots; s++) stale_due[s] = 1'b0;
      refused_due = 1'b0;
    end else begin
      if (wr_refused !== refused_due) begin
        `TB_ERROR(("cycle %0d: refused pulse %b, expected %b", cycle, wr_refused, refused_due))
      end

      // Fresh bits
      for (int s = 0; s < Slots; s++) begin
        string name = slot_name(s);
        if (fresh_seen[s] === 1'bx) begin
          `TB_ERROR(("cycle %0d: %s fresh bit unknown", cycle, slot_name(s)))
        end else if (stale_due[s] && fresh_seen[s]) begin
          `TB_ERROR(("cycle %0d: %s still fresh after a write, start or clear", cycle, name))
        end else if (fresh_model[s] && !fresh_seen[s]) begin
          `TB_ERROR(("cycle %0d: %s stopped being fresh untouched", cycle, name))
          fresh_model[s] = 1'b0;
        end else if (!fresh_model[s] && fresh_seen[s]) begin
          if (written_model[s] != '1) begin
            `TB_ERROR(("cycle %0d: %s fresh with words %b written", cycle, name, written_model[s]))
          end
          fresh_model[s] = 1'b1;
          content_model[s] = CONTENT_KEY;
          key_seen[s] = 1'b0;
          reference(key_model[s], keys_model[s], powers_model[s]);
          latency_model[s] = cycle - last_word_cycle[s];
          if (latency_model[s] > latency_max) latency_max = latency_model[s];
          preparations++;
        end
        stale_due[s] = 1'b0;
        if (written_model[s] == '1 && !fresh_model[s] &&
            cycle - last_word_cycle[s] >= KeyPrepCycles) begin
          `TB_ERROR(
            ("cycle %0d: %s not prepared %0d cycles after its last word", cycle, name, cycle - last_word_cycle[s]))
          last_word_cycle[s] = cycle;
        end
      end

      // Selected slots
      check_selected(slot_of(BANK_TX, tx_select), tx_round_keys, tx_h_powers, tx_busy[tx_select]);
      check_selected(slot_of(BANK_RX, rx_select), rx_round_keys, rx_h_powers, rx_busy[rx_select]);

      // Inputs of the cycle
      target = slot_of(wr_bank, wr_slot);
      if (clear) begin
        take = 1'b0;
        if (wr_valid) refused_clear++;
        model_clear();
      end else begin
        take = wr_valid && wr_full && !busy_seen[target] && !use_seen[target];
        if (wr_valid && !wr_full) refused_partial++;
        else if (wr_valid && !take) refused_held++;
        if (take) begin
          for (int k = 0; k < KeyWordWidth / 8; k++) begin
            key_model[target][2*BlockWidth-8-8*(4*int'(wr_word)+k)+:8] = wr_data[8*k+:8];
          end
          written_model[target][wr_word] = 1'b1;
          if (fresh_model[target]) stale_due[target] = 1'b1;
          fresh_model[target] = 1'b0;
          content_model[target] = CONTENT_OPEN;
          last_word_cycle[target] = cycle;
        end
        for (int s = 0; s < Slots; s++) begin
          if (use_seen[s]) begin
            if (!fresh_model[s]) begin
              `TB_ERROR(("cycle %0d: testbench started %s, which is stale", cycle, slot_name(s)))
            end
            written_model[s] = '0;
            fresh_model[s] = 1'b0;
            stale_due[s] = 1'b1;
          end
        end
      end
      refused_due = wr_valid && !take;
      if (take) writes_taken++;
      if (wr_valid && !take) writes_refused++;
    end
  end

  // One cycle: busy bits and selects from the transmitter and receiver models, then the pulses
  // fall and the models take the cycle's starts
  task automatic tick();
    logic [KeySlots-1:0] busy[Banks];
    logic start[Banks];
    logic start_slot[Banks];
    for (int b = 0; b < Banks; b++) begin
      busy[b] = '0;
      if (hold_valid[b]) busy[b][hold_slot[b]] = 1'b1;
      if (old_valid[b]) busy[b][old_slot[b]] = 1'b1;
    end
    tx_busy = busy[BANK_TX];
    rx_busy = busy[BANK_RX];
    tx_select = select_force[0] >= 0 ? 1'(select_force[0]) :
        hold_valid[BANK_TX] ? hold_slot[BANK_TX] : 1'($urandom());
    rx_select = select_force[1] >= 0 ? 1'(select_force[1]) :
        hold_valid[BANK_RX] ? hold_slot[BANK_RX] : 1'($urandom());
    start = '{tx_use, rx_use};
    start_slot = '{tx_use_slot, rx_use_slot};

    @(negedge clk);

    for (int b = 0; b < Banks; b++) begin
      if (!rst_n || clear) begin
        hold_valid[b] = 1'b0;
        old_valid[b]  = 1'b0;
      end else if (start[b]) begin
        old_valid[b]  = hold_valid[b] && hold_slot[b] != start_slot[b];
        old_slot[b]   = hold_slot[b];
        old_left[b]   = $urandom_range(0, 3);
        hold_valid[b] = 1'b1;
        hold_slot[b]  = start_slot[b];
        hold_age[b]   = 0;
        starts++;
      end else begin
        hold_age[b]++;
        if (old_valid[b]) begin
          if (old_left[b] == 0) old_valid[b] = 1'b0;
          else old_left[b]--;
        end
      end
    end
    wr_valid = 1'b0;
    wr_full  = 1'b1;
    tx_use   = 1'b0;
    rx_use   = 1'b0;
  endtask

  task automatic wait_cycles(int unsigned count);
    repeat (count) tick();
  endtask

  function automatic word_t random_word();
    return $urandom();
  endfunction

  function automatic key_t random_key();
    key_t key;
    for (int w = 0; w < 2 * BlockWidth / 32; w++) key[32*w+:32] = $urandom();
    return key;
  endfunction

  // Register word w of a key: key byte 4w + k in bits 8k + 7:8k
  function automatic word_t key_word(key_t key, int unsigned word);
    word_t value;
    for (int k = 0; k < 4; k++) value[8*k+:8] = key[2*BlockWidth-8-8*(4*word+k)+:8];
    return value;
  endfunction

  // Offer a write in the coming cycle, without ending it
  function automatic void offer_write(int index, int unsigned word, word_t data, bit full = 1'b1);
    wr_valid = 1'b1;
    wr_bank  = key_bank_e'(index / KeySlots);
    wr_slot  = 1'(index % KeySlots);
    wr_word  = KeyWordIndexWidth'(word);
    wr_data  = data;
    wr_full  = full;
  endfunction

  task automatic write_word(int index, int unsigned word, word_t data, bit full = 1'b1);
    offer_write(index, word, data, full);
    tick();
  endtask

  // Write a whole key, its words in random order
  task automatic write_key(int index, key_t key, bit shuffled = 1'b1);
    int unsigned order[$];
    for (int w = 0; w < KeyWords; w++) order.push_back(w);
    if (shuffled) order.shuffle();
    foreach (order[i]) write_word(index, order[i], key_word(key, order[i]));
  endtask

  task automatic wait_fresh(int index);
    int unsigned waited = 0;
    while (!fresh_now[index]) begin
      tick();
      waited++;
      if (waited > 2 * KeyPrepCycles) begin
        `TB_ERROR(("%s never became fresh", slot_name(index)))
        return;
      end
    end
  endtask

  // Start a fresh slot as the transmitter or receiver would
  function automatic void offer_start(int index);
    if (index < KeySlots) begin
      tx_use = 1'b1;
      tx_use_slot = 1'(index);
    end else begin
      rx_use = 1'b1;
      rx_use_slot = 1'(index - KeySlots);
    end
  endfunction

  task automatic start_slot(int index);
    wait_fresh(index);
    offer_start(index);
    tick();
  endtask

  task automatic release_bank(int bank);
    hold_valid[bank] = 1'b0;
  endtask

  // Show every slot at the outputs once
  task automatic sweep_selects();
    for (int s = 0; s < KeySlots; s++) begin
      for (int b = 0; b < Banks; b++) begin
        if (!hold_valid[b] && !old_valid[b]) select_force[b] = s;
      end
      tick();
    end
    select_force = '{-1, -1};
  endtask

  task automatic do_clear(int unsigned length);
    clear = 1'b1;
    clears++;
    repeat (length) begin
      if ($urandom_range(0, 1) == 0)
        offer_write($urandom_range(0, Slots - 1), $urandom_range(0, KeyWords - 1), random_word());
      tick();
    end
    clear = 1'b0;
  endtask

  task automatic do_reset(int unsigned length);
    rst_n = 1'b0;
    resets++;
    wait_cycles(length);
    rst_n = 1'b1;
  endtask

  // Known answers: FIPS-197 Appendix A.3 and GCM test case 13
  task automatic check_known_answers();
    key_t fips_key = 256'h603deb1015ca71be2b73aef0857d77811f352c073b6108d72d9810a30914dff4;
    int   tx_slot = slot_of(BANK_TX, 1'b0);
    int   rx_slot = slot_of(BANK_RX, 1'b1);
    write_key(tx_slot, fips_key, 1'b0);
    write_key(rx_slot, '0, 1'b1);
    wait_fresh(tx_slot);
    wait_fresh(rx_slot);
    select_force = '{0, 1};
    tick();
    if (tx_round_keys[2][127:96] != 32'h9ba35411 || tx_round_keys[14][31:0] != 32'h706c631e) begin
      `TB_ERROR(
        ("FIPS-197 A.3: w[8] %h w[59] %h", tx_round_keys[2][127:96], tx_round_keys[14][31:0]))
    end
    if (rx_h_powers[0] != 128'hdc95c078a2408989ad48a21492842087) begin
      `TB_ERROR(("GCM test case 13: H %h", rx_h_powers[0]))
    end
    select_force = '{-1, -1};
    $display("known answers: FIPS-197 A.3 w[8] and w[59], GCM test case 13 H checked");
  endtask

  // Random keys into all four slots, the words of all slots interleaved in random order
  task automatic run_all_slots(int unsigned rounds);
    for (int round = 0; round < int'(rounds); round++) begin
      key_t keys[Slots];
      int unsigned order[$];
      for (int s = 0; s < Slots; s++) begin
        keys[s] = random_key();
        for (int w = 0; w < KeyWords; w++) order.push_back(KeyWords * s + w);
      end
      order.shuffle();
      foreach (order[i]) begin
        int s = order[i] / KeyWords;
        int w = order[i] % KeyWords;
        write_word(s, w, key_word(keys[s], w));
        if ($urandom_range(0, 3) == 0) wait_cycles($urandom_range(1, 30));
      end
      for (int s = 0; s < Slots; s++) wait_fresh(s);
      sweep_selects();
    end
    $display("all slots: %0d rounds of four random keys in random word order, %0d keys checked",
             rounds, keys_checked);
  endtask

  // Last words of all four slots in back-to-back cycles
  task automatic run_queued(int unsigned rounds);
    longint worst = 0;
    for (int round = 0; round < int'(rounds); round++) begin
      key_t keys[Slots];
      int unsigned last[Slots];
      int unsigned order[$];
      do_clear(1);
      for (int s = 0; s < Slots; s++) begin
        keys[s] = random_key();
        last[s] = $urandom_range(0, KeyWords - 1);
        for (int w = 0; w < KeyWords; w++) begin
          if (w != int'(last[s])) write_word(s, w, key_word(keys[s], w));
        end
        order.push_back(s);
      end
      wait_cycles($urandom_range(0, 40));
      order.shuffle();
      foreach (order[i])
      write_word(order[i], last[order[i]], key_word(keys[order[i]], last[order[i]]));
      for (int s = 0; s < Slots; s++) wait_fresh(s);
      sweep_selects();
      for (int s = 0; s < Slots; s++) if (latency_model[s] > worst) worst = latency_model[s];
      if (round == 0) begin
        $display("queued: fresh after %0d, %0d, %0d and %0d cycles", latency_model[order[0]],
                 latency_model[order[1]], latency_model[order[2]], latency_model[order[3]]);
      end
    end
    $display("queued: %0d rounds of four slots finished back to back, worst %0d cycles (bound %0d)",
             rounds, worst, KeyPrepCycles);
  endtask

  // One slot written in every cycle while another waits
  task automatic run_hammer();
    longint worst = 0;
    for (int waiting = 0; waiting < Slots; waiting++) begin
      for (int step = 1; step < Slots; step++) begin
        int other = (waiting + step) % Slots;
        int unsigned cycles = 0;
        string name = slot_name(waiting);
        do_clear(1);
        write_key(other, random_key());
        write_key(waiting, random_key());
        while (!fresh_now[waiting] && cycles <= KeyPrepCycles + 8) begin
          write_word(other, $urandom_range(0, KeyWords - 1), random_word());
          cycles++;
        end
        tick();
        if (!fresh_now[waiting]) begin
          `TB_ERROR(("%s not prepared while %s was written in every cycle", name, slot_name(other)))
        end else if (latency_model[waiting] > worst) begin
          worst = latency_model[waiting];
        end
      end
    end
    $display("hammer: a slot written in every cycle held another up for at most %0d cycles", worst);
  endtask

  // Refused writes: partial strobes, busy slots, the start cycle and clear cycles
  task automatic run_refused();
    key_t key = random_key();
    int tx_slot = slot_of(BANK_TX, 1'b1);
    int rx_slot = slot_of(BANK_RX, 1'b0);
    longint refused_start = writes_refused;

    // Partial strobes on the last word keep the slot from ever becoming fresh
    do_clear(1);
    for (int w = 0; w < KeyWords - 1; w++) write_word(tx_slot, w, key_word(key, w));
    write_word(tx_slot, KeyWords - 1, key_word(key, KeyWords - 1), 1'b0);
    wait_cycles(4 * KeyPrepCycles / 16);
    if (fresh_now[tx_slot]) `TB_ERROR(("a write with partial strobes made a slot fresh"))
    write_word(tx_slot, KeyWords - 1, key_word(key, KeyWords - 1));
    wait_fresh(tx_slot);

    // A busy slot takes no write and keeps its keys
    start_slot(tx_slot);
    for (int w = 0; w < KeyWords; w++) begin
      write_word(tx_slot, w, random_word(), 1'($urandom()));
      if ($urandom_range(0, 1) == 0) wait_cycles($urandom_range(1, 5));
    end
    wait_cycles(20);
    release_bank(BANK_TX);
    tick();

    // A write in the start cycle of its slot
    write_key(rx_slot, random_key());
    wait_fresh(rx_slot);
    offer_start(rx_slot);
    offer_write(rx_slot, $urandom_range(0, KeyWords - 1), random_word());
    tick();
    wait_cycles(10);
    release_bank(BANK_RX);
    tick();

    // Writes in clear cycles
    write_key(rx_slot, random_key());
    do_clear(3);
    offer_write(rx_slot, 0, random_word());
    clear = 1'b1;
    tick();
    clear = 1'b0;
    wait_cycles(40);
    if (fresh_now[rx_slot]) `TB_ERROR(("a write in a clear cycle was taken"))
    $display("refused: %0d writes refused (partial strobes, busy slot, start cycle, clear)",
             writes_refused - refused_start);
  endtask

  // Rewrites of a fresh slot and of a slot in preparation, at every step of the preparation
  task automatic run_rewrite(int unsigned offsets);
    int index = slot_of(BANK_RX, 1'b1);
    for (int offset = 0; offset < int'(offsets); offset++) begin
      key_t key = random_key();
      write_key(index, key);
      wait_cycles(offset);
      write_word(index, $urandom_range(0, KeyWords - 1), random_word());
      wait_fresh(index);
      sweep_selects();
    end
    $display("rewrite: fresh slot and slot in preparation rewritten at %0d offsets", offsets);
  endtask

  // A started slot keeps its keys while busy and needs all eight words again
  task automatic run_use_stale();
    int   index = slot_of(BANK_TX, 1'b0);
    key_t key = random_key();
    write_key(index, key);
    start_slot(index);
    if (fresh_now[index]) `TB_ERROR(("%s still fresh after its start", slot_name(index)))
    wait_cycles(50);
    release_bank(BANK_TX);
    wait_cycles(3 * KeyPrepCycles / 16);
    if (fresh_now[index]) `TB_ERROR(("%s fresh again without a write", slot_name(index)))
    for (int w = 0; w < KeyWords - 1; w++) write_word(index, w, key_word(key, w));
    wait_cycles(KeyPrepCycles / 8);
    if (fresh_now[index]) `TB_ERROR(("%s fresh after seven words", slot_name(index)))
    write_word(index, KeyWords - 1, key_word(key, KeyWords - 1));
    wait_fresh(index);
    $display("use: started slot stale from the next cycle, keys held while busy");
  endtask

  // Clear at every step of a preparation, and a write in the first cycle after it
  task automatic run_clear(int unsigned offsets);
    for (int offset = 0; offset < int'(offsets); offset++) begin
      int   index = $urandom_range(0, Slots - 1);
      int   other = (index + 1 + $urandom_range(0, Slots - 2)) % Slots;
      key_t key = random_key();
      write_key(other, random_key());
      write_key(index, key);
      wait_cycles(offset);
      do_clear($urandom_range(1, 4));
      sweep_selects();
      write_key(index, key);
      wait_fresh(index);
      if (fresh_now[other]) `TB_ERROR(("%s fresh after a clear", slot_name(other)))
    end

    // Write in the first cycle after the clear falls
    write_key(0, random_key());
    do_clear(2);
    write_key(0, random_key());
    wait_fresh(0);
    $display("clear: %0d clears in preparation, writes in the first cycle after each", offsets);
  endtask

  // Resets in preparation and with slots busy, then a write in the first cycle after reset
  task automatic run_reset(int unsigned offsets);
    for (int offset = 0; offset < int'(offsets); offset++) begin
      int index = $urandom_range(0, Slots - 1);
      write_key(index, random_key());
      if (offset % 2 == 1) begin
        start_slot(index);
        write_key((index + 1) % Slots, random_key());
      end
      wait_cycles(offset);
      do_reset($urandom_range(1, 3));
      write_key(index, random_key());
      sweep_selects();
      wait_fresh(index);
    end
    $display("reset: %0d resets in preparation or with a slot busy, write in the first cycle after",
             offsets);
  endtask

  // Random traffic: writes, refused writes, starts, switches, releases, clears and resets
  task automatic run_random(int unsigned cycles);
    for (int i = 0; i < int'(cycles); i++) begin
      int unsigned draw = $urandom_range(0, 999);
      if (draw < 2) begin
        do_clear($urandom_range(1, 4));
      end else if (draw < 3) begin
        do_reset($urandom_range(1, 3));
      end else begin
        if ($urandom_range(0, 1) == 0) begin
          int index = $urandom_range(0, Slots - 1);
          int unsigned word = $urandom_range(0, KeyWords - 1);
          if ($urandom_range(0, 3) != 0) begin
            for (int w = 0; w < KeyWords; w++) begin
              if (!written_model[index][w]) begin
                word = w;
                break;
              end
            end
          end
          offer_write(index, word, random_word(), $urandom_range(0, 19) != 0);
        end
        for (int b = 0; b < Banks; b++) begin
          int unsigned pick = $urandom_range(0, KeySlots - 1);
          int index = KeySlots * b + int'(pick);
          if (!clear && fresh_now[index] && $urandom_range(0, 29) == 0) offer_start(index);
          else if (hold_valid[b] && hold_age[b] > 0 && $urandom_range(0, 99) == 0) release_bank(b);
        end
        tick();
      end
    end
    $display("random: %0d cycles, %0d starts, %0d clears, %0d resets so far", cycles, starts,
             clears, resets);
  endtask

  int seed_value = 1;

  // Reset from time 0 with a falling edge, so that the unit never runs from unknown state
  initial begin
    rst_n = 1'b0;
    if ($value$plusargs("seed=%d", seed_value)) process::self().srandom(seed_value);
    for (int s = 0; s < Slots; s++) begin
      last_word_cycle[s] = 0;
      latency_model[s] = 0;
      key_seen[s] = 1'b0;
    end
    for (int b = 0; b < Banks; b++) begin
      hold_valid[b] = 1'b0;
      old_valid[b]  = 1'b0;
      hold_age[b]   = 0;
    end

    // A write in the first cycle after the first reset
    wait_cycles(3);
    rst_n = 1'b1;
    write_key(slot_of(BANK_RX, 1'b0), random_key());
    wait_fresh(slot_of(BANK_RX, 1'b0));
    tick();
    $display("start: write in the first cycle after reset taken, fresh after %0d cycles",
             latency_model[slot_of(BANK_RX, 1'b0)]);

    check_known_answers();
    run_all_slots(6);
    run_queued(6);
    run_hammer();
    run_refused();
    run_rewrite(24);
    run_use_stale();
    run_clear(24);
    run_reset(8);
    run_random(60_000);
    wait_cycles(KeyPrepCycles / 8);

    $display(
      "totals: %0d writes taken, %0d refused (%0d partial, %0d busy or starting, %0d in clear)",
      writes_taken, writes_refused, refused_partial, refused_held, refused_clear);
    $display(
      "totals: %0d preparations, %0d keys checked at the outputs, worst %0d cycles to fresh (bound %0d)",
      preparations, keys_checked, latency_max, KeyPrepCycles);
    $display(
      "totals: %0d checks of busy slots, %0d of cleared slots, %0d starts, %0d clears, %0d resets",
      held_checks, zero_checks, starts, clears, resets);
    if (preparations == 0 || keys_checked == 0 || held_checks == 0 || zero_checks == 0 ||
        refused_partial == 0 || refused_held == 0 || refused_clear == 0 || resets == 0) begin
      `TB_ERROR(("a part of the stimulus was never seen"))
    end
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    repeat (WatchdogCycles) @(negedge clk);
    $fatal(1, "watchdog expired");
  end

endmodule
