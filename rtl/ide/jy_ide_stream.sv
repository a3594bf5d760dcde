// Keystream and tag masks of one direction

module jy_ide_stream
  import jy_pkg::*;
  import jy_crypto_pkg::*;
  import jy_ide_pkg::*;
(
  input  logic                                               clk_i,
  input  logic                                               rst_ni,
  input  logic                                               clear_i,
  input  logic                                               start_i,
  input  logic                                               dir_i,
  input  logic                                               flit256_i,
  input  round_keys_t                                        round_keys_i,

  // Keystream of the next protected flit
  output logic                                               ks_ready_o,
  output block_t      [GroupsPerFlit256-1:0][GroupBlocks-1:0] ks_o,
  output logic        [    SlotsPerFlit-1:0][   CrcWidth-1:0] ks_crc_o,
  input  logic                                               ks_take_i,

  // Tag mask of the next epoch
  output logic                                               mask_valid_o,
  output mac_t                                               mask_o,
  input  logic                                               mask_take_i
);

endmodule
