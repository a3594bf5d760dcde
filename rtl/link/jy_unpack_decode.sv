// Unpacker slot decode and line assembly

`include "jy_assert.svh"

module jy_unpack_decode
  import jy_pkg::*;
#(
    localparam int unsigned Pending = 2,
    localparam int unsigned ChunkNumWidth = 3,
    localparam int unsigned HdrCountWidth = $clog2(MaxHdrPerClass + 1),
    localparam int unsigned DataCountWidth = $clog2(Pending + 1)
) (
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    input  logic                                             flit256_i,
    input  logic                                             flit_valid_i,
    input  logic      [PayloadWidth-1:0]                     flit_payload_i,
    input  slot_fmt_e [SlotsPerBeat-1:0]                     flit_fmt_i,
    input  logic                                             flit_sz_i,
    input  logic                                             flit_be_i,
    input  logic                                             flit_all_data_i,
    input  logic      [   OwedWidth-1:0]                     flit_owed_i,
    input  logic      [     Pending-1:0]                     pend_valid_i,
    input  msg_t      [     Pending-1:0]                     pend_hdr_i,
    input  logic      [     Pending-1:0]                     pend_sz_i,
    input  logic      [     Pending-1:0]                     pend_be_en_i,
    input  logic      [     Pending-1:0][ ChunkNumWidth-1:0] pend_got_i,
    input  logic      [     Pending-1:0][ ChunkNumWidth-1:0] pend_left_i,
    input  logic      [     Pending-1:0][     LineWidth-1:0] pend_line_i,
    input  logic      [     Pending-1:0][     LineBytes-1:0] pend_be_i,
    output logic      [     Pending-1:0]                     pend_valid_o,
    output msg_t      [     Pending-1:0]                     pend_hdr_o,
    output logic      [     Pending-1:0]                     pend_sz_o,
    output logic      [     Pending-1:0]                     pend_be_en_o,
    output logic      [     Pending-1:0][ ChunkNumWidth-1:0] pend_got_o,
    output logic      [     Pending-1:0][ ChunkNumWidth-1:0] pend_left_o,
    output logic      [     Pending-1:0][     LineWidth-1:0] pend_line_o,
    output logic      [     Pending-1:0][     LineBytes-1:0] pend_be_o,
    output logic      [  NumClasses-1:0][ HdrCountWidth-1:0] hdr_count_o,
    output msg_t      [  NumClasses-1:0][MaxHdrPerClass-1:0] hdr_msg_o,
    output logic      [             1:0][DataCountWidth-1:0] data_count_o,
    output link_msg_t [             1:0][       Pending-1:0] data_msg_o
);

  localparam int unsigned Positions = MsgsPerBeat;
  localparam int unsigned Items = 5;
  localparam int unsigned CountLeaves = 1 << $clog2(Positions);
  localparam int unsigned TotalWidth = $clog2(Positions + 1);
  localparam int unsigned RankWidth = $clog2(Positions);
  localparam int unsigned MergeItems = 4;
  localparam int unsigned DataItems = 3;

  // Count the chunks of one data message
  function automatic logic [ChunkNumWidth-1:0] chunk_count(logic sz, logic be_en);
    return (sz ? ChunkNumWidth'(4) : ChunkNumWidth'(2)) + ChunkNumWidth'(be_en);
  endfunction

  // Decode the flit header and message positions
  flit_hdr_t header;
  logic [Positions-1:0] pos_valid;
  msg_t [Positions-1:0] pos_msg;
  logic [SlotsPerFlit-1:0] is_chunk;

  assign header = flit_hdr_t'(flit_payload_i[FlitHdrWidth-1:0]);

  // Credit and acknowledgment fields belong to the link layer
  logic unused_header;
  assign unused_header = ^{header.rsvd, header.crd, header.ak, header.ftype};

  // Take formats, size and byte enables from the header or the beat
  slot_fmt_e [SlotsPerFlit-1:0] fmt;
  logic flit_sz;
  logic flit_be;

  assign fmt = flit256_i ? flit_fmt_i : header.fmt;
  assign flit_sz = flit256_i ? flit_sz_i : header.sz;
  assign flit_be = flit256_i ? flit_be_i : header.be;

  // Decode as if the flit were valid.
  // The flit valid carries the link layer state, so it is applied only to the message counts
  // and to the enables of the pending line registers, after the whole decode. Position 2s+h is
  // half h of slot s in both modes, and position 0 of a 528-bit flit is its header.
  always_comb begin
    pos_valid = '0;
    is_chunk  = '0;
    for (int s = 0; s < SlotsPerFlit; s++) begin
      for (int h = 0; h < MsgsPerSlot; h++) begin
        pos_msg[MsgsPerSlot*s+h] = msg_t'(flit_payload_i[SlotWidth*s+MsgWidth*h+:MsgWidth]);
      end
    end
    if (flit_all_data_i) begin
      is_chunk = '1;
    end else begin
      for (int s = 0; s < SlotsPerFlit; s++) begin
        for (int h = 0; h < MsgsPerSlot; h++) begin
          pos_valid[MsgsPerSlot*s+h] = (fmt[s] == SF_MSG) &&
                                       (pos_msg[MsgsPerSlot*s+h].cls != MC_NONE);
        end
        is_chunk[s] = (fmt[s] == SF_DATA) || (fmt[s] == SF_BE);
      end
      pos_valid[0] = pos_valid[0] && flit256_i;
      pos_valid[1] = (fmt[0] == SF_MSG) && ((pos_msg[1].cls != MC_NONE) || !flit256_i);
      is_chunk[0]  = is_chunk[0] && flit256_i;
    end
  end

  // Count the set bits of a position vector by a tree of sums.
  // Eight set bits wrap to zero. Only a beat that breaks the class limit has them.
  function automatic logic [RankWidth-1:0] count_bits(logic [Positions-1:0] bits);
    logic [CountLeaves-1:0][RankWidth-1:0] level;
    level = '0;
    for (int i = 0; i < Positions; i++) level[i] = RankWidth'(bits[i]);
    for (int width = CountLeaves / 2; width >= 1; width = width / 2) begin
      for (int i = 0; i < width; i++) level[i] = level[2*i] + level[2*i+1];
    end
    return level[0];
  endfunction

  // List pending lines, then new data headers in order
  logic [Items-1:0] item_valid;
  msg_t [Items-1:0] item_hdr;
  logic [Items-1:0] item_sz;
  logic [Items-1:0] item_be_en;
  logic [Items-1:0][ChunkNumWidth-1:0] item_got;
  logic [Items-1:0][LineWidth-1:0] item_line;
  logic [Items-1:0][LineBytes-1:0] item_be;

  localparam int unsigned NewItems = Items - Pending;

  logic [Positions-1:0] is_data;
  logic [NewItems-1:0][Positions-1:0] new_pick;

  // Pick the new data headers by their rank in the flit.
  // Ranks from a tree of sums keep a running index, and its adders, off the item fields.
  always_comb begin
    for (int p = 0; p < Positions; p++) begin
      is_data[p] = pos_valid[p] && class_has_data(pos_msg[p].cls);
    end
    for (int p = 0; p < Positions; p++) begin
      logic [RankWidth-1:0] rank;
      rank = count_bits(is_data & ((Positions'(1) << p) - 1'b1));
      for (int k = 0; k < NewItems; k++) new_pick[k][p] = is_data[p] && (rank == RankWidth'(k));
    end
  end

  always_comb begin
    item_valid = '0;
    item_hdr = '0;
    item_sz = '0;
    item_be_en = '0;
    item_got = '0;
    item_line = '0;
    item_be = '0;
    for (int i = 0; i < Pending; i++) begin
      item_valid[i] = pend_valid_i[i];
      item_hdr[i] = pend_hdr_i[i];
      item_sz[i] = pend_sz_i[i];
      item_be_en[i] = pend_be_en_i[i];
      item_got[i] = pend_got_i[i];
      item_line[i] = pend_line_i[i];
      item_be[i] = pend_be_i[i];
    end
    for (int k = 0; k < NewItems; k++) begin
      item_valid[Pending+k] = |new_pick[k];
      for (int p = 0; p < Positions; p++) begin
        item_hdr[Pending+k] = item_hdr[Pending+k] | ({MsgWidth{new_pick[k][p]}} & pos_msg[p]);
      end
      item_sz[Pending+k] = item_valid[Pending+k] && flit_sz;
      item_be_en[Pending+k] = item_valid[Pending+k] && flit_be;
    end
  end

  // Route each chunk slot to an item
  logic [ChunkNumWidth-1:0] left0;
  logic [ChunkNumWidth-1:0] left1;
  logic [SlotsPerFlit-1:0][1:0] chunk_item;
  logic [SlotsPerFlit-1:0][ChunkNumWidth-1:0] chunk_num;
  logic [SlotsPerFlit-1:0][ChunkNumWidth-1:0] chunk_ordinal;

  // Take the chunks still owed from their registers
  assign left0 = pend_left_i[0];
  assign left1 = pend_left_i[1];

  always_comb begin
    logic [ChunkNumWidth-1:0] ordinal;
    ordinal = '0;
    for (int s = 0; s < SlotsPerFlit; s++) begin
      chunk_ordinal[s] = ordinal;
      if (ordinal < left0) begin
        chunk_item[s] = 2'd0;
        chunk_num[s]  = pend_got_i[0] + ordinal;
      end else if (4'(ordinal) < 4'(left0) + 4'(left1)) begin
        chunk_item[s] = 2'd1;
        chunk_num[s]  = pend_got_i[1] + ordinal - left0;
      end else begin
        chunk_item[s] = 2'd2;
        chunk_num[s]  = ordinal - left0 - left1;
      end
      if (is_chunk[s]) ordinal = ordinal + 1'b1;
    end
  end

  // Pass the chunks past the first new line to the second.
  // Only one kind of beat has room for them: nothing owed at its start, two 32-byte data headers
  // without byte enables in slot 0, slots 1 and 2 finishing the first and slot 3 starting the
  // second. Spell this out so that no chunk sum reaches the first new line's selects.
  logic [ChunkNumWidth-1:0] new_count;
  logic [SlotsPerFlit-1:0] to_second;

  assign new_count = chunk_count(flit_sz, flit_be);

  always_comb begin
    to_second = '0;
    to_second[SlotsPerFlit-1] = flit256_i && (left0 == '0) && !flit_sz_i && !flit_be_i &&
                                is_chunk[1] && is_chunk[2];
  end

  // Merge chunks into their lines
  logic [Items-1:0][LineWidth-1:0] merged_line;
  logic [Items-1:0][LineBytes-1:0] merged_be;
  logic [Items-1:0][ChunkNumWidth-1:0] merged_got;
  logic [Items-1:0] complete;

  always_comb begin
    merged_line = item_line;
    merged_be   = item_be;
    merged_got  = item_got;
    for (int x = 0; x < MergeItems; x++) begin
      for (int s = 0; s < SlotsPerFlit; s++) begin
        logic [ChunkWidth-1:0] slot;
        logic [1:0] position;
        logic take;
        logic [ChunkNumWidth-1:0] number;
        slot = flit_payload_i[SlotWidth*s+:SlotWidth];
        if (x < Pending) begin
          take   = chunk_item[s] == 2'(x);
          number = chunk_num[s];
        end else if (x == Pending) begin
          take   = (chunk_item[s] == 2'(x)) && !to_second[s];
          number = chunk_num[s];
        end else begin
          take   = to_second[s];
          number = '0;
        end
        position = item_sz[x] ? number[1:0] : {item_hdr[x].flag, number[0]};
        if (is_chunk[s] && take) begin
          if (item_be_en[x] && number == chunk_count(item_sz[x], 1'b0)) begin
            merged_be[x] = slot[LineBytes-1:0];
          end else begin
            merged_line[x][ChunkWidth*position+:ChunkWidth] = slot;
          end
          merged_got[x] = merged_got[x] + 1'b1;
        end
      end
    end
  end

  // Find the finished lines from the chunk total.
  // A pending line finishes once the chunks cover what it and the lines ahead of it still owe,
  // and the first new line only when exactly its own chunks follow. This keeps the slot walk and
  // the chunk sums off the data selects. A beat can also bring the second new line's first chunk,
  // so there the first new line finishes once the chunks cover its own. The second new line never
  // finishes in the beat that brings it.
  logic [ChunkNumWidth:0] chunk_total;
  logic [ChunkNumWidth:0] owed_ahead;
  logic [Items-1:0] complete_merged;

  assign chunk_total = flit_all_data_i ? (ChunkNumWidth + 1)'(SlotsPerFlit) :
                       (ChunkNumWidth + 1)'(is_chunk[0]) + (ChunkNumWidth + 1)'(is_chunk[1]) +
                       (ChunkNumWidth + 1)'(is_chunk[2]) + (ChunkNumWidth + 1)'(is_chunk[3]);
  assign owed_ahead = (ChunkNumWidth + 1)'(left0) + (ChunkNumWidth + 1)'(left1);

  always_comb begin
    complete = '0;
    complete[0] = pend_valid_i[0] && (chunk_total >= (ChunkNumWidth + 1)'(left0));
    complete[1] = pend_valid_i[1] && (chunk_total >= owed_ahead);
    complete[Pending] = item_valid[Pending] && (flit256_i ?
                        (chunk_total >= owed_ahead + (ChunkNumWidth + 1)'(new_count)) :
                        (chunk_total == owed_ahead + (ChunkNumWidth + 1)'(new_count)));
    for (int x = 0; x < Items; x++) begin
      complete_merged[x] = item_valid[x] &&
                           (merged_got[x] == chunk_count(item_sz[x], item_be_en[x]));
    end
  end

  // Gather header messages per class in flit order
  logic [NumClasses-1:0][Positions-1:0] hdr_at;

  always_comb begin
    hdr_count_o = '0;
    hdr_msg_o = '0;
    for (int c = 0; c < NumClasses; c++) begin
      logic [RankWidth-1:0] total;
      for (int p = 0; p < Positions; p++) begin
        hdr_at[c][p] = pos_valid[p] && !index_has_data(c) && (pos_msg[p].cls == msg_class_e'(c + 1));
      end
      for (int p = 0; p < Positions; p++) begin
        logic [Positions-1:0] earlier;
        logic [RankWidth-1:0] rank;
        earlier = hdr_at[c] & ((Positions'(1) << p) - 1'b1);
        rank = count_bits(earlier);
        for (int n = 0; n < MaxHdrPerClass; n++) begin
          if (hdr_at[c][p] && (rank == RankWidth'(n))) hdr_msg_o[c][n] = hdr_msg_o[c][n] | pos_msg[p];
        end
      end
      total = count_bits(hdr_at[c]);
      if (flit_valid_i) begin
        hdr_count_o[c] = (total > RankWidth'(MaxHdrPerClass)) ? HdrCountWidth'(MaxHdrPerClass)
                                                               : HdrCountWidth'(total);
      end
    end
  end

  // Walk the positions for the gather check
  function automatic logic [NumClasses-1:0][HdrCountWidth-1:0] walk_counts(
      logic [Positions-1:0] valid, msg_t [Positions-1:0] msg);
    logic [NumClasses-1:0][HdrCountWidth-1:0] counts;
    counts = '0;
    for (int p = 0; p < Positions; p++) begin
      for (int c = 0; c < NumClasses; c++) begin
        if (valid[p] && !index_has_data(c) && (msg[p].cls == msg_class_e'(c + 1)) &&
            (counts[c] < HdrCountWidth'(MaxHdrPerClass))) begin
          counts[c] = counts[c] + 1'b1;
        end
      end
    end
    return counts;
  endfunction

  // Gather finished data messages per class, by rank among the finished lines of the class
  localparam int unsigned MsgBits = $bits(link_msg_t);

  logic [1:0][DataCountWidth-1:0] data_count;
  logic [1:0][Pending-1:0][DataItems-1:0] data_pick;
  link_msg_t [DataItems-1:0] item_msg;

  always_comb begin
    for (int x = 0; x < DataItems; x++) begin
      logic [LineBytes-1:0] carried;
      carried = item_sz[x] ? '1 : item_hdr[x].flag ? {{(LineBytes / 2) {1'b1}}, {(LineBytes / 2) {1'b0}}} :
                {{(LineBytes / 2) {1'b0}}, {(LineBytes / 2) {1'b1}}};
      item_msg[x] = '0;
      item_msg[x].hdr = item_hdr[x];
      item_msg[x].full = item_sz[x];
      item_msg[x].be_en = item_be_en[x];
      item_msg[x].be = item_be_en[x] ? (merged_be[x] & carried) : carried;
      item_msg[x].data = merged_line[x];
    end
    data_pick = '0;
    data_count = '0;
    data_msg_o = '0;
    for (int d = 0; d < 2; d++) begin
      logic [DataItems-1:0] finished;
      for (int x = 0; x < DataItems; x++) begin
        finished[x] = complete[x] && ((item_hdr[x].cls == MC_MEM_DATA) == (d == 1));
      end
      for (int x = 0; x < DataItems; x++) begin
        int unsigned rank;
        rank = 0;
        for (int y = 0; y < x; y++) rank = rank + 32'(finished[y]);
        for (int k = 0; k < Pending; k++) data_pick[d][k][x] = finished[x] && (rank == k);
      end
      for (int k = 0; k < Pending; k++) begin
        data_count[d] = data_count[d] + DataCountWidth'(|data_pick[d][k]);
        for (int x = 0; x < DataItems; x++) begin
          data_msg_o[d][k] = link_msg_t'(data_msg_o[d][k] |
                                         ({MsgBits{data_pick[d][k][x]}} & item_msg[x]));
        end
      end
    end
  end

  assign data_count_o = flit_valid_i ? data_count : '0;

  // Keep lines still waiting for chunks, by rank among the waiting lines
  logic [Items-1:0] waiting_item;
  logic [Pending-1:0][Items-1:0] keep_pick;

  always_comb begin
    for (int x = 0; x < Items; x++) waiting_item[x] = item_valid[x] && !complete[x];
    for (int x = 0; x < Items; x++) begin
      int unsigned rank;
      rank = 0;
      for (int y = 0; y < x; y++) rank = rank + 32'(waiting_item[y]);
      for (int k = 0; k < Pending; k++) keep_pick[k][x] = waiting_item[x] && (rank == k);
    end
    pend_valid_o = '0;
    pend_hdr_o = '0;
    pend_sz_o = '0;
    pend_be_en_o = '0;
    pend_got_o = '0;
    pend_left_o = '0;
    pend_line_o = '0;
    pend_be_o = '0;
    for (int k = 0; k < Pending; k++) begin
      pend_valid_o[k] = |keep_pick[k];
      for (int x = 0; x < Items; x++) begin
        pend_hdr_o[k] = pend_hdr_o[k] | ({MsgWidth{keep_pick[k][x]}} & item_hdr[x]);
        pend_sz_o[k] = pend_sz_o[k] | (keep_pick[k][x] & item_sz[x]);
        pend_be_en_o[k] = pend_be_en_o[k] | (keep_pick[k][x] & item_be_en[x]);
        pend_got_o[k] = pend_got_o[k] | ({ChunkNumWidth{keep_pick[k][x]}} & merged_got[x]);
        pend_left_o[k] = pend_left_o[k] | ({ChunkNumWidth{keep_pick[k][x]}} &
                                           (chunk_count(item_sz[x], item_be_en[x]) - merged_got[x]));
        pend_line_o[k] = pend_line_o[k] | ({LineWidth{keep_pick[k][x]}} & merged_line[x]);
        pend_be_o[k] = pend_be_o[k] | ({LineBytes{keep_pick[k][x]}} & merged_be[x]);
      end
    end
  end

  // Walk the items for the pick checks
  logic [2:0] waiting;
  logic [NewItems-1:0][Positions-1:0] new_reference;
  logic [1:0][Pending-1:0][DataItems-1:0] data_reference;
  logic [Pending-1:0][Items-1:0] keep_reference;

  always_comb begin
    int unsigned next;
    logic [1:0][DataCountWidth-1:0] taken;
    new_reference = '0;
    next = 0;
    for (int p = 0; p < Positions; p++) begin
      if (pos_valid[p] && class_has_data(pos_msg[p].cls) && next < NewItems) begin
        new_reference[next][p] = 1'b1;
        next++;
      end
    end
    data_reference = '0;
    taken = '0;
    for (int x = 0; x < DataItems; x++) begin
      logic d;
      d = (item_hdr[x].cls == MC_MEM_DATA);
      if (complete[x] && taken[d] < DataCountWidth'(Pending)) begin
        data_reference[d][taken[d]][x] = 1'b1;
        taken[d] = taken[d] + 1'b1;
      end
    end
    keep_reference = '0;
    waiting = '0;
    for (int x = 0; x < Items; x++) begin
      if (item_valid[x] && !complete[x] && 32'(waiting) < Pending) begin
        keep_reference[waiting][x] = 1'b1;
      end
      if (item_valid[x] && !complete[x]) waiting = waiting + 1'b1;
    end
  end

  // Walk the beat for the beat rule checks.
  // While chunks are owed every slot carries the next one, except the absent slots at the end of
  // a flit's last beat, which come as empty slots.
  logic [NumClasses-1:0][TotalWidth-1:0] class_count;
  logic [1:0][DataItems-1:0] finished_class;
  logic beat_chunks_ok;
  logic beat_route_ok;

  always_comb begin
    logic [Items-1:0][ChunkNumWidth-1:0] line_left;
    logic [Items-1:0] line_be;
    int unsigned head;
    int unsigned tail;
    logic absent;
    class_count = '0;
    for (int p = 0; p < Positions; p++) begin
      for (int c = 0; c < NumClasses; c++) begin
        if (pos_valid[p] && (pos_msg[p].cls == msg_class_e'(c + 1))) begin
          class_count[c] = class_count[c] + 1'b1;
        end
      end
    end
    for (int d = 0; d < 2; d++) begin
      for (int x = 0; x < DataItems; x++) begin
        finished_class[d][x] = complete[x] && ((item_hdr[x].cls == MC_MEM_DATA) == (d == 1));
      end
    end
    beat_route_ok = 1'b1;
    for (int s = 0; s < SlotsPerFlit; s++) begin
      logic second;
      second = flit256_i && (left0 == '0) && (chunk_ordinal[s] >= new_count);
      if (is_chunk[s] && ((to_second[s] != second) ||
                          (second && !(item_valid[Pending+1] && chunk_item[s] == 2'd2)))) begin
        beat_route_ok = 1'b0;
      end
    end
    line_left = '0;
    line_be = '0;
    head = 0;
    tail = 0;
    absent = 1'b0;
    beat_chunks_ok = 1'b1;
    for (int i = 0; i < Pending; i++) begin
      if (pend_valid_i[i]) begin
        line_left[tail] = pend_left_i[i];
        line_be[tail] = pend_be_en_i[i];
        tail++;
      end
    end
    for (int s = 0; s < SlotsPerFlit; s++) begin
      if (absent) begin
        if (fmt[s] != SF_EMPTY) beat_chunks_ok = 1'b0;
      end else if (head < tail) begin
        if (fmt[s] == SF_EMPTY && s >= SlotsLastBeat) begin
          absent = 1'b1;
        end else begin
          if (fmt[s] != ((line_be[head] && line_left[head] == 1) ? SF_BE : SF_DATA)) begin
            beat_chunks_ok = 1'b0;
          end
          line_left[head] = line_left[head] - 1'b1;
          if (line_left[head] == '0) head++;
        end
      end else begin
        if (fmt[s] == SF_DATA || fmt[s] == SF_BE) beat_chunks_ok = 1'b0;
        for (int h = 0; h < MsgsPerSlot; h++) begin
          if (pos_valid[MsgsPerSlot*s+h] && class_has_data(pos_msg[MsgsPerSlot*s+h].cls) &&
              tail < Items) begin
            line_left[tail] = new_count;
            line_be[tail] = flit_be;
            tail++;
          end
        end
      end
    end
  end

  `JY_ASSERT(hdr_gather_a, hdr_count_o == (flit_valid_i ? walk_counts(pos_valid, pos_msg) : '0))
  // Check the registered owed chunks and the finished lines
  for (genvar i = 0; i < Pending; i++) begin : g_left_checks
    `JY_ASSERT(left_pick_a, pend_left_i[i] == (pend_valid_i[i] ? chunk_count(
               pend_sz_i[i], pend_be_en_i[i]) - pend_got_i[i] : '0))
  end
  `JY_ASSERT(complete_pick_a, flit_valid_i |-> (complete == complete_merged))
  `JY_ASSERT(new_pick_a, flit_valid_i |-> (new_pick == new_reference))
  `JY_ASSERT(data_pick_a, flit_valid_i |-> (data_pick == data_reference))
  `JY_ASSERT(keep_pick_a, flit_valid_i |-> (keep_pick == keep_reference))
  `JY_ASSERT(owed_match_a, flit_valid_i |-> (flit_owed_i == OwedWidth'(left0) + OwedWidth'(left1)))
  `JY_ASSERT(all_data_owed_a, flit_valid_i && flit_all_data_i |-> (flit_owed_i >= OwedWidth'(4)))
  `JY_ASSERT(pending_bound_a, flit_valid_i |-> (waiting <= 3'(Pending)))
  `JY_ASSERT(pending_order_a, pend_valid_i[1] |-> pend_valid_i[0])

  // Check the beat rules
  for (genvar c = 0; c < NumClasses; c++) begin : g_beat_class_checks
    `JY_ASSERT(beat_class_a, flit_valid_i && flit256_i |->
               (class_count[c] <= TotalWidth'(MaxHdrPerClass)))
  end
  for (genvar d = 0; d < 2; d++) begin : g_beat_data_checks
    `JY_ASSERT(beat_finish_a, flit_valid_i && flit256_i |->
               ($countones(finished_class[d]) <= Pending))
  end
  `JY_ASSERT(beat_chunks_a, flit_valid_i && flit256_i |-> beat_chunks_ok)
  `JY_ASSERT(beat_route_a, flit_valid_i && flit256_i |-> beat_route_ok)
  `JY_ASSERT(beat_all_data_a, flit_valid_i && flit256_i |-> !flit_all_data_i)

endmodule
