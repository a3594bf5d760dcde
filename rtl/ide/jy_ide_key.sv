// Link encryption key slots

module jy_ide_key
  import jy_crypto_pkg::*;
  import jy_ide_pkg::*;
(
  input  logic                         clk_i,
  input  logic                         rst_ni,
  input  logic                         clear_i,

  // Key word writes
  input  logic                         wr_valid_i,
  input  key_bank_e                    wr_bank_i,
  input  logic                         wr_slot_i,
  input  logic [KeyWordIndexWidth-1:0] wr_word_i,
  input  logic [     KeyWordWidth-1:0] wr_data_i,
  input  logic                         wr_full_i,
  output logic                         wr_refused_o,

  // Slots held by the transmitter and the receiver
  input  logic [         KeySlots-1:0] tx_busy_i,
  input  logic                         tx_use_i,
  input  logic                         tx_use_slot_i,
  output logic [         KeySlots-1:0] tx_fresh_o,
  input  logic [         KeySlots-1:0] rx_busy_i,
  input  logic                         rx_use_i,
  input  logic                         rx_use_slot_i,
  output logic [         KeySlots-1:0] rx_fresh_o,

  // Prepared keys of the selected slots
  input  logic                         tx_select_i,
  output round_keys_t                  tx_round_keys_o,
  output h_powers_t                    tx_h_powers_o,
  input  logic                         rx_select_i,
  output round_keys_t                  rx_round_keys_o,
  output h_powers_t                    rx_h_powers_o
);

endmodule
