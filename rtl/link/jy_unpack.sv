// Flit unpacker and receive queues

`include "jy_assert.svh"

module jy_unpack
  import jy_pkg::*;
#(
  parameter role_e Role = ROLE_DEVICE,
  parameter bit    CacheEn = 1'b1
) (
  input  logic                       clk_i,
  input  logic                       rst_ni,
  input  logic                       ll_clear_i,
  input  logic                       flit_valid_i,
  input  logic [PayloadWidth-1:0]    flit_payload_i,
  input  logic                       flit_all_data_i,
  input  logic [OwedWidth-1:0]       flit_owed_i,
  output logic [NumClasses-1:0]      rx_valid_o,
  input  logic [NumClasses-1:0]      rx_ready_i,
  output link_msg_t [NumClasses-1:0] rx_msg_o,
  output logic [NumClasses-1:0]      free_o,
  output logic                       overflow_o
);
endmodule
