// Flit packer

`include "jy_assert.svh"

module jy_pack
  import jy_pkg::*;
#(
  parameter role_e Role = ROLE_DEVICE,
  parameter bit    CacheEn = 1'b1
) (
  input  logic                           clk_i,
  input  logic                           rst_ni,
  input  logic                           ll_clear_i,
  input  logic                           mdh_disable_i,
  input  logic [NumClasses-1:0]          tx_valid_i,
  output logic [NumClasses-1:0]          tx_ready_o,
  input  link_msg_t [NumClasses-1:0]     tx_msg_i,
  input  logic [NumClasses-1:0][3:0]     credit_ge_i,
  output logic [NumClasses-1:0][2:0]     credit_take_o,
  input  logic [SeqCountWidth-1:0]       llr_free_i,
  input  logic                           go_i,
  output logic                           flit_valid_o,
  output logic [PayloadWidth-1:0]        flit_payload_o,
  output logic                           flit_all_data_o,
  output logic                           owed_zero_o
);
endmodule
