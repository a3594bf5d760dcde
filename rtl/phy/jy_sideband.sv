// Training sideband link

`include "jy_assert.svh"

module jy_sideband
  import jy_pkg::*;
  import jy_phy_pkg::*;
(
    input  logic     clk_i,
    input  logic     rst_ni,
    input  sb_body_t tx_body_i,
    output logic     tx_load_o,
    output logic     sb_tx_o,
    input  logic     sb_rx_i,
    output logic     rx_valid_o,
    output logic     rx_error_o,
    output sb_body_t rx_body_o
);

  localparam int unsigned Bytes = SbMsgWidth / 8;
  localparam int unsigned DataBits = SbMsgWidth + Bytes;
  localparam int unsigned FrameBits = 1 + DataBits + SbIdleBits;
  localparam int unsigned BitWidth = $clog2(FrameBits + 1);
  localparam int unsigned TickWidth = $clog2(SbBitCycles);
  localparam int unsigned HalfBit = SbBitCycles / 2;
  localparam int unsigned ArmCycles = SbArmBits * SbBitCycles;
  localparam int unsigned IdleWidth = $clog2(ArmCycles + 1);

  typedef enum logic [1:0] {
    RX_IDLE  = 2'd0,
    RX_START = 2'd1,
    RX_DATA  = 2'd2
  } rx_state_e;

  // Transmit
  logic [FrameBits-1:0] tx_frame;
  logic [FrameBits-1:0] tx_shift_q;
  logic [BitWidth-1:0] tx_bit_q;
  logic [TickWidth-1:0] tx_tick_q;
  logic tx_load;

  // Receive
  logic line;
  rx_state_e rx_state_q;
  logic [TickWidth-1:0] rx_tick_q;
  logic [BitWidth-1:0] rx_bit_q;
  logic [IdleWidth-1:0] idle_q;
  logic [DataBits-1:0] rx_shift_q;
  logic [SbMsgWidth-1:0] rx_msg;
  logic rx_framing;
  logic rx_valid_q;
  logic rx_error_q;
  sb_body_t rx_body_q;

  // Frame: start bit, each byte bit 0 first and closed by a zero, stop bit, idle
  always_comb begin
    logic [SbMsgWidth-1:0] msg;
    msg = {sb_crc(tx_body_i), tx_body_i};
    tx_frame = '1;
    tx_frame[0] = 1'b0;
    for (int index = 0; index < Bytes; index++) begin
      tx_frame[1+9*index+:8] = msg[8*index+:8];
      tx_frame[9+9*index] = 1'b0;
    end
  end

  assign tx_load = (tx_tick_q == TickWidth'(SbBitCycles - 1)) && (tx_bit_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tx_shift_q <= '1;
      tx_bit_q   <= '0;
      tx_tick_q  <= '0;
    end else begin
      tx_tick_q <= tx_tick_q + 1'b1;
      if (tx_load) begin
        tx_shift_q <= tx_frame;
        tx_bit_q   <= BitWidth'(FrameBits - 1);
      end else if (tx_tick_q == TickWidth'(SbBitCycles - 1)) begin
        tx_shift_q <= {1'b1, tx_shift_q[FrameBits-1:1]};
        tx_bit_q   <= tx_bit_q - 1'b1;
      end
    end
  end

  assign sb_tx_o   = tx_shift_q[0];
  assign tx_load_o = tx_load;

  jy_sync2 #(
      .Width     (1),
      .ResetValue(1'b1)
  ) u_sync (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .async_i(sb_rx_i),
      .sync_o (line)
  );

  // Drop the byte separators
  always_comb begin
    for (int index = 0; index < Bytes; index++) begin
      rx_msg[8*index+:8] = rx_shift_q[9*index+:8];
    end
    rx_framing = 1'b1;
    for (int index = 0; index < Bytes; index++) begin
      if (rx_shift_q[8+9*index]) rx_framing = 1'b0;
    end
  end

  // Arm on a long idle, then sample each bit in its middle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_state_q <= RX_IDLE;
      rx_tick_q <= '0;
      rx_bit_q <= '0;
      idle_q <= '0;
      rx_shift_q <= '0;
      rx_valid_q <= 1'b0;
      rx_error_q <= 1'b0;
      rx_body_q <= '0;
    end else begin
      rx_valid_q <= 1'b0;
      rx_error_q <= 1'b0;
      rx_tick_q  <= rx_tick_q + 1'b1;
      unique case (rx_state_q)
        RX_IDLE: begin
          rx_tick_q <= '0;
          if (line) begin
            if (idle_q != IdleWidth'(ArmCycles)) idle_q <= idle_q + 1'b1;
          end else if (idle_q == IdleWidth'(ArmCycles)) begin
            rx_state_q <= RX_START;
          end else begin
            idle_q <= '0;
          end
        end
        RX_START: begin
          idle_q <= '0;
          if (rx_tick_q == TickWidth'(HalfBit - 1)) begin
            rx_tick_q  <= '0;
            rx_bit_q   <= '0;
            rx_state_q <= line ? RX_IDLE : RX_DATA;
          end
        end
        RX_DATA: begin
          if (rx_tick_q == TickWidth'(SbBitCycles - 1)) begin
            if (rx_bit_q == BitWidth'(DataBits)) begin
              if (line && rx_framing && sb_crc(
                      rx_msg[SbBodyWidth-1:0]
                  ) == rx_msg[SbMsgWidth-1-:SbCrcWidth]) begin
                rx_valid_q <= 1'b1;
              end else begin
                rx_error_q <= 1'b1;
              end
              rx_body_q  <= rx_msg[SbBodyWidth-1:0];
              rx_state_q <= RX_IDLE;
            end else begin
              rx_shift_q <= {line, rx_shift_q[DataBits-1:1]};
              rx_bit_q   <= rx_bit_q + 1'b1;
            end
          end
        end
        default: rx_state_q <= RX_IDLE;
      endcase
    end
  end

  assign rx_valid_o = rx_valid_q;
  assign rx_error_o = rx_error_q;
  assign rx_body_o  = rx_body_q;

  // Assertions
  // Waive SYNCASYNCNET, because disable iff in the assertion macros reads rst_ni as a plain signal
  /* verilator lint_off SYNCASYNCNET */
  `JY_ASSERT_KNOWN(tx_known_a, sb_tx_o)
  `JY_ASSERT(tx_bit_range_a, tx_bit_q < BitWidth'(FrameBits))
  `JY_ASSERT(rx_bit_range_a, rx_bit_q <= BitWidth'(DataBits))
  `JY_ASSERT(rx_exclusive_a, !(rx_valid_o && rx_error_o))
  `JY_ASSERT(idle_range_a, idle_q <= IdleWidth'(ArmCycles))

endmodule
