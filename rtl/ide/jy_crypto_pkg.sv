// AES-256 and GHASH helpers

package jy_crypto_pkg;

  // Blocks are byte strings with the first byte in bits 127:120, as FIPS-197 and SP 800-38D
  // write them
  localparam int unsigned BlockWidth = 128;
  localparam int unsigned BlockBytes = BlockWidth / 8;
  localparam int unsigned AesRounds = 14;
  localparam int unsigned RoundKeys = AesRounds + 1;
  localparam int unsigned MacWidth = 96;
  localparam int unsigned AesColumns = 4;

  typedef logic [BlockWidth-1:0] block_t;
  typedef logic [7:0] byte_t;

  typedef logic [3:0] nibble_t;

  // Maps into and out of GF((2^4)^2), with y^2 = y + 0xc over GF(2^4) reduced by x^4 + x + 1.
  // Entry i is the image of bit i. The map out of the tower also holds the matrix of the affine
  // step of FIPS-197 section 5.1.1.
  localparam byte_t [7:0] ToTower = {8'h9b, 8'h2c, 8'hb2, 8'h23, 8'h56, 8'h5a, 8'h34, 8'h01};
  localparam byte_t [7:0] FromTower = {8'hc4, 8'h28, 8'h43, 8'hc9, 8'h30, 8'hb4, 8'had, 8'h1f};
  localparam nibble_t TowerLambda = 4'hc;
  localparam byte_t SBoxConstant = 8'h63;

  // Inverse in GF(2^4), 0 for 0
  localparam nibble_t Gf16Inverse[16] = '{
    4'h0,
    4'h1,
    4'h9,
    4'he,
    4'hd,
    4'hb,
    4'h7,
    4'h6,
    4'hf,
    4'h2,
    4'hc,
    4'h5,
    4'ha,
    4'h4,
    4'h3,
    4'h8
  };

  // Multiply in GF(2^4)
  function automatic nibble_t gf16_mul(nibble_t a, nibble_t b);
    logic [6:0] product;
    product = '0;
    for (int i = 0; i < 4; i++) begin
      if (b[i]) product = product ^ (7'(a) << i);
    end
    for (int i = 6; i >= 4; i--) begin
      if (product[i]) product = product ^ (7'b0010011 << (i - 4));
    end
    return product[3:0];
  endfunction

  // Bit matrix times a byte
  function automatic byte_t linear_map(byte_t [7:0] columns, byte_t value);
    byte_t result;
    result = '0;
    for (int i = 0; i < 8; i++) begin
      if (value[i]) result = result ^ columns[i];
    end
    return result;
  endfunction

  // S-box of FIPS-197 section 5.1.1, inverted in the composite field, which is far smaller than a
  // 256-entry table for a few more levels of logic
  function automatic byte_t sbox(byte_t value);
    byte_t   tower;
    nibble_t high;
    nibble_t low;
    nibble_t norm;
    nibble_t norm_inverse;
    byte_t   inverse;
    tower = linear_map(ToTower, value);
    high = tower[7:4];
    low = tower[3:0];
    norm = gf16_mul(gf16_mul(high, high), TowerLambda) ^ gf16_mul(high, low) ^ gf16_mul(low, low);
    norm_inverse = Gf16Inverse[norm];
    inverse = {gf16_mul(high, norm_inverse), gf16_mul(high ^ low, norm_inverse)};
    return linear_map(FromTower, inverse) ^ SBoxConstant;
  endfunction

  // Byte of a block, byte 0 leftmost
  function automatic byte_t block_byte(block_t block, int unsigned index);
    return block[BlockWidth-8-8*index+:8];
  endfunction

  // SubBytes
  function automatic block_t sub_bytes(block_t block);
    block_t result;
    for (int i = 0; i < BlockBytes; i++) begin
      result[BlockWidth-8-8*i+:8] = sbox(block_byte(block, i));
    end
    return result;
  endfunction

  // Multiply by x in GF(2^8)
  function automatic byte_t xtime(byte_t value);
    return {value[6:0], 1'b0} ^ (value[7] ? 8'h1b : 8'h00);
  endfunction

  // ShiftRows: row r of column c takes the byte of column c + r
  function automatic block_t shift_rows(block_t block);
    block_t result;
    for (int c = 0; c < AesColumns; c++) begin
      for (int r = 0; r < 4; r++) begin
        result[BlockWidth-8-8*(4*c+r)+:8] = block_byte(block, 4 * ((c + r) % AesColumns) + r);
      end
    end
    return result;
  endfunction

  // MixColumns
  function automatic block_t mix_columns(block_t block);
    block_t result;
    byte_t  column [4];
    byte_t  doubled[4];
    byte_t  sum;
    for (int c = 0; c < AesColumns; c++) begin
      for (int r = 0; r < 4; r++) begin
        column[r]  = block_byte(block, 4 * c + r);
        doubled[r] = xtime(column[r]);
      end
      sum = column[0] ^ column[1] ^ column[2] ^ column[3];

      // Each byte is 2a ^ 3b ^ c ^ d, written as sum ^ 2(a ^ b) ^ a
      for (int r = 0; r < 4; r++) begin
        result[BlockWidth-8-8*(4*c+r)+:8] = sum ^ column[r] ^ doubled[r] ^ doubled[(r+1)%4];
      end
    end
    return result;
  endfunction

  // Multiply in GF(2^128) as SP 800-38D defines it. Bit 127 of a block, the leftmost, is the
  // coefficient of x^0, and the product is reduced by x^128 + x^7 + x^2 + x + 1.
  function automatic block_t gf128_mul(block_t x, block_t y);
    logic [BlockWidth-1:0] a;
    logic [BlockWidth-1:0] b;
    logic [2*BlockWidth-2:0] product;
    logic [BlockWidth-2:0] high;
    logic [BlockWidth+5:0] folded;
    logic [5:0] over;
    logic [BlockWidth-1:0] reduced;
    block_t result;

    // Reflect into polynomial order
    for (int i = 0; i < BlockWidth; i++) begin
      a[i] = x[BlockWidth-1-i];
      b[i] = y[BlockWidth-1-i];
    end

    // Multiply without carries
    product = '0;
    for (int i = 0; i < BlockWidth; i++) begin
      if (a[i]) product = product ^ ((2 * BlockWidth - 1)'(b) << i);
    end

    // Fold the high half twice
    high = product[2*BlockWidth-2:BlockWidth];
    folded = {6'b0, product[BlockWidth-1:0]} ^ {7'b0, high} ^ {6'b0, high, 1'b0} ^
        {5'b0, high, 2'b0} ^ {high, 7'b0};
    over = folded[BlockWidth+5:BlockWidth];
    reduced = folded[BlockWidth-1:0] ^ {122'b0, over} ^ {121'b0, over, 1'b0} ^
        {120'b0, over, 2'b0} ^ {115'b0, over, 7'b0};

    // Reflect back
    for (int i = 0; i < BlockWidth; i++) result[BlockWidth-1-i] = reduced[i];
    return result;
  endfunction

endpackage
