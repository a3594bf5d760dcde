// AES-256 encryption pipeline

module jy_aes
  import jy_crypto_pkg::*;
#(
  parameter int unsigned Blocks   = 4,
  parameter int unsigned TagWidth = 8
) (
  input  logic                   clk_i,
  input  logic                   rst_ni,
  input  logic                   clear_i,
  input  block_t [RoundKeys-1:0] round_keys_i,
  input  logic                   valid_i,
  input  logic   [ TagWidth-1:0] tag_i,
  input  block_t [   Blocks-1:0] block_i,
  output logic                   valid_o,
  output logic   [ TagWidth-1:0] tag_o,
  output block_t [   Blocks-1:0] block_o
);

  `include "jy_assert.svh"

  localparam int unsigned Stages = RoundKeys;
  localparam int unsigned Columns = 4;

  // Multiply by x in GF(2^8)
  function automatic byte_t xtime(byte_t value);
    return {value[6:0], 1'b0} ^ (value[7] ? 8'h1b : 8'h00);
  endfunction

  // ShiftRows: row r of column c takes the byte of column c + r
  function automatic block_t shift_rows(block_t block);
    block_t result;
    for (int c = 0; c < Columns; c++) begin
      for (int r = 0; r < 4; r++) begin
        result[BlockWidth-8-8*(4*c+r)+:8] = block_byte(block, 4 * ((c + r) % Columns) + r);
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
    for (int c = 0; c < Columns; c++) begin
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

  logic   [Stages-1:0]               valid_q;
  logic   [Stages-1:0][TagWidth-1:0] tag_q;
  block_t [Stages-1:0][  Blocks-1:0] state_q;
  block_t [Stages-1:0][  Blocks-1:0] state_d;

  // Add the first round key
  for (genvar b = 0; b < Blocks; b++) begin : g_first
    assign state_d[0][b] = block_i[b] ^ round_keys_i[0];
  end

  // One round per stage, the last without MixColumns
  for (genvar s = 1; s < Stages; s++) begin : g_round
    for (genvar b = 0; b < Blocks; b++) begin : g_block
      block_t shifted;
      assign shifted = shift_rows(sub_bytes(state_q[s-1][b]));
      if (s == Stages - 1) begin : g_last
        assign state_d[s][b] = shifted ^ round_keys_i[s];
      end else begin : g_middle
        assign state_d[s][b] = mix_columns(shifted) ^ round_keys_i[s];
      end
    end
  end

  // Valid bits
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (clear_i) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-2:0], valid_i};
    end
  end

  // Data registers without reset, loaded in every cycle
  always_ff @(posedge clk_i) begin
    state_q <= state_d;
    tag_q   <= {tag_q[Stages-2:0], tag_i};
  end

  assign valid_o = valid_q[Stages-1];
  assign tag_o   = tag_q[Stages-1];
  assign block_o = state_q[Stages-1];

  // Round keys held while any block is between its first and last round
  `JY_ASSERT(keys_stable_a, (|valid_q[Stages-2:0] && !clear_i) |-> $stable(round_keys_i))
  `JY_ASSERT_KNOWN(valid_known_a, valid_o)

endmodule
