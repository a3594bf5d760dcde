// C model of link encryption against known answers and the package

module tb_ide_model;
  import jy_pkg::*;
  import jy_crypto_pkg::*;
  import jy_ide_pkg::*;

  import "DPI-C" function void jy_ide_aes(
    input  bit [2*BlockWidth-1:0] key,
    input  bit [  BlockWidth-1:0] in,
    output bit [  BlockWidth-1:0] out
  );
  import "DPI-C" function void jy_ide_hash_key(
    input  bit [2*BlockWidth-1:0] key,
    output bit [  BlockWidth-1:0] h
  );
  import "DPI-C" function void jy_ide_gf128_mul(
    input  bit [BlockWidth-1:0] x,
    input  bit [BlockWidth-1:0] y,
    output bit [BlockWidth-1:0] product
  );
  import "DPI-C" function void jy_ide_ghash_step(
    input  bit [BlockWidth-1:0] h,
    input  bit [BlockWidth-1:0] hash,
    input  bit [BlockWidth-1:0] block,
    output bit [BlockWidth-1:0] result
  );
  import "DPI-C" function void jy_ide_counter_block(
    input  int                      dir,
    input  int                      kind,
    input  longint                  index,
    output bit     [BlockWidth-1:0] block
  );
  import "DPI-C" function void jy_ide_length_block(
    input  int                      flit256,
    input  longint                  flits,
    output bit     [BlockWidth-1:0] block
  );
  import "DPI-C" function void jy_ide_mac_payload(
    input  bit [MacWidth-1:0] tag,
    output bit [MacWidth-1:0] payload
  );
  import "DPI-C" function int jy_ide_self_check(
    input int seed,
    input int cases
  );
  import "DPI-C" function int jy_ide_machines(
    input int seed,
    input int flit256
  );
  import "DPI-C" function int jy_ide_rx_rules(input int flit256);
  import "DPI-C" function int jy_ide_link(
    input int seed,
    input int flit256
  );
  import "DPI-C" function int jy_ide_link_errors(
    input int seed,
    input int flit256
  );

  localparam int unsigned RandomCases = 200;

  int errors;

  task automatic expect_block(string what, block_t got, block_t want);
    if (got !== want) begin
      errors++;
      $display("ERROR: %s: model %h, expected %h", what, got, want);
    end
  endtask

  // Known answers: FIPS-197, Appendix C.3
  task automatic check_fips197();
    bit [BlockWidth-1:0] out;
    jy_ide_aes(256'h000102030405060708090a0b0c0d0e0f101112131415161718191a1b1c1d1e1f,
               128'h00112233445566778899aabbccddeeff, out);
    expect_block("FIPS-197 C.3 ciphertext", out, 128'h8ea2b7ca516745bfeafc49904b496089);
    $display("known answers: FIPS-197 Appendix C.3 AES-256 checked");
  endtask

  // Known answers: "The Galois/Counter Mode of Operation (GCM)", Appendix B, test case 14,
  // with the zero key, the zero IV and one zero block of plaintext
  task automatic check_gcm_case14();
    bit [BlockWidth-1:0] h;
    bit [BlockWidth-1:0] cipher;
    bit [BlockWidth-1:0] mask;
    bit [BlockWidth-1:0] x1;
    bit [BlockWidth-1:0] hash;
    jy_ide_hash_key('0, h);
    expect_block("GCM case 14 H", h, 128'hdc95c078a2408989ad48a21492842087);
    jy_ide_aes('0, 128'h00000000000000000000000000000002, cipher);
    expect_block("GCM case 14 C", cipher, 128'hcea7403d4d606b6e074ec5d3baf39d18);
    jy_ide_aes('0, 128'h00000000000000000000000000000001, mask);
    expect_block("GCM case 14 E(K, Y0)", mask, 128'h530f8afbc74536b9a963b4f1c4cb738b);
    jy_ide_ghash_step(h, '0, cipher, x1);
    expect_block("GCM case 14 X1", x1, 128'hfd6ab7586e556dba06d69cfe6223b262);
    jy_ide_ghash_step(h, x1, 128'h00000000000000000000000000000080, hash);
    expect_block("GCM case 14 GHASH", hash, 128'h83de425c5edc5d498f382c441041ca92);
    expect_block("GCM case 14 T", hash ^ mask, 128'hd0d1c8a799996bf0265b98b5d48ab919);
    $display("known answers: GCM Appendix B test case 14 H, C, X1, GHASH and T checked");
  endtask

  // Known answers: the counter block example and the length blocks of "Link encryption and
  // integrity", sections Keystream and Tag
  task automatic check_construction();
    bit [BlockWidth-1:0] block;
    jy_ide_counter_block(0, 0, 64'd9, block);
    expect_block("counter block of slot 1 of the third protected flit", block,
                 128'ha5000000000000000000000000000009);
    jy_ide_counter_block(1, 1, 64'hfedcba9876543210, block);
    expect_block("tag-mask counter block of the host role", block,
                 128'ha5010100_00000000_fedcba98_76543210);
    jy_ide_length_block(0, 32, block);
    expect_block("length block of 32 flits of 528 bits", block, 128'd16384);
    jy_ide_length_block(1, 255, block);
    expect_block("length block of 255 flits of 256 bytes", block, 128'd489600);

    // Every counter block of both directions and both kinds, at the first and the last index,
    // differs from the zero block
    for (int i = 0; i < 8; i++) begin
      jy_ide_counter_block(i % 2, (i / 2) % 2, i < 4 ? 64'd0 : '1, block);
      if (block == '0 || block[BlockWidth-1-:8] != CounterConstant) begin
        errors++;
        $display("ERROR: counter block %0d is %h", i, block);
      end
    end
    $display(
      "known answers: counter block example, length blocks and nonzero counter blocks checked");
  endtask

  // Compare the package's functions with the model
  task automatic check_package();
    bit [BlockWidth-1:0] model;
    block_t block;
    bit [MacWidth-1:0] tag;
    bit [MacWidth-1:0] payload;
    int unsigned mismatches;
    mismatches = 0;
    for (int n = 0; n < RandomCases; n++) begin
      logic dir;
      block_kind_e kind;
      index_t index;
      logic [EpochCountWidth-1:0] flits;
      dir   = n[0];
      kind  = block_kind_e'(n[1]);
      index = n < 4 ? '0 : n < 8 ? '1 : {$urandom(), $urandom()};
      jy_ide_counter_block(int'(dir), int'(kind), index, model);
      if (counter_block(dir, kind, index) != model) begin
        mismatches++;
        $display("ERROR: counter_block(%0d, %0d, %h) package %h model %h", dir, kind, index,
                 counter_block(dir, kind, index), model);
      end
      flits = EpochCountWidth'($urandom_range(EpochLongest528));
      jy_ide_length_block(int'(n[0]), longint'(flits), model);
      if (length_block(n[0], flits) != model) begin
        mismatches++;
        $display("ERROR: length_block(%0d, %0d) package %h model %h", n[0], flits, length_block(
                 n[0], flits), model);
      end
      tag = {$urandom(), $urandom(), $urandom()};
      jy_ide_mac_payload(tag, payload);
      if (mac_payload(tag) != payload || payload_mac(payload) != tag) begin
        mismatches++;
        $display("ERROR: mac_payload(%h) package %h model %h", tag, mac_payload(tag), payload);
      end
    end
    if (dir_of_role(ROLE_HOST) != 1'b1 || dir_of_role(ROLE_DEVICE) != 1'b0) begin
      mismatches++;
      $display("ERROR: dir_of_role gives the wrong direction byte");
    end
    block = 128'h000102030405060708090a0b0c0d0e0f;
    if (swap_bytes(block) != 128'h0f0e0d0c0b0a09080706050403020100) begin
      mismatches++;
      $display("ERROR: swap_bytes does not reverse the bytes");
    end

    // Constants that the chapter fixes
    if (IdleGap528 != 32 || IdleGap256 != 8 || MacBound != 8 || EpochLongest528 != 257
        || EpochLongest256 != 255 || EpochLenMin != 8 || EpochLenDefault != 8'h20
        || IdleCloseDefault != 10'h040 || EpochStartBit528 != 36 || EpochStartBit256 != 4
        || CT_IDE != ctl_type_e'(4'd3) || IDE_START != 4'd0 || IDE_IDLE != 4'd1 || IDE_MAC != 4'd2
        || IDE_ERR_MAC != 4'd1 || IDE_ERR_NO_EPOCH != 4'd2 || IDE_ERR_BOUND != 4'd3
        || IDE_ERR_STALE_KEY != 4'd4 || IDE_ERR_CLEAR != 4'd5 || HashBits528 != 512
        || HashBits256 != 1920) begin
      mismatches++;
      $display("ERROR: a constant of the package differs from the chapter");
    end
    errors += mismatches;
    $display("package: %0d cases of counter_block, length_block and mac_payload, %0d mismatches",
             RandomCases, mismatches);
  endtask

  initial begin
    int seed;
    errors = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    check_fips197();
    check_gcm_case14();
    check_construction();
    $display("tb_ide_model: GHASH against the crypto library's AES-256-GCM tags");
    errors += jy_ide_self_check(seed, 40);
    check_package();

    for (int flit256 = 0; flit256 < 2; flit256++) begin
      $display("tb_ide_model: %s flits", flit256 != 0 ? "256-byte" : "528-bit");
      errors += jy_ide_rx_rules(flit256);
      errors += jy_ide_machines(seed, flit256);
      errors += jy_ide_link(seed, flit256);
      errors += jy_ide_link_errors(seed, flit256);
    end

    if (errors == 0) $display("TEST PASSED");
    else $display("ERROR: %0d error(s)", errors);
    $finish;
  end
endmodule
