// Sideband error sweep

`timescale 1ns / 1ps

`define TB_ERROR(args) \
  begin \
    errors++; \
    $error args; \
  end

module tb_sideband;
  import jy_phy_pkg::*;

  // Frame as the specification gives it
  localparam int unsigned BitCycles = 8;
  localparam int unsigned FrameBits = 61;
  localparam int unsigned StopBit = 42;
  localparam int unsigned BodyWidth = 24;

  // Stream of each trial: lead-in idle, then four frames, the second one under test
  localparam int unsigned LeadBits = 24;
  localparam int unsigned Frames = 4;
  localparam int unsigned TargetFrame = 1;
  localparam int unsigned StreamBits = LeadBits + Frames * FrameBits;
  localparam int unsigned TargetBit = LeadBits + TargetFrame * FrameBits;
  localparam int unsigned TrialCycles = StreamBits * BitCycles + 80;

  // Error positions: the stop and idle bits before the frame, then the whole frame
  localparam int Before = 19;
  localparam int unsigned Positions = Before + FrameBits;

  // Result of a frame: start bit seen at the input, stop bit sampled and settled, output
  localparam int unsigned ValidDelay = 3 + 4 + BitCycles * StopBit + 4;
  localparam int unsigned ValidSlack = 6;

  // One error costs at most two frames, two errors at most three
  localparam int unsigned LostOne = 2;
  localparam int unsigned LostTwo = 3;

  // Cycle offsets of the two errors in the pair sweep
  localparam int unsigned Shapes = 4;
  localparam int unsigned PairOffsets[Shapes][2] = '{'{0, 0}, '{4, 4}, '{3, 6}, '{7, 1}};

  localparam int unsigned RandomValues = 10;
  localparam int unsigned Values = 7 + RandomValues;

  // Single errors of these lengths at every offset, pairs over the first values only
  localparam int unsigned SingleLengths[4] = '{2, 4, 5, 8};
  localparam int unsigned PairValues = 4;

  // Parts of the sweep, each short enough for the coverage build: the single errors of a few
  // values each, then the pairs of two offset pairs of one value each
  localparam int unsigned SingleValuesPerPart = 6;
  localparam int unsigned SingleParts = (Values + SingleValuesPerPart - 1) / SingleValuesPerPart;
  localparam int unsigned ShapesPerPart = 2;
  localparam int unsigned PairParts = PairValues * Shapes / ShapesPerPart;
  localparam int unsigned Parts = SingleParts + PairParts;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned cycle = 0;
  int unsigned errors = 0;

  logic [BodyWidth-1:0] values[Values];
  logic [BodyWidth-1:0] bodies[Frames];
  logic [StreamBits-1:0] stream;
  logic [StreamBits-1:0] late_edge = '0;

  // Error of each trial: the first at each instance's own position, the second shared
  int unsigned first_offset;
  int unsigned first_length;
  bit second_on;
  int unsigned second_cycle;
  int unsigned second_length;

  // Per-instance results
  logic [Positions-1:0] rx_valid;
  logic [Positions-1:0] rx_error;
  logic [Positions-1:0][BodyWidth-1:0] rx_body;
  logic [Positions-1:0][Frames-1:0] taken_q;
  int unsigned wrong = 0;
  longint trials = 0;

  // Transmit side under check
  logic [BodyWidth-1:0] tx_body = '0;
  logic tx_load;
  logic sb_tx;
  logic tx_valid_unused;
  logic tx_error_unused;
  logic [BodyWidth-1:0] tx_rx_body_unused;

  always #1 clk = ~clk;

  // CRC-8, polynomial 0x07, initial 0xFF, body bit 0 first
  function automatic logic [7:0] crc8(logic [BodyWidth-1:0] body);
    logic [7:0] crc;
    logic feedback;
    crc = 8'hFF;
    for (int i = 0; i < BodyWidth; i++) begin
      feedback = crc[7] ^ body[i];
      crc = {crc[6:0], 1'b0} ^ (feedback ? 8'h07 : 8'h00);
    end
    return crc;
  endfunction

  // Two start bits, bytes with mark and separator, stop and idle bits
  function automatic logic [FrameBits-1:0] encode(logic [BodyWidth-1:0] body);
    logic [31:0] message;
    logic [FrameBits-1:0] frame;
    message = {crc8(body), body};
    frame = '1;
    frame[1:0] = 2'b00;
    for (int k = 0; k < 4; k++) begin
      frame[2+10*k+:8] = message[8*k+:8];
      frame[10+10*k]   = 1'b1;
      frame[11+10*k]   = 1'b0;
    end
    return frame;
  endfunction

  function automatic int unsigned frame_cycle(int unsigned frame);
    return (LeadBits + frame * FrameBits) * BitCycles;
  endfunction

  function automatic int unsigned position_cycle(int unsigned position);
    return (TargetBit - Before + position) * BitCycles;
  endfunction

  // Line as sent, with some edges a cycle late as the synchronizer may place them
  function automatic logic sent_line(int unsigned at);
    int unsigned bit_index;
    bit_index = at / BitCycles;
    if (bit_index >= StreamBits) return 1'b1;
    if (at % BitCycles == 0 && bit_index > 0 && late_edge[bit_index]) return stream[bit_index-1];
    return stream[bit_index];
  endfunction

  // Drive every receiver with its own copy of the line
  for (genvar p = 0; p < Positions; p++) begin : g_rx
    logic [BodyWidth-1:0] body;
    logic load_unused;
    logic tx_unused;
    logic line_q;
    int unsigned first_cycle;

    assign first_cycle = position_cycle(p) + first_offset;

    always_ff @(posedge clk) begin
      logic flip;
      flip = (first_length != 0) && (cycle >= first_cycle) && (cycle < first_cycle + first_length);
      if (second_on && cycle >= second_cycle && cycle < second_cycle + second_length) flip = !flip;
      line_q <= sent_line(cycle) ^ flip;
    end

    jy_sideband u_dut (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .tx_body_i ('0),
      .tx_load_o (load_unused),
      .sb_tx_o   (tx_unused),
      .sb_rx_i   (line_q),
      .rx_valid_o(rx_valid[p]),
      .rx_error_o(rx_error[p]),
      .rx_body_o (body)
    );

    assign rx_body[p] = body;
  end

  // Match every taken frame to the frame sent at that time
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      taken_q <= '0;
    end else begin
      for (int p = 0; p < Positions; p++) begin
        bit matched;
        matched = 1'b0;
        if (rx_valid[p]) begin
          for (int f = 0; f < Frames; f++) begin
            int offset;
            offset = int'(cycle) - int'(frame_cycle(f) + ValidDelay);
            if (offset >= -int'(ValidSlack) && offset <= int'(ValidSlack) &&
                rx_body[p] == bodies[f]) begin
              matched = 1'b1;
              taken_q[p][f] <= 1'b1;
            end
          end
          if (!matched) begin
            wrong++;
            if (wrong <= 10)
              $error(
                "wrong frame %06h at cycle %0d, first error at bit %0d",
                rx_body[p],
                cycle,
                p - Before
              );
          end
        end
      end
    end
  end

  jy_sideband u_tx (
    .clk_i     (clk),
    .rst_ni    (rst_n),
    .tx_body_i (tx_body),
    .tx_load_o (tx_load),
    .sb_tx_o   (sb_tx),
    .sb_rx_i   (1'b1),
    .rx_valid_o(tx_valid_unused),
    .rx_error_o(tx_error_unused),
    .rx_body_o (tx_rx_body_unused)
  );

  // Run one trial from reset and keep the most frames lost by one receiver
  task automatic run_trial(ref int unsigned worst_lost);
    rst_n = 1'b0;
    cycle = 0;
    repeat (3) @(posedge clk);
    #0.5 rst_n = 1'b1;
    while (cycle < TrialCycles) begin
      @(posedge clk);
      #0.5 cycle++;
    end
    trials += longint'(Positions);
    for (int p = 0; p < Positions; p++) begin
      int unsigned lost;
      lost = Frames - $countones(taken_q[p]);
      if (lost > worst_lost) worst_lost = lost;
    end
  endtask

  task automatic load_stream(int unsigned value);
    for (int f = 0; f < Frames; f++) bodies[f] = values[(value+f+Values-TargetFrame)%Values];
    bodies[TargetFrame] = values[value];
    stream = '1;
    for (int f = 0; f < Frames; f++) stream[LeadBits+f*FrameBits+:FrameBits] = encode(bodies[f]);
  endtask

  // Check the encoder against the example of the specification and the transmitter
  task automatic check_transmit();
    logic [FrameBits-1:0] sent;
    if (crc8(24'h000012) != 8'hFC) `TB_ERROR(("CRC of 000012 is %02h, not FC", crc8(24'h000012)));
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #0.5 rst_n = 1'b1;
    for (int v = 0; v < Values; v++) begin
      tx_body = values[v];
      @(posedge clk iff tx_load);
      repeat (BitCycles / 2) @(posedge clk);
      for (int b = 0; b < FrameBits; b++) begin
        if (b != 0) repeat (BitCycles) @(posedge clk);
        sent[b] = sb_tx;
      end
      if (sent != encode(values[v])) `TB_ERROR(("frame %016h sent for %06h", sent, values[v]));
    end
    $display("transmitter: %0d frames match the encoder", Values);
  endtask

  // Run the checks without errors and the single errors of values first to last
  task automatic sweep_single(int unsigned first, int unsigned last, bit clean);
    int unsigned worst;
    int unsigned worst_single;

    // Check that every frame is taken without errors
    if (clean) begin
      check_transmit();
      first_length = 0;
      first_offset = 0;
      second_on = 1'b0;
      for (int v = 0; v < Values; v++) begin
        load_stream(v);
        worst = 0;
        run_trial(worst);
        if (worst != 0) `TB_ERROR(("value %06h: %0d frames lost without errors", values[v], worst));
      end
      $display("error-free: all %0d frames of %0d values taken by %0d receivers", Frames, Values,
               Positions);

      // Check again with random edges a cycle late
      for (int v = 0; v < Values; v++) begin
        load_stream(v);
        for (int b = 0; b < StreamBits; b++) late_edge[b] = 1'($urandom);
        worst = 0;
        run_trial(worst);
        if (worst != 0) `TB_ERROR(("value %06h: %0d frames lost to late edges", values[v], worst));
      end
      late_edge = '0;
      $display("late edges: all %0d frames of %0d values taken by %0d receivers", Frames, Values,
               Positions);
    end

    // Sweep single errors at every offset
    worst_single = 0;
    trials = 0;
    second_on = 1'b0;
    for (int v = first; v <= last; v++) begin
      load_stream(v);
      foreach (SingleLengths[l]) begin
        for (int offset = 0; offset < BitCycles; offset++) begin
          first_length = SingleLengths[l];
          first_offset = offset;
          run_trial(worst_single);
        end
      end
      $display("single errors, value %06h: %0d trials, %0d wrong frames, at most %0d frames lost",
               values[v], trials, wrong, worst_single);
    end
    if (worst_single > LostOne) `TB_ERROR(("one error lost %0d frames", worst_single));
  endtask

  // Sweep every pair of positions at the offset pairs first to last of one value
  task automatic sweep_pairs(int unsigned value, int unsigned first, int unsigned last);
    int unsigned worst_pair;
    worst_pair = 0;
    trials = 0;
    load_stream(value);
    for (int shape = first; shape <= last; shape++) begin
      first_length = BitCycles;
      second_length = BitCycles;
      first_offset = PairOffsets[shape][0];
      second_on = 1'b1;
      for (int second = 0; second < Positions; second++) begin
        second_cycle = position_cycle(second) + PairOffsets[shape][1];
        run_trial(worst_pair);
      end
    end
    $display("error pairs, value %06h, shapes %0d to %0d: %0d trials, %0d wrong, at most %0d lost",
             values[value], first, last, trials, wrong, worst_pair);
    if (worst_pair > LostTwo) `TB_ERROR(("two errors lost %0d frames", worst_pair));
  endtask

  // Run one part of the sweep
  task automatic run_part(int unsigned part);
    int unsigned first;
    int unsigned last;
    $display("part %0d of %0d", part, Parts);
    if (part < SingleParts) begin
      first = part * SingleValuesPerPart;
      last  = first + SingleValuesPerPart - 1;
      if (last >= Values) last = Values - 1;
      sweep_single(first, last, part == 0);
    end else begin
      first = (part - SingleParts) * ShapesPerPart;
      sweep_pairs(first / Shapes, first % Shapes, first % Shapes + ShapesPerPart - 1);
    end
  endtask

  initial begin
    int seed_value;
    int part;
    if ($value$plusargs("seed=%d", seed_value)) process::self().srandom(seed_value);

    // Values: zeros, ones, one that a single start bit let through after two errors, random, and
    // runs of ones
    values[0] = 24'h000000;
    values[1] = 24'hFFFFFF;
    values[2] = 24'hE6A587;
    values[3] = BodyWidth'($urandom);
    values[4] = 24'h00FFFF;
    values[5] = 24'hFF00FF;
    values[6] = 24'h7FFFFE;
    for (int v = 7; v < Values; v++) values[v] = BodyWidth'($urandom);

    // Run the part that +part names, or every part in turn without it
    if ($value$plusargs("part=%d", part)) begin
      if (part < 0 || part >= Parts)
        $fatal(1, "+part=%0d is not a part from 0 to %0d", part, Parts - 1);
      run_part(part);
    end else begin
      for (int p = 0; p < Parts; p++) run_part(p);
    end

    if (wrong != 0) `TB_ERROR(("%0d wrong frames taken", wrong));
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
