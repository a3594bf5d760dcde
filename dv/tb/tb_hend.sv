// Host end of the link in the C model

module tb_hend
  import tb_model_pkg::*;
#(
  parameter int unsigned PhyLanes = 18
) (
  input  logic                        clk_i,
  input  logic                        rst_ni,
  input  longint                      cycle_i,
  input  logic   [PhyLanes-1:0][31:0] lane_data_i,
  input  logic   [PhyLanes-1:0]       lane_lock_i,
  output logic   [PhyLanes-1:0][31:0] lane_data_o,
  input  logic                        sb_rx_i,
  output logic                        sb_tx_o,
  output logic                        link_down_o
);

  bit [575:0] rx_words;
  bit [575:0] tx_words;
  int         sb_tx;

  // Lanes and sideband are registered, as at a link end's pins
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      jy_hend_reset(1);
      lane_data_o <= '0;
      sb_tx_o <= 1'b1;
      link_down_o <= 1'b1;
    end else begin
      rx_words = 576'(lane_data_i);
      jy_hend_tick(cycle_i, rx_words, int'(lane_lock_i), int'(sb_rx_i), tx_words, sb_tx);
      lane_data_o <= tx_words[PhyLanes*32-1:0];
      sb_tx_o <= sb_tx[0];
      link_down_o <= jy_hend_link_down() != 0;
    end
  end

endmodule
