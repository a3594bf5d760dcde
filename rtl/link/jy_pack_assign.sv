// Packer slot assignment

`include "jy_assert.svh"

module jy_pack_assign
  import jy_pkg::*;
#(
    parameter  bit          CacheEn        = 1'b1,
    parameter  int unsigned TxDepth        = 4,
    parameter  int unsigned OwedItems      = 2,
    localparam int unsigned PtrWidth       = $clog2(TxDepth),
    localparam int unsigned CountWidth     = $clog2(TxDepth + 1),
    localparam int unsigned TakeWidth      = 3,
    localparam int unsigned ChunkNumWidth  = 3,
    localparam int unsigned ItemCountWidth = $clog2(OwedItems + 1)
) (
    input  logic                                              clk_i,
    input  logic                                              rst_ni,
    input  logic                                              enable_i,
    input  logic                                              flit256_i,
    input  logic                                              mdh_disable_i,
    input  logic      [    NumClasses-1:0][              3:0] credit_ge_i,
    input  logic      [    NumClasses-1:0][   CountWidth-1:0] avail_i,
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
    input  logic                                              finish_ok_i,
    input  logic                                              header_ok_i,
    input  logic                                              data_ok_i,
    output logic                                              build_o,
    output logic                                              all_data_o,
    output logic                                              be_o,
    output logic                                              sz_o,
    output slot_fmt_e [  SlotsPerFlit-1:0]                    fmt_o,
    output logic      [MaxMsgsPerFlit-1:0]                    pos_valid_o,
    output logic      [MaxMsgsPerFlit-1:0][              2:0] pos_class_o,
    output logic      [MaxMsgsPerFlit-1:0][     PtrWidth-1:0] pos_entry_o,
    output logic      [  SlotsPerFlit-1:0]                    chunk_mem_o,
    output logic      [  SlotsPerFlit-1:0][     PtrWidth-1:0] chunk_entry_o,
    output logic      [  SlotsPerFlit-1:0][ChunkNumWidth-1:0] chunk_num_o,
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
    output logic      [ ChunkNumWidth-1:0]                    owed_sent_next_o
);

  localparam int unsigned PosWidth = 5;
  localparam int unsigned GenericSlots = SlotsPerFlit - 1;
  localparam int unsigned SlotCountWidth = 2;

  if (TxDepth < MaxHdrPerClass) begin : g_depth_check
    $error("jy_pack_assign: TxDepth must hold the most messages a class places in one flit");
  end

  // Count the chunks of one data message
  function automatic logic [ChunkNumWidth-1:0] chunk_count(logic full, logic be_en);
    return (full ? ChunkNumWidth'(4) : ChunkNumWidth'(2)) + ChunkNumWidth'(be_en);
  endfunction

  // Count the set bits of a thermometer code
  function automatic logic [TakeWidth-1:0] thermo_count(logic [MaxHdrPerClass-1:0] gt);
    return {gt[3], gt[1] && !gt[3], (gt[0] && !gt[1]) || (gt[2] && !gt[3])};
  endfunction

  // Add thermometer codes within one flit
  function automatic logic [MaxMsgsPerFlit-1:0] thermo_add(logic [MaxMsgsPerFlit-1:0] a,
                                                          logic [MaxMsgsPerFlit-1:0] b);
    logic [MaxMsgsPerFlit:0] a_ge;
    logic [MaxMsgsPerFlit:0] b_ge;
    logic [MaxMsgsPerFlit-1:0] sum;
    a_ge = {a, 1'b1};
    b_ge = {b, 1'b1};
    for (int k = 0; k < MaxMsgsPerFlit; k++) begin
      sum[k] = 1'b0;
      for (int i = 0; i <= k + 1; i++) sum[k] = sum[k] || (a_ge[i] && b_ge[k+1-i]);
    end
    return sum;
  endfunction

  // Find eligible classes and their caps. The ready flags come registered with the replay
  // reserve applied.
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
  logic [NumClasses-1:0][NumClasses-1:0] precedes;

  always_comb begin
    for (int a = 0; a < NumClasses; a++) begin
      for (int b = 0; b < NumClasses; b++) begin
        order[a][b] = (a != b) && ((starve_i[a] && !starve_i[b]) ||
                                   ((starve_i[a] == starve_i[b]) && older_i[a][b]));
        precedes[a][b] = eligible[a] && eligible[b] && order[a][b];
      end
    end
  end

  // Take sz and be from the lead data class
  logic any_data;
  logic lead_mem;
  logic group_full;
  logic group_be;

  assign any_data = cap_gt[CiMemData][0] || cap_gt[CiCacheData][0];
  assign lead_mem = cap_gt[CiMemData][0] &&
                    (!cap_gt[CiCacheData][0] || order[CiMemData][CiCacheData]);
  assign group_full = pend_full_i[lead_mem][0];
  assign group_be = pend_be_en_i[lead_mem][0];

  // Measure matching data runs
  logic [1:0][MaxHdrPerClass-1:0] run_own;
  logic [1:0][MaxHdrPerClass-1:0] run_other;

  always_comb begin
    for (int d = 0; d < 2; d++) begin
      int unsigned cls;
      logic own_match;
      logic other_match;
      cls = (d == 1) ? CiMemData : CiCacheData;
      own_match = 1'b1;
      other_match = 1'b1;
      for (int o = 0; o < MaxHdrPerClass; o++) begin
        own_match = own_match && (pend_full_i[d][o] == pend_full_i[d][0]) &&
                    (pend_be_en_i[d][o] == pend_be_en_i[d][0]);
        other_match = other_match && (pend_full_i[d][o] == pend_full_i[1-d][0]) &&
                      (pend_be_en_i[d][o] == pend_be_en_i[1-d][0]);
        run_own[d][o] = cap_gt[cls][o] && own_match;
        run_other[d][o] = cap_gt[cls][o] && other_match;
      end
    end
  end

  // Limit messages for either lead
  logic [1:0][NumClasses-1:0][MaxHdrPerClass-1:0] limit_gt_by_lead;
  logic [1:0][NumClasses-1:0][TakeWidth-1:0] limit_by_lead;

  always_comb begin
    for (int l = 0; l < 2; l++) begin
      limit_gt_by_lead[l] = cap_gt;
      for (int d = 0; d < 2; d++) begin
        int unsigned cls;
        cls = (d == 1) ? CiMemData : CiCacheData;
        if (mdh_disable_i) begin
          limit_gt_by_lead[l][cls] = MaxHdrPerClass'(d == l && cap_gt[cls][0]);
        end else begin
          limit_gt_by_lead[l][cls] = (d == l) ? run_own[d] : run_other[d];
        end
      end
      for (int c = 0; c < NumClasses; c++) begin
        limit_by_lead[l][c] = thermo_count(limit_gt_by_lead[l][c]);
      end
    end
  end

  // Find class starts for either lead
  logic [1:0][NumClasses-1:0][PosWidth-1:0] start_by_lead;
  logic [1:0][NumClasses-1:0][MaxMsgsPerFlit-1:0] start_le_by_lead;

  always_comb begin
    for (int l = 0; l < 2; l++) begin
      for (int c = 0; c < NumClasses; c++) begin
        logic [NumClasses-2:0][MaxMsgsPerFlit-1:0] ahead;
        int unsigned n;
        start_by_lead[l][c] = '0;
        n = 0;
        for (int a = 0; a < NumClasses; a++) begin
          if (a != c) begin
            ahead[n] = order[a][c] ? MaxMsgsPerFlit'(limit_gt_by_lead[l][a]) : '0;
            n++;
          end
          if (order[a][c])
            start_by_lead[l][c] = start_by_lead[l][c] + PosWidth'(limit_by_lead[l][a]);
        end
        start_le_by_lead[l][c] = ~thermo_add(thermo_add(ahead[0], ahead[1]),
                                             thermo_add(ahead[2], ahead[3]));
      end
    end
  end

  // Pick the lead's limits and starts
  logic [NumClasses-1:0][MaxHdrPerClass-1:0] limit_gt;
  logic [NumClasses-1:0][TakeWidth-1:0] limit;
  logic [NumClasses-1:0][PosWidth-1:0] start;
  logic [NumClasses-1:0][MaxMsgsPerFlit-1:0] start_le;

  assign limit_gt = limit_gt_by_lead[lead_mem];
  assign limit = limit_by_lead[lead_mem];
  assign start = start_by_lead[lead_mem];
  assign start_le = start_le_by_lead[lead_mem];

  // Find the first data position
  logic [1:0][PosWidth-1:0] data_start;
  logic [1:0][MaxMsgsPerFlit-1:0] data_start_gt;
  logic [PosWidth-1:0] data_pos;
  logic [MaxMsgsPerFlit-1:0] data_pos_gt;
  logic data_first;
  logic data_by_2;
  logic data_by_4;

  always_comb begin
    for (int d = 0; d < 2; d++) begin
      logic [2:0][MaxMsgsPerFlit-1:0] ahead;
      int unsigned n;
      data_start[d] = '0;
      n = 0;
      for (int h = 0; h < NumClasses; h++) begin
        if (!index_has_data(h)) begin
          ahead[n] = order[h][(d==1)?CiMemData : CiCacheData] ?
              MaxMsgsPerFlit'(cap_gt[h]) : '0;
          n++;
          if (order[h][(d==1)?CiMemData : CiCacheData]) begin
            data_start[d] = data_start[d] + PosWidth'(thermo_count(cap_gt[h]));
          end
        end
      end
      data_start_gt[d] = thermo_add(thermo_add(ahead[0], ahead[1]), ahead[2]);
    end
  end

  assign data_pos = data_start[lead_mem];
  assign data_pos_gt = data_start_gt[lead_mem];
  assign data_first = any_data && !data_pos_gt[0];
  assign data_by_2 = any_data && !data_pos_gt[2];
  assign data_by_4 = any_data && !data_pos_gt[4];

  // Count generic message slots for either lead
  logic all_data;
  logic [1:0] owed_low;
  logic [1:0][SlotCountWidth-1:0] slots_by_lead;
  logic [1:0][GenericSlots:0] slots_hot_by_lead;
  logic [SlotCountWidth-1:0] msg_slots;
  logic [GenericSlots:0] msg_slots_hot;
  logic data_placed;
  logic [PosWidth-1:0] open_end;

  assign all_data = owed_i >= OwedWidth'(SlotsPerFlit);
  assign owed_low = owed_i[1:0];

  always_comb begin
    for (int l = 0; l < 2; l++) begin
      logic first;
      logic by_2;
      logic by_4;
      logic short;
      first = any_data && !data_start_gt[l][0];
      by_2 = any_data && !data_start_gt[l][2];
      by_4 = any_data && !data_start_gt[l][4];
      short = !pend_full_i[l][0] && !pend_be_en_i[l][0];
      unique case (owed_low)
        2'd0: begin
          if (first) slots_by_lead[l] = short ? 2'd1 : 2'd0;
          else if (by_2) slots_by_lead[l] = 2'd1;
          else if (by_4) slots_by_lead[l] = 2'd2;
          else slots_by_lead[l] = 2'd3;
        end
        2'd1: begin
          if (first) slots_by_lead[l] = 2'd0;
          else if (by_2) slots_by_lead[l] = 2'd1;
          else slots_by_lead[l] = 2'd2;
        end
        2'd2: slots_by_lead[l] = first ? 2'd0 : 2'd1;
        default: slots_by_lead[l] = 2'd0;
      endcase
      for (int m = 0; m <= GenericSlots; m++) begin
        slots_hot_by_lead[l][m] = (slots_by_lead[l] == SlotCountWidth'(m));
      end
    end
  end

  assign msg_slots = slots_by_lead[lead_mem];
  assign msg_slots_hot = slots_hot_by_lead[lead_mem];

  // Find the last open position
  assign open_end = PosWidth'({msg_slots, 1'b0});
  assign data_placed = header_ok_i && !all_data && any_data && !data_pos_gt[2*msg_slots];

  // Count messages placed per class for either lead, then let the lead pick
  logic [1:0][NumClasses-1:0][MaxHdrPerClass-1:0] take_gt_by_lead;
  logic [NumClasses-1:0][MaxHdrPerClass-1:0] take_gt;

  always_comb begin
    for (int l = 0; l < 2; l++) begin
      for (int c = 0; c < NumClasses; c++) begin
        for (int t = 0; t < MaxHdrPerClass; t++) begin
          logic fits;
          fits = 1'b0;
          for (int m = 0; m <= GenericSlots; m++) begin
            if (2 * m >= t) begin
              fits = fits || (slots_hot_by_lead[l][m] && start_le_by_lead[l][c][2*m-t]);
            end
          end
          take_gt_by_lead[l][c][t] = !all_data && limit_gt_by_lead[l][c][t] && fits;
        end
      end
    end
    take_gt = take_gt_by_lead[lead_mem];
    for (int c = 0; c < NumClasses; c++) begin
      take_hot_o[c][0] = !take_gt[c][0];
      for (int t = 1; t < MaxHdrPerClass; t++) begin
        take_hot_o[c][t] = take_gt[c][t-1] && !take_gt[c][t];
      end
      take_hot_o[c][MaxHdrPerClass] = take_gt[c][MaxHdrPerClass-1];
      taken_o[c] = thermo_count(take_gt[c]);
    end
  end

  // Take the data takes straight from either lead
  logic [MaxHdrPerClass-1:0] lead_gt;
  logic [MaxHdrPerClass-1:0] other_gt;

  assign lead_gt = lead_mem ? take_gt_by_lead[1][CiMemData] : take_gt_by_lead[0][CiCacheData];
  assign other_gt = lead_mem ? take_gt_by_lead[1][CiCacheData] : take_gt_by_lead[0][CiMemData];

  // Map positions to entries
  logic [MaxMsgsPerFlit-1:0] seq_valid;
  logic [MaxMsgsPerFlit-1:0][2:0] seq_class;
  logic [MaxMsgsPerFlit-1:0][PtrWidth-1:0] seq_entry;

  always_comb begin
    for (int k = 0; k < MaxMsgsPerFlit; k++) begin
      seq_valid[k] = 1'b0;
      seq_class[k] = '0;
      seq_entry[k] = '0;
      for (int c = 0; c < NumClasses; c++) begin
        if (header_ok_i && limit[c] != '0 && PosWidth'(k) >= start[c] &&
            PosWidth'(k) < start[c] + PosWidth'(limit[c])) begin
          seq_valid[k] = 1'b1;
          seq_class[k] = 3'(c);
          seq_entry[k] = head_i[c] + PtrWidth'(PosWidth'(k) - start[c]);
        end
      end
    end
  end

  // Locate chunks owed by earlier flits
  logic [SlotsPerFlit-1:0] old_mem;
  logic [SlotsPerFlit-1:0][PtrWidth-1:0] old_entry;
  logic [SlotsPerFlit-1:0][ChunkNumWidth-1:0] old_num;
  logic [SlotsPerFlit-1:0] old_item;
  logic [ChunkNumWidth-1:0] front_left;

  assign front_left = chunk_count(owed_full_i[0], owed_be_en_i[0]) - owed_sent_i;

  always_comb begin
    for (int j = 0; j < SlotsPerFlit; j++) begin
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

  // Lay out the slots
  logic [SlotCountWidth-1:0] msg_after;
  logic [SlotCountWidth-1:0] new_after;
  logic [MaxMsgsPerFlit-1:0] place_valid;
  logic [MaxMsgsPerFlit-1:0][2:0] place_class;
  logic [MaxMsgsPerFlit-1:0][PtrWidth-1:0] place_entry;
  slot_fmt_e [SlotsPerFlit-1:0] fmt;
  logic [SlotsPerFlit-1:0] chunk_mem;
  logic [SlotsPerFlit-1:0][PtrWidth-1:0] chunk_entry;
  logic [SlotsPerFlit-1:0][ChunkNumWidth-1:0] chunk_num;

  assign msg_after = (data_placed && data_first) ? 2'd2 : owed_low;
  assign new_after = data_first ? owed_low : owed_low + msg_slots;

  always_comb begin
    int unsigned p;
    int unsigned k;
    p = 0;
    k = 0;
    place_valid = '0;
    place_class = '0;
    place_entry = '0;
    fmt = {SlotsPerFlit{SF_EMPTY}};
    chunk_mem = '0;
    chunk_entry = '0;
    chunk_num = '0;

    if (all_data) begin
      // Take four owed chunks
      for (int s = 0; s < SlotsPerFlit; s++) begin
        fmt[s] = SF_DATA;
        chunk_mem[s] = old_mem[s];
        chunk_entry[s] = old_entry[s];
        chunk_num[s] = old_num[s];
      end
    end else begin
      // Place the header slot message
      if (seq_valid[0]) begin
        fmt[0] = SF_MSG;
        place_valid[0] = 1'b1;
        place_class[0] = seq_class[0];
        place_entry[0] = seq_entry[0];
      end

      // Fill the generic slots
      for (int s = 1; s < SlotsPerFlit; s++) begin
        if (s > int'(msg_after) && s <= int'(msg_after) + int'(msg_slots)) begin
          for (int h = 0; h < MsgsPerSlot; h++) begin
            p = 2 * s - 1 + h;
            for (int a = 0; a < s; a++) begin
              k = p - 2 * a;
              if (int'(msg_after) == a && seq_valid[k]) begin
                fmt[s] = SF_MSG;
                place_valid[p] = 1'b1;
                place_class[p] = seq_class[k];
                place_entry[p] = seq_entry[k];
              end
            end
          end
        end else if (s <= int'(owed_low)) begin
          fmt[s] = SF_DATA;
          chunk_mem[s] = old_mem[s-1];
          chunk_entry[s] = old_entry[s-1];
          chunk_num[s] = old_num[s-1];
        end else if (data_placed) begin
          fmt[s] = SF_DATA;
          chunk_mem[s] = lead_mem;
          chunk_entry[s] = head_i[lead_mem ? CiMemData : CiCacheData];
          chunk_num[s] = ChunkNumWidth'(s - 1 - int'(new_after));
        end
      end
    end
  end

  // Mark byte-enable chunks
  always_comb begin
    fmt_o = fmt;
    chunk_num_o = chunk_num;
    for (int s = 0; s < SlotsPerFlit; s++) begin
      logic full;
      logic be_en;
      logic from_old;
      logic item;
      logic [1:0] position;
      from_old = all_data || (OwedWidth'(s) <= owed_i);
      position = (all_data || s == 0) ? 2'(s) : 2'(s - 1);
      item = old_item[position];
      if (from_old) begin
        full  = owed_full_i[item];
        be_en = owed_be_en_i[item];
      end else begin
        full  = group_full;
        be_en = group_be;
      end
      if (fmt[s] == SF_DATA && be_en && chunk_num[s] == chunk_count(full, 1'b0)) begin
        fmt_o[s] = SF_BE;
      end
    end
  end

  // Update the owed stream
  jy_pack_owed #(
      .TxDepth  (TxDepth),
      .OwedItems(OwedItems)
  ) u_owed (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .build_i          (build_o),
      .all_data_i       (all_data),
      .owed_i           (owed_i),
      .owed_items_i     (owed_items_i),
      .owed_mem_i       (owed_mem_i),
      .owed_entry_i     (owed_entry_i),
      .owed_full_i      (owed_full_i),
      .owed_be_en_i     (owed_be_en_i),
      .owed_sent_i      (owed_sent_i),
      .lead_mem_i       (lead_mem),
      .lead_head_i      (head_i[lead_mem ? CiMemData : CiCacheData]),
      .other_head_i     (head_i[lead_mem ? CiCacheData : CiMemData]),
      .lead_gt_i        (lead_gt),
      .other_gt_i       (other_gt),
      .data_placed_i    (data_placed),
      .msg_slots_i      (msg_slots),
      .msg_slots_hot_i  (msg_slots_hot),
      .group_full_i     (group_full),
      .group_be_i       (group_be),
      .release_o        (release_o),
      .owed_next_o      (owed_next_o),
      .owed_items_next_o(owed_items_next_o),
      .owed_mem_next_o  (owed_mem_next_o),
      .owed_entry_next_o(owed_entry_next_o),
      .owed_full_next_o (owed_full_next_o),
      .owed_be_en_next_o(owed_be_en_next_o),
      .owed_sent_next_o (owed_sent_next_o)
  );

  // Decide whether to build
  logic carry;

  assign carry = all_data ? finish_ok_i : ((eligible != '0) || ((owed_i != '0) && finish_ok_i));
  assign build_o = enable_i && carry;
  assign all_data_o = all_data;
  assign be_o = data_placed && group_be;
  assign sz_o = data_placed && group_full;
  assign pos_valid_o = place_valid;
  assign pos_class_o = place_class;
  assign pos_entry_o = place_entry;
  assign chunk_mem_o = chunk_mem;
  assign chunk_entry_o = chunk_entry;
  assign eligible_o = eligible;

  `JY_ASSERT(flit_mode_a, build_o |-> !flit256_i)
  `JY_ASSERT(
      protocol_owed_paid_a,
      build_o && !all_data |-> (owed_i == '0) || (fmt_o[owed_i[1:0]] inside {SF_DATA, SF_BE}))

  // Check closed forms against the sequence
  for (genvar c = 0; c < NumClasses; c++) begin : g_class_checks
    for (genvar k = 1; k < MaxHdrPerClass; k++) begin : g_thermo
      `JY_ASSERT(credit_thermo_a, credit_ge_i[c][k] |-> credit_ge_i[c][k-1])
      `JY_ASSERT(limit_thermo_a, limit_gt[c][k] |-> limit_gt[c][k-1])
    end
    for (genvar b = 0; b < NumClasses; b++) begin : g_order
      if (b != c) begin : g_pair
        `JY_ASSERT(order_total_a, eligible[c] && eligible[b] |->
                   (precedes[c][b] != precedes[b][c]))
      end
    end
    `JY_ASSERT(take_hot_a, $onehot(take_hot_o[c]))
    for (genvar v = 0; v < MaxMsgsPerFlit; v++) begin : g_start
      `JY_ASSERT(start_le_a, start_le[c][v] == (start[c] <= PosWidth'(v)))
    end
    `JY_ASSERT(take_reserve_a, !header_ok_i |-> (taken_o[c] == '0))
    `JY_ASSERT(take_run_a, header_ok_i && !all_data |-> (taken_o[c] == ((open_end >= start[c]) ?
               ((PosWidth'(limit[c]) < open_end - start[c] + 1'b1) ? limit[c] :
               TakeWidth'(open_end - start[c] + 1'b1)) : '0)))
  end
  `JY_ASSERT(data_start_a, any_data |-> (data_pos == start[lead_mem ? CiMemData : CiCacheData]))
  for (genvar v = 0; v < MaxMsgsPerFlit; v++) begin : g_data_pos
    `JY_ASSERT(data_pos_a, data_pos_gt[v] == (data_pos > PosWidth'(v)))
  end

  // Check the registered ready flags against the counts
  for (genvar c = 0; c < NumClasses; c++) begin : g_ready_checks
    localparam bit Open = CacheEn || !index_is_cache(c);
    for (genvar k = 0; k < MaxHdrPerClass; k++) begin : g_level
      `JY_ASSERT(ready_a, ready_i[c][k] == (Open && header_ok_i &&
                                            (!index_has_data(c) || data_ok_i) &&
                                            (avail_i[c] > CountWidth'(k))))
    end
  end

  // Check the picks against the direct forms
  `JY_ASSERT(slots_pick_a, msg_slots == ((owed_low == 2'd0) ?
             (data_first ? (group_full || group_be ? 2'd0 : 2'd1) :
              data_by_2 ? 2'd1 : data_by_4 ? 2'd2 : 2'd3) :
             (owed_low == 2'd1) ? (data_first ? 2'd0 : data_by_2 ? 2'd1 : 2'd2) :
             (owed_low == 2'd2) ? (data_first ? 2'd0 : 2'd1) : 2'd0))
  `JY_ASSERT(lead_take_pick_a, lead_gt == take_gt[lead_mem ? CiMemData : CiCacheData] &&
             other_gt == take_gt[lead_mem ? CiCacheData : CiMemData])

endmodule
