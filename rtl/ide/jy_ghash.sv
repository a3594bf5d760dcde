// GHASH accumulator and tag step

module jy_ghash
  import jy_crypto_pkg::*;
#(
  parameter int unsigned Blocks = 4,
  localparam int unsigned CountWidth = $clog2(Blocks + 1)
) (
  input  logic                    clk_i,
  input  logic                    rst_ni,
  input  logic                    clear_i,
  input  block_t [    Blocks-1:0] h_powers_i,
  input  logic                    valid_i,
  input  logic                    start_i,
  input  logic                    last_i,
  input  logic   [CountWidth-1:0] count_i,
  input  block_t [    Blocks-1:0] block_i,
  input  logic   [  MacWidth-1:0] mask_i,
  output logic                    mac_valid_o,
  output logic   [  MacWidth-1:0] mac_o,
  output block_t                  hash_o
);

  `include "jy_assert.svh"

  localparam int unsigned PowerWidth = $clog2(Blocks);

  typedef logic [CountWidth-1:0] count_t;
  typedef logic [PowerWidth-1:0] power_t;

  block_t [  Blocks-1:0] h_q;
  logic                  in_valid_q;
  logic                  in_start_q;
  logic                  in_last_q;
  count_t                in_count_q;
  block_t [  Blocks-1:0] in_block_q;
  logic   [MacWidth-1:0] in_mask_q;
  logic                  mul_valid_q;
  logic                  mul_start_q;
  logic                  mul_last_q;
  block_t                first_q;
  block_t                power_q;
  block_t                side_q;
  logic   [MacWidth-1:0] mul_mask_q;
  logic                  done_q;
  logic   [MacWidth-1:0] done_mask_q;
  block_t                hash_q;
  block_t                hash_d;
  logic                  open_q;
  block_t                side_d;
  block_t                power_d;
  logic                  mac_valid_q;
  logic   [MacWidth-1:0] mac_q;
  block_t                final_q;

  // Multiply the blocks behind the first by their powers, block j of n by H^(n-j)
  always_comb begin
    side_d = '0;
    for (int j = 1; j < Blocks; j++) begin
      if (count_t'(j) < in_count_q) begin
        side_d = side_d ^ gf128_mul(in_block_q[j], h_q[power_t'(in_count_q-count_t'(j+1))]);
      end
    end
  end

  assign power_d = h_q[power_t'(in_count_q-count_t'(1))];

  // Fold the first block into the running hash, the one loop of the unit
  assign hash_d  = gf128_mul((mul_start_q ? '0 : hash_q) ^ first_q, power_q) ^ side_q;

  // Input stage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
      in_start_q <= 1'b0;
      in_last_q  <= 1'b0;
      in_count_q <= '0;
    end else begin
      in_valid_q <= valid_i && !clear_i;
      in_start_q <= start_i;
      in_last_q  <= last_i;
      in_count_q <= count_i;
    end
  end

  // Product stage and the hash
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mul_valid_q <= 1'b0;
      mul_start_q <= 1'b0;
      mul_last_q  <= 1'b0;
      done_q      <= 1'b0;
      hash_q      <= '0;
    end else begin
      mul_valid_q <= in_valid_q && !clear_i;
      mul_start_q <= in_start_q;
      mul_last_q  <= in_last_q;
      done_q      <= mul_valid_q && mul_last_q && !clear_i;
      if (mul_valid_q) begin
        hash_q <= hash_d;
      end
    end
  end

  // Tag step
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mac_valid_q <= 1'b0;
    end else begin
      mac_valid_q <= done_q && !clear_i;
    end
  end

  // Data registers without reset
  always_ff @(posedge clk_i) begin
    h_q         <= h_powers_i;
    in_block_q  <= block_i;
    in_mask_q   <= mask_i;
    first_q     <= in_block_q[0];
    power_q     <= power_d;
    side_q      <= side_d;
    mul_mask_q  <= in_mask_q;
    done_mask_q <= mul_mask_q;
    if (done_q) begin
      final_q <= hash_q;
      mac_q   <= hash_q[BlockWidth-1-:MacWidth] ^ done_mask_q;
    end
  end

  assign mac_valid_o = mac_valid_q;
  assign mac_o       = mac_q;
  assign hash_o      = final_q;

  // Epoch open between its first and last group
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
    end else if (clear_i) begin
      open_q <= 1'b0;
    end else if (valid_i) begin
      open_q <= !last_i;
    end
  end

  `JY_ASSERT(count_range_a, valid_i |-> (count_i != '0) && (count_i <= count_t'(Blocks)))
  `JY_ASSERT(start_first_a, (valid_i && !clear_i) |-> (start_i || open_q))
  `JY_ASSERT_KNOWN(mac_valid_known_a, mac_valid_o)

endmodule
