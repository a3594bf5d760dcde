// Link encryption receive control

module jy_ide_rx
  import jy_pkg::*;
  import jy_crypto_pkg::*;
  import jy_ide_pkg::*;
#(
  parameter role_e Role = ROLE_DEVICE
) (
  input  logic                                               clk_i,
  input  logic                                               rst_ni,
  input  logic                                               clear_i,
  input  logic                                               flit256_i,
  input  logic                                               required_i,
  output logic                                               active_o,
  output logic                                               key_slot_o,
  output logic                                               unverified_o,
  output logic                                               tag_match_o,

  // Key unit
  output logic        [        KeySlots-1:0]                 key_busy_o,
  output logic                                               key_use_o,
  output logic                                               key_use_slot_o,
  output logic                                               key_select_o,
  input  logic        [        KeySlots-1:0]                 key_fresh_i,
  input  round_keys_t                                        round_keys_i,
  input  h_powers_t                                          h_powers_i,

  // Keystream of the next protected flit
  output logic                                               ks_ready_o,
  output block_t      [GroupsPerFlit256-1:0][GroupBlocks-1:0] ks_o,

  // Flit offered for acceptance, in sequence, each accepted flit once
  input  logic                                               acc_valid_i,
  input  logic                                               acc_protocol_i,
  input  logic                                               acc_all_data_i,
  input  logic                                               acc_ide_i,
  input  ide_sub_e                                           acc_ide_sub_i,
  input  logic                                               acc_es_i,
  input  logic        [    HashBlocks256-1:0][  SlotWidth-1:0] acc_units_i,
  input  logic                                               acc_refused_i,
  output logic                                               acc_malformed_o,
  output ide_error_t                                         acc_error_o,

  // Errors found after acceptance
  output ide_error_t                                         error_o
);

endmodule
