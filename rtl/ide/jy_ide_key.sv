// Link encryption key slots

module jy_ide_key
  import jy_crypto_pkg::*;
  import jy_ide_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,
  input logic clear_i,

  // Key word writes
  input  logic                              wr_valid_i,
  input  key_bank_e                         wr_bank_i,
  input  logic                              wr_slot_i,
  input  logic      [KeyWordIndexWidth-1:0] wr_word_i,
  input  logic      [     KeyWordWidth-1:0] wr_data_i,
  input  logic                              wr_full_i,
  output logic                              wr_refused_o,

  // Slots held by the transmitter and the receiver
  input  logic [KeySlots-1:0] tx_busy_i,
  input  logic                tx_use_i,
  input  logic                tx_use_slot_i,
  output logic [KeySlots-1:0] tx_fresh_o,
  input  logic [KeySlots-1:0] rx_busy_i,
  input  logic                rx_use_i,
  input  logic                rx_use_slot_i,
  output logic [KeySlots-1:0] rx_fresh_o,

  // Prepared keys of the selected slots
  input  logic        tx_select_i,
  output round_keys_t tx_round_keys_o,
  output h_powers_t   tx_h_powers_o,
  input  logic        rx_select_i,
  output round_keys_t rx_round_keys_o,
  output h_powers_t   rx_h_powers_o
);

  `include "jy_assert.svh"

  // Slot s of bank b is entry 2b + s
  localparam int unsigned Slots = 2 * KeySlots;
  localparam int unsigned SlotIndexWidth = $clog2(Slots);
  localparam int unsigned WordsPerBlock = BlockWidth / KeyWordWidth;
  localparam int unsigned FirstPrepared = KeyWords / WordsPerBlock;
  localparam int unsigned RoundWidth = $clog2(RoundKeys);
  localparam int unsigned PowerIndexWidth = $clog2(HPowers);

  typedef logic [SlotIndexWidth-1:0] slot_index_t;
  typedef logic [RoundWidth-1:0] round_t;
  typedef logic [PowerIndexWidth-1:0] power_index_t;
  typedef logic [KeyWordWidth-1:0] word_t;

  typedef enum logic [1:0] {
    PREP_IDLE,
    PREP_KEYS,
    PREP_LAST,
    PREP_POWERS
  } prep_state_e;

  localparam round_t FirstRound = round_t'(FirstPrepared);
  localparam round_t LastRound = round_t'(AesRounds);
  localparam power_index_t LastPower = power_index_t'(HPowers - 1);

  // Rcon of round key 2i is x^(i-1)
  function automatic byte_t round_constant(logic [RoundWidth-2:0] half_round);
    return byte_t'(8'h01 << (half_round - 1'b1));
  endfunction

  // Round key r from round keys r - 2 and r - 1 (FIPS-197 section 5.2 with Nk = 8)
  function automatic block_t expand_step(block_t older, block_t newer, round_t round);
    word_t  substituted;
    word_t  temp;
    block_t result;
    for (int k = 0; k < 4; k++) substituted[8*k+:8] = sbox(newer[8*k+:8]);
    if (round[0]) begin
      temp = substituted;
    end else begin
      temp = {substituted[23:0], substituted[31:24]} ^
        {round_constant(round[RoundWidth-1:1]), 24'd0};
    end
    result[BlockWidth-1-:KeyWordWidth] = older[BlockWidth-1-:KeyWordWidth] ^ temp;
    for (int w = 1; w < WordsPerBlock; w++) begin
      result[BlockWidth-1-KeyWordWidth*w-:KeyWordWidth] =
          older[BlockWidth-1-KeyWordWidth*w-:KeyWordWidth] ^
          result[BlockWidth-1-KeyWordWidth*(w-1)-:KeyWordWidth];
    end
    return result;
  endfunction

  logic         [Slots-1:0]               busy;
  logic         [Slots-1:0]               used;
  logic         [Slots-1:0]               held;
  logic         [Slots-1:0]               taken;
  logic         [Slots-1:0]               touched;
  logic         [Slots-1:0]               waiting;
  slot_index_t                            wr_index;
  logic                                   wr_take;
  word_t                                  key_word;
  logic                                   wr_refused_q;
  logic         [Slots-1:0][KeyWords-1:0] written_q;
  logic         [Slots-1:0]               fresh_q;
  round_keys_t  [Slots-1:0]               keys_q;
  h_powers_t    [Slots-1:0]               powers_q;

  slot_index_t                            priority_q;
  slot_index_t                            next_slot;
  logic                                   next_found;
  prep_state_e                            prep_state_q;
  prep_state_e                            prep_state_d;
  slot_index_t                            prep_slot_q;
  round_t                                 round_q;
  power_index_t                           power_index_q;
  logic                                   prep_start;
  logic                                   prep_abort;
  logic                                   prep_finish;
  block_t                                 older_key_q;
  block_t                                 newer_key_q;
  block_t                                 cipher_q;
  block_t                                 cipher_d;
  block_t                                 hash_key_q;
  block_t                                 power_q;
  block_t                                 next_key;
  block_t                                 shifted;
  block_t                                 last_round;
  block_t                                 product;
  logic                                   key_write;
  logic                                   power_write;
  power_index_t                           power_index;
  block_t                                 power_value;

  // Decode the slot of each request
  assign busy = {rx_busy_i, tx_busy_i};

  always_comb begin
    used = '0;
    used[{BANK_TX, tx_use_slot_i}] = tx_use_i;
    used[{BANK_RX, rx_use_slot_i}] = rx_use_i;
  end

  // A slot being started is held in its start cycle too, whether or not its busy bit is up yet
  assign held = busy | used;

  // Accept or refuse a write
  assign wr_index = {wr_bank_i, wr_slot_i};
  assign wr_take = wr_valid_i && wr_full_i && !held[wr_index] && !clear_i;

  always_comb begin
    taken = '0;
    taken[wr_index] = wr_take;
  end

  assign touched = taken | used;

  // Reverse the bytes so that key byte 4w lands leftmost
  always_comb begin
    for (int k = 0; k < KeyWordWidth / 8; k++) begin
      key_word[KeyWordWidth-8-8*k+:8] = wr_data_i[8*k+:8];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_refused_q <= 1'b0;
    end else begin
      wr_refused_q <= wr_valid_i && !wr_take;
    end
  end

  assign wr_refused_o = wr_refused_q;

  // Written words and fresh bits
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q <= '0;
      fresh_q   <= '0;
    end else if (clear_i) begin
      written_q <= '0;
      fresh_q   <= '0;
    end else begin
      for (int s = 0; s < Slots; s++) begin
        if (used[s]) begin
          written_q[s] <= '0;
        end else if (taken[s]) begin
          written_q[s][wr_word_i] <= 1'b1;
        end
        if (touched[s]) begin
          fresh_q[s] <= 1'b0;
        end else if (prep_finish && prep_slot_q == slot_index_t'(s)) begin
          fresh_q[s] <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int s = 0; s < Slots; s++) waiting[s] = &written_q[s] && !fresh_q[s];
  end

  // Pick the next waiting slot, round robin from the one after the last started
  always_comb begin
    slot_index_t candidate;
    next_found = 1'b0;
    next_slot  = priority_q;
    for (int offset = 0; offset < Slots; offset++) begin
      candidate = priority_q + slot_index_t'(offset);
      if (!next_found && waiting[candidate]) begin
        next_found = 1'b1;
        next_slot  = candidate;
      end
    end
  end

  // Preparation control
  assign prep_start = (prep_state_q == PREP_IDLE) && next_found && !clear_i && !touched[next_slot];
  assign prep_abort = clear_i || touched[prep_slot_q];
  assign prep_finish = (prep_state_q == PREP_POWERS) && (power_index_q == LastPower) && !prep_abort;

  always_comb begin
    prep_state_d = prep_state_q;
    unique case (prep_state_q)
      PREP_IDLE: begin
        if (prep_start) prep_state_d = PREP_KEYS;
      end
      PREP_KEYS: begin
        if (round_q == LastRound) prep_state_d = PREP_LAST;
      end
      PREP_LAST: begin
        prep_state_d = PREP_POWERS;
      end
      PREP_POWERS: begin
        if (power_index_q == LastPower) prep_state_d = PREP_IDLE;
      end
    endcase
    if (prep_abort) prep_state_d = PREP_IDLE;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prep_state_q  <= PREP_IDLE;
      prep_slot_q   <= '0;
      priority_q    <= '0;
      round_q       <= '0;
      power_index_q <= '0;
    end else begin
      prep_state_q <= prep_state_d;
      // A chosen slot that is written in this cycle passes its turn on, so that writes to one slot
      // never hold up the others
      if (prep_state_q == PREP_IDLE && next_found) begin
        priority_q <= next_slot + 1'b1;
      end
      if (prep_start) begin
        prep_slot_q <= next_slot;
        round_q     <= FirstRound;
      end else if (prep_state_q == PREP_KEYS) begin
        round_q <= round_q + 1'b1;
      end
      if (prep_state_q == PREP_LAST) begin
        power_index_q <= power_index_t'(1);
      end else if (prep_state_q == PREP_POWERS) begin
        power_index_q <= power_index_q + 1'b1;
      end
    end
  end

  // One key schedule step and one cipher round per cycle, encrypting the zero block for H
  assign next_key = expand_step(older_key_q, newer_key_q, round_q);
  assign shifted = shift_rows(sub_bytes(cipher_q));
  assign last_round = shifted ^ newer_key_q;

  always_comb begin
    cipher_d = cipher_q;
    unique case (prep_state_q)
      PREP_IDLE: begin
        if (next_found) cipher_d = keys_q[next_slot][0];
      end
      PREP_KEYS:   cipher_d = mix_columns(shifted) ^ newer_key_q;
      PREP_LAST:   cipher_d = last_round;
      PREP_POWERS: cipher_d = cipher_q;
    endcase
  end

  // One multiply per cycle from registers to registers: H^(k+1) = H^k . H. H gets a register of
  // its own, because each of its bits drives a whole column of the multiplier and would load the
  // cipher round.
  assign product = gf128_mul(power_q, hash_key_q);

  assign key_write = (prep_state_q == PREP_KEYS);
  assign power_write = (prep_state_q == PREP_LAST) || (prep_state_q == PREP_POWERS);
  assign power_index = (prep_state_q == PREP_LAST) ? '0 : power_index_q;
  assign power_value = (prep_state_q == PREP_LAST) ? last_round : product;

  // Working registers hold key material, so they are cleared with the slots
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      older_key_q <= '0;
      newer_key_q <= '0;
      cipher_q    <= '0;
      hash_key_q  <= '0;
      power_q     <= '0;
    end else if (clear_i) begin
      older_key_q <= '0;
      newer_key_q <= '0;
      cipher_q    <= '0;
      hash_key_q  <= '0;
      power_q     <= '0;
    end else begin
      if (prep_state_q == PREP_IDLE && next_found) begin
        older_key_q <= keys_q[next_slot][0];
        newer_key_q <= keys_q[next_slot][1];
      end else if (prep_state_q == PREP_KEYS) begin
        older_key_q <= newer_key_q;
        newer_key_q <= next_key;
      end
      cipher_q <= cipher_d;
      if (prep_state_q == PREP_LAST) hash_key_q <= last_round;
      if (power_write) power_q <= power_value;
    end
  end

  // Slot contents
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      keys_q   <= '0;
      powers_q <= '0;
    end else if (clear_i) begin
      keys_q   <= '0;
      powers_q <= '0;
    end else begin
      for (int s = 0; s < Slots; s++) begin
        // Store written words as round keys 0 and 1
        for (int w = 0; w < KeyWords; w++) begin
          if (taken[s] && wr_word_i == KeyWordIndexWidth'(w)) begin
            keys_q[s][w/WordsPerBlock][BlockWidth-KeyWordWidth*(w%WordsPerBlock+1)+:KeyWordWidth]
                <= key_word;
          end
        end

        // Store prepared round keys and powers
        if (prep_slot_q == slot_index_t'(s)) begin
          for (int r = FirstPrepared; r < RoundKeys; r++) begin
            if (key_write && round_q == round_t'(r)) keys_q[s][r] <= next_key;
          end
          if (power_write) powers_q[s][power_index] <= power_value;
        end
      end
    end
  end

  // Selected slots, straight from the slot registers
  assign tx_round_keys_o = keys_q[{BANK_TX, tx_select_i}];
  assign tx_h_powers_o = powers_q[{BANK_TX, tx_select_i}];
  assign rx_round_keys_o = keys_q[{BANK_RX, rx_select_i}];
  assign rx_h_powers_o = powers_q[{BANK_RX, rx_select_i}];
  assign tx_fresh_o = fresh_q[KeySlots*BANK_TX+:KeySlots];
  assign rx_fresh_o = fresh_q[KeySlots*BANK_RX+:KeySlots];

  // Writes and preparation never change a held or fresh slot
  `JY_ASSERT(write_not_held_a, wr_take |-> !held[wr_index])
  for (genvar s = 0; s < Slots; s++) begin : g_slot_checks
    `JY_ASSERT(held_stable_a, (busy[s] && !clear_i) |=> $stable(keys_q[s]) && $stable(powers_q[s]))
    `JY_ASSERT(fresh_kept_a,
               (fresh_q[s] && !touched[s] && !clear_i) |=> fresh_q[s] && $stable(
                 keys_q[s]
               ) && $stable(
                 powers_q[s]
               ))
    `JY_ASSERT(fresh_written_a, fresh_q[s] |-> &written_q[s])
  end

  // Neighbour contract: a start takes a fresh slot, and its busy bit is up from the next cycle
  `JY_ASSERT(tx_use_fresh_a, (tx_use_i && !clear_i) |-> tx_fresh_o[tx_use_slot_i])
  `JY_ASSERT(rx_use_fresh_a, (rx_use_i && !clear_i) |-> rx_fresh_o[rx_use_slot_i])
  `JY_ASSERT(tx_use_busy_a, (tx_use_i && !clear_i) |=> tx_busy_i[$past(tx_use_slot_i)] || clear_i)
  `JY_ASSERT(rx_use_busy_a, (rx_use_i && !clear_i) |=> rx_busy_i[$past(rx_use_slot_i)] || clear_i)

  `JY_ASSERT(prep_slot_waiting_a, (prep_state_q != PREP_IDLE) |-> waiting[prep_slot_q])
  `JY_ASSERT_KNOWN(control_known_a, {wr_refused_o, tx_fresh_o, rx_fresh_o})
  `JY_ASSERT_KNOWN(keys_known_a, {tx_round_keys_o, tx_h_powers_o, rx_round_keys_o, rx_h_powers_o})

`ifdef JY_ASSERT_ON
  // Count the cycles that each slot has waited since its last word
  localparam int unsigned WaitWidth = $clog2(KeyPrepCycles) + 1;

  logic [Slots-1:0][WaitWidth-1:0] wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else begin
      for (int s = 0; s < Slots; s++) begin
        if (clear_i || touched[s] || !waiting[s]) begin
          wait_q[s] <= '0;
        end else begin
          wait_q[s] <= wait_q[s] + 1'b1;
        end
      end
    end
  end

  for (genvar s = 0; s < Slots; s++) begin : g_bound_checks
    `JY_ASSERT(prep_bound_a, waiting[s] |-> wait_q[s] < WaitWidth'(KeyPrepCycles - 1))
  end
`endif

endmodule
