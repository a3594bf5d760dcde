// FIFO order and occupancy properties

module jy_fifo_props #(
  parameter int unsigned Depth = 4,
  parameter int unsigned Width = 8,
  localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
  input logic                  clk_i,
  input logic                  rst_ni,
  input logic                  clear_i,
  input logic                  in_valid_i,
  input logic                  in_ready_o,
  input logic [     Width-1:0] in_data_i,
  input logic                  out_valid_o,
  input logic                  out_ready_i,
  input logic [     Width-1:0] out_data_o,
  input logic [CountWidth-1:0] count_o,
  input logic                  arm_i
);

  logic                  push;
  logic                  pop;
  logic                  arm;
  logic                  start;
  logic                  leave;
  logic                  watching_q;
  logic [     Width-1:0] watch_data_q;
  logic [CountWidth-1:0] ahead_q;
  logic [CountWidth-1:0] occupancy_q;

  assign push = in_valid_i && in_ready_o;
  assign pop  = out_valid_o && out_ready_i;

  // Choose the watched entry, freely in the proof and at random in simulation
`ifdef FORMAL
  assign arm = arm_i;
`else
  logic arm_q;
  always_ff @(posedge clk_i) arm_q <= ($urandom_range(0, 3) == 0);
  assign arm = arm_i && arm_q;
`endif

  assign start = arm && push && !watching_q && !clear_i;
  assign leave = watching_q && pop && (ahead_q == '0);

  // Follow the watched entry to the head
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watching_q <= 1'b0;
      watch_data_q <= '0;
      ahead_q <= '0;
    end else if (clear_i) begin
      watching_q <= 1'b0;
    end else if (start) begin
      watching_q <= 1'b1;
      watch_data_q <= in_data_i;
      ahead_q <= count_o - CountWidth'(pop);
    end else if (watching_q && pop) begin
      if (ahead_q == '0) watching_q <= 1'b0;
      else ahead_q <= ahead_q - 1'b1;
    end
  end

  // Count entries from the handshakes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      occupancy_q <= '0;
    end else if (clear_i) begin
      occupancy_q <= '0;
    end else begin
      occupancy_q <= occupancy_q + CountWidth'(push) - CountWidth'(pop);
    end
  end

`ifdef FORMAL
  always @(posedge clk_i) if (rst_ni) assert (!leave || out_data_o == watch_data_q);
  always @(posedge clk_i) if (rst_ni) assert (!watching_q || ahead_q < count_o);
  always @(posedge clk_i) if (rst_ni) assert (count_o == occupancy_q);
  always @(posedge clk_i) if (rst_ni) assert (count_o <= CountWidth'(Depth));
  always @(posedge clk_i) if (rst_ni) assert (out_valid_o == (count_o != '0));
  always @(posedge clk_i) if (rst_ni) assert (in_ready_o == (count_o != CountWidth'(Depth)));
  always @(posedge clk_i) if (rst_ni) cover (start && !pop && count_o == CountWidth'(Depth - 1));
  always @(posedge clk_i) if (rst_ni) cover (leave && count_o == CountWidth'(Depth));
`else
  watched_order_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) leave |-> (out_data_o == watch_data_q))
  else $error("assertion %m failed");
  watched_kept_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) watching_q |-> (ahead_q < count_o))
  else $error("assertion %m failed");
  count_step_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !clear_i |=> (count_o == $past(
    count_o
  ) + CountWidth'($past(
    push
  )) - CountWidth'($past(
    pop
  ))))
  else $error("assertion %m failed");
  count_bound_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_o <= CountWidth'(Depth))
  else $error("assertion %m failed");
  out_valid_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_o == (count_o != '0))
  else $error("assertion %m failed");
  in_ready_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    in_ready_o == (count_o != CountWidth'(Depth)))
  else $error("assertion %m failed");
`endif

endmodule

`ifndef FORMAL
bind jy_fifo jy_fifo_props #(
  .Depth(Depth),
  .Width(Width)
) u_props (
  .arm_i(1'b1),
  .*
);
`endif
