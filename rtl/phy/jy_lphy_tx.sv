// Lane transmit path

`include "jy_assert.svh"

module jy_lphy_tx
  import jy_pkg::*;
#(
  parameter int unsigned SpareLanes = 2,
  localparam int unsigned PhyLanes = Lanes + SpareLanes
) (
  input  logic                                 clk_i,
  input  logic                                 rst_ni,
  input  logic                                 flit_valid_i,
  input  logic [FlitWidth-1:0]                 flit_i,
  output logic [2:0]                           take_o,
  input  tx_pattern_e                          pattern_i,
  input  logic                                 width_x8_i,
  input  logic [PhyLanes-1:0][LaneIdWidth-1:0] lane_select_i,
  output logic [PhyLanes-1:0][LaneWidth-1:0]   lane_data_o
);
endmodule
