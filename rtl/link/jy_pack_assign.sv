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
    input  logic                                              mdh_disable_i,
    input  logic      [    NumClasses-1:0][              3:0] credit_ge_i,
    input  logic      [ SeqCountWidth-1:0]                    llr_free_i,
    input  logic      [    NumClasses-1:0][   CountWidth-1:0] avail_i,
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
    output logic      [               1:0][    TakeWidth-1:0] release_o,
    output logic      [     OwedWidth-1:0]                    owed_next_o,
    output logic      [ItemCountWidth-1:0]                    owed_items_next_o,
    output logic      [     OwedItems-1:0]                    owed_mem_next_o,
    output logic      [     OwedItems-1:0][     PtrWidth-1:0] owed_entry_next_o,
    output logic      [     OwedItems-1:0]                    owed_full_next_o,
    output logic      [     OwedItems-1:0]                    owed_be_en_next_o,
    output logic      [ ChunkNumWidth-1:0]                    owed_sent_next_o
);

  localparam int unsigned SeqWidth5 = 5;
  localparam int unsigned NewDataMax = 3;
  localparam int unsigned FinishFree = 3;
  localparam int unsigned HeaderFree = 5;
  // Worst-case chunks owed after a flit with new data headers is 10, so 5 + ceil(10 / 4)
  localparam int unsigned DataFree = 8;

  // Compare replay space with the reserve a cycle early
  // At most one flit is written per cycle, so last cycle's count less one is a
  // safe bound for this cycle, and the compare leaves the assignment path.
  logic finish_ok;
  logic header_ok;
  logic data_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      finish_ok <= 1'b0;
      header_ok <= 1'b0;
      data_ok   <= 1'b0;
    end else begin
      finish_ok <= llr_free_i >= SeqCountWidth'(FinishFree + 1);
      header_ok <= llr_free_i >= SeqCountWidth'(HeaderFree + 1);
      data_ok   <= llr_free_i >= SeqCountWidth'(DataFree + 1);
    end
  end

  // Count the chunks of one data message
  function automatic logic [ChunkNumWidth-1:0] chunk_count(logic full, logic be_en);
    return (full ? ChunkNumWidth'(4) : ChunkNumWidth'(2)) + ChunkNumWidth'(be_en);
  endfunction

  // Find eligible classes and their caps
  logic [NumClasses-1:0] eligible;
  logic [NumClasses-1:0][TakeWidth-1:0] cap;

  always_comb begin
    for (int c = 0; c < NumClasses; c++) begin
      logic present;
      logic [TakeWidth-1:0] credits;
      present = CacheEn || !index_is_cache(c);
      credits = credit_ge_i[c][3] ? 3'd4 : credit_ge_i[c][2] ? 3'd3 :
                credit_ge_i[c][1] ? 3'd2 : credit_ge_i[c][0] ? 3'd1 : 3'd0;
      eligible[c] = present && (avail_i[c] != '0) && credit_ge_i[c][0] && header_ok &&
                    (!index_has_data(c) || data_ok);
      cap[c] = (TakeWidth'(avail_i[c]) < credits) ? TakeWidth'(avail_i[c]) : credits;
      if (cap[c] > TakeWidth'(MaxHdrPerClass)) cap[c] = TakeWidth'(MaxHdrPerClass);
    end
  end

  // Order classes, starving first, then by head age
  logic [NumClasses-1:0][NumClasses-1:0] precedes;

  always_comb begin
    for (int a = 0; a < NumClasses; a++) begin
      for (int b = 0; b < NumClasses; b++) begin
        precedes[a][b] = (a != b) && eligible[a] && eligible[b] &&
                       ((starve_i[a] && !starve_i[b]) ||
                        ((starve_i[a] == starve_i[b]) && older_i[a][b]));
      end
    end
  end

  // Take sz and be from the first data class
  logic lead_mem;
  logic group_full;
  logic group_be;
  logic [ChunkNumWidth-1:0] group_chunks;

  assign lead_mem = eligible[CiMemData] && (!eligible[CiCacheData] || precedes[CiMemData][CiCacheData]);
  assign group_full = pend_full_i[lead_mem][0];
  assign group_be = pend_be_en_i[lead_mem][0];
  assign group_chunks = chunk_count(group_full, group_be);

  // Limit the messages each class places
  logic [NumClasses-1:0][TakeWidth-1:0] limit;

  always_comb begin
    for (int c = 0; c < NumClasses; c++) begin
      limit[c] = eligible[c] ? cap[c] : '0;
    end
    for (int d = 0; d < 2; d++) begin
      int unsigned cls;
      logic [TakeWidth-1:0] match;
      logic run;
      cls   = (d == 1) ? CiMemData : CiCacheData;
      match = '0;
      run   = eligible[cls];
      for (int o = 0; o < TxDepth; o++) begin
        if (o >= int'(cap[cls]) ||
            pend_full_i[d][o] != group_full || pend_be_en_i[d][o] != group_be) begin
          run = 1'b0;
        end
        if (run) match = match + 1'b1;
      end
      if (mdh_disable_i) begin
        limit[cls] = ((d == 1) == lead_mem && match != '0) ? TakeWidth'(1) : '0;
      end else begin
        limit[cls] = match;
      end
    end
  end

  // Find where each class starts in the sequence
  logic [NumClasses-1:0][SeqWidth5-1:0] start;

  always_comb begin
    for (int c = 0; c < NumClasses; c++) begin
      start[c] = '0;
      for (int a = 0; a < NumClasses; a++) begin
        if (precedes[a][c]) start[c] = start[c] + SeqWidth5'(limit[a]);
      end
    end
  end

  // Map sequence positions to queue entries
  logic [MaxMsgsPerFlit-1:0] seq_valid;
  logic [MaxMsgsPerFlit-1:0][2:0] seq_class;
  logic [MaxMsgsPerFlit-1:0][PtrWidth-1:0] seq_entry;
  logic [MaxMsgsPerFlit-1:0] seq_data;

  always_comb begin
    for (int k = 0; k < MaxMsgsPerFlit; k++) begin
      seq_valid[k] = 1'b0;
      seq_class[k] = '0;
      seq_entry[k] = '0;
      seq_data[k]  = 1'b0;
      for (int c = 0; c < NumClasses; c++) begin
        if (limit[c] != '0 && SeqWidth5'(k) >= start[c] &&
            SeqWidth5'(k) < start[c] + SeqWidth5'(limit[c])) begin
          seq_valid[k] = 1'b1;
          seq_class[k] = 3'(c);
          seq_entry[k] = head_i[c] + PtrWidth'(SeqWidth5'(k) - start[c]);
          seq_data[k]  = index_has_data(c);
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
  logic all_data;
  logic [MaxMsgsPerFlit-1:0] place_valid;
  logic [MaxMsgsPerFlit-1:0][2:0] place_class;
  logic [MaxMsgsPerFlit-1:0][PtrWidth-1:0] place_entry;
  slot_fmt_e [SlotsPerFlit-1:0] fmt;
  logic [SlotsPerFlit-1:0] chunk_mem;
  logic [SlotsPerFlit-1:0][PtrWidth-1:0] chunk_entry;
  logic [SlotsPerFlit-1:0][ChunkNumWidth-1:0] chunk_num;
  logic [3:0] used;
  logic [OwedWidth-1:0] owed_after;
  logic [ChunkNumWidth-1:0] new_chunks;
  logic [NewDataMax-1:0] new_valid;
  logic [NewDataMax-1:0][2:0] new_class;
  logic [NewDataMax-1:0][PtrWidth-1:0] new_entry;
  logic [2:0] new_count;

  assign all_data = owed_i >= OwedWidth'(SlotsPerFlit);

  always_comb begin
    int unsigned k;
    int unsigned found;
    int unsigned p;
    logic [OwedWidth-1:0] owed;

    p = 0;
    place_valid = '0;
    place_class = '0;
    place_entry = '0;
    fmt = {SlotsPerFlit{SF_EMPTY}};
    chunk_mem = '0;
    chunk_entry = '0;
    chunk_num = '0;
    new_chunks = '0;
    new_valid = '0;
    new_class = '0;
    new_entry = '0;
    k = 0;
    found = 0;
    owed = owed_i;

    if (all_data) begin
      // Take four chunks from the owed stream
      for (int s = 0; s < SlotsPerFlit; s++) begin
        fmt[s] = SF_DATA;
        chunk_mem[s] = old_mem[s];
        chunk_entry[s] = old_entry[s];
        chunk_num[s] = old_num[s];
      end
      owed = owed - OwedWidth'(SlotsPerFlit);
    end else begin
      // Place the header slot message
      if (seq_valid[0]) begin
        fmt[0] = SF_MSG;
        place_valid[0] = 1'b1;
        place_class[0] = seq_class[0];
        place_entry[0] = seq_entry[0];
        k = 1;
        if (seq_data[0]) begin
          owed = owed + OwedWidth'(group_chunks);
          new_valid[0] = 1'b1;
          new_class[0] = seq_class[0];
          new_entry[0] = seq_entry[0];
          found = 1;
        end
      end

      // Walk the generic slots
      for (int s = 1; s < SlotsPerFlit; s++) begin
        if (owed != '0) begin
          fmt[s] = SF_DATA;
          if (OwedWidth'(s) <= owed_i) begin
            chunk_mem[s]   = old_mem[s-1];
            chunk_entry[s] = old_entry[s-1];
            chunk_num[s]   = old_num[s-1];
          end else begin
            chunk_mem[s] = (new_class[0] == 3'(CiMemData));
            chunk_entry[s] = new_entry[0];
            chunk_num[s] = new_chunks;
            new_chunks = new_chunks + 1'b1;
          end
          owed = owed - 1'b1;
        end else begin
          for (int h = 0; h < MsgsPerSlot; h++) begin
            p = 2 * s - 1 + h;
            if (k < MaxMsgsPerFlit && seq_valid[k]) begin
              fmt[s] = SF_MSG;
              place_valid[p] = 1'b1;
              place_class[p] = seq_class[k];
              place_entry[p] = seq_entry[k];
              if (seq_data[k]) begin
                owed = owed + OwedWidth'(group_chunks);
                if (found < NewDataMax) begin
                  new_valid[found] = 1'b1;
                  new_class[found] = seq_class[k];
                  new_entry[found] = seq_entry[k];
                end
                found++;
              end
              k++;
            end
          end
        end
      end
    end
    used = 4'(k);
    owed_after = owed;
    new_count = 3'(found);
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

  // Count headers taken per class
  always_comb begin
    for (int c = 0; c < NumClasses; c++) begin
      logic [SeqWidth5-1:0] past;
      past = (SeqWidth5'(used) > start[c]) ? SeqWidth5'(used) - start[c] : '0;
      taken_o[c] = (past > SeqWidth5'(limit[c])) ? limit[c] : TakeWidth'(past);
    end
  end

  // Update the owed list
  always_comb begin
    logic [ChunkNumWidth-1:0] second_left;
    int unsigned slot;
    slot = 0;
    owed_items_next_o = owed_items_i;
    owed_mem_next_o = owed_mem_i;
    owed_entry_next_o = owed_entry_i;
    owed_full_next_o = owed_full_i;
    owed_be_en_next_o = owed_be_en_i;
    owed_sent_next_o = owed_sent_i;
    release_o = '0;
    second_left = chunk_count(owed_full_i[1], owed_be_en_i[1]);

    if (all_data) begin
      if (front_left > ChunkNumWidth'(SlotsPerFlit)) begin
        owed_sent_next_o = owed_sent_i + ChunkNumWidth'(SlotsPerFlit);
      end else begin
        release_o[owed_mem_i[0]] = release_o[owed_mem_i[0]] + 1'b1;
        owed_items_next_o = owed_items_i - 1'b1;
        owed_mem_next_o[0] = owed_mem_i[1];
        owed_entry_next_o[0] = owed_entry_i[1];
        owed_full_next_o[0] = owed_full_i[1];
        owed_be_en_next_o[0] = owed_be_en_i[1];
        owed_sent_next_o = ChunkNumWidth'(SlotsPerFlit) - front_left;
        if (owed_items_i == ItemCountWidth'(2) && owed_sent_next_o == second_left) begin
          release_o[owed_mem_i[1]] = release_o[owed_mem_i[1]] + 1'b1;
          owed_items_next_o = '0;
          owed_sent_next_o = '0;
        end
      end
    end else begin
      // Every chunk owed at flit start is sent in a protocol flit
      for (int i = 0; i < OwedItems; i++) begin
        if (ItemCountWidth'(i) < owed_items_i) begin
          release_o[owed_mem_i[i]] = release_o[owed_mem_i[i]] + 1'b1;
        end
      end
      owed_items_next_o = '0;
      owed_sent_next_o  = new_chunks;
      for (int i = 0; i < NewDataMax; i++) begin
        slot = (new_chunks == group_chunks) ? i - 1 : i;
        if (i == 0 && new_valid[0] && new_chunks == group_chunks) begin
          release_o[new_class[0]==3'(CiMemData)] = release_o[new_class[0]==3'(CiMemData)] + 1'b1;
          owed_sent_next_o = '0;
        end else if (new_valid[i] && slot < OwedItems) begin
          owed_mem_next_o[slot] = (new_class[i] == 3'(CiMemData));
          owed_entry_next_o[slot] = new_entry[i];
          owed_full_next_o[slot] = group_full;
          owed_be_en_next_o[slot] = group_be;
          owed_items_next_o = owed_items_next_o + 1'b1;
        end
      end
    end
  end

  // Decide whether to build
  logic carry;

  assign carry = all_data ? finish_ok : (seq_valid[0] || ((owed_i != '0) && finish_ok));
  assign build_o = enable_i && carry;
  assign all_data_o = all_data;
  assign be_o = (new_count != '0) ? group_be : 1'b0;
  assign sz_o = (new_count != '0) ? group_full : 1'b0;
  assign pos_valid_o = place_valid;
  assign pos_class_o = place_class;
  assign pos_entry_o = place_entry;
  assign chunk_mem_o = chunk_mem;
  assign chunk_entry_o = chunk_entry;
  assign eligible_o = eligible;
  assign owed_next_o = owed_after;

  `JY_ASSERT(finish_reserve_a, finish_ok |-> llr_free_i >= SeqCountWidth'(FinishFree))
  `JY_ASSERT(header_reserve_a, header_ok |-> llr_free_i >= SeqCountWidth'(HeaderFree))
  `JY_ASSERT(data_reserve_a, data_ok |-> llr_free_i >= SeqCountWidth'(DataFree))
  `JY_ASSERT(owed_items_bound_a, build_o |-> (owed_items_next_o <= ItemCountWidth'(OwedItems)))
  `JY_ASSERT(new_data_bound_a, build_o && !all_data |-> (new_count <= 3'(NewDataMax)))
  `JY_ASSERT(owed_after_bound_a, build_o && (new_count != '0) |-> (owed_after <= OwedWidth'(10)))
  `JY_ASSERT(
      protocol_owed_paid_a,
      build_o && !all_data |-> (owed_i == '0) || (fmt_o[owed_i[1:0]] inside {SF_DATA, SF_BE}))

endmodule
