// Link encryption transmit control

module jy_ide_tx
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
  input  logic                                               phy_up_i,
  input  logic                                               ll_active_i,
  input  logic                                               retry_busy_i,
  input  logic                                               owed_zero_i,

  // Registers
  input  logic                                               start_req_i,
  input  logic                                               start_slot_i,
  input  logic                                               required_i,
  input  logic        [   EpochLenWidth-1:0]                 epoch_len_i,
  input  logic        [  IdleCloseWidth-1:0]                 idle_close_i,
  output logic                                               start_refused_o,
  output logic                                               active_o,
  output logic                                               key_slot_o,
  output logic                                               starting_o,

  // Key unit
  output logic        [        KeySlots-1:0]                 key_busy_o,
  output logic                                               key_use_o,
  output logic                                               key_use_slot_o,
  output logic                                               key_select_o,
  input  logic        [        KeySlots-1:0]                 key_fresh_i,
  input  round_keys_t                                        round_keys_i,
  input  h_powers_t                                          h_powers_i,

  // Packer
  output logic                                               pack_hold_o,
  output logic                                               pack_msg_ok_o,
  output logic                                               pack_data_ok_o,
  output logic                                               returns_ok_o,

  // Keystream and header bit of the next protected flit
  output logic                                               ks_ready_o,
  output block_t      [GroupsPerFlit256-1:0][GroupBlocks-1:0] ks_o,
  output logic        [    SlotsPerFlit-1:0][   CrcWidth-1:0] ks_crc_o,
  output logic                                               epoch_start_o,

  // IDE control flits due
  output logic                                               mac_req_o,
  output mac_t                                               mac_o,
  output logic                                               start_flit_req_o,
  output logic                                               start_flit_slot_o,
  output logic                                               idle_flit_req_o,

  // Flits and beats as sent, never replays
  input  logic                                               sent_valid_i,
  input  logic        [  BeatIndexWidth-1:0]                 sent_beat_i,
  input  logic                                               sent_last_i,
  input  logic                                               sent_protected_i,
  input  logic                                               sent_protocol_i,
  input  logic        [    PayloadWidth-1:0]                 sent_data_i,
  input  logic                                               sent_mac_i,
  input  logic                                               sent_start_i,
  input  logic                                               sent_idle_i
);

endmodule
