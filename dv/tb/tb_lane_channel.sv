// Lane channel, one direction

module tb_lane_channel
  import jy_pkg::*;
  import tb_model_pkg::*;
  import tb_random_pkg::*;
#(
  parameter int unsigned PhyLanes = Lanes + 2,
  parameter int unsigned WireCycles = 40
) (
  input  logic                               clk_i,
  input  longint                             cycle_i,
  input  int                                 side_i,
  input  logic [PhyLanes-1:0][LaneWidth-1:0] tx_data_i,
  output logic [PhyLanes-1:0][LaneWidth-1:0] rx_data_o,
  output logic [PhyLanes-1:0]                rx_lock_o
);

  localparam int unsigned Depth = WireCycles + MaxSkew + 2;

  // Settings, written by the testbench top; declaration values take effect before its initial block runs
  int unsigned          skew[PhyLanes] = '{default: 0};
  int unsigned          bit_offset[PhyLanes] = '{default: 0};
  bit                   reversed = 1'b0;
  bit                   dead[PhyLanes] = '{default: 1'b0};
  bit                   lock_lost[PhyLanes] = '{default: 1'b0};
  int unsigned          error_rate_ppm = 0;
  longint               errors_injected = 0;

  logic [LaneWidth-1:0] history[PhyLanes][Depth] = '{default: '{default: '0}};
  tb_random             random = new($sformatf("%m"));

  // Cut of every lane, both ways alike, from cycle cut_at for cut_cycles
  longint               cut_at = -1;
  longint               cut_cycles = 0;
  bit                   cut;

  assign cut = cut_at >= 0 && cycle_i >= cut_at && cycle_i < cut_at + cut_cycles;

  initial begin
    if ($value$plusargs("cut_at=%d", cut_at) && $value$plusargs("cut_cycles=%d", cut_cycles)) begin
      jy_model_set("lanes_cut_start", cut_at);
      jy_model_set("lanes_cut_end", cut_at + cut_cycles);
    end else begin
      cut_at = -1;
    end
  end

  always @(posedge clk_i) begin
    if (side_i == 0 && cut_at >= 0 && cycle_i == cut_at) $display("lanes: every lane cut at cycle %0d", cycle_i);
    if (side_i == 0 && cut_at >= 0 && cycle_i == cut_at + cut_cycles) begin
      $display("lanes: every lane restored at cycle %0d", cycle_i);
    end
  end

  // Flip one bit of the word that has just entered the wire
  task automatic flip_bit(input int unsigned lane, input int unsigned bit_index);
    history[lane][0][bit_index] = ~history[lane][0][bit_index];
    errors_injected++;
    jy_lane_error(side_i, cycle_i - 1, int'(lane), int'(bit_index));
  endtask

  // Flip one bit of a word sent age cycles ago and still on the wire
  task automatic flip_sent_bit(input int unsigned lane, input int unsigned age, input int unsigned bit_index);
    if (age >= WireCycles) $fatal(1, "lanes: word sent %0d cycles ago has left the wire", age);
    history[lane][age][bit_index] = ~history[lane][age][bit_index];
    errors_injected++;
  endtask

  // Shift the wire and draw random bit errors
  always @(posedge clk_i) begin
    for (int lane = 0; lane < PhyLanes; lane++) begin
      for (int stage = Depth - 1; stage > 0; stage--) begin
        history[lane][stage] <= history[lane][stage-1];
      end
      history[lane][0] <= tx_data_i[lane];
    end
  end

  always @(negedge clk_i) begin
    if (error_rate_ppm != 0 && random.upto(999_999) < error_rate_ppm) begin
      flip_bit(random.upto(PhyLanes - 1), random.upto(LaneWidth - 1));
    end
  end

  // Receive side: wire delay, skew, bit offset, reversal, dead lanes
  always_comb begin
    for (int lane = 0; lane < PhyLanes; lane++) begin
      int unsigned source;
      int unsigned stage;
      logic [LaneWidth-1:0] newer;
      logic [LaneWidth-1:0] older;
      source = reversed ? PhyLanes - 1 - lane : lane;
      stage = WireCycles - 1 + skew[source];
      newer = history[source][stage];
      older = history[source][stage+1];
      if (dead[source] || cut) begin
        rx_data_o[lane] = '0;
      end else if (bit_offset[source] == 0) begin
        rx_data_o[lane] = newer;
      end else begin
        rx_data_o[lane] = (newer << bit_offset[source]) | (older >> (LaneWidth - bit_offset[source]));
      end
      rx_lock_o[lane] = !dead[source] && !lock_lost[source] && !cut;
    end
  end

endmodule
