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

  // Frame layout
  localparam int unsigned Bytes = SbMsgWidth / 8;
  localparam int unsigned StartBits = 2;
  localparam int unsigned ByteBits = 10;
  localparam int unsigned MarkOffset = 8;
  localparam int unsigned SeparatorOffset = 9;
  localparam int unsigned StopBit = StartBits + Bytes * ByteBits;
  localparam int unsigned FrameIdleBits = 18;
  localparam int unsigned FrameBits = StopBit + 1 + FrameIdleBits;
  localparam int unsigned SampleBits = StopBit;
  localparam int unsigned TailBit = StopBit + 1;

  // Arm 9 cycles before the next start bit, so an error in the idle bits can start the receiver
  // at most one bit early
  localparam int unsigned ArmCycles = 136;

  localparam int unsigned BitWidth = $clog2(FrameBits + 1);
  localparam int unsigned TickWidth = $clog2(SbBitCycles);
  localparam int unsigned HalfBit = SbBitCycles / 2;
  localparam int unsigned IdleWidth = $clog2(ArmCycles + 1);

  // Settling window around each sample
  localparam int unsigned SampleTick = SbBitCycles - 1;
  localparam int unsigned Settle = 2;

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
  logic line_q;
  logic line_edge;
  logic near_sample;
  logic unsteady_q;
  rx_state_e rx_state_q;
  logic [TickWidth-1:0] rx_tick_q;
  logic [BitWidth-1:0] rx_bit_q;
  logic [IdleWidth-1:0] idle_q;
  logic armed;
  logic [SampleBits-1:0] rx_shift_q;
  logic rx_done_q;
  logic [SbMsgWidth-1:0] rx_msg;
  logic rx_framing;
  logic [SbCrcWidth-1:0] rx_crc;
  logic rx_good;
  logic rx_valid_q;
  logic rx_error_q;
  sb_body_t rx_body_q;

  // Build the frame
  always_comb begin
    logic [SbMsgWidth-1:0] msg;
    msg = {sb_crc(tx_body_i), tx_body_i};
    tx_frame = '1;
    tx_frame[StartBits-1:0] = '0;
    for (int index = 0; index < Bytes; index++) begin
      tx_frame[StartBits+ByteBits*index+:8] = msg[8*index+:8];
      tx_frame[StartBits+ByteBits*index+SeparatorOffset] = 1'b0;
    end
  end

  // Send the frame, bit 0 first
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

  // Sample each bit in its middle
  assign armed = (idle_q == IdleWidth'(ArmCycles));
  assign line_edge = line ^ line_q;

  // Mark the frame unsteady when the line moves within two cycles of a sample. A start moved by
  // an error would otherwise sample on the bit edges, where synchronizer jitter lets each sample
  // read either bit.
  always_comb begin
    if (rx_state_q == RX_START) begin
      near_sample = (rx_tick_q >= TickWidth'(HalfBit - Settle));
    end else begin
      near_sample = (rx_tick_q >= TickWidth'(SampleTick - Settle + 1)) ||
          (rx_tick_q < TickWidth'(Settle));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_state_q <= RX_IDLE;
      rx_tick_q  <= '0;
      rx_bit_q   <= '0;
      idle_q     <= '0;
      line_q     <= 1'b1;
      unsteady_q <= 1'b0;
      rx_shift_q <= '0;
      rx_done_q  <= 1'b0;
    end else begin
      line_q    <= line;
      rx_done_q <= 1'b0;
      rx_tick_q <= rx_tick_q + 1'b1;
      if (rx_state_q != RX_IDLE && near_sample && line_edge) unsteady_q <= 1'b1;
      unique case (rx_state_q)
        RX_IDLE: begin
          rx_tick_q <= '0;
          if (line) begin
            if (!armed) idle_q <= idle_q + 1'b1;
          end else if (armed) begin
            rx_state_q <= RX_START;
            unsteady_q <= 1'b0;
          end else begin
            idle_q <= '0;
          end
        end
        RX_START: begin
          idle_q <= '0;
          if (rx_tick_q == TickWidth'(HalfBit - 1)) begin
            rx_tick_q  <= '0;
            rx_bit_q   <= BitWidth'(1);
            rx_state_q <= line ? RX_IDLE : RX_DATA;
          end
        end
        RX_DATA: begin
          if (rx_bit_q == BitWidth'(TailBit)) begin
            if (rx_tick_q == TickWidth'(Settle - 1)) begin
              rx_done_q  <= 1'b1;
              rx_state_q <= RX_IDLE;
            end
          end else if (rx_tick_q == TickWidth'(SampleTick)) begin
            rx_shift_q <= {line, rx_shift_q[SampleBits-1:1]};
            rx_bit_q   <= rx_bit_q + 1'b1;
          end
        end
        default: rx_state_q <= RX_IDLE;
      endcase
    end
  end

  // Check framing and extract the message, with frame bit n held in rx_shift_q[n-1]
  always_comb begin
    rx_framing = !rx_shift_q[0] && rx_shift_q[SampleBits-1];
    for (int index = 0; index < Bytes; index++) begin
      int unsigned base;
      base = StartBits - 1 + ByteBits * index;
      rx_msg[8*index+:8] = rx_shift_q[base+:8];
      if (!rx_shift_q[base+MarkOffset] || rx_shift_q[base+SeparatorOffset]) rx_framing = 1'b0;
    end
  end

  assign rx_crc  = sb_crc(rx_msg[SbBodyWidth-1:0]);
  assign rx_good = rx_framing && !unsteady_q && (rx_crc == rx_msg[SbMsgWidth-1-:SbCrcWidth]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_valid_q <= 1'b0;
      rx_error_q <= 1'b0;
      rx_body_q  <= '0;
    end else begin
      rx_valid_q <= rx_done_q && rx_good;
      rx_error_q <= rx_done_q && !rx_good;
      if (rx_done_q) rx_body_q <= rx_msg[SbBodyWidth-1:0];
    end
  end

  assign rx_valid_o = rx_valid_q;
  assign rx_error_o = rx_error_q;
  assign rx_body_o  = rx_body_q;

  // Assertions
  // Waive SYNCASYNCNET, because disable iff in the assertion macros reads rst_ni as a plain signal
  /* verilator lint_off SYNCASYNCNET */
  `JY_ASSERT_KNOWN(tx_known_a, sb_tx_o)
  `JY_ASSERT_KNOWN(rx_known_a, {rx_valid_o, rx_error_o})
  `JY_ASSERT(tx_bit_range_a, tx_bit_q < BitWidth'(FrameBits))
  `JY_ASSERT(tx_start_a, tx_load |=> !sb_tx_o [* StartBits * SbBitCycles])
  `JY_ASSERT(tx_period_a, tx_load |=> !tx_load [* FrameBits * SbBitCycles - 1] ##1 tx_load)
  `JY_ASSERT(rx_bit_range_a, rx_bit_q <= BitWidth'(TailBit))
  `JY_ASSERT(idle_range_a, idle_q <= IdleWidth'(ArmCycles))
  `JY_ASSERT(rx_start_armed_a, $rose(rx_state_q == RX_START) |-> $past(armed))
  `JY_ASSERT(rx_rearm_a, rx_done_q |-> !armed [* ArmCycles])
  `JY_ASSERT(rx_result_a, (rx_valid_o || rx_error_o) |-> $past(rx_done_q))
  `JY_ASSERT(rx_exclusive_a, !(rx_valid_o && rx_error_o))

endmodule
