// Slot checks of 528-bit protocol flits

`include "jy_assert.svh"

module jy_llctl_rx_slots
  import jy_pkg::*;
  import jy_ide_pkg::*;
  import jy_llctl_check_pkg::*;
#(
  parameter role_e Role    = ROLE_DEVICE,
  parameter bit    CacheEn = 1'b1
) (
  input  logic                    clk_i,
  input  logic                    rst_ni,
  input  logic                    valid_i,
  input  logic [PayloadWidth-1:0] payload_i,
  input  logic                    all_data_i,
  input  logic [   OwedWidth-1:0] owed_i,
  input  logic                    owed_be_i,
  input  logic                    es_allowed_i,
  output logic                    malformed_o,
  output logic                    absent_o,
  output logic [   OwedWidth-1:0] owed_next_o,
  output logic                    owed_be_next_o,
  output logic                    field_bad_o,
  output logic [            31:0] field_info_o
);

  localparam int unsigned ClassCountWidth = 3;
  localparam int unsigned MsgPosWidth = 3;

  logic      [SlotWidth-1:0] slot0;
  // The acknowledgment and credit fields of the header are read elsewhere
  /* verilator lint_off UNUSEDSIGNAL */
  flit_hdr_t                 hdr;
  /* verilator lint_on UNUSEDSIGNAL */

  assign slot0 = payload_i[SlotWidth-1:0];
  assign hdr   = flit_hdr_t'(slot0[FlitHdrWidth-1:0]);

  // Free the lowest reserved bit, the epoch-start bit, while a key is in use
  logic rsvd_bad;
  assign rsvd_bad = ((hdr.rsvd >> 1) != '0) || (hdr.rsvd[0] && !es_allowed_i);

  // Count headers per class over every message slot
  // A slot that is owed data but whose code marks messages makes the flit malformed anyway, so the
  // count can take the format codes alone and stay off the owed chunks.
  logic                                       class_over;
  logic [NumClasses-1:0][ClassCountWidth-1:0] class_count;
  always_comb begin
    // Only the class of each message is read here
    /* verilator lint_off UNUSEDSIGNAL */
    msg_t msg;
    /* verilator lint_on UNUSEDSIGNAL */
    class_count = '0;
    for (int p = 0; p < MaxMsgsPerFlit; p++) begin
      msg = msg_t'(payload_i[(p+1)*MsgWidth+:MsgWidth]);
      for (int c = 0; c < NumClasses; c++) begin
        if (hdr.fmt[(p+1)/2] == SF_MSG && msg.cls == msg_class_e'(c + 1)) begin
          class_count[c] = class_count[c] + 1'b1;
        end
      end
    end
    class_over = 1'b0;
    for (int c = 0; c < NumClasses; c++) begin
      if (class_count[c] > ClassCountWidth'(MaxHdrPerClass)) class_over = 1'b1;
    end
  end

  // Check every slot against the chunks owed ahead of it
  // The chunks owed ahead of a slot are counted from the format codes and the data headers of the
  // slots before it, so the slots are checked side by side instead of in a chain. Where a code
  // is wrong, the first wrong slot sees the same count as in a walk in slot order, and the flit is
  // malformed whatever the later slots see. The owed count is used only for a flit that passes.
  always_comb begin
    logic      [OwedWidth-1:0] msg_chunks;
    logic      [OwedWidth-1:0] data_msgs;
    logic      [OwedWidth-1:0] data_slots;
    logic      [OwedWidth-1:0] left;
    logic      [OwedWidth-1:0] new_chunk;
    logic      [SlotWidth-1:0] slot;
    msg_t                      msg;
    slot_fmt_e                 expect_fmt;

    malformed_o = rsvd_bad || class_over;
    absent_o = 1'b0;
    msg_chunks = OwedWidth'(hdr.sz ? 4 : 2) + OwedWidth'(hdr.be);
    data_msgs = '0;
    data_slots = '0;

    // Check slot 0
    msg = msg_t'(slot0[SlotWidth-1:FlitHdrWidth]);
    if (hdr.fmt[0] == SF_EMPTY) begin
      if (msg != '0) malformed_o = 1'b1;
    end else if (hdr.fmt[0] == SF_MSG) begin
      if (msg.cls == MC_NONE || int'(msg.cls) > NumClasses) malformed_o = 1'b1;
      if (class_has_data(msg.cls)) data_msgs = data_msgs + 1'b1;
      if (msg_absent(msg, CacheEn)) absent_o = 1'b1;
    end else begin
      malformed_o = 1'b1;
    end

    // Check the generic slots
    for (int i = 1; i < SlotsPerFlit; i++) begin
      slot = payload_i[i*SlotWidth+:SlotWidth];
      left = owed_i + owed_chunks(data_msgs, hdr.sz, hdr.be) - data_slots;
      new_chunk = data_slots - owed_i;
      if (OwedWidth'(i) <= owed_i) begin
        expect_fmt = (owed_be_i && OwedWidth'(i) == owed_i) ? SF_BE : SF_DATA;
      end else begin
        expect_fmt = (hdr.be && new_chunk == msg_chunks - 1'b1) ? SF_BE : SF_DATA;
      end
      if (check_slot(slot, hdr.fmt[i], OwedWidth'(i) <= owed_i || left != '0, expect_fmt)) begin
        malformed_o = 1'b1;
      end

      // Count the data slots and data headers for the slots after this one
      if (hdr.fmt[i] == SF_DATA || hdr.fmt[i] == SF_BE) data_slots = data_slots + 1'b1;
      if (hdr.fmt[i] == SF_MSG) begin
        for (int h = 0; h < MsgsPerSlot; h++) begin
          msg = msg_t'(slot[h*MsgWidth+:MsgWidth]);
          if (class_has_data(msg.cls)) data_msgs = data_msgs + 1'b1;
          if (msg_absent(msg, CacheEn)) absent_o = 1'b1;
        end
      end
    end

    owed_next_o = owed_i + owed_chunks(data_msgs, hdr.sz, hdr.be) - data_slots;
    owed_be_next_o = hdr.be;
    if (all_data_i) begin
      owed_next_o = owed_i - ChunksPerAllData;
      owed_be_next_o = owed_be_i;
      absent_o = 1'b0;
    end
  end

  // Log the first refused message. A malformed flit is logged with an earlier cause, so the
  // format codes alone mark the positions.
  logic [MaxMsgsPerFlit-1:0] msg_refused;

  assign msg_refused = msgs_refused(payload_i, Role, CacheEn);
  assign field_bad_o = (msg_refused != '0);

  always_comb begin
    field_info_o = '0;
    for (int p = MaxMsgsPerFlit - 1; p >= 0; p--) begin
      if (msg_refused[p]) field_info_o = payload_i[(p+1)*MsgWidth+:32];
    end
  end

  // Walk the slots of a protocol flit in message order
  // This is the direct form of the slot checks above, kept for the assertions.
  logic                 walk_malformed;
  logic                 walk_absent;
  logic [OwedWidth-1:0] walk_owed;
  always_comb begin
    logic      [ NumClasses-1:0][ClassCountWidth-1:0] walk_count;
    logic      [  OwedWidth-1:0]                      old_left;
    logic      [  OwedWidth-1:0]                      new_left;
    logic      [MsgPosWidth-1:0]                      msg_pos;
    logic      [MsgPosWidth-1:0]                      msg_last;
    logic      [  OwedWidth-1:0]                      msg_chunks;
    logic      [  SlotWidth-1:0]                      slot;
    msg_t                                             msg;
    slot_fmt_e                                        expect_fmt;

    walk_malformed = ((hdr.rsvd >> 1) != '0) || (hdr.rsvd[0] && !es_allowed_i);
    walk_absent = 1'b0;
    expect_fmt = SF_DATA;
    slot = '0;
    walk_count = '0;
    old_left = owed_i;
    new_left = '0;
    msg_pos = '0;
    msg_chunks = OwedWidth'(hdr.sz ? 4 : 2) + OwedWidth'(hdr.be);
    msg_last = MsgPosWidth'(msg_chunks - 1'b1);

    // Slot 0 header
    msg = msg_t'(slot0[SlotWidth-1:FlitHdrWidth]);
    if (hdr.fmt[0] == SF_EMPTY) begin
      if (msg != '0) walk_malformed = 1'b1;
    end else if (hdr.fmt[0] == SF_MSG) begin
      if (msg.cls == MC_NONE || int'(msg.cls) > NumClasses) begin
        walk_malformed = 1'b1;
      end else begin
        for (int c = 0; c < NumClasses; c++) begin
          if (msg.cls == msg_class_e'(c + 1)) walk_count[c] = walk_count[c] + 1'b1;
        end
        if (class_has_data(msg.cls)) new_left = new_left + msg_chunks;
        if (!CacheEn && msg.cls <= MC_CACHE_DATA) walk_absent = 1'b1;
      end
    end else begin
      walk_malformed = 1'b1;
    end

    // Generic slots
    for (int i = 1; i < SlotsPerFlit; i++) begin
      slot = payload_i[i*SlotWidth+:SlotWidth];
      if (old_left != '0) begin
        expect_fmt = (owed_be_i && old_left == OwedWidth'(1)) ? SF_BE : SF_DATA;
        old_left   = old_left - 1'b1;
        if (check_slot(slot, hdr.fmt[i], 1'b1, expect_fmt)) walk_malformed = 1'b1;
      end else if (new_left != '0) begin
        expect_fmt = (hdr.be && msg_pos == msg_last) ? SF_BE : SF_DATA;
        new_left = new_left - 1'b1;
        msg_pos = (msg_pos == msg_last) ? '0 : msg_pos + 1'b1;
        if (check_slot(slot, hdr.fmt[i], 1'b1, expect_fmt)) walk_malformed = 1'b1;
      end else begin
        if (check_slot(slot, hdr.fmt[i], 1'b0, SF_DATA)) walk_malformed = 1'b1;

        // Count the messages of known classes
        for (int h = 0; h < MsgsPerSlot; h++) begin
          msg = msg_t'(slot[h*MsgWidth+:MsgWidth]);
          if (hdr.fmt[i] == SF_MSG && msg.cls != MC_NONE && int'(msg.cls) <= NumClasses) begin
            for (int c = 0; c < NumClasses; c++) begin
              if (msg.cls == msg_class_e'(c + 1)) walk_count[c] = walk_count[c] + 1'b1;
            end
            if (class_has_data(msg.cls)) new_left = new_left + msg_chunks;
            if (!CacheEn && msg.cls <= MC_CACHE_DATA) walk_absent = 1'b1;
          end
        end
      end
    end

    // Headers per class
    for (int c = 0; c < NumClasses; c++) begin
      if (walk_count[c] > ClassCountWidth'(MaxHdrPerClass)) walk_malformed = 1'b1;
    end
    walk_owed = new_left;
  end

  // Keep the side-by-side checks equal to the walk
  logic owed_checked;
  assign owed_checked = valid_i && !all_data_i && !walk_malformed;
  `JY_ASSERT(slot_checks_as_before_a, valid_i |-> (malformed_o == walk_malformed))
  `JY_ASSERT(es_in_rsvd_a, hdr.rsvd[0] === slot0[EpochStartBit528])
  `JY_ASSERT(slot_owed_as_before_a,
             owed_checked |-> ((owed_next_o == walk_owed) && (absent_o == walk_absent)))

endmodule
