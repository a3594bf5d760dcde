// AES and GHASH unit testbench

`timescale 1ns / 1ps

`define TB_ERROR(args) \
  begin \
    errors++; \
    $error args; \
  end

module tb_crypto;
  import jy_crypto_pkg::*;

  localparam int unsigned Blocks = 4;
  localparam int unsigned TagWidth = 16;
  localparam int unsigned CountWidth = $clog2(Blocks + 1);
  localparam int unsigned AesLatency = RoundKeys;
  localparam int unsigned GhashLatency = 4;
  localparam int unsigned VectorBytes = 512;
  localparam int unsigned VectorBits = 8 * VectorBytes;
  localparam longint WatchdogCycles = 2_000_000;

  typedef logic [VectorBits-1:0] vector_t;
  typedef logic [2*BlockWidth-1:0] key_t;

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
  import "DPI-C" function int jy_crypto_gcm(
    input  bit [2*BlockWidth-1:0] key,
    input  bit [  VectorBits-1:0] iv,
    input  int                    iv_bytes,
    input  bit [  VectorBits-1:0] aad,
    input  int                    aad_bytes,
    input  bit [  VectorBits-1:0] plain,
    input  int                    plain_bytes,
    output bit [  VectorBits-1:0] cipher,
    output bit [  BlockWidth-1:0] tag
  );
  import "DPI-C" function int jy_crypto_self_check(
    input int seed,
    input int cases
  );

  typedef struct {
    longint              cycle;
    logic [TagWidth-1:0] tag;
    block_t [Blocks-1:0] blocks;
  } aes_expect_t;

  typedef struct {
    longint              cycle;
    block_t              hash;
    logic [MacWidth-1:0] mac;
  } mac_expect_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;
  int unsigned errors = 0;

  // AES ports
  logic aes_clear = 1'b0;
  block_t [RoundKeys-1:0] round_keys = '0;
  logic aes_valid = 1'b0;
  logic [TagWidth-1:0] aes_tag = '0;
  block_t [Blocks-1:0] aes_in = '0;
  logic aes_out_valid;
  logic [TagWidth-1:0] aes_out_tag;
  block_t [Blocks-1:0] aes_out;

  // GHASH ports
  logic ghash_clear = 1'b0;
  block_t [Blocks-1:0] h_powers = '0;
  logic ghash_valid = 1'b0;
  logic ghash_start = 1'b0;
  logic ghash_last = 1'b0;
  logic [CountWidth-1:0] ghash_count = '0;
  block_t [Blocks-1:0] ghash_in = '0;
  logic [MacWidth-1:0] ghash_mask = '0;
  logic mac_valid;
  logic [MacWidth-1:0] mac;
  block_t hash;

  // Scoreboards
  key_t aes_key = '0;
  aes_expect_t aes_expected[$];
  block_t [Blocks-1:0] aes_results[logic [TagWidth-1:0]];
  mac_expect_t mac_expected[$];
  block_t last_hash;
  logic [MacWidth-1:0] last_mac;
  longint aes_groups = 0;
  longint aes_checked = 0;
  longint aes_dropped = 0;
  longint ghash_groups = 0;
  longint macs_checked = 0;
  longint macs_dropped = 0;
  int unsigned resets = 0;
  int unsigned count_seen[Blocks+1];

  always #1.25 clk = ~clk;

  jy_aes #(
    .Blocks  (Blocks),
    .TagWidth(TagWidth)
  ) u_aes (
    .clk_i       (clk),
    .rst_ni      (rst_n),
    .clear_i     (aes_clear),
    .round_keys_i(round_keys),
    .valid_i     (aes_valid),
    .tag_i       (aes_tag),
    .block_i     (aes_in),
    .valid_o     (aes_out_valid),
    .tag_o       (aes_out_tag),
    .block_o     (aes_out)
  );

  jy_ghash #(
    .Blocks(Blocks)
  ) u_ghash (
    .clk_i      (clk),
    .rst_ni     (rst_n),
    .clear_i    (ghash_clear),
    .h_powers_i (h_powers),
    .valid_i    (ghash_valid),
    .start_i    (ghash_start),
    .last_i     (ghash_last),
    .count_i    (ghash_count),
    .block_i    (ghash_in),
    .mask_i     (ghash_mask),
    .mac_valid_o(mac_valid),
    .mac_o      (mac),
    .hash_o     (hash)
  );

  // Check outputs, then drop what a clear or reset cuts, then take the new inputs
  always @(posedge clk) begin
    cycle <= cycle + 1;

    if (aes_out_valid) begin
      if (aes_expected.size() == 0) begin
        `TB_ERROR(("cycle %0d: AES output with nothing in flight", cycle))
      end else begin
        aes_expect_t head;
        head = aes_expected.pop_front();
        if (cycle - head.cycle != AesLatency) begin
          `TB_ERROR(
            ("cycle %0d: AES latency %0d, expected %0d", cycle, cycle - head.cycle, AesLatency))
        end
        if (aes_out_tag != head.tag) begin
          `TB_ERROR(("cycle %0d: AES tag %h, expected %h", cycle, aes_out_tag, head.tag))
        end
        if (aes_out != head.blocks) begin
          `TB_ERROR(("cycle %0d: AES tag %h blocks differ from the library", cycle, head.tag))
          for (int b = 0; b < Blocks; b++) begin
            $display("  block %0d: seen %h expected %h", b, aes_out[b], head.blocks[b]);
          end
        end
        aes_results[aes_out_tag] = aes_out;
        aes_checked++;
      end
    end

    if (mac_valid) begin
      if (mac_expected.size() == 0) begin
        `TB_ERROR(("cycle %0d: MAC with no epoch closed", cycle))
      end else begin
        mac_expect_t head;
        head = mac_expected.pop_front();
        if (cycle - head.cycle != GhashLatency) begin
          `TB_ERROR(
            ("cycle %0d: MAC latency %0d, expected %0d", cycle, cycle - head.cycle, GhashLatency))
        end
        if (hash != head.hash || mac != head.mac) begin
          `TB_ERROR(
            ("cycle %0d: hash %h MAC %h, expected %h and %h", cycle, hash, mac, head.hash, head.mac))
        end
        last_hash = hash;
        last_mac  = mac;
        macs_checked++;
      end
    end

    if (!rst_n) begin
      aes_dropped += aes_expected.size();
      macs_dropped += mac_expected.size();
      aes_expected.delete();
      mac_expected.delete();
    end else begin
      if (aes_clear) begin
        while (aes_expected.size() > 0 && aes_expected[$].cycle > cycle - AesLatency) begin
          void'(aes_expected.pop_back());
          aes_dropped++;
        end
      end
      if (ghash_clear) begin
        while (mac_expected.size() > 0 && mac_expected[$].cycle > cycle - GhashLatency) begin
          void'(mac_expected.pop_back());
          macs_dropped++;
        end
      end
      if (aes_valid && !aes_clear) begin
        aes_expect_t item;
        item.cycle = cycle;
        item.tag   = aes_tag;
        for (int b = 0; b < Blocks; b++) begin
          block_t out;
          jy_crypto_aes(aes_key, aes_in[b], out);
          item.blocks[b] = out;
        end
        aes_expected.push_back(item);
        aes_groups++;
      end
      if (ghash_valid && !ghash_clear) begin
        count_seen[ghash_count]++;
        if (ghash_start) jy_crypto_ghash_clear();
        for (int b = 0; b < int'(ghash_count); b++) begin
          jy_crypto_ghash_block(h_powers[0], ghash_in[b]);
        end
        ghash_groups++;
        if (ghash_last) begin
          mac_expect_t item;
          item.cycle = cycle;
          jy_crypto_ghash_value(item.hash);
          item.mac = item.hash[BlockWidth-1-:MacWidth] ^ ghash_mask;
          mac_expected.push_back(item);
        end
      end
    end
  end

  // Tasks drive the inputs with blocking writes after the falling edge, because Verilator dropped
  // some of their nonblocking writes here
  task automatic wait_cycles(int unsigned count);
    repeat (count) @(negedge clk);
  endtask

  function automatic block_t random_block();
    block_t block;
    for (int w = 0; w < BlockWidth / 32; w++) block[32*w+:32] = $urandom();
    return block;
  endfunction

  function automatic block_t [Blocks-1:0] random_group();
    block_t [Blocks-1:0] group;
    for (int b = 0; b < Blocks; b++) group[b] = random_block();
    return group;
  endfunction

  function automatic key_t random_key();
    return {random_block(), random_block()};
  endfunction

  // Byte string of a vector, first byte in the top bits
  function automatic byte_t vector_byte(vector_t vector, int unsigned index);
    return vector[VectorBits-8-8*index+:8];
  endfunction

  function automatic block_t vector_block(vector_t vector, int unsigned index, int unsigned bytes);
    block_t block = '0;
    for (int j = 0; j < int'(BlockBytes); j++) begin
      if (BlockBytes * index + j < bytes)
        block[BlockWidth-8-8*j+:8] = vector_byte(vector, BlockBytes * index + j);
    end
    return block;
  endfunction

  // A literal of the given length in bytes, moved to the top of a vector
  function automatic vector_t left(vector_t value, int unsigned bytes);
    return value << (VectorBits - 8 * bytes);
  endfunction

  // Load a key once the pipeline holds no block of the old one
  task automatic aes_load_key(key_t key);
    logic [RoundKeys*BlockWidth-1:0] expanded;
    while (aes_expected.size() > 0) @(negedge clk);
    jy_crypto_round_keys(key, expanded);
    aes_key = key;
    round_keys = expanded;
  endtask

  // Encrypt blocks in groups, with random gaps, and return the results in order
  task automatic aes_batch(input block_t blocks[$], output block_t results[$]);
    int unsigned groups = (blocks.size() + Blocks - 1) / Blocks;
    aes_results.delete();
    for (int g = 0; g < int'(groups); g++) begin
      block_t [Blocks-1:0] group = random_group();
      for (int b = 0; b < Blocks; b++) begin
        if (Blocks * g + b < blocks.size()) group[b] = blocks[Blocks*g+b];
      end
      aes_valid = 1'b1;
      aes_tag   = TagWidth'(g);
      aes_in    = group;
      @(negedge clk);
      aes_valid = 1'b0;
      if ($urandom_range(0, 3) == 0) wait_cycles($urandom_range(1, 3));
    end
    aes_valid = 1'b0;
    while (aes_expected.size() > 0) @(negedge clk);
    results.delete();
    for (int i = 0; i < blocks.size(); i++)
      results.push_back(aes_results[TagWidth'(i/Blocks)][i%Blocks]);
  endtask

  // Load H and its powers from the reference multiply
  task automatic ghash_load_h(block_t h);
    block_t [Blocks-1:0] powers;
    powers[0] = h;
    for (int k = 1; k < Blocks; k++) jy_crypto_gf128_mul(powers[k-1], h, powers[k]);
    h_powers = powers;
  endtask

  // Hash blocks as one epoch in groups of random size, the last one closing it with the mask. A
  // clear goes with group clear_at and ends the epoch there, or after the last group for
  // clear_at equal to the group count.
  task automatic ghash_epoch(input block_t blocks[$], input logic [MacWidth-1:0] mask,
                             input bit full_groups, input int clear_at = -1);
    int unsigned index = 0;
    int number = 0;
    while (index < blocks.size()) begin
      block_t [Blocks-1:0] group = random_group();
      int unsigned left_over = blocks.size() - index;
      int unsigned count = full_groups ? Blocks : $urandom_range(1, Blocks);
      if (count > left_over) count = left_over;
      ghash_valid = 1'b1;
      ghash_start = (index == 0);
      ghash_last  = (index + count == blocks.size());
      ghash_count = CountWidth'(count);
      ghash_mask  = mask;
      ghash_clear = (number == clear_at);
      for (int b = 0; b < int'(count); b++) group[b] = blocks[index+b];
      ghash_in = group;
      index += count;
      @(negedge clk);
      ghash_valid = 1'b0;
      ghash_start = 1'($urandom());
      ghash_last  = 1'($urandom());
      ghash_clear = 1'b0;
      if (number == clear_at) return;
      number++;
      if ($urandom_range(0, 3) == 0) wait_cycles($urandom_range(1, 2));
    end
    if (number == clear_at) begin
      wait_cycles($urandom_range(0, GhashLatency));
      ghash_clear = 1'b1;
      @(negedge clk);
      ghash_clear = 1'b0;
    end
  endtask

  task automatic ghash_drain();
    while (mac_expected.size() > 0) @(negedge clk);
  endtask

  // Blocks of A and C, zero-padded, and the length block
  function automatic void gcm_hash_blocks(ref block_t blocks[$], input vector_t aad,
                                          input int unsigned aad_bytes, input vector_t text,
                                          input int unsigned text_bytes);
    blocks.delete();
    for (int i = 0; i < int'((aad_bytes + 15) / 16); i++)
    blocks.push_back(vector_block(aad, i, aad_bytes));
    for (int i = 0; i < int'((text_bytes + 15) / 16); i++)
    blocks.push_back(vector_block(text, i, text_bytes));
    blocks.push_back({64'(aad_bytes * 8), 64'(text_bytes * 8)});
  endfunction

  // AES-256-GCM through both units: H, the pre-counter block, keystream, hash and tag
  task automatic gcm_run(input key_t key, input vector_t iv, input int unsigned iv_bytes,
                         input vector_t aad, input int unsigned aad_bytes, input vector_t plain,
                         input int unsigned plain_bytes, output block_t h, output vector_t cipher,
                         output block_t ghash_value, output logic [MacWidth-1:0] tag);
    block_t blocks[$];
    block_t results[$];
    block_t pre_counter;
    block_t mask_block;
    int unsigned text_blocks = (plain_bytes + 15) / 16;

    // Hash key
    aes_load_key(key);
    blocks = '{'0};
    aes_batch(blocks, results);
    h = results[0];
    ghash_load_h(h);

    // Pre-counter block, hashed when the IV is not 96 bits
    if (iv_bytes == 12) begin
      pre_counter = vector_block(iv, 0, 12) | block_t'(1);
    end else begin
      blocks.delete();
      for (int i = 0; i < int'((iv_bytes + 15) / 16); i++)
      blocks.push_back(vector_block(iv, i, iv_bytes));
      blocks.push_back({64'd0, 64'(iv_bytes * 8)});
      @(negedge clk);
      ghash_epoch(blocks, '0, 1'b0);
      ghash_drain();
      pre_counter = last_hash;
    end

    // Tag mask and keystream
    blocks.delete();
    blocks.push_back(pre_counter);
    for (int i = 1; i <= int'(text_blocks); i++) begin
      blocks.push_back({pre_counter[BlockWidth-1:32], pre_counter[31:0] + 32'(i)});
    end
    aes_batch(blocks, results);
    mask_block = results[0];
    cipher = '0;
    for (int i = 0; i < int'(plain_bytes); i++) begin
      cipher[VectorBits-8-8*i+:8] = vector_byte(plain, i) ^
        results[1+i/16][BlockWidth-8-8*(i%16)+:8];
    end

    // Hash and tag
    gcm_hash_blocks(blocks, aad, aad_bytes, cipher, plain_bytes);
    ghash_epoch(blocks, mask_block[BlockWidth-1-:MacWidth], 1'b0);
    ghash_drain();
    ghash_value = last_hash;
    tag = last_mac;
  endtask

  // Known answers: FIPS-197, Appendix C.3
  task automatic check_fips197();
    block_t blocks [$];
    block_t results[$];
    aes_load_key(256'h000102030405060708090a0b0c0d0e0f101112131415161718191a1b1c1d1e1f);
    blocks = '{128'h00112233445566778899aabbccddeeff};
    aes_batch(blocks, results);
    if (results[0] != 128'h8ea2b7ca516745bfeafc49904b496089) begin
      `TB_ERROR(("FIPS-197 C.3: ciphertext %h", results[0]))
    end
    $display("known answers: FIPS-197 Appendix C.3 AES-256 checked");
  endtask

  // Known answers: "The Galois/Counter Mode of Operation (GCM)", Appendix B, test cases 13 to 18
  task automatic check_gcm_case(
    int unsigned number, key_t key, vector_t iv, int unsigned iv_bytes, vector_t aad,
    int unsigned aad_bytes, vector_t plain, int unsigned plain_bytes, block_t h_expected,
    block_t ghash_expected, vector_t cipher_expected, block_t tag_expected);
    block_t h;
    vector_t cipher;
    block_t ghash_value;
    logic [MacWidth-1:0] tag;
    gcm_run(key, iv, iv_bytes, aad, aad_bytes, plain, plain_bytes, h, cipher, ghash_value, tag);
    if (h != h_expected) `TB_ERROR(("GCM test case %0d: H %h, expected %h", number, h, h_expected))
    if (cipher != cipher_expected) begin
      `TB_ERROR(("GCM test case %0d: ciphertext differs", number))
      for (int i = 0; i < int'((plain_bytes + 15) / 16); i++) begin
        $display("  block %0d: seen %h expected %h", i, vector_block(cipher, i, plain_bytes),
                 vector_block(cipher_expected, i, plain_bytes));
      end
    end
    if (ghash_value != ghash_expected) begin
      `TB_ERROR(("GCM test case %0d: GHASH %h, expected %h", number, ghash_value, ghash_expected))
    end
    if (tag != tag_expected[BlockWidth-1-:MacWidth]) begin
      `TB_ERROR(("GCM test case %0d: tag %h, expected %h", number, tag, tag_expected))
    end
    $display("known answers: GCM test case %0d checked (H, ciphertext, GHASH, 96-bit tag)", number);
  endtask

  task automatic check_gcm_cases();
    key_t zero_key = '0;
    key_t key = 256'hfeffe9928665731c6d6a8f9467308308feffe9928665731c6d6a8f9467308308;
    vector_t plain = left(
      512'hd9313225f88406e5a55909c5aff5269a86a7a9531534f7da2e4c303d8a318a72_1c3c0c95956809532fcf0e2449a6b525b16aedf5aa0de657ba637b391aafd255,
      64
    );
    vector_t aad = left(160'hfeedfacedeadbeeffeedfacedeadbeefabaddad2, 20);
    vector_t iv = left(96'hcafebabefacedbaddecaf888, 12);
    vector_t short_iv = left(64'hcafebabefacedbad, 8);
    vector_t long_iv = left(
      480'h9313225df88406e555909c5aff5269aa6a7a9538534f7da1e4c303d2a318a728_c3c0c95156809539fcf0e2429a6b525416aedbf5a0de6a57a637b39b,
      60
    );
    vector_t cipher_15 = left(
      512'h522dc1f099567d07f47f37a32a84427d643a8cdcbfe5c0c97598a2bd2555d1aa_8cb08e48590dbb3da7b08b1056828838c5f61e6393ba7a0abcc9f662898015ad,
      64
    );
    vector_t cipher_17 = left(
      480'hc3762df1ca787d32ae47c13bf19844cbaf1ae14d0b976afac52ff7d79bba9de0_feb582d33934a4f0954cc2363bc73f7862ac430e64abe499f47c9b1f,
      60
    );
    vector_t cipher_18 = left(
      480'h5a8def2f0c9e53f1f75d7853659e2a20eeb2b22aafde6419a058ab4f6f746bf4_0fc0c3b780f244452da3ebf1c5d82cdea2418997200ef82e44ae7e3f,
      60
    );
    vector_t plain_60 = plain & left({480{1'b1}}, 60);
    vector_t cipher_16 = cipher_15 & left({480{1'b1}}, 60);
    block_t zero_h = 128'hdc95c078a2408989ad48a21492842087;
    block_t h = 128'hacbef20579b4b8ebce889bac8732dad7;

    check_gcm_case(13, zero_key, '0, 12, '0, 0, '0, 0, zero_h, '0, '0,
                   128'h530f8afbc74536b9a963b4f1c4cb738b);
    check_gcm_case(
      14, zero_key, '0, 12, '0, 0, '0, 16, zero_h, 128'h83de425c5edc5d498f382c441041ca92, left(
      128'hcea7403d4d606b6e074ec5d3baf39d18, 16), 128'hd0d1c8a799996bf0265b98b5d48ab919);
    check_gcm_case(15, key, iv, 12, '0, 0, plain, 64, h, 128'h4db870d37cb75fcb46097c36230d1612,
                   cipher_15, 128'hb094dac5d93471bdec1a502270e3cc6c);
    check_gcm_case(16, key, iv, 12, aad, 20, plain_60, 60, h, 128'h8bd0c4d8aacd391e67cca447e8c38f65,
                   cipher_16, 128'h76fc6ece0f4e1768cddf8853bb2d551b);
    check_gcm_case(17, key, short_iv, 8, aad, 20, plain_60, 60, h,
                   128'h75a34288b8c68f811c52b2e9a2f97f63, cipher_17,
                   128'h3a337dbf46a792c45e454913fe2ea8f2);
    check_gcm_case(18, key, long_iv, 60, aad, 20, plain_60, 60, h,
                   128'hd5ffcf6fc5ac4d69722187421a7f170b, cipher_18,
                   128'ha44a8266ee1c8eb0c8b5d4cf5ae9f19a);
  endtask

  // Random GCM against the library's AES-256-GCM
  task automatic run_gcm_random(int unsigned cases);
    for (int n = 0; n < int'(cases); n++) begin
      key_t key = random_key();
      vector_t iv = '0;
      vector_t aad = '0;
      vector_t plain = '0;
      vector_t cipher_expected;
      block_t tag_expected;
      block_t h;
      vector_t cipher;
      block_t ghash_value;
      logic [MacWidth-1:0] tag;
      int unsigned iv_bytes = ($urandom_range(0, 3) == 0) ? $urandom_range(1, 40) : 12;
      int unsigned aad_bytes = $urandom_range(0, 70);
      int unsigned plain_bytes = $urandom_range(0, 300);
      for (int i = 0; i < int'(iv_bytes); i++) iv[VectorBits-8-8*i+:8] = 8'($urandom());
      for (int i = 0; i < int'(aad_bytes); i++) aad[VectorBits-8-8*i+:8] = 8'($urandom());
      for (int i = 0; i < int'(plain_bytes); i++) plain[VectorBits-8-8*i+:8] = 8'($urandom());
      if (jy_crypto_gcm(
          key, iv, iv_bytes, aad, aad_bytes, plain, plain_bytes, cipher_expected, tag_expected
        ) != 1) begin
        `TB_ERROR(("random GCM %0d: the library refused the case", n))
      end
      gcm_run(key, iv, iv_bytes, aad, aad_bytes, plain, plain_bytes, h, cipher, ghash_value, tag);
      if (cipher != cipher_expected) `TB_ERROR(("random GCM %0d: ciphertext differs", n))
      if (tag != tag_expected[BlockWidth-1-:MacWidth]) begin
        `TB_ERROR(("random GCM %0d: tag %h, expected %h", n, tag, tag_expected))
      end
    end
    $display("random GCM: %0d cases against the library's AES-256-GCM", cases);
  endtask

  // Random AES groups at full rate and with gaps, key changes between bursts, clears in flight
  task automatic run_aes_random(int unsigned bursts);
    int unsigned clears = 0;
    for (int burst = 0; burst < int'(bursts); burst++) begin
      int unsigned groups = $urandom_range(1, 60);
      int unsigned gap_percent = $urandom_range(0, 2) * 25;
      int unsigned clear_at = ($urandom_range(0, 4) == 0) ? $urandom_range(0, groups) : groups + 1;
      aes_load_key(random_key());
      for (int g = 0; g < int'(groups); g++) begin
        aes_valid = 1'b1;
        aes_tag = TagWidth'($urandom());
        aes_in = random_group();
        aes_clear = (g == int'(clear_at));
        clears += (g == int'(clear_at));
        @(negedge clk);
        aes_valid = 1'b0;
        aes_clear = 1'b0;
        if ($urandom_range(0, 99) < gap_percent) wait_cycles($urandom_range(1, 4));
      end
      if (clear_at == groups) begin
        wait_cycles($urandom_range(0, AesLatency));
        aes_clear = 1'b1;
        clears++;
        @(negedge clk);
        aes_clear = 1'b0;
      end
      while (aes_expected.size() > 0) @(negedge clk);
    end
    $display("random AES: %0d bursts, %0d clears", bursts, clears);
  endtask

  // Random epochs of random blocks under random hash keys, clears among them
  task automatic run_ghash_random(int unsigned epochs);
    int unsigned clears = 0;
    for (int epoch = 0; epoch < int'(epochs); epoch++) begin
      block_t blocks[$];
      int unsigned length = $urandom_range(1, 40);
      if ($urandom_range(0, 1) == 0) ghash_load_h(random_block());
      for (int i = 0; i < int'(length); i++) blocks.push_back(random_block());
      if ($urandom_range(0, 7) == 0) begin
        ghash_epoch(blocks, MacWidth'(random_block()), $urandom_range(0, 3) == 0, $urandom_range(
                    0, (length + Blocks - 1) / Blocks));
        clears++;
        ghash_drain();
      end else begin
        ghash_epoch(blocks, MacWidth'(random_block()), $urandom_range(0, 3) == 0);
        if ($urandom_range(0, 3) == 0) ghash_drain();
      end
    end
    ghash_drain();
    $display("random GHASH: %0d epochs, %0d clears", epochs, clears);
  endtask

  // Reset both units in traffic, then start again in the first cycle after reset
  task automatic run_reset_in_traffic();
    block_t blocks[$];
    aes_load_key(random_key());
    ghash_load_h(random_block());
    for (int i = 0; i < 24; i++) blocks.push_back(random_block());
    fork
      begin
        for (int g = 0; g < 12; g++) begin
          aes_valid = 1'b1;
          aes_tag = TagWidth'(g);
          aes_in = random_group();
          @(negedge clk);
        end
        aes_valid = 1'b0;
      end
      ghash_epoch(blocks, '0, 1'b1);
      begin
        wait_cycles($urandom_range(3, 8));
        rst_n = 1'b0;
        resets++;
        wait_cycles($urandom_range(1, 3));
      end
    join
    rst_n = 1'b1;
    aes_valid = 1'b0;
    ghash_valid = 1'b0;
    wait_cycles(AesLatency + 2);
    if (aes_expected.size() != 0 || mac_expected.size() != 0) begin
      `TB_ERROR(("reset left work in flight"))
    end

    // Traffic in the first cycle out of reset
    @(negedge clk);
    rst_n = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    aes_valid = 1'b1;
    aes_tag = '1;
    aes_in = random_group();
    blocks = '{random_block(), random_block()};
    fork
      begin
        @(negedge clk);
        aes_valid = 1'b0;
      end
      ghash_epoch(blocks, MacWidth'(random_block()), 1'b1);
    join
    while (aes_expected.size() > 0) @(negedge clk);
    ghash_drain();
    $display("reset: %0d resets in traffic, traffic in the first cycle after reset checked",
             resets);
  endtask

  initial begin
    int seed_value = 1;
    int failures;
    if ($value$plusargs("seed=%d", seed_value)) process::self().srandom(seed_value);

    // Reference against the library first
    failures = jy_crypto_self_check(seed_value, 40);
    if (failures != 0)
      `TB_ERROR(("reference GHASH differs from the library in %0d cases", failures))
    $display("reference: plain GHASH matches the library's AES-256-GCM tag in 40 random cases");

    wait_cycles(3);
    rst_n = 1'b1;
    wait_cycles(2);

    check_fips197();
    check_gcm_cases();
    run_aes_random(40);
    run_ghash_random(120);
    run_gcm_random(12);
    run_reset_in_traffic();

    $display(
      "totals: %0d AES groups (%0d checked, %0d dropped), %0d GHASH groups, %0d MACs checked (%0d dropped)",
      aes_groups, aes_checked, aes_dropped, ghash_groups, macs_checked, macs_dropped);
    $display("group sizes: 1 block %0d, 2 blocks %0d, 3 blocks %0d, 4 blocks %0d", count_seen[1],
             count_seen[2], count_seen[3], count_seen[4]);
    if (aes_checked == 0 || macs_checked == 0 || aes_dropped == 0 || macs_dropped == 0) begin
      `TB_ERROR(("a part of the traffic was never seen"))
    end
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    wait_cycles(WatchdogCycles);
    $fatal(1, "watchdog expired");
  end

endmodule
