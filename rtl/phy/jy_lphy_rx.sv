// Lane receive path

`include "jy_assert.svh"

module jy_lphy_rx
  import jy_pkg::*;
#(
  parameter int unsigned SpareLanes = 2,
  localparam int unsigned PhyLanes = Lanes + SpareLanes
) (
  input  logic                                 clk_i,
  input  logic                                 rst_ni,
  input  logic [PhyLanes-1:0][LaneWidth-1:0]   lane_data_i,
  input  logic [PhyLanes-1:0]                  lane_lock_i,
  input  logic                                 align_enable_i,
  input  logic [Lanes-1:0][LaneIdWidth-1:0]    lane_map_i,
  input  logic                                 width_x8_i,
  input  logic                                 deskew_start_i,
  output logic [PhyLanes-1:0]                  lane_aligned_o,
  output logic [PhyLanes-1:0][LaneIdWidth-1:0] lane_id_o,
  output logic                                 deskew_done_o,
  output logic                                 deskew_fail_o,
  output logic                                 sod_o,
  output logic                                 flit_valid_o,
  output logic [FlitWidth-1:0]                 flit_o
);
endmodule
