// Sideband bit errors, one wire

module tb_sideband_faults
  import jy_phy_pkg::*;
  import tb_model_pkg::*;
#(
  parameter int unsigned Side = 0
) (
  input  logic   clk_i,
  input  longint cycle_i,
  input  logic   rst_ni,
  input  logic   line_i,
  output logic   flip_o
);

  localparam int unsigned FrameBits = 61;
  localparam int unsigned FrameCycles = FrameBits * SbBitCycles;

  // A run of ones inside a frame is at most 9 bits, and the stop and idle bits make 19. The message starts
  // after two start bits.
  localparam int unsigned FrameGapBits = 10;
  localparam int unsigned FirstMessageBit = 2;

  // A burst is placed on the Nth frame sent in a training state, or on the Nth frame that the sender starts
  // after its first reset in the run or after its first INIT.Param
  typedef enum int unsigned {
    AnchorState,
    AnchorReset,
    AnchorInit
  } anchor_e;

  // One planned burst: one bit time in the Nth frame and in each of the frames after it
  typedef struct {
    anchor_e      anchor;
    train_state_e state;
    int unsigned  occurrence;
    int unsigned  first_bit;
    int unsigned  frames;
    int unsigned  step;
    int unsigned  seen;
    int unsigned  done;
    longint       base;
  } fault_t;

  fault_t            faults           [$];
  longint            errors = 0;

  // Fresh flags of the whole, valid frames sent: frames with the flag at 0, rises from 0 to 1, and the stop
  // bit cycles of the last of each
  localparam int unsigned StopBit = 42;
  localparam int unsigned ByteBits = 10;
  logic        [StopBit:0] frame_bits = '0;
  bit                      last_fresh = 1'b1;
  longint                  zero_frames = 0;
  longint                  fresh_rises = 0;
  longint                  last_zero_end = -1;
  longint                  last_rise_end = -1;
  int unsigned       high_run = 0;
  longint            frame_start = -1;
  logic        [3:0] state_bits = '0;
  logic              flip_q = 1'b0;

  // Frames that the sender starts, numbered after its first reset and after its first INIT.Param, with the
  // fresh flag of each whole frame and the bit errors made on it
  typedef struct {
    longint      start;
    int unsigned after_reset;
    int unsigned after_init;
    int unsigned resets;
    bit          whole;
    bit          fresh;
    int unsigned errors;
    longint      error_offset;
  } sent_frame_t;

  sent_frame_t       sent         [$];
  bit                rst_high = 1'b0;
  int unsigned       resets = 0;
  int                resync = 0;
  longint            reset_at = -1;
  longint            cut_start = -1;
  int unsigned       reset_frames = 0;
  longint            init_at = -1;
  int unsigned       init_resets = 0;
  int unsigned       init_frames = 0;
  bit                case_checked = 1'b0;
  bit                init_wanted = 1'b0;

  // Frames owed with the fresh flag at 0 after a reset and after a fall of the flag
  localparam int unsigned ResetOwed = 4;
  localparam int unsigned FallOwed = 3;

  assign flip_o = flip_q;

  function automatic string state_name(int unsigned state);
    case (state)
      TS_RESET: return "reset";
      TS_HELLO: return "hello";
      TS_LOCK: return "lock";
      TS_REPORT: return "report";
      TS_MAP: return "map";
      TS_DESKEW: return "deskew";
      TS_DESKEWED: return "deskewed";
      TS_ACTIVE: return "active";
      TS_FAILED: return "failed";
      default: return "";
    endcase
  endfunction

  function automatic void split(string text, byte separator, ref string parts[$]);
    int start;
    start = 0;
    for (int i = 0; i <= text.len(); i++) begin
      if (i == text.len() || text[i] == separator) begin
        parts.push_back(i > start ? text.substr(start, i - 1) : "");
        start = i + 1;
      end
    end
  endfunction

  // Bit of the frame that the jth error of a fault falls on
  function automatic int unsigned error_bit(fault_t fault, int unsigned j);
    return (fault.first_bit + fault.step * j) % FrameBits;
  endfunction

  function automatic string anchor_name(fault_t fault);
    case (fault.anchor)
      AnchorReset: return "reset";
      AnchorInit: return "init";
      default: return state_name(fault.state);
    endcase
  endfunction

  function automatic bit has_anchor(anchor_e anchor);
    foreach (faults[f]) begin
      if (faults[f].anchor == anchor) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Read the entries "side.state.frame.bit[.frames[.step]]" for this wire's sender, where the state may also be
  // "reset" or "init" to count the frames started after the sender's first reset or INIT.Param. The state of a
  // frame is known from its bit 5 on, so the first error falls on bit 6 or later.
  initial begin
    string plan;
    string entries[$];
    if ($value$plusargs("sb_faults=%s", plan)) split(plan, ",", entries);
    foreach (entries[e]) begin
      string  fields[$];
      fault_t fault;
      int     state;
      fields.delete();
      split(entries[e], ".", fields);
      state = -1;
      fault.anchor = AnchorState;
      for (int value = 0; value <= int'(TS_FAILED); value++) begin
        if (fields.size() >= 2 && state_name(value) == fields[1]) state = value;
      end
      if (fields.size() >= 2 && (fields[1] == "reset" || fields[1] == "init")) begin
        fault.anchor = fields[1] == "reset" ? AnchorReset : AnchorInit;
        state = int'(TS_RESET);
      end
      if (fields.size() < 4 || fields.size() > 6 || state < 0 || fields[2].atoi() < 1
          || fields[3].atoi() < int'(FirstMessageBit + 4)
          || fields[3].atoi() >= FrameBits) begin
        $fatal(1, "sideband: cannot read fault '%s'", entries[e]);
      end
      fault.state = train_state_e'(state);
      fault.occurrence = fields[2].atoi();
      fault.first_bit = fields[3].atoi();
      fault.frames = (fields.size() >= 5) ? fields[4].atoi() : 1;
      fault.step = (fields.size() >= 6) ? fields[5].atoi() : 0;
      fault.seen = 0;
      fault.done = 0;
      fault.base = -1;
      if (fault.frames < 1) $fatal(1, "sideband: cannot read fault '%s'", entries[e]);
      if (fields[0].atoi() == Side) begin
        faults.push_back(fault);
        if (fault.anchor == AnchorInit) init_wanted = 1'b1;
        $display(
          "sideband: planned %0d bit error(s) from side %0d from %s frame %0d on, bit %0d first",
          fault.frames, Side, fields[1], fault.occurrence, fault.first_bit);
      end
    end
  end

  // Start of the first frame that started at or after a cycle, or -1
  function automatic longint first_start_after(longint at);
    foreach (sent[i]) begin
      if (sent[i].start >= at) return sent[i].start;
    end
    return -1;
  endfunction

  // Bit errors planned in all
  function automatic longint errors_planned();
    longint count;
    count = 0;
    foreach (faults[f]) count += faults[f].frames;
    return count;
  endfunction

  // Note the sender's INIT.Param as it reaches the lanes, and number a frame that started since
  task automatic note_init(longint at);
    if (init_at >= 0) return;
    init_at = at;
    init_resets = resets;
    $display("sideband: side %0d INIT.Param on the lanes at cycle %0d", Side, at);
    if (sent.size() > 0 && sent[$].start >= at) begin
      init_frames++;
      sent[$].after_init = init_frames;
      arm(AnchorInit, init_frames, sent[$].start);
    end
  endtask

  // Start the faults that wait for this frame
  task automatic arm(anchor_e anchor, int unsigned number, longint start);
    foreach (faults[f]) begin
      if (faults[f].anchor == anchor && faults[f].base < 0 && faults[f].occurrence == number) faults[f].base = start;
    end
  endtask

  // Log a frame that starts in this cycle
  task automatic start_frame();
    sent_frame_t frame;
    frame_start <= cycle_i;
    frame = '{cycle_i, 0, 0, resets, 1'b0, 1'b0, 0, -1};
    if (resets == 1) begin
      reset_frames++;
      frame.after_reset = reset_frames;
    end
    if (init_at >= 0 && cycle_i >= init_at) begin
      init_frames++;
      frame.after_init = init_frames;
    end
    sent.push_back(frame);
    if (frame.after_reset != 0) arm(AnchorReset, frame.after_reset, cycle_i);
    if (frame.after_init != 0) arm(AnchorInit, frame.after_init, cycle_i);
  endtask

  always @(posedge clk_i) begin
    longint next;
    longint lanes_at;

    // Take the time of the sender's first INIT.Param from the lane monitor where errors wait for it
    if (init_wanted && init_at < 0) begin
      lanes_at = jy_model_get(Side ? "lanes_init_at_1" : "lanes_init_at_0");
      if (lanes_at > 0) note_init(lanes_at);
    end

    // Follow the sender's reset. It cuts the frame in progress, and the first low cycle after the release starts
    // a frame although the line was idle for less than a gap.
    if (rst_ni === 1'b0 && rst_high) begin
      resets++;
      resync = 1;
      if (resets == 1) begin
        reset_at = cycle_i;
        if (frame_start >= 0 && cycle_i < frame_start + (StopBit + 1) * SbBitCycles) cut_start = frame_start;
        $display("sideband: side %0d reset at cycle %0d, %s", Side, cycle_i,
                 cut_start >= 0 ? $sformatf("cutting the frame that started at cycle %0d", cut_start) :
                                  "between frames");
      end
    end
    rst_high = rst_ni === 1'b1;
    if (resync == 1 && rst_high && line_i === 1'b1) resync = 2;

    // Find each frame start after the idle, and its state in the first four message bits
    if (line_i) begin
      high_run <= high_run + 1;
    end else begin
      high_run <= 0;
      if (high_run >= FrameGapBits * SbBitCycles || resync == 2) begin
        resync = 0;
        start_frame();
      end
    end
    if (frame_start >= 0 && cycle_i >= frame_start + SbBitCycles / 2
        && (cycle_i - frame_start - SbBitCycles / 2) % SbBitCycles == 0
        && (cycle_i - frame_start - SbBitCycles / 2) / SbBitCycles <= StopBit) begin
      int unsigned index;
      index = int'((cycle_i - frame_start - SbBitCycles / 2) / SbBitCycles);
      frame_bits[index] = line_i;
      if (index == StopBit) take_frame();
    end
    for (int k = 0; k < 4; k++) begin
      longint sample;
      sample = frame_start + (FirstMessageBit + k) * SbBitCycles + SbBitCycles / 2;
      if (frame_start >= 0 && cycle_i == sample) begin
        state_bits[k] <= line_i;
        if (k == 3) count_frame(train_state_e'({line_i, state_bits[2:0]}));
      end
    end

    // Count the errors made, and invert the line in the next cycle where a planned bit time covers it
    next = cycle_i + 1;
    flip_q <= 1'b0;
    foreach (faults[f]) begin
      if (faults[f].base >= 0 && faults[f].done < faults[f].frames) begin
        longint offset;
        offset = cycle_i - faults[f].base - FrameCycles * faults[f].done -
          SbBitCycles * error_bit(faults[f], faults[f].done);
        if (offset == 0) begin
          errors++;
          if (sent.size() > 0) begin
            sent[$].errors++;
            sent[$].error_offset = cycle_i - sent[$].start;
          end
          $display("sideband: bit error from side %0d at cycle %0d, frame bit %0d", Side, cycle_i,
                   error_bit(faults[f], faults[f].done));
        end
        if (offset == SbBitCycles - 1) faults[f].done++;
      end
      if (faults[f].base >= 0 && faults[f].done < faults[f].frames) begin
        longint offset;
        offset = next - faults[f].base - FrameCycles * faults[f].done -
          SbBitCycles * error_bit(faults[f], faults[f].done);
        if (offset >= 0 && offset < SbBitCycles) flip_q <= 1'b1;
      end
    end
  end

  // A frame has shown its state: arm the faults waiting for it, from this frame on
  task automatic count_frame(train_state_e state);
    foreach (faults[f]) begin
      if (faults[f].anchor == AnchorState && faults[f].state == state && faults[f].seen < faults[f].occurrence) begin
        faults[f].seen++;
        if (faults[f].seen == faults[f].occurrence) faults[f].base = frame_start;
      end
    end
  endtask

  // CRC-8 of a sideband message, bit 0 first
  function automatic logic [7:0] message_crc(logic [23:0] message);
    logic [7:0] crc;
    crc = 8'hff;
    for (int index = 0; index < 24; index++) begin
      logic feedback;
      feedback = crc[7] ^ message[index];
      crc = {crc[6:0], 1'b0};
      if (feedback) crc ^= 8'h07;
    end
    return crc;
  endfunction

  // Check the framing and CRC of the frame just sampled, and follow its fresh flag
  task automatic take_frame();
    logic [31:0] message;
    bit          valid;
    valid = frame_bits[1] == 1'b0 && frame_bits[StopBit] == 1'b1;
    for (int k = 0; k < 4; k++) begin
      message[8*k+:8] = frame_bits[FirstMessageBit+ByteBits*k+:8];
      if (frame_bits[FirstMessageBit+ByteBits*k+8] !== 1'b1 || frame_bits[FirstMessageBit+ByteBits*k+9] !== 1'b0) begin
        valid = 1'b0;
      end
    end
    if (!valid || message[31:24] != message_crc(message[23:0])) return;
    if (sent.size() > 0 && sent[$].start == frame_start) begin
      sent[$].whole = 1'b1;
      sent[$].fresh = message[4];
    end
    if (!message[4]) begin
      zero_frames++;
      last_zero_end = cycle_i;
      if (last_fresh) $display("sideband: side %0d frame with the fresh flag at 0 ended at cycle %0d", Side, cycle_i);
    end else if (!last_fresh) begin
      fresh_rises++;
      last_rise_end = cycle_i;
      $display("sideband: side %0d fresh flag rose in the frame that ended at cycle %0d", Side, cycle_i);
    end
    last_fresh = message[4];
  endtask

  // Find the frame with a number after the first reset or after the first INIT.Param
  function automatic int find_frame(anchor_e anchor, int unsigned number);
    foreach (sent[i]) begin
      if (anchor == AnchorReset && sent[i].after_reset == number) return i;
      if (anchor == AnchorInit && sent[i].after_init == number) return i;
    end
    return -1;
  endfunction

  // Print the frames from the first one after the event to the first one with the fresh flag at 1
  function automatic void show_frames(anchor_e anchor, string event_name);
    for (int unsigned number = 1; number <= 8; number++) begin
      int index;
      index = find_frame(anchor, number);
      if (index < 0) break;
      $display("sideband: side %0d frame %0d after its %s started at cycle %0d, %s, %0d bit error(s)%s", Side,
               number, event_name, sent[index].start,
               sent[index].whole ? $sformatf("fresh flag %0d", sent[index].fresh) : "not whole",
               sent[index].errors,
               sent[index].errors != 0 ? $sformatf(" at frame bit %0d", sent[index].error_offset / SbBitCycles) : "");
      if (sent[index].whole && sent[index].fresh) break;
    end
  endfunction

  // Each error of an anchored fault must fall on its own frame and bit
  function automatic void check_placement(fault_t fault);
    for (int unsigned j = 0; j < fault.frames; j++) begin
      int index;
      index = find_frame(fault.anchor, fault.occurrence + j);
      if (index < 0) begin
        $error("sideband: side %0d sent no frame %0d after its %s", Side, fault.occurrence + j, anchor_name(fault));
      end else if (sent[index].errors != 1 || sent[index].error_offset != SbBitCycles * error_bit(fault, j)) begin
        $error("sideband: frame %0d of side %0d after its %s took %0d bit error(s), planned one at frame bit %0d",
               fault.occurrence + j, Side, anchor_name(fault), sent[index].errors, error_bit(fault, j));
      end
    end
  endfunction

  // The first frames after an event must be whole and carry the fresh flag at 0
  function automatic void check_owed(anchor_e anchor, int unsigned owed, string event_name, int unsigned event_resets);
    for (int unsigned number = 1; number <= owed; number++) begin
      int index;
      index = find_frame(anchor, number);
      if (index < 0) begin
        $error("sideband: side %0d sent no frame %0d after its %s", Side, number, event_name);
      end else if (sent[index].resets != event_resets) begin
        break;
      end else if (!sent[index].whole || sent[index].fresh) begin
        $error("sideband: frame %0d of side %0d after its %s, started at cycle %0d, is %s, where the first %0d %s",
               number, Side, event_name, sent[index].start,
               sent[index].whole ? "sent with the fresh flag at 1" : "not whole", owed,
               "must carry the fresh flag at 0");
      end
    end
  endfunction

  // Check that errors planned after a reset or INIT.Param reached their case, then the frames owed at 0.
  // INIT.Param reaches the lanes a few cycles after the flag falls, and a frame that starts after the fall
  // carries the flag at 0, so only a frame at 1 shows that the fall came inside it.
  function automatic void check_case();
    int index;
    if (case_checked) return;
    case_checked = 1'b1;
    if (has_anchor(AnchorReset)) begin
      show_frames(AnchorReset, "reset");
      index = find_frame(AnchorReset, 1);
      if (resets == 0) begin
        $error("sideband: side %0d was not reset, so the case of its errors was not reached", Side);
      end else if (cut_start < 0) begin
        $error("sideband: the reset of side %0d at cycle %0d cut no frame", Side, reset_at);
      end else if (index < 0 || sent[index].start >= cut_start + StopBit * SbBitCycles) begin
        $error("sideband: the first frame of side %0d after its reset did not start before the stop bit of %s",
               Side, "the frame that the reset cut, so the far receiver could take it");
      end else begin
        $display("sideband: the reset of side %0d cut the frame that started at cycle %0d, %s %0d cycles later",
                 Side, cut_start, "and the far receiver was still reading it as the next frame started",
                 sent[index].start - cut_start);
      end
      check_owed(AnchorReset, ResetOwed, "reset", 1);
    end
    if (has_anchor(AnchorInit)) begin
      show_frames(AnchorInit, "INIT.Param");
      index = find_frame(AnchorInit, 1);
      if (init_at < 0) begin
        $error("sideband: side %0d sent no INIT.Param, so the case of its errors was not reached", Side);
      end else if (index < 1 || sent[index].start - sent[index-1].start != FrameCycles || !sent[index-1].whole
                   || !sent[index-1].fresh) begin
        $error("sideband: the frame of side %0d before its INIT.Param was not a whole frame with the fresh %s",
               Side, "flag at 1 that started before the flag fell");
      end else begin
        int back;
        back = -1;
        for (int unsigned number = 1; number <= FallOwed + 1 && back < 0; number++) begin
          int later;
          later = find_frame(AnchorInit, number);
          if (later >= 0 && sent[later].whole && sent[later].fresh) back = number;
        end
        if (back < 0) begin
          $error("sideband: the fresh flag of side %0d was not back at 1 by frame %0d after its INIT.Param, so %s",
                 Side, FallOwed + 1, "its link layer was not reset soon enough for the case");
        end else begin
          $display("sideband: side %0d INIT.Param fell in the frame that started at cycle %0d, the flag %s %0d",
                   Side, sent[index-1].start, "was back at 1 in frame", back);
        end
      end
      check_owed(AnchorInit, FallOwed, "INIT.Param", init_resets);
    end
    foreach (faults[f]) begin
      if (faults[f].anchor != AnchorState) check_placement(faults[f]);
    end
  endfunction

  // Every planned error must have been made
  final begin
    foreach (faults[f]) begin
      if (faults[f].done < faults[f].frames) begin
        $error("sideband: %0d of %0d planned bit error(s) from side %0d made from %s frame %0d on",
               faults[f].done, faults[f].frames, Side, anchor_name(faults[f]), faults[f].occurrence);
      end
    end
    check_case();
  end

endmodule
