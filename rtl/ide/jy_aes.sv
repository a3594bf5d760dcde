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
