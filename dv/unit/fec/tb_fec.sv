// FEC unit testbench

`timescale 1ns / 1ps

`define TB_ERROR(args) \
  begin \
    errors++; \
    $error args; \
  end

module tb_fec;
  import jy_pkg::*;
  import jy_fec_pkg::*;

  localparam longint WatchdogCycles = 3_000_000;
  localparam int unsigned LaneBits = 32;
  localparam int unsigned BeatLanes = BeatWidth / LaneBits;
  localparam int unsigned MaxBurst = 25;
  localparam int unsigned SlotBits = Flit256Slots * SlotWidth;
  localparam int unsigned ControlBit = TrailerUnit * SlotWidth;

  typedef logic [Flit256Width-1:0] flit_t;

  typedef struct {
    flit_t                   sealed;
    bit                      control;
    bit                      retry;
    bit                      bad;
    bit                      corrected;
    bit                      fec_event;
    logic [FecCodewords-1:0] cw_err;
    logic [7:0]              byte_index;
    bit                      behind;
    longint                  last_cycle;
  } expect_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;
  int unsigned errors = 0;
  string scenario = "stream";

  // Ports of both units
  logic clear = 1'b0;
  logic beat_valid = 1'b0;
  logic [BeatIndexWidth-1:0] beat = '0;
  logic retry = 1'b0;
  logic [BeatWidth-1:0] tx_data = '0;
  logic [BeatWidth-1:0] tx_sealed;
  logic [BeatWidth-1:0] error_beat = '0;
  logic [BeatWidth-1:0] rx_data;
  logic out_valid;
  logic [BeatIndexWidth-1:0] out_beat;
  logic out_last;
  logic [BeatWidth-1:0] out_data;
  logic [SlotWidth-1:0] out_trailer;
  logic out_retry;
  logic out_slots_zero;
  logic [SlotBits-1:0] out_slots;
  logic bad;
  fec_event_t fec_event;
  logic corrected;

  // Proof harnesses, run at random
  logic [FecSymbols-3:0][7:0] decode_data = '0;
  logic [7:0] decode_value = '0;
  logic [5:0] decode_position = '0;
  logic [1:0][1:0][7:0] step_rem = '0;
  logic [1:0][15:0][7:0] step_symbols = '0;

  // Scoreboard and figures
  expect_t expected[$];
  bit x8 = 1'b0;
  bit delayed_ahead = 1'b0;
  int unsigned idle_run = 0;
  int unsigned next_out_beat = 0;
  bit in_flit = 1'b0;
  longint flits_sent = 0;
  longint flits_good = 0;
  longint flits_bad = 0;
  longint flits_corrected = 0;
  longint flits_behind = 0;
  longint flits_cut = 0;
  int unsigned resets = 0;
  int clean_delay_min = 1000;
  int clean_delay_max = 0;
  int corrected_extra_min = 1000;
  int corrected_extra_max = 0;
  int behind_extra_max = 0;

  always #1.25 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  assign rx_data = tx_sealed ^ error_beat;

  jy_fec_tx u_tx (
    .clk_i       (clk),
    .rst_ni      (rst_n),
    .clear_i     (clear),
    .beat_valid_i(beat_valid),
    .beat_i      (beat),
    .retry_i     (retry),
    .data_i      (tx_data),
    .data_o      (tx_sealed)
  );

  jy_fec_rx u_rx (
    .clk_i           (clk),
    .rst_ni          (rst_n),
    .clear_i         (clear),
    .beat_valid_i    (beat_valid),
    .beat_i          (beat),
    .data_i          (rx_data),
    .ks_en_i         (1'b0),
    .ks_i            ('0),
    .out_valid_o     (out_valid),
    .out_beat_o      (out_beat),
    .out_last_o      (out_last),
    .out_data_o      (out_data),
    .out_trailer_o   (out_trailer),
    .out_retry_o     (out_retry),
    .out_slots_zero_o(out_slots_zero),
    .out_slots_o     (out_slots),
    .out_cipher_o    (),
    .bad_o           (bad),
    .fec_event_o     (fec_event),
    .corrected_o     (corrected)
  );

  jy_fec_decode_formal u_decode (
    .clk_i     (clk),
    .data_i    (decode_data),
    .position_i(decode_position),
    .value_i   (decode_value)
  );

  jy_fec_rem_formal #(
    .Symbols(16)
  ) u_step_beat (
    .clk_i           (clk),
    .first_rem_i     (step_rem[0]),
    .first_symbols_i (step_symbols[0]),
    .second_rem_i    (step_rem[1]),
    .second_symbols_i(step_symbols[1])
  );

  jy_fec_rem_formal #(
    .Symbols(14)
  ) u_step_last (
    .clk_i           (clk),
    .first_rem_i     (step_rem[0]),
    .first_symbols_i (step_symbols[0][13:0]),
    .second_rem_i    (step_rem[1]),
    .second_symbols_i(step_symbols[1][13:0])
  );

  always @(negedge clk) begin
    for (int j = 0; j < FecSymbols - 2; j++) decode_data[j] <= 8'($urandom);
    for (int k = 0; k < 2; k++) begin
      step_rem[k] <= 16'($urandom);
      for (int j = 0; j < 16; j++) step_symbols[k][j] <= 8'($urandom);
    end
    decode_value <= ($urandom_range(0, 7) == 0) ? 8'h00 : 8'($urandom);
    decode_position <= 6'($urandom);
  end

  // Flits and error patterns
  function automatic flit_t random_flit(bit control);
    flit_t flit;
    for (int w = 0; w < Flit256Width / 32; w++) flit[32*w+:32] = $urandom;
    if (control) begin
      flit[SlotBits-1:0] = '0;
      flit[ControlBit]   = 1'b1;
    end else begin
      flit[ControlBit] = 1'b0;
      if ($urandom_range(0, 15) == 0) flit[SlotBits-1:0] = '0;
    end
    return flit;
  endfunction

  function automatic int unsigned bad_bytes(flit_t mask, int unsigned codeword);
    int unsigned count = 0;
    for (int j = 0; j < FecSymbols; j++) begin
      if (mask[8*(FecCodewords*j+codeword)+:8] != '0) count++;
    end
    return count;
  endfunction

  function automatic flit_t byte_error(int unsigned byte_index, logic [7:0] value);
    flit_t mask = '0;
    mask[8*byte_index+:8] = value;
    return mask;
  endfunction

  // Burst of a given length at a bit offset of one lane's words of a flit
  function automatic flit_t burst_error(bit narrow, int unsigned lane, int unsigned offset,
                                        int unsigned length);
    flit_t mask = '0;
    for (int k = 0; k < int'(length); k++) begin
      int unsigned bit_index = offset + k;
      int unsigned word = bit_index / LaneBits;
      int unsigned position;
      if (narrow) begin
        position = BeatWidth * (word / 2) + (BeatWidth / 2) * (word % 2) + LaneBits * lane +
          bit_index % LaneBits;
      end else begin
        position = BeatWidth * word + LaneBits * lane + bit_index % LaneBits;
      end
      mask[position] = (k == 0 || k == int'(length) - 1) ? 1'b1 : 1'($urandom);
    end
    return mask;
  endfunction

  // Check the generated tables against the reference multiply
  task automatic check_tables();
    logic [7:0] power;
    power = 8'h01;
    for (int exponent = 0; exponent < 255; exponent++) begin
      if (jy_gf_pkg::GfAntilog[exponent] !== power) `TB_ERROR(("antilog of %0d is wrong", exponent))
      if (jy_gf_pkg::GfLog[power] !== 8'(exponent)) `TB_ERROR(("log of %h is wrong", power))
      power = gf_mul(power, 8'h02);
    end
    if (power !== 8'h01 || jy_gf_pkg::GfAntilog[255] !== 8'h01)
      `TB_ERROR(("0x02 is not of order 255"))
    $display("tables: log and antilog of 255 powers of 0x02 checked");
  endtask

  task automatic wait_cycles(int unsigned count);
    repeat (count) @(negedge clk);
  endtask

  task automatic idle(int unsigned count);
    for (int unsigned i = 0; i < count; i++) begin
      @(negedge clk);
      #0.1;
      beat_valid = 1'b0;
      error_beat = '0;
      idle_run++;
      if (idle_run >= 2) delayed_ahead = 1'b0;
    end
  endtask

  // Send one flit, or its first beats only when cut is below the beat count
  task automatic send_flit(flit_t flit, bit retry_flag, flit_t mask, int unsigned cut = 4);
    flit_t   sealed;
    expect_t item;
    bit      fec_error;
    bit      uncorrectable;
    sealed = flit_seal(flit, retry_flag);
    fec_error = (mask != '0);
    uncorrectable = 1'b0;
    item.cw_err = '0;
    item.byte_index = '0;
    for (int c = FecCodewords - 1; c >= 0; c--) begin
      int unsigned count = bad_bytes(mask, c);
      if (count > 1) uncorrectable = 1'b1;
      if (count != 0) begin
        item.cw_err[c] = 1'b1;
        for (int j = 0; j < FecSymbols; j++) begin
          if (mask[8*(FecCodewords*j+c)+:8] != '0) item.byte_index = 8'(FecCodewords * j + c);
        end
      end
    end
    if (uncorrectable) item.byte_index = '0;
    item.sealed = sealed;
    item.control = sealed[ControlBit];
    item.retry = retry_flag;
    item.bad = uncorrectable;
    item.corrected = fec_error && !uncorrectable;
    item.fec_event = fec_error;
    item.behind = delayed_ahead;

    for (int m = 0; m < BeatsPerFlit256; m++) begin
      if (m >= int'(cut)) break;
      if (x8 && m != 0) idle(1);
      @(negedge clk);
      #0.1;
      idle_run = 0;
      beat_valid = 1'b1;
      beat = BeatIndexWidth'(m);
      retry = retry_flag;
      tx_data = flit[BeatWidth*m+:BeatWidth];
      error_beat = mask[BeatWidth*m+:BeatWidth];
      #0.1;
      if (tx_sealed !== sealed[BeatWidth*m+:BeatWidth]) begin
        `TB_ERROR(("transmit beat %0d differs from the sealed flit", m))
      end
      if (m == BeatsPerFlit256 - 1) begin
        item.last_cycle = cycle;
        expected.push_back(item);
      end
    end

    if (cut < BeatsPerFlit256) begin
      flits_cut++;
    end else begin
      flits_sent++;
      if (fec_error) delayed_ahead = 1'b1;
      if (item.control && !fec_error) delayed_ahead = 1'b0;
    end
    if (x8) idle(1);
  endtask

  // Check every release against the oldest flit sent
  always @(negedge clk) begin
    if (rst_n) begin
      if (bad && out_valid) `TB_ERROR(("bad and a release in one cycle"))
      if (bad) begin
        if (expected.size() == 0) begin
          `TB_ERROR(("bad flit reported with nothing sent"))
        end else begin
          expect_t item;
          item = expected.pop_front();
          if (!item.bad) `TB_ERROR(("flit sent at cycle %0d reported bad", item.last_cycle))
          if (fec_event.valid !== item.fec_event || (item.fec_event && (!fec_event.uncorr ||
              fec_event.cw_err !== item.cw_err || fec_event.byte_index !== 8'h00))) begin
            `TB_ERROR(("bad flit event %p, expected codewords %b", fec_event, item.cw_err))
          end
          if (corrected) `TB_ERROR(("corrected with a bad flit"))
          flits_bad++;
        end
      end
      if (out_valid) begin
        if (expected.size() == 0) begin
          `TB_ERROR(("release with nothing sent"))
        end else begin
          expect_t item;
          int      delay;
          item  = expected[0];
          delay = int'(cycle - item.last_cycle);
          if (item.bad) `TB_ERROR(("flit sent at cycle %0d released good", item.last_cycle))
          if (!in_flit) begin
            next_out_beat = item.control ? BeatsPerFlit256 - 1 : 0;
            if (item.corrected) begin
              if (delay - 1 < corrected_extra_min) corrected_extra_min = delay - 1;
              if (delay - 1 > corrected_extra_max) corrected_extra_max = delay - 1;
              if (delay - 1 > 2) `TB_ERROR(("corrected flit released %0d cycles late", delay - 1))
            end else if (item.behind) begin
              if (delay - 1 > behind_extra_max) behind_extra_max = delay - 1;
              if (delay - 1 > 2) `TB_ERROR(("flit behind a correction %0d cycles late", delay - 1))
              flits_behind++;
            end else begin
              if (delay < clean_delay_min) clean_delay_min = delay;
              if (delay > clean_delay_max) clean_delay_max = delay;
              if (delay != 1) `TB_ERROR(("error-free flit released after %0d cycles", delay))
            end
            if (corrected !== item.corrected)
              `TB_ERROR(("corrected %b, expected %b", corrected, item.corrected))
            if (fec_event.valid !== item.fec_event || (item.fec_event && (fec_event.uncorr ||
                fec_event.cw_err !== item.cw_err || fec_event.byte_index !== item.byte_index)))
              `TB_ERROR(
                ("event %p, expected codewords %b byte %0d", fec_event, item.cw_err,
                         item.byte_index))
          end else begin
            if (corrected || fec_event.valid) `TB_ERROR(("event after the first beat"))
          end
          if (out_beat !== BeatIndexWidth'(next_out_beat)) begin
            `TB_ERROR(("beat %0d released, expected %0d", out_beat, next_out_beat))
          end
          if (out_data !== item.sealed[BeatWidth*next_out_beat+:BeatWidth]) begin
            `TB_ERROR(
              ("beat %0d of the flit sent at cycle %0d differs", next_out_beat, item.last_cycle))
          end
          if (out_trailer !== item.sealed[ControlBit+:SlotWidth]) `TB_ERROR(("trailer differs"))
          if (out_retry !== item.retry)
            `TB_ERROR(("retry mark %b, expected %b", out_retry, item.retry))
          if (out_slots_zero !== (item.sealed[SlotBits-1:0] == '0)) begin
            `TB_ERROR(("slots zero %b is wrong", out_slots_zero))
          end
          if (!in_flit && out_slots !== item.sealed[SlotBits-1:0]) begin
            `TB_ERROR(("slots of the flit differ at its first release"))
          end
          if (out_last !== (next_out_beat == BeatsPerFlit256 - 1)) `TB_ERROR(("last misplaced"))
          in_flit = !out_last;
          next_out_beat++;
          if (out_last) begin
            void'(expected.pop_front());
            flits_good++;
            if (item.corrected) flits_corrected++;
          end
        end
      end
      if (!out_valid && !bad && (corrected || fec_event.valid)) begin
        `TB_ERROR(("event with no flit"))
      end
    end
  end

  // Wait until every complete flit has left
  task automatic drain();
    int unsigned waited = 0;
    idle(1);
    while (expected.size() != 0 && waited < 100) begin
      idle(1);
      waited++;
    end
    idle(2);
    if (expected.size() != 0) `TB_ERROR(("%0d flits never released", expected.size()))
  endtask

  // Pull the clear in a given state, and drop what the receiver held
  task automatic pulse_clear();
    @(negedge clk);
    #0.1;
    clear = 1'b1;
    beat_valid = $urandom_range(0, 1);
    beat = '0;
    error_beat = '0;
    expected.delete();
    in_flit = 1'b0;
    delayed_ahead = 1'b0;
    @(negedge clk);
    #0.1;
    clear = 1'b0;
    beat_valid = 1'b0;
  endtask

  // Reset both units in mid-traffic, then send in the first cycle after the reset
  task automatic pulse_reset();
    @(negedge clk);
    #0.1;
    rst_n = 1'b0;
    beat_valid = $urandom_range(0, 1);
    beat = '0;
    error_beat = '0;
    expected.delete();
    in_flit = 1'b0;
    delayed_ahead = 1'b0;
    resets++;
    idle($urandom_range(1, 3));
    rst_n = 1'b1;
  endtask

  task automatic run_seal(int unsigned count);
    for (int unsigned i = 0; i < count; i++) begin
      send_flit(random_flit($urandom_range(0, 5) == 0), $urandom_range(0, 3) == 0, '0);
      if ($urandom_range(0, 7) == 0) idle($urandom_range(1, 3));
    end
    drain();
    send_flit(retry_idle_flit256(), 1'b1, '0);
    drain();
    $display("seal: %0d flits sealed as the reference, error-free release delay %0d to %0d",
             flits_sent, clean_delay_min, clean_delay_max);
  endtask

  task automatic run_single(int unsigned values);
    logic [7:0] value;
    for (int unsigned position = 0; position < Flit256Bytes; position++) begin
      for (int unsigned v = 0; v < values; v++) begin
        case (v)
          0: value = 8'h01;
          1: value = 8'h80;
          2: value = 8'hFF;
          default: value = 8'($urandom_range(1, 255));
        endcase
        send_flit(random_flit($urandom_range(0, 7) == 0), $urandom_range(0, 3) == 0, byte_error(
                  position, value));
      end
      if (position % 64 == 63) $display("single: bytes 0 to %0d done", position);
    end
    drain();
    $display("single: %0d flits, %0d corrected, corrected extra delay %0d to %0d cycles",
             flits_sent, flits_corrected, corrected_extra_min, corrected_extra_max);
    if (flits_corrected != longint'(Flit256Bytes * values)) `TB_ERROR(("corrections missing"))
  endtask

  task automatic run_burst(bit narrow);
    int unsigned lanes = narrow ? BeatLanes / 2 : BeatLanes;
    int unsigned lane_bits = LaneBits * Flit256Width / (LaneBits * lanes);
    x8 = narrow;
    for (int unsigned lane = 0; lane < lanes; lane++) begin
      for (int unsigned length = 1; length <= MaxBurst; length++) begin
        for (int unsigned offset = 0; offset + length <= lane_bits; offset++) begin
          flit_t mask = burst_error(narrow, lane, offset, length);
          for (int c = 0; c < FecCodewords; c++) begin
            if (bad_bytes(mask, c) > 1) begin
              `TB_ERROR(
                ("burst of %0d at %0d on lane %0d hits codeword %0d twice", length, offset, lane, c))
            end
          end
          send_flit(random_flit(1'b0), 1'b0, mask);
        end
      end
      $display("burst %s: lane %0d done, %0d flits, %0d corrected", narrow ? "x8" : "x16", lane,
               flits_sent, flits_corrected);
    end
    drain();
    $display("burst %s: %0d bursts of 1 to %0d bits, %0d corrected, %0d bad",
             narrow ? "x8" : "x16", flits_sent, MaxBurst, flits_corrected, flits_bad);
    if (flits_corrected != flits_sent)
      `TB_ERROR(("%0d bursts not corrected", flits_sent - flits_corrected))
  endtask

  task automatic run_double(int unsigned count);
    for (int unsigned i = 0; i < count; i++) begin
      int unsigned codeword = $urandom_range(0, FecCodewords - 1);
      int unsigned first = $urandom_range(0, FecSymbols - 1);
      int unsigned second = (first + $urandom_range(1, FecSymbols - 1)) % FecSymbols;
      flit_t       mask;
      mask = byte_error(FecCodewords * first + codeword, 8'($urandom_range(1, 255))) |
        byte_error(FecCodewords * second + codeword, 8'($urandom_range(1, 255)));
      if ($urandom_range(0, 1) == 0) begin
        int unsigned other = (codeword + $urandom_range(1, 3)) % FecCodewords;
        mask = mask | byte_error(FecCodewords * $urandom_range(0, FecSymbols - 1) + other,
                                 8'($urandom_range(1, 255)));
      end
      send_flit(random_flit($urandom_range(0, 7) == 0), $urandom_range(0, 3) == 0, mask);
      if ($urandom_range(0, 1) == 0) send_flit(random_flit(1'b0), 1'b0, '0);
    end
    drain();
    $display("double: %0d flits, %0d reported bad, %0d released good", flits_sent, flits_bad,
             flits_good);
  endtask

  // Errors in the trailer, the CRC bytes and the check bytes
  task automatic run_trailer(int unsigned count);
    int unsigned trailer_first = TrailerUnit * SlotWidth / 8;
    for (int unsigned i = 0; i < count; i++) begin
      flit_t mask = '0;
      int unsigned kind = $urandom_range(0, 3);
      case (kind)
        0:
        mask =
          byte_error($urandom_range(trailer_first, Flit256Bytes - 1), 8'($urandom_range(1, 255)));
        1: begin
          for (int c = 0; c < FecCodewords; c++) begin
            if ($urandom_range(0, 1) == 1 || c == 0) begin
              mask = mask | byte_error(
                FecCodewords * $urandom_range(
                  trailer_first / 4, FecSymbols - 1
                ) + c,
                8'($urandom_range(
                  1, 255))
              );
            end
          end
        end
        2:
        mask = byte_error(Crc64Bytes + $urandom_range(0, 3), 8'($urandom_range(1, 255))) |
          byte_error(Crc64Bytes + 4 + $urandom_range(0, 3), 8'($urandom_range(1, 255)));
        default:
        mask = byte_error(Flit256Bytes - 8 + $urandom_range(0, 7), 8'($urandom_range(1, 255)));
      endcase
      send_flit(random_flit($urandom_range(0, 3) == 0), $urandom_range(0, 3) == 0, mask);
    end
    drain();
    $display("trailer: %0d flits, %0d corrected, %0d bad", flits_sent, flits_corrected, flits_bad);
  endtask

  // Back-to-back traffic with corrections, control flits, bad flits, cuts and clears
  task automatic run_stream(int unsigned count, bit with_cuts);
    for (int unsigned i = 0; i < count; i++) begin
      int unsigned pick = $urandom_range(0, 99);
      flit_t       mask = '0;
      bit          control = ($urandom_range(0, 9) == 0);
      if (pick < 20) begin
        mask = byte_error($urandom_range(0, Flit256Bytes - 1), 8'($urandom_range(1, 255)));
      end else if (pick < 25) begin
        for (int c = 0; c < FecCodewords; c++) begin
          mask = mask | byte_error(FecCodewords * $urandom_range(0, FecSymbols - 1) + c,
                                   8'($urandom_range(0, 255)));
        end
      end else if (pick < 29) begin
        mask = byte_error(4 * $urandom_range(0, 31), 8'($urandom_range(1, 255))) |
          byte_error(4 * $urandom_range(32, 63), 8'($urandom_range(1, 255)));
      end
      if (with_cuts && $urandom_range(0, 19) == 0) begin
        send_flit(random_flit(1'b0), 1'b0, '0, $urandom_range(1, 3));
      end
      if (with_cuts && $urandom_range(0, 39) == 0) begin
        // Skip a beat, which drops the flit, and send the rest out of sequence
        send_flit(random_flit(1'b0), 1'b0, '0, 1);
        @(negedge clk);
        #0.1;
        beat_valid = 1'b1;
        beat = BeatIndexWidth'($urandom_range(2, 3));
        error_beat = '0;
        idle_run = 0;
        flits_cut++;
      end
      if (with_cuts && $urandom_range(0, 99) == 0) pulse_clear();
      if (with_cuts && $urandom_range(0, 199) == 0) pulse_reset();
      send_flit(random_flit(control), $urandom_range(0, 3) == 0, mask);
      if ($urandom_range(0, 15) == 0) idle($urandom_range(1, 4));
      if (i % 1000 == 999) begin
        $display("stream: %0d flits, %0d corrected, %0d bad, %0d behind a correction", flits_sent,
                 flits_corrected, flits_bad, flits_behind);
      end
    end
    drain();
  endtask

  // Every flit corrected or bad, back to back with no control flit, which keeps the hold fullest
  task automatic run_pressure(int unsigned count);
    for (int unsigned i = 0; i < count; i++) begin
      flit_t mask;
      mask = byte_error($urandom_range(0, Flit256Bytes - 1), 8'($urandom_range(1, 255)));
      if ($urandom_range(0, 9) == 0) begin
        mask = mask | byte_error(4 * $urandom_range(0, 63), 8'($urandom_range(1, 255))) |
          byte_error(4 * $urandom_range(0, 63), 8'($urandom_range(1, 255)));
      end
      send_flit(random_flit(1'b0), $urandom_range(0, 3) == 0, mask);
    end
    drain();
    $display("pressure: %0d flits, %0d corrected, %0d bad, corrected extra delay %0d to %0d",
             flits_sent, flits_corrected, flits_bad, corrected_extra_min, corrected_extra_max);
  endtask

  initial begin
    int seed_value;
    if ($value$plusargs("seed=%d", seed_value)) process::self().srandom(seed_value);
    void'($value$plusargs("scenario=%s", scenario));
    if ($test$plusargs("x8")) x8 = 1'b1;

    wait_cycles(3);
    #0.1;
    rst_n = 1'b1;
    wait_cycles(2);
    $display("scenario %s%s", scenario, x8 ? " at x8" : "");
    check_tables();

    case (scenario)
      "seal": run_seal(2000);
      "single": run_single(4);
      "burst_x16": run_burst(1'b0);
      "burst_x8": run_burst(1'b1);
      "double": run_double(1500);
      "pressure": run_pressure(3000);
      "trailer": run_trailer(1500);
      "stream": begin
        run_stream(6000, 1'b0);
        $display("stream: error-free release delay %0d to %0d cycles after the last beat",
                 clean_delay_min, clean_delay_max);
        $display("stream: corrected flit extra delay %0d to %0d cycles", corrected_extra_min,
                 corrected_extra_max);
        $display("stream: largest extra delay behind a correction %0d cycles (%0d flits)",
                 behind_extra_max, flits_behind);
        if (!x8 && (corrected_extra_max != 2 || behind_extra_max != 2)) begin
          `TB_ERROR(("full-rate stream did not reach the delay bound of a correction"))
        end
      end
      "cuts": begin
        run_stream(4000, 1'b1);
        $display("cuts: %0d flits, %0d cut or dropped, %0d bad, %0d resets in traffic", flits_sent,
                 flits_cut, flits_bad, resets);
        if (resets == 0) `TB_ERROR(("no reset in traffic"))
      end
      default: `TB_ERROR(("unknown scenario %s", scenario))
    endcase

    if (flits_sent == 0) `TB_ERROR(("no flit sent"))
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    wait_cycles(WatchdogCycles);
    $fatal(1, "watchdog expired");
  end

endmodule
