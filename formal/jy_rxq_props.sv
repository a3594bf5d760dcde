// Receive queue order, admission and delivery properties

module jy_rxq_props #(
  parameter int unsigned Depth = 64,
  parameter int unsigned Width = 64,
  parameter int unsigned Ports = 4,
  localparam int unsigned InCountWidth = $clog2(Ports + 1),
  localparam int unsigned CountWidth = $clog2(Depth + 1),
  localparam int unsigned PortWidth = (Ports > 1) ? $clog2(Ports) : 1
) (
  input logic                               clk_i,
  input logic                               rst_ni,
  input logic                               clear_i,
  input logic [InCountWidth-1:0]            in_count_i,
  input logic [       Ports-1:0][Width-1:0] in_data_i,
  input logic                               out_valid_o,
  input logic                               out_ready_i,
  input logic [       Width-1:0]            out_data_o,
  input logic                               free_o,
  input logic                               overflow_o,
  input logic                               arm_i,
  input logic [   PortWidth-1:0]            pick_i
);

  logic                  pop;
  logic                  fits;
  logic [CountWidth-1:0] admitted;
  logic                  arm;
  logic [ PortWidth-1:0] pick;
  logic                  start;
  logic                  leave;
  logic                  watching_q;
  logic [     Width-1:0] watch_data_q;
  logic [CountWidth-1:0] ahead_q;
  logic [CountWidth-1:0] occupancy_q;
  logic                  refill_q;
  logic                  gap_q;

  assign pop = out_valid_o && out_ready_i;
  assign fits = (32'(occupancy_q) + 32'(in_count_i)) <= Depth;
  assign admitted = fits ? CountWidth'(in_count_i) : '0;

  // Choose the watched message and its place in the flit, freely in the proof and at random in
  // simulation
`ifdef FORMAL
  assign arm  = arm_i;
  assign pick = pick_i;
`else
  logic arm_q;
  logic [PortWidth-1:0] pick_q;
  always_ff @(posedge clk_i) begin
    arm_q  <= ($urandom_range(0, 3) == 0);
    pick_q <= PortWidth'($urandom_range(0, Ports - 1));
  end
  assign arm  = arm_i && arm_q;
  assign pick = pick_i ^ pick_q;
`endif

  assign start = arm && fits && (32'(pick) < 32'(in_count_i)) && !watching_q && !clear_i;
  assign leave = watching_q && pop && (ahead_q == '0);

  // Follow the watched message to the head
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watching_q <= 1'b0;
      watch_data_q <= '0;
      ahead_q <= '0;
    end else if (clear_i) begin
      watching_q <= 1'b0;
    end else if (start) begin
      watching_q <= 1'b1;
      watch_data_q <= in_data_i[pick];
      ahead_q <= occupancy_q - CountWidth'(pop) + CountWidth'(pick);
    end else if (watching_q && pop) begin
      if (ahead_q == '0) watching_q <= 1'b0;
      else ahead_q <= ahead_q - 1'b1;
    end
  end

  // Count admitted messages and note the cycles that must deliver next
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      occupancy_q <= '0;
      refill_q <= 1'b0;
      gap_q <= 1'b0;
    end else if (clear_i) begin
      occupancy_q <= '0;
      refill_q <= 1'b0;
      gap_q <= 1'b0;
    end else begin
      occupancy_q <= occupancy_q + admitted - CountWidth'(pop);
      refill_q <= (occupancy_q == '0) && (admitted != '0);
      gap_q <= (occupancy_q != '0) && !out_valid_o;
    end
  end

`ifdef FORMAL
  always @(posedge clk_i) if (rst_ni) assert (!leave || out_data_o == watch_data_q);
  always @(posedge clk_i) if (rst_ni) assert (!out_valid_o || occupancy_q != '0);
  always @(posedge clk_i) if (rst_ni) assert (overflow_o == ((in_count_i != '0) && !fits));
  always @(posedge clk_i) if (rst_ni) assert (free_o == pop);
  always @(posedge clk_i) if (rst_ni) assert (!refill_q || out_valid_o);
  always @(posedge clk_i) if (rst_ni) assert (!gap_q || out_valid_o);
  always @(posedge clk_i) if (rst_ni) cover (leave && occupancy_q == CountWidth'(Depth));
  always @(posedge clk_i) if (rst_ni) cover (start && 32'(pick) == Ports - 1 && occupancy_q != '0);
`else
  watched_order_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) leave |-> (out_data_o == watch_data_q))
  else $error("assertion %m failed");
  no_phantom_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_o |-> (occupancy_q != '0))
  else $error("assertion %m failed");
  overflow_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    overflow_o == ((in_count_i != '0) && !fits))
  else $error("assertion %m failed");
  free_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) free_o == pop)
  else $error("assertion %m failed");
  refill_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ((occupancy_q == '0) && (admitted != '0) && !clear_i) |=> out_valid_o)
  else $error("assertion %m failed");
  gap_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ((occupancy_q != '0) && !out_valid_o && !clear_i) |=> out_valid_o)
  else $error("assertion %m failed");
`endif

endmodule

`ifndef FORMAL
bind jy_rxq jy_rxq_props #(
  .Depth(Depth),
  .Width(Width),
  .Ports(Ports)
) u_props (
  .arm_i (1'b1),
  .pick_i('0),
  .*
);
`endif
