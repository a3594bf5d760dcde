// Link training

`include "jy_assert.svh"

module jy_train
  import jy_pkg::*;
  import jy_reg_pkg::*;
#(
  parameter int unsigned SpareLanes = 2,
  localparam int unsigned PhyLanes = Lanes + SpareLanes
) (
  input  logic                                 clk_i,
  input  logic                                 rst_ni,
  input  logic                                 sb_rx_i,
  output logic                                 sb_tx_o,
  input  logic [PhyLanes-1:0]                  lane_lock_i,
  input  logic [PhyLanes-1:0]                  lane_aligned_i,
  input  logic [PhyLanes-1:0][LaneIdWidth-1:0] lane_id_i,
  input  logic                                 deskew_done_i,
  input  logic                                 deskew_fail_i,
  input  logic                                 sod_i,
  output logic                                 align_enable_o,
  output logic [Lanes-1:0][LaneIdWidth-1:0]    rx_lane_map_o,
  output logic                                 deskew_start_o,
  output logic                                 width_x8_o,
  output tx_pattern_e                          tx_pattern_o,
  output logic [PhyLanes-1:0][LaneIdWidth-1:0] tx_lane_select_o,
  input  logic                                 phy_reinit_req_i,
  input  logic                                 ll_fresh_i,
  output logic                                 far_fresh_o,
  output logic                                 phy_up_o,
  input  logic                                 retrain_request_i,
  input  logic [MaxPhyLanes-1:0]               lane_disable_i,
  output phy_status_t                          phy_status_o,
  output corr_events_t                         corr_events_o,
  output uncorr_event_t                        uncorr_event_o
);
endmodule
