// Lane model for the training testbench

module tb_train_lanes
  import jy_pkg::*;
#(
    parameter int unsigned PhyLanes   = Lanes + 2,
    parameter int unsigned WireCycles = 40
) (
    input  logic                               clk_i,
    input  logic [PhyLanes-1:0][LaneWidth-1:0] tx_data_i,
    output logic [PhyLanes-1:0][LaneWidth-1:0] rx_data_o,
    output logic [PhyLanes-1:0]                rx_lock_o
);

  localparam int unsigned Depth = WireCycles + MaxSkew + 2;

  // Settings, written by the testbench
  int unsigned skew[PhyLanes];
  int unsigned offset[PhyLanes];
  bit reversed;
  bit dead[PhyLanes];

  logic [LaneWidth-1:0] history[PhyLanes][Depth];

  initial begin
    reversed = 1'b0;
    for (int lane = 0; lane < PhyLanes; lane++) begin
      skew[lane]   = 0;
      offset[lane] = 0;
      dead[lane]   = 1'b0;
      for (int stage = 0; stage < Depth; stage++) history[lane][stage] = '0;
    end
  end

  // Shift the wire
  always @(posedge clk_i) begin
    for (int lane = 0; lane < PhyLanes; lane++) begin
      for (int stage = Depth - 1; stage > 0; stage--)
      history[lane][stage] <= history[lane][stage-1];
      history[lane][0] <= tx_data_i[lane];
    end
  end

  // Apply skew, bit offset, reversal and dead lanes
  always_comb begin
    for (int lane = 0; lane < PhyLanes; lane++) begin
      int unsigned source;
      int unsigned stage;
      logic [LaneWidth-1:0] newer;
      logic [LaneWidth-1:0] older;
      source = reversed ? PhyLanes - 1 - lane : lane;
      stage  = WireCycles - 1 + skew[source];
      newer  = history[source][stage];
      older  = history[source][stage+1];
      if (dead[source]) rx_data_o[lane] = '0;
      else if (offset[source] == 0) rx_data_o[lane] = newer;
      else rx_data_o[lane] = (newer << offset[source]) | (older >> (LaneWidth - offset[source]));
      rx_lock_o[lane] = !dead[source];
    end
  end

endmodule
