// Receive queue proof harness

module jy_rxq_formal #(
  parameter int unsigned Depth = 8,
  parameter int unsigned Width = 4,
  parameter int unsigned Ports = 4,
  localparam int unsigned InCountWidth = $clog2(Ports + 1),
  localparam int unsigned PortWidth = (Ports > 1) ? $clog2(Ports) : 1
) (
  input logic                               clk_i,
  input logic                               rst_ni,
  input logic                               clear_i,
  input logic                               in_hint_i,
  input logic [InCountWidth-1:0]            in_count_i,
  input logic [       Ports-1:0][Width-1:0] in_data_i,
  input logic                               out_ready_i,
  input logic                               arm_i,
  input logic [   PortWidth-1:0]            pick_i
);

  logic             out_valid;
  logic [Width-1:0] out_data;
  logic             free;
  logic             overflow;
  logic             first_q = 1'b1;

  // Start in reset
  always_ff @(posedge clk_i) first_q <= 1'b0;
  always_comb if (first_q) assume (!rst_ni);

  // Bring at most one message per port in a flit, and only in a cycle with the hint
  always_comb assume (32'(in_count_i) <= Ports);
  always_comb if (in_count_i != '0) assume (in_hint_i);

  jy_rxq #(
    .Depth(Depth),
    .Width(Width),
    .Ports(Ports)
  ) u_dut (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .clear_i    (clear_i),
    .in_hint_i  (in_hint_i),
    .in_count_i (in_count_i),
    .in_data_i  (in_data_i),
    .out_valid_o(out_valid),
    .out_ready_i(out_ready_i),
    .out_data_o (out_data),
    .free_o     (free),
    .overflow_o (overflow)
  );

  jy_rxq_props #(
    .Depth(Depth),
    .Width(Width),
    .Ports(Ports)
  ) u_props (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .clear_i    (clear_i),
    .in_count_i (in_count_i),
    .in_data_i  (in_data_i),
    .out_valid_o(out_valid),
    .out_ready_i(out_ready_i),
    .out_data_o (out_data),
    .free_o     (free),
    .overflow_o (overflow),
    .arm_i      (arm_i),
    .pick_i     (pick_i)
  );

endmodule
