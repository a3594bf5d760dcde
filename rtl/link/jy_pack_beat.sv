// Packer beat assignment

`include "jy_assert.svh"

module jy_pack_beat
  import jy_pkg::*;
#(
    parameter  int unsigned TxDepth        = 4,
    parameter  int unsigned OwedItems      = 2,
    localparam int unsigned PtrWidth       = $clog2(TxDepth),
    localparam int unsigned TakeWidth      = 3,
    localparam int unsigned ChunkNumWidth  = 3,
    localparam int unsigned ItemCountWidth = $clog2(OwedItems + 1)
) (
    input  logic                                              clk_i,
    input  logic                                              rst_ni,
    input  logic                                              clear_i,
    input  logic                                              enable_i,
    input  logic      [BeatIndexWidth-1:0]                    beat_i,
    input  logic                                              mdh_disable_i,
    input  logic      [    NumClasses-1:0][              3:0] credit_ge_i,
    input  logic      [ SeqCountWidth-1:0]                    llr_free_i,
    input  logic                                              finish_ok_i,
    input  logic      [    NumClasses-1:0][MaxHdrPerClass-1:0] ready_i,
    input  logic      [    NumClasses-1:0][     PtrWidth-1:0] head_i,
    input  logic      [    NumClasses-1:0][   NumClasses-1:0] older_i,
    input  logic      [    NumClasses-1:0]                    starve_i,
    input  logic      [               1:0][      TxDepth-1:0] pend_full_i,
    input  logic      [               1:0][      TxDepth-1:0] pend_be_en_i,
    input  logic      [     OwedWidth-1:0]                    owed_i,
    input  logic      [ItemCountWidth-1:0]                    owed_items_i,
    input  logic      [     OwedItems-1:0]                    owed_mem_i,
    input  logic      [     OwedItems-1:0][     PtrWidth-1:0] owed_entry_i,
    input  logic      [     OwedItems-1:0]                    owed_full_i,
    input  logic      [     OwedItems-1:0]                    owed_be_en_i,
    input  logic      [ ChunkNumWidth-1:0]                    owed_sent_i,
    output logic                                              build_o,
    output logic                                              positions_o,
    output slot_fmt_e [  SlotsPerBeat-1:0]                    fmt_o,
    output logic      [   MsgsPerBeat-1:0]                    pos_valid_o,
    output logic      [   MsgsPerBeat-1:0][              2:0] pos_class_o,
    output logic      [   MsgsPerBeat-1:0][     PtrWidth-1:0] pos_entry_o,
    output logic      [  SlotsPerBeat-1:0]                    chunk_mem_o,
    output logic      [  SlotsPerBeat-1:0][     PtrWidth-1:0] chunk_entry_o,
    output logic      [  SlotsPerBeat-1:0][ChunkNumWidth-1:0] chunk_num_o,
    output logic      [    NumClasses-1:0]                    eligible_o,
    output logic      [    NumClasses-1:0][    TakeWidth-1:0] taken_o,
    output logic      [    NumClasses-1:0][ MaxHdrPerClass:0] take_hot_o,
    output logic      [               1:0][    TakeWidth-1:0] release_o,
    output logic      [     OwedWidth-1:0]                    owed_next_o,
    output logic      [ItemCountWidth-1:0]                    owed_items_next_o,
    output logic      [     OwedItems-1:0]                    owed_mem_next_o,
    output logic      [     OwedItems-1:0][     PtrWidth-1:0] owed_entry_next_o,
    output logic      [     OwedItems-1:0]                    owed_full_next_o,
    output logic      [     OwedItems-1:0]                    owed_be_en_next_o,
    output logic      [ ChunkNumWidth-1:0]                    owed_sent_next_o,
    output logic                                              flit_sz_o,
    output logic                                              flit_be_o
);

  localparam int unsigned PosWidth = 5;
  localparam int unsigned PosIndexWidth = $clog2(MsgsPerBeat);
  localparam int unsigned SlotCountWidth = 3;
  localparam int unsigned ChunkSumWidth = 4;
  localparam int unsigned FinishFree = 2;
  localparam int unsigned HeaderFree = 4;
  localparam int unsigned DataFree = 5;
  localparam int unsigned LastBeat = BeatsPerFlit256 - 1;

  // Count the chunks of one data message
  function automatic logic [ChunkNumWidth-1:0] chunk_count(logic full, logic be_en);
    return (full ? ChunkNumWidth'(4) : ChunkNumWidth'(2)) + ChunkNumWidth'(be_en);
  endfunction

  // Count the set bits of a thermometer code
  function automatic logic [TakeWidth-1:0] thermo_count(logic [MaxHdrPerClass-1:0] gt);
    return {gt[3], gt[1] && !gt[3], (gt[0] && !gt[1]) || (gt[2] && !gt[3])};
  endfunction

  // Add thermometer codes within one beat
  function automatic logic [MsgsPerBeat-1:0] thermo_add(logic [MsgsPerBeat-1:0] a,
                                                       logic [MsgsPerBeat-1:0] b);
    logic [MsgsPerBeat:0] a_ge;
    logic [MsgsPerBeat:0] b_ge;
    logic [MsgsPerBeat-1:0] sum;
    a_ge = {a, 1'b1};
    b_ge = {b, 1'b1};
    for (int k = 0; k < MsgsPerBeat; k++) begin
      sum[k] = 1'b0;
      for (int i = 0; i <= k + 1; i++) sum[k] = sum[k] || (a_ge[i] && b_ge[k+1-i]);
    end
    return sum;
  endfunction

  // Tell flits apart by the beat index, which the link layer gives in every cycle. A flit has
  // ended when the index falls, with go high or low, so a flit with no beat built is seen too.
  logic [BeatIndexWidth-1:0] seen_beat_q;
  logic ended_q;
  logic group_set_q;
  logic group_full_q;
  logic group_be_q;
  logic flit_start;
  logic fixed;

  assign flit_start = ended_q || (beat_i < seen_beat_q);
  assign fixed = group_set_q && !flit_start;

  // Find eligible classes and their caps
  logic [NumClasses-1:0] eligible;
  logic [NumClasses-1:0][MaxHdrPerClass-1:0] cap_gt;

  always_comb begin
    for (int c = 0; c < NumClasses; c++) begin
      cap_gt[c] = ready_i[c] & credit_ge_i[c];
      eligible[c] = cap_gt[c][0];
    end
  end

  // Order classes, starving first, then by age
  logic [NumClasses-1:0][NumClasses-1:0] order;

  always_comb begin
    for (int a = 0; a < NumClasses; a++) begin
      for (int b = 0; b < NumClasses; b++) begin
        order[a][b] = (a != b) && ((starve_i[a] && !starve_i[b]) ||
                                   ((starve_i[a] == starve_i[b]) && older_i[a][b]));
      end
    end
  end

  // Take sz and be from the flit, or from the first data class in order
  logic cap_lead_mem;
  logic group_full;
  logic group_be;

  assign cap_lead_mem = cap_gt[CiMemData][0] &&
                        (!cap_gt[CiCacheData][0] || order[CiMemData][CiCacheData]);
  assign group_full = fixed ? group_full_q : pend_full_i[cap_lead_mem][0];
  assign group_be = fixed ? group_be_q : pend_be_en_i[cap_lead_mem][0];

  // Limit each class to its matching run
  logic [NumClasses-1:0][MaxHdrPerClass-1:0] limit_gt;

  always_comb begin
    limit_gt = cap_gt;
    for (int d = 0; d < 2; d++) begin
      int unsigned cls;
      logic match;
      cls = (d == 1) ? CiMemData : CiCacheData;
      match = 1'b1;
      for (int o = 0; o < MaxHdrPerClass; o++) begin
        match = match && (pend_full_i[d][o] == group_full) && (pend_be_en_i[d][o] == group_be);
        limit_gt[cls][o] = cap_gt[cls][o] && match;
      end
      if (mdh_disable_i) begin
        limit_gt[cls] = MaxHdrPerClass'(!fixed && (cap_lead_mem == (d == 1)) && cap_gt[cls][0]);
      end
    end
  end

  // Pick the data class that places first
  logic lead_mem;
  logic any_data;
  logic lead_two;
  logic other_any;
  logic [PtrWidth-1:0] lead_head;
  logic [PtrWidth-1:0] other_head;
  logic [NumClasses-1:0] after_lead;
  logic [NumClasses-1:0] before_other;

  assign lead_mem = limit_gt[CiMemData][0] &&
                    (!limit_gt[CiCacheData][0] || order[CiMemData][CiCacheData]);
  assign any_data = limit_gt[CiMemData][0] || limit_gt[CiCacheData][0];
  assign lead_two = lead_mem ? limit_gt[CiMemData][1] : limit_gt[CiCacheData][1];
  assign other_any = lead_mem ? limit_gt[CiCacheData][0] : limit_gt[CiMemData][0];
  assign lead_head = lead_mem ? head_i[CiMemData] : head_i[CiCacheData];
  assign other_head = lead_mem ? head_i[CiCacheData] : head_i[CiMemData];

  always_comb begin
    for (int h = 0; h < NumClasses; h++) begin
      after_lead[h] = lead_mem ? order[CiMemData][h] : order[CiCacheData][h];
      before_other[h] = lead_mem ? order[h][CiCacheData] : order[h][CiMemData];
    end
  end

  // Find class starts
  logic [NumClasses-1:0][PosWidth-1:0] start;
  logic [NumClasses-1:0][MsgsPerBeat-1:0] start_le;

  always_comb begin
    for (int c = 0; c < NumClasses; c++) begin
      logic [NumClasses-2:0][MsgsPerBeat-1:0] ahead;
      int unsigned n;
      start[c] = '0;
      n = 0;
      for (int a = 0; a < NumClasses; a++) begin
        if (a != c) begin
          ahead[n] = order[a][c] ? MsgsPerBeat'(limit_gt[a]) : '0;
          n++;
          if (order[a][c]) start[c] = start[c] + PosWidth'(thermo_count(limit_gt[a]));
        end
      end
      start_le[c] = ~thermo_add(thermo_add(ahead[0], ahead[1]), thermo_add(ahead[2], ahead[3]));
    end
  end

  // Find the first data position. Only header classes can hold positions ahead of it, so it
  // is formed from their caps for both data classes.
  logic [1:0][MsgsPerBeat-1:0] data_start_gt;
  logic [MsgsPerBeat-1:0] data_gt;

  always_comb begin
    for (int d = 0; d < 2; d++) begin
      logic [2:0][MsgsPerBeat-1:0] ahead;
      int unsigned n;
      n = 0;
      for (int h = 0; h < NumClasses; h++) begin
        if (!index_has_data(h)) begin
          ahead[n] = order[h][(d==1)?CiMemData : CiCacheData] ? MsgsPerBeat'(cap_gt[h]) : '0;
          n++;
        end
      end
      data_start_gt[d] = thermo_add(thermo_add(ahead[0], ahead[1]), ahead[2]);
    end
    data_gt = data_start_gt[lead_mem];
  end

  // Count message slots
  logic [SlotCountWidth-1:0] slots;
  logic chunk_beat;
  logic [1:0] owed_low;
  logic [SlotCountWidth-1:0] room;
  logic data_in;
  logic [1:0] data_pair;
  logic data_even;
  logic other_next;
  logic second;
  logic resume;
  logic [SlotCountWidth-1:0] msg_slots;
  logic [PosWidth-1:0] open_end;

  assign slots = (beat_i == BeatIndexWidth'(LastBeat)) ? SlotCountWidth'(SlotsLastBeat) :
                                                          SlotCountWidth'(SlotsPerBeat);
  assign chunk_beat = owed_i >= OwedWidth'(slots);
  assign owed_low = owed_i[1:0];
  assign room = slots - SlotCountWidth'(owed_low);
  assign data_pair = {data_gt[3], (data_gt[1] && !data_gt[3]) || data_gt[5]};
  assign data_even = !data_gt[0] || (data_gt[1] && !data_gt[2]) || (data_gt[3] && !data_gt[4]) ||
                     (data_gt[5] && !data_gt[6]);

  always_comb begin
    data_in = 1'b0;
    for (int r = 1; r <= SlotsPerBeat; r++) begin
      if (room == SlotCountWidth'(r)) data_in = !chunk_beat && any_data && !data_gt[2*r-1];
    end
    other_next = !lead_two && other_any;
    for (int h = 0; h < NumClasses; h++) begin
      if (!index_has_data(h) && after_lead[h] && before_other[h] && cap_gt[h][0]) begin
        other_next = 1'b0;
      end
    end
    second = data_in && data_even && (lead_two || other_next);
    resume = data_in && (owed_low == 2'd0) && (slots == SlotCountWidth'(SlotsPerBeat)) &&
             (data_pair == 2'd0) && !second && !group_full && !group_be;
    if (chunk_beat) msg_slots = '0;
    else if (data_in) msg_slots = SlotCountWidth'(data_pair) + 1'b1;
    else msg_slots = room;
    open_end = PosWidth'({msg_slots, 1'b0}) + (resume ? PosWidth'(2) : '0);
  end

  // Count messages placed per class
  logic [NumClasses-1:0][MaxHdrPerClass-1:0] take_gt;

  always_comb begin
    for (int c = 0; c < NumClasses; c++) begin
      for (int t = 0; t < MaxHdrPerClass; t++) begin
        logic fits;
        fits = 1'b0;
        for (int m = 1; m <= MsgsPerBeat; m++) begin
          if (m > t) fits = fits || ((open_end == PosWidth'(m)) && start_le[c][m-1-t]);
        end
        take_gt[c][t] = limit_gt[c][t] && fits;
      end
      take_hot_o[c][0] = !take_gt[c][0];
      for (int t = 1; t < MaxHdrPerClass; t++) begin
        take_hot_o[c][t] = take_gt[c][t-1] && !take_gt[c][t];
      end
      take_hot_o[c][MaxHdrPerClass] = take_gt[c][MaxHdrPerClass-1];
      taken_o[c] = thermo_count(take_gt[c]);
    end
  end

  // Count data headers and the chunks that follow them in this beat
  logic [TakeWidth-1:0] lead_taken;
  logic [TakeWidth-1:0] other_taken;
  logic [TakeWidth-1:0] new_count;
  logic [ChunkNumWidth-1:0] group_chunks;
  logic [SlotCountWidth-1:0] data_slot;
  logic [SlotCountWidth-1:0] after;
  logic [ChunkSumWidth-1:0] pair_chunks;
  logic [ChunkSumWidth-1:0] new_chunks;
  logic first_done;

  assign lead_taken = lead_mem ? taken_o[CiMemData] : taken_o[CiCacheData];
  assign other_taken = lead_mem ? taken_o[CiCacheData] : taken_o[CiMemData];
  assign new_count = data_in ? lead_taken + other_taken : '0;
  assign group_chunks = chunk_count(group_full, group_be);
  assign data_slot = SlotCountWidth'(owed_low) + SlotCountWidth'(data_pair);
  assign after = slots - 1'b1 - data_slot;
  assign pair_chunks = second ? ChunkSumWidth'({group_chunks, 1'b0}) : ChunkSumWidth'(group_chunks);
  assign new_chunks = !data_in ? '0 :
      (ChunkSumWidth'(after) < pair_chunks) ? ChunkSumWidth'(after) : pair_chunks;
  assign first_done = data_in && (new_chunks >= ChunkSumWidth'(group_chunks));

  // Map positions to entries
  logic [MsgsPerBeat-1:0] seq_valid;
  logic [MsgsPerBeat-1:0][2:0] seq_class;
  logic [MsgsPerBeat-1:0][PtrWidth-1:0] seq_entry;

  always_comb begin
    for (int k = 0; k < MsgsPerBeat; k++) begin
      seq_valid[k] = 1'b0;
      seq_class[k] = '0;
      seq_entry[k] = '0;
      for (int c = 0; c < NumClasses; c++) begin
        if (PosWidth'(k) >= start[c] && PosWidth'(k) < start[c] + PosWidth'(taken_o[c])) begin
          seq_valid[k] = 1'b1;
          seq_class[k] = 3'(c);
          seq_entry[k] = head_i[c] + PtrWidth'(PosWidth'(k) - start[c]);
        end
      end
    end
  end

  // Locate chunks owed by earlier beats
  logic [SlotsPerBeat-1:0] old_mem;
  logic [SlotsPerBeat-1:0][PtrWidth-1:0] old_entry;
  logic [SlotsPerBeat-1:0][ChunkNumWidth-1:0] old_num;
  logic [SlotsPerBeat-1:0] old_item;
  logic [ChunkNumWidth-1:0] front_left;

  assign front_left = chunk_count(owed_full_i[0], owed_be_en_i[0]) - owed_sent_i;

  always_comb begin
    for (int j = 0; j < SlotsPerBeat; j++) begin
      if (ChunkNumWidth'(j) < front_left || owed_items_i < ItemCountWidth'(2)) begin
        old_item[j]  = 1'b0;
        old_mem[j]   = owed_mem_i[0];
        old_entry[j] = owed_entry_i[0];
        old_num[j]   = owed_sent_i + ChunkNumWidth'(j);
      end else begin
        old_item[j]  = 1'b1;
        old_mem[j]   = owed_mem_i[1];
        old_entry[j] = owed_entry_i[1];
        old_num[j]   = ChunkNumWidth'(j) - front_left;
      end
    end
  end

  // Lay out the slots. Beat slot 0 keeps its low message in position 7 and its high message
  // in position 0, so the payload build shares the flit's position map.
  slot_fmt_e [SlotsPerBeat-1:0] fmt;
  logic [SlotsPerBeat-1:0] from_old;
  logic [SlotsPerBeat-1:0] from_item;
  logic [MsgsPerBeat-1:0] place_valid;
  logic [MsgsPerBeat-1:0][2:0] place_class;
  logic [MsgsPerBeat-1:0][PtrWidth-1:0] place_entry;
  logic [SlotsPerBeat-1:0] chunk_mem;
  logic [SlotsPerBeat-1:0][PtrWidth-1:0] chunk_entry;
  logic [SlotsPerBeat-1:0][ChunkNumWidth-1:0] chunk_num;

  always_comb begin
    logic [PosIndexWidth-1:0] k;
    int unsigned p;
    logic [ChunkSumWidth-1:0] index;
    k = '0;
    p = 0;
    index = '0;
    fmt = {SlotsPerBeat{SF_EMPTY}};
    from_old = '0;
    from_item = '0;
    place_valid = '0;
    place_class = '0;
    place_entry = '0;
    chunk_mem = '0;
    chunk_entry = '0;
    chunk_num = '0;
    for (int s = 0; s < SlotsPerBeat; s++) begin
      if (SlotCountWidth'(s) < slots) begin
        if (chunk_beat || s < int'(owed_low)) begin
          // Take the next owed chunk
          fmt[s] = SF_DATA;
          from_old[s] = 1'b1;
          from_item[s] = old_item[s];
          chunk_mem[s] = old_mem[s];
          chunk_entry[s] = old_entry[s];
          chunk_num[s] = old_num[s];
        end else if (data_in && SlotCountWidth'(s) > data_slot &&
                     ChunkSumWidth'(s) <= ChunkSumWidth'(data_slot) + new_chunks) begin
          // Follow the data headers of this beat
          index = ChunkSumWidth'(s) - ChunkSumWidth'(data_slot) - 1'b1;
          fmt[s] = SF_DATA;
          if (index < ChunkSumWidth'(group_chunks)) begin
            chunk_mem[s] = lead_mem;
            chunk_entry[s] = lead_head;
            chunk_num[s] = ChunkNumWidth'(index);
          end else if (lead_two) begin
            chunk_mem[s] = lead_mem;
            chunk_entry[s] = lead_head + 1'b1;
            chunk_num[s] = ChunkNumWidth'(index - ChunkSumWidth'(group_chunks));
          end else begin
            chunk_mem[s] = !lead_mem;
            chunk_entry[s] = other_head;
            chunk_num[s] = ChunkNumWidth'(index - ChunkSumWidth'(group_chunks));
          end
        end else if (SlotCountWidth'(s) < SlotCountWidth'(owed_low) + msg_slots ||
                     (resume && s == SlotsPerBeat - 1)) begin
          // Place two messages
          for (int h = 0; h < MsgsPerSlot; h++) begin
            k = (resume && s == SlotsPerBeat - 1) ? PosIndexWidth'(2 + h) :
                {2'(2'(s) - owed_low), 1'(h)};
            p = (s == 0) ? ((h == 0) ? MsgsPerBeat - 1 : 0) : 2 * s - 1 + h;
            if (seq_valid[k]) begin
              fmt[s] = SF_MSG;
              place_valid[p] = 1'b1;
              place_class[p] = seq_class[k];
              place_entry[p] = seq_entry[k];
            end
          end
        end
      end
    end
  end

  // Mark byte-enable chunks
  always_comb begin
    fmt_o = fmt;
    for (int s = 0; s < SlotsPerBeat; s++) begin
      logic full;
      logic be_en;
      full  = from_old[s] ? owed_full_i[from_item[s]] : group_full;
      be_en = from_old[s] ? owed_be_en_i[from_item[s]] : group_be;
      if (fmt[s] == SF_DATA && be_en && chunk_num[s] == chunk_count(full, 1'b0)) begin
        fmt_o[s] = SF_BE;
      end
    end
  end

  // Update the owed stream
  always_comb begin
    logic [ChunkNumWidth-1:0] second_left;
    logic [TakeWidth-1:0] skip;
    logic [TakeWidth-1:0] index;
    index = '0;
    owed_items_next_o = owed_items_i;
    owed_mem_next_o = owed_mem_i;
    owed_entry_next_o = owed_entry_i;
    owed_full_next_o = owed_full_i;
    owed_be_en_next_o = owed_be_en_i;
    owed_sent_next_o = owed_sent_i;
    release_o = '0;
    second_left = chunk_count(owed_full_i[1], owed_be_en_i[1]);
    skip = TakeWidth'(first_done);

    if (chunk_beat) begin
      owed_next_o = owed_i - OwedWidth'(slots);
      if (front_left > ChunkNumWidth'(slots)) begin
        owed_sent_next_o = owed_sent_i + ChunkNumWidth'(slots);
      end else begin
        release_o[owed_mem_i[0]] = release_o[owed_mem_i[0]] + 1'b1;
        owed_items_next_o = owed_items_i - 1'b1;
        owed_mem_next_o[0] = owed_mem_i[1];
        owed_entry_next_o[0] = owed_entry_i[1];
        owed_full_next_o[0] = owed_full_i[1];
        owed_be_en_next_o[0] = owed_be_en_i[1];
        owed_sent_next_o = ChunkNumWidth'(slots) - front_left;
        if (owed_items_i == ItemCountWidth'(2) && owed_sent_next_o == second_left) begin
          release_o[owed_mem_i[1]] = release_o[owed_mem_i[1]] + 1'b1;
          owed_items_next_o = '0;
          owed_sent_next_o = '0;
        end
      end
    end else begin
      // Release every item owed at the start
      for (int i = 0; i < OwedItems; i++) begin
        if (ItemCountWidth'(i) < owed_items_i) begin
          release_o[owed_mem_i[i]] = release_o[owed_mem_i[i]] + 1'b1;
        end
      end
      if (first_done) release_o[lead_mem] = release_o[lead_mem] + 1'b1;

      // Queue the data headers still owed, in message order
      owed_next_o = OwedWidth'(new_count) * OwedWidth'(group_chunks) - OwedWidth'(new_chunks);
      owed_items_next_o = ItemCountWidth'(new_count - skip);
      owed_sent_next_o = ChunkNumWidth'(new_chunks - (first_done ? ChunkSumWidth'(group_chunks) : '0));
      for (int i = 0; i < OwedItems; i++) begin
        index = TakeWidth'(i) + skip;
        if (index < new_count) begin
          if (index < lead_taken) begin
            owed_mem_next_o[i] = lead_mem;
            owed_entry_next_o[i] = lead_head + PtrWidth'(index);
          end else begin
            owed_mem_next_o[i] = !lead_mem;
            owed_entry_next_o[i] = other_head + PtrWidth'(index - lead_taken);
          end
          owed_full_next_o[i]  = group_full;
          owed_be_en_next_o[i] = group_be;
        end
      end
    end
  end

  // Decide whether to build
  logic any_limit;
  logic carry;
  logic data_placed;

  always_comb begin
    any_limit = 1'b0;
    for (int c = 0; c < NumClasses; c++) any_limit = any_limit || limit_gt[c][0];
  end

  assign carry = (chunk_beat || owed_i != '0) ? finish_ok_i : any_limit;
  assign build_o = enable_i && carry;
  assign positions_o = !chunk_beat;
  assign data_placed = build_o && data_in;
  assign pos_valid_o = place_valid;
  assign pos_class_o = place_class;
  assign pos_entry_o = place_entry;
  assign chunk_mem_o = chunk_mem;
  assign chunk_entry_o = chunk_entry;
  assign chunk_num_o = chunk_num;
  assign eligible_o = eligible;

  // Hold the flit's sz and be until the flit ends
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_beat_q  <= '0;
      ended_q      <= 1'b1;
      group_set_q  <= 1'b0;
      group_full_q <= 1'b0;
      group_be_q   <= 1'b0;
    end else if (clear_i) begin
      seen_beat_q  <= '0;
      ended_q      <= 1'b1;
      group_set_q  <= 1'b0;
      group_full_q <= 1'b0;
      group_be_q   <= 1'b0;
    end else begin
      seen_beat_q <= beat_i;
      ended_q <= flit_start && !enable_i;
      if (!fixed) begin
        group_set_q  <= data_placed;
        group_full_q <= data_placed && group_full;
        group_be_q   <= data_placed && group_be;
      end
    end
  end

  assign flit_sz_o = group_full_q;
  assign flit_be_o = group_be_q;

  // Check the beat rules
  logic [NumClasses-1:0][3:0] placed;

  always_comb begin
    placed = '0;
    for (int p = 0; p < MsgsPerBeat; p++) begin
      for (int c = 0; c < NumClasses; c++) begin
        if (place_valid[p] && place_class[p] == 3'(c)) placed[c] = placed[c] + 1'b1;
      end
    end
  end

  for (genvar c = 0; c < NumClasses; c++) begin : g_class_checks
    `JY_ASSERT(class_limit_a, build_o |-> (placed[c] <= 4'(MaxHdrPerClass)))
    `JY_ASSERT(placed_take_a, build_o |-> (placed[c] == 4'(taken_o[c])))
    `JY_ASSERT(take_credit_a, (taken_o[c] != '0) |-> credit_ge_i[c][taken_o[c]-1])
    for (genvar k = 1; k < MaxHdrPerClass; k++) begin : g_thermo
      `JY_ASSERT(limit_thermo_a, limit_gt[c][k] |-> limit_gt[c][k-1])
    end
    for (genvar v = 0; v < MsgsPerBeat; v++) begin : g_start
      `JY_ASSERT(start_le_a, start_le[c][v] == (start[c] <= PosWidth'(v)))
    end
  end
  for (genvar d = 0; d < 2; d++) begin : g_group_checks
    localparam int unsigned Cls = (d == 1) ? CiMemData : CiCacheData;
    for (genvar o = 0; o < MaxHdrPerClass; o++) begin : g_entry
      `JY_ASSERT(group_match_a, build_o && (taken_o[Cls] > TakeWidth'(o)) |->
                 (pend_full_i[d][o] == group_full) && (pend_be_en_i[d][o] == group_be))
    end
    `JY_ASSERT(complete_limit_a, build_o |-> (release_o[d] <= TakeWidth'(2)))
  end
  `JY_ASSERT(group_clear_a, !group_set_q |-> !group_full_q && !group_be_q)
  `JY_ASSERT(fixed_group_a, build_o && fixed |-> (group_full == group_full_q) &&
                                                 (group_be == group_be_q))
  `JY_ASSERT(one_header_a, build_o && mdh_disable_i |-> (new_count <= TakeWidth'(!fixed)))
  `JY_ASSERT(data_start_a, any_data |->
                          (data_gt == ~(lead_mem ? start_le[CiMemData] : start_le[CiCacheData])))
  `JY_ASSERT(chunk_reserve_a, build_o |-> (llr_free_i >= SeqCountWidth'(FinishFree)))
  `JY_ASSERT(header_reserve_a, build_o && (pos_valid_o != '0) |->
                               (llr_free_i >= SeqCountWidth'(HeaderFree)))
  `JY_ASSERT(data_reserve_a, build_o && data_in |-> (llr_free_i >= SeqCountWidth'(DataFree)))
  `JY_ASSERT(last_beat_slots_a, (beat_i == BeatIndexWidth'(LastBeat)) |->
                                (fmt[2] == SF_EMPTY) && (fmt[3] == SF_EMPTY) &&
                                (place_valid[6:3] == '0))
  `JY_ASSERT(owed_paid_a, build_o && !chunk_beat && (owed_low != 2'd0) |->
                          (fmt[owed_low-1'b1] == SF_DATA))
  `JY_ASSERT(owed_after_bound_a, build_o |-> (owed_next_o <= OwedWidth'(10)))
  `JY_ASSERT(owed_items_bound_a, build_o |-> (owed_items_next_o <= ItemCountWidth'(OwedItems)))
  `JY_ASSERT(new_data_bound_a, build_o |-> (new_count <= TakeWidth'(3)))
  `JY_ASSERT(resume_free_a, build_o && resume |-> (new_chunks == ChunkSumWidth'(2)))

endmodule
