// Flit packer

`include "jy_assert.svh"

module jy_pack
  import jy_pkg::*;
#(
    parameter role_e Role = ROLE_DEVICE,
    parameter bit    CacheEn = 1'b1
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               ll_clear_i,
    input  logic                               mdh_disable_i,
    input  logic                               port_en_i,
    input  logic      [   NumClasses-1:0]      tx_valid_i,
    output logic      [   NumClasses-1:0]      tx_ready_o,
    input  link_msg_t [   NumClasses-1:0]      tx_msg_i,
    input  logic      [   NumClasses-1:0][3:0] credit_ge_i,
    output logic      [   NumClasses-1:0][2:0] credit_take_o,
    input  logic      [SeqCountWidth-1:0]      llr_free_i,
    input  logic                               go_i,
    input  logic                               flit256_i = 1'b0,
    input  logic      [BeatIndexWidth-1:0]     go_beat_i = '0,
    output logic                               flit_valid_o,
    output logic      [ PayloadWidth-1:0]      flit_payload_o,
    output logic                               flit_all_data_o,
    output slot_fmt_e [ SlotsPerBeat-1:0]      beat_fmt_o,
    output logic                               flit_sz_o,
    output logic                               flit_be_o,
    output logic                               owed_zero_o
);

  localparam int unsigned TxDepth = 4;
  localparam int unsigned PtrWidth = $clog2(TxDepth);
  localparam int unsigned CountWidth = $clog2(TxDepth + 1);
  localparam int unsigned OwedItems = 2;
  localparam int unsigned ItemCountWidth = $clog2(OwedItems + 1);
  localparam int unsigned TakeWidth = 3;
  localparam int unsigned ChunkNumWidth = 3;
  localparam int unsigned AgeWidth = CountWidth;
  localparam int unsigned PassWidth = $clog2(StarveBound + 1);

  // Class queue state
  logic [NumClasses-1:0][PtrWidth-1:0] wr_ptr_q;

  logic [NumClasses-1:0][PtrWidth-1:0] head_q;
  logic [NumClasses-1:0][CountWidth-1:0] avail_q;
  logic [NumClasses-1:0][CountWidth-1:0] used_q;
  logic [NumClasses-1:0][TxDepth-1:0][NumClasses-1:0][AgeWidth-1:0] ahead_q;
  logic [NumClasses-1:0][PassWidth-1:0] pass_q;
  logic [NumClasses-1:0] starve_q;
  msg_t [NumClasses-1:0][TxDepth-1:0] hdr_q;
  logic [1:0][TxDepth-1:0][LineWidth-1:0] line_q;
  logic [1:0][TxDepth-1:0][LineBytes-1:0] be_mask_q;
  logic [1:0][TxDepth-1:0] full_q;
  logic [1:0][TxDepth-1:0] be_en_q;

  // Owed stream state
  logic [OwedWidth-1:0] owed_q;
  logic [ItemCountWidth-1:0] owed_items_q;
  logic [OwedItems-1:0] owed_mem_q;
  logic [OwedItems-1:0][PtrWidth-1:0] owed_entry_q;
  logic [OwedItems-1:0] owed_full_q;
  logic [OwedItems-1:0] owed_be_en_q;
  logic [ChunkNumWidth-1:0] owed_sent_q;

  // Registered assignment for the build cycle
  logic asg_valid_q;
  logic asg_all_data_q;
  logic asg_be_q;
  logic asg_sz_q;
  slot_fmt_e [SlotsPerFlit-1:0] asg_fmt_q;
  logic [MsgsPerBeat-1:0] asg_pos_valid_q;
  logic [MsgsPerBeat-1:0][2:0] asg_pos_class_q;
  logic [MsgsPerBeat-1:0][PtrWidth-1:0] asg_pos_entry_q;
  logic [SlotsPerFlit-1:0] asg_chunk_mem_q;
  logic [SlotsPerFlit-1:0][PtrWidth-1:0] asg_chunk_entry_q;
  logic [SlotsPerFlit-1:0][ChunkNumWidth-1:0] asg_chunk_num_q;

  // Accept messages into the class queues
  logic [NumClasses-1:0] present;
  logic [NumClasses-1:0] push;
  logic [NumClasses-1:0] room;
  logic [NumClasses-1:0] arrived;

  always_comb begin
    for (int c = 0; c < NumClasses; c++) begin
      present[c] = CacheEn || !index_is_cache(c);
      room[c] = present[c] && (used_q[c] < CountWidth'(TxDepth));
      tx_ready_o[c] = room[c] && !ll_clear_i;
      push[c] = tx_valid_i[c] && tx_ready_o[c];
      arrived[c] = tx_valid_i[c] && room[c];
    end
  end

  // Copy the mode into the packer
  // The mode changes only while the link layer is down, so the packer can take it a cycle late,
  // and a local flop keeps the mode's fanout off the assignment loop.
  logic flit256_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flit256_q <= 1'b0;
    end else begin
      flit256_q <= flit256_i;
    end
  end

  // Register head ages and data sizes
  // They load from the next state at the next heads, so the slot assignment reads registers
  // and not a pick by the head pointers.
  logic [NumClasses-1:0][NumClasses-1:0] older_q;
  logic [1:0][TxDepth-1:0] head_full_q;
  logic [1:0][TxDepth-1:0] head_be_en_q;

  // Assign slots from registered state
  logic [NumClasses-1:0][MaxHdrPerClass-1:0] ready_q;
  logic finish_ok;
  logic header_open;
  logic data_open;
  logic build;
  logic all_data;
  logic be;
  logic sz;
  slot_fmt_e [SlotsPerFlit-1:0] fmt;
  logic [MaxMsgsPerFlit-1:0] pos_valid;
  logic [MaxMsgsPerFlit-1:0][2:0] pos_class;
  logic [MaxMsgsPerFlit-1:0][PtrWidth-1:0] pos_entry;
  logic [SlotsPerFlit-1:0] chunk_mem;
  logic [SlotsPerFlit-1:0][PtrWidth-1:0] chunk_entry;
  logic [SlotsPerFlit-1:0][ChunkNumWidth-1:0] chunk_num;
  logic [NumClasses-1:0] eligible;
  logic [NumClasses-1:0][TakeWidth-1:0] taken;
  logic [NumClasses-1:0][MaxHdrPerClass:0] take_hot;
  logic [1:0][TakeWidth-1:0] release_count;
  logic [OwedWidth-1:0] owed_next;
  logic [ItemCountWidth-1:0] owed_items_next;
  logic [OwedItems-1:0] owed_mem_next;
  logic [OwedItems-1:0][PtrWidth-1:0] owed_entry_next;
  logic [OwedItems-1:0] owed_full_next;
  logic [OwedItems-1:0] owed_be_en_next;
  logic [ChunkNumWidth-1:0] owed_sent_next;

  jy_pack_assign #(
      .CacheEn  (CacheEn),
      .TxDepth  (TxDepth),
      .OwedItems(OwedItems)
  ) u_assign (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .enable_i         (go_i && !ll_clear_i && !flit256_q),
      .flit256_i        (flit256_q),
      .mdh_disable_i    (mdh_disable_i),
      .credit_ge_i      (credit_ge_i),
      .llr_free_i       (llr_free_i),
      .avail_i          (avail_q),
      .ready_i          (ready_q),
      .head_i           (head_q),
      .older_i          (older_q),
      .starve_i         (starve_q),
      .pend_full_i      (head_full_q),
      .pend_be_en_i     (head_be_en_q),
      .owed_i           (owed_q),
      .owed_items_i     (owed_items_q),
      .owed_mem_i       (owed_mem_q),
      .owed_entry_i     (owed_entry_q),
      .owed_full_i      (owed_full_q),
      .owed_be_en_i     (owed_be_en_q),
      .owed_sent_i      (owed_sent_q),
      .finish_ok_o      (finish_ok),
      .header_open_o    (header_open),
      .data_open_o      (data_open),
      .build_o          (build),
      .all_data_o       (all_data),
      .be_o             (be),
      .sz_o             (sz),
      .fmt_o            (fmt),
      .pos_valid_o      (pos_valid),
      .pos_class_o      (pos_class),
      .pos_entry_o      (pos_entry),
      .chunk_mem_o      (chunk_mem),
      .chunk_entry_o    (chunk_entry),
      .chunk_num_o      (chunk_num),
      .eligible_o       (eligible),
      .taken_o          (taken),
      .take_hot_o       (take_hot),
      .release_o        (release_count),
      .owed_next_o      (owed_next),
      .owed_items_next_o(owed_items_next),
      .owed_mem_next_o  (owed_mem_next),
      .owed_entry_next_o(owed_entry_next),
      .owed_full_next_o (owed_full_next),
      .owed_be_en_next_o(owed_be_en_next),
      .owed_sent_next_o (owed_sent_next)
  );

  // Assign beat slots from the same state
  logic beat_build;
  logic beat_positions;
  slot_fmt_e [SlotsPerBeat-1:0] beat_fmt;
  logic [MsgsPerBeat-1:0] beat_pos_valid;
  logic [MsgsPerBeat-1:0][2:0] beat_pos_class;
  logic [MsgsPerBeat-1:0][PtrWidth-1:0] beat_pos_entry;
  logic [SlotsPerBeat-1:0] beat_chunk_mem;
  logic [SlotsPerBeat-1:0][PtrWidth-1:0] beat_chunk_entry;
  logic [SlotsPerBeat-1:0][ChunkNumWidth-1:0] beat_chunk_num;
  logic [NumClasses-1:0] beat_eligible;
  logic [NumClasses-1:0][TakeWidth-1:0] beat_taken;
  logic [NumClasses-1:0][MaxHdrPerClass:0] beat_take_hot;
  logic [1:0][TakeWidth-1:0] beat_release;
  logic [OwedWidth-1:0] beat_owed_next;
  logic [ItemCountWidth-1:0] beat_owed_items_next;
  logic [OwedItems-1:0] beat_owed_mem_next;
  logic [OwedItems-1:0][PtrWidth-1:0] beat_owed_entry_next;
  logic [OwedItems-1:0] beat_owed_full_next;
  logic [OwedItems-1:0] beat_owed_be_en_next;
  logic [ChunkNumWidth-1:0] beat_owed_sent_next;

  jy_pack_beat #(
      .TxDepth  (TxDepth),
      .OwedItems(OwedItems)
  ) u_beat (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .clear_i          (ll_clear_i),
      .enable_i         (go_i && !ll_clear_i && flit256_q),
      .beat_i           (go_beat_i),
      .mdh_disable_i    (mdh_disable_i),
      .credit_ge_i      (credit_ge_i),
      .llr_free_i       (llr_free_i),
      .finish_ok_i      (finish_ok),
      .ready_i          (ready_q),
      .head_i           (head_q),
      .older_i          (older_q),
      .starve_i         (starve_q),
      .pend_full_i      (head_full_q),
      .pend_be_en_i     (head_be_en_q),
      .owed_i           (owed_q),
      .owed_items_i     (owed_items_q),
      .owed_mem_i       (owed_mem_q),
      .owed_entry_i     (owed_entry_q),
      .owed_full_i      (owed_full_q),
      .owed_be_en_i     (owed_be_en_q),
      .owed_sent_i      (owed_sent_q),
      .build_o          (beat_build),
      .positions_o      (beat_positions),
      .fmt_o            (beat_fmt),
      .pos_valid_o      (beat_pos_valid),
      .pos_class_o      (beat_pos_class),
      .pos_entry_o      (beat_pos_entry),
      .chunk_mem_o      (beat_chunk_mem),
      .chunk_entry_o    (beat_chunk_entry),
      .chunk_num_o      (beat_chunk_num),
      .eligible_o       (beat_eligible),
      .taken_o          (beat_taken),
      .take_hot_o       (beat_take_hot),
      .release_o        (beat_release),
      .owed_next_o      (beat_owed_next),
      .owed_items_next_o(beat_owed_items_next),
      .owed_mem_next_o  (beat_owed_mem_next),
      .owed_entry_next_o(beat_owed_entry_next),
      .owed_full_next_o (beat_owed_full_next),
      .owed_be_en_next_o(beat_owed_be_en_next),
      .owed_sent_next_o (beat_owed_sent_next),
      .flit_sz_o        (flit_sz_o),
      .flit_be_o        (flit_be_o)
  );

  // Take credits with the build. The take arrives late, so each result is formed for every
  // take value and the one-hot take picks one. At most one of the two builds is high.
  logic [NumClasses-1:0][TakeWidth-1:0] sent;
  logic [NumClasses-1:0][MaxHdrPerClass:0] sent_hot;
  logic [NumClasses-1:0][TakeWidth-1:0] freed;
  logic [NumClasses-1:0][TakeWidth-1:0] freed_q;

  always_comb begin
    for (int c = 0; c < NumClasses; c++) begin
      sent[c] = build ? taken[c] : beat_build ? beat_taken[c] : '0;
      sent_hot[c] = build ? take_hot[c] : beat_build ? beat_take_hot[c] :
                                          (MaxHdrPerClass + 1)'(1);
      freed[c] = sent[c];
    end
    freed[CiCacheData] = build ? release_count[0] : beat_build ? beat_release[0] : '0;
    freed[CiMemData]   = build ? release_count[1] : beat_build ? beat_release[1] : '0;
  end

  // Move heads and unsent counts. The push arrives late from the port, so it only picks
  // between the counts with and without it. The pick leaves out the clear, which resets the
  // counts anyway, so the port valid is its only late input.
  logic [NumClasses-1:0][PtrWidth-1:0] head_d;
  logic [NumClasses-1:0][CountWidth-1:0] avail_d;
  logic [NumClasses-1:0][CountWidth-1:0] used_d;

  always_comb begin
    for (int c = 0; c < NumClasses; c++) begin
      logic [CountWidth-1:0] kept;
      logic [CountWidth-1:0] added;
      logic [CountWidth-1:0] used_kept;
      logic [CountWidth-1:0] used_added;
      head_d[c] = '0;
      kept = '0;
      added = '0;
      for (int t = 0; t <= MaxHdrPerClass; t++) begin
        if (sent_hot[c][t]) begin
          head_d[c] = head_d[c] | (head_q[c] + PtrWidth'(t));
          kept = kept | (avail_q[c] - CountWidth'(t));
          added = added | (avail_q[c] + 1'b1 - CountWidth'(t));
        end
      end
      used_kept = used_q[c] - CountWidth'(freed_q[c]);
      used_added = used_q[c] + 1'b1 - CountWidth'(freed_q[c]);
      avail_d[c] = ({CountWidth{arrived[c]}} & added) | ({CountWidth{!arrived[c]}} & kept);
      used_d[c] = ({CountWidth{arrived[c]}} & used_added) | ({CountWidth{!arrived[c]}} & used_kept);
    end
  end

  assign credit_take_o = sent;

  // Flag the messages ready for the next flit, as thermometer codes of the unsent count with
  // the replay reserve applied. They are formed for every take and picked by it, so the next
  // assignment starts from registers.
  logic [NumClasses-1:0][MaxHdrPerClass-1:0] ready_d;

  logic [NumClasses-1:0][MaxHdrPerClass-1:0] ready_kept;
  logic [NumClasses-1:0][MaxHdrPerClass-1:0] ready_added;

  always_comb begin
    for (int c = 0; c < NumClasses; c++) begin
      logic open;
      open = present[c] && header_open && (!index_has_data(c) || data_open);
      ready_kept[c] = '0;
      ready_added[c] = '0;
      for (int t = 0; t <= MaxHdrPerClass; t++) begin
        for (int k = 0; k < MaxHdrPerClass; k++) begin
          logic kept;
          logic added;
          kept = {1'b0, avail_q[c]} > (CountWidth + 1)'(k + t);
          added = {1'b0, avail_q[c]} >= (CountWidth + 1)'(k + t);
          ready_kept[c][k] = ready_kept[c][k] || (sent_hot[c][t] && open && kept);
          ready_added[c][k] = ready_added[c][k] || (sent_hot[c][t] && open && added);
        end
      end

      // Pick by the port valid last, as for the counts
      ready_d[c] = arrived[c] ? ready_added[c] : ready_kept[c];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= '0;
    end else if (ll_clear_i) begin
      ready_q <= '0;
    end else begin
      ready_q <= ready_d;
    end
  end

  // Advance queue pointers and counts
  // Freed entries return to the count a cycle late, to keep the release decode off the path
  // into used_q. This only delays the reuse of an entry.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      head_q   <= '0;
      avail_q  <= '0;
      used_q   <= '0;
      freed_q  <= '0;
    end else if (ll_clear_i) begin
      wr_ptr_q <= '0;
      head_q   <= '0;
      avail_q  <= '0;
      used_q   <= '0;
      freed_q  <= '0;
    end else begin
      freed_q <= freed;
      head_q  <= head_d;
      avail_q <= avail_d;
      used_q  <= used_d;
      for (int c = 0; c < NumClasses; c++) begin
        wr_ptr_q[c] <= wr_ptr_q[c] + PtrWidth'(push[c]);
      end
    end
  end

  // Count older heads per entry. The counts in ahead_q take off the last cycle's sends
  // (sent_q) a cycle late, to keep the late take off them, so the true count is ahead_q less
  // sent_q.
  function automatic logic [AgeWidth-1:0] age_less(logic [AgeWidth-1:0] age,
                                                   logic [TakeWidth-1:0] gone);
    return (age > AgeWidth'(gone)) ? age - AgeWidth'(gone) : '0;
  endfunction

  logic [NumClasses-1:0][TakeWidth-1:0] sent_q;
  logic [NumClasses-1:0][TxDepth-1:0][NumClasses-1:0][AgeWidth-1:0] ahead_d;
  logic [NumClasses-1:0][NumClasses-1:0] older_d;
  logic [1:0][TxDepth-1:0] full_d;
  logic [1:0][TxDepth-1:0] be_en_d;

  always_comb begin
    for (int c = 0; c < NumClasses; c++) begin
      for (int e = 0; e < TxDepth; e++) begin
        for (int j = 0; j < NumClasses; j++) begin
          if (room[c] && wr_ptr_q[c] == PtrWidth'(e)) begin
            // Rank same-cycle arrivals by class index
            ahead_d[c][e][j] = (j == c) ? '0 :
                avail_q[j] + AgeWidth'(push[j] && (j < c));
          end else begin
            ahead_d[c][e][j] = age_less(ahead_q[c][e][j], sent_q[j]);
          end
        end
      end
      // Compare ages at the next heads. The compare is formed for every take of both classes
      // and picked by the takes, because they arrive late.
      for (int j = 0; j < NumClasses; j++) begin
        logic [MaxHdrPerClass:0][MaxHdrPerClass:0] kept_by;
        logic [MaxHdrPerClass:0][MaxHdrPerClass:0] pushed_by;
        logic [MaxHdrPerClass:0] kept_at;
        logic [MaxHdrPerClass:0] pushed_at;
        logic ahead_kept;
        logic ahead_pushed;
        for (int s = 0; s <= MaxHdrPerClass; s++) begin
          logic [PtrWidth-1:0] entry;
          logic written;
          entry = head_q[c] + PtrWidth'(s);
          written = room[c] && (wr_ptr_q[c] == entry);
          for (int t = 0; t <= MaxHdrPerClass; t++) begin
            if (written) begin
              kept_by[s][t] = avail_q[j] > CountWidth'(t);
              pushed_by[s][t] = (j < c) && (avail_q[j] == CountWidth'(t));
            end else begin
              kept_by[s][t] = age_less(ahead_q[c][entry][j], sent_q[j]) > AgeWidth'(t);
              pushed_by[s][t] = 1'b0;
            end
          end
        end
        kept_at = '0;
        pushed_at = '0;
        for (int t = 0; t <= MaxHdrPerClass; t++) begin
          for (int s = 0; s <= MaxHdrPerClass; s++) begin
            kept_at[t] = kept_at[t] || (sent_hot[c][s] && kept_by[s][t]);
            pushed_at[t] = pushed_at[t] || (sent_hot[c][s] && pushed_by[s][t]);
          end
        end
        ahead_kept = 1'b0;
        ahead_pushed = 1'b0;
        for (int t = 0; t <= MaxHdrPerClass; t++) begin
          ahead_kept = ahead_kept || (sent_hot[j][t] && kept_at[t]);
          ahead_pushed = ahead_pushed || (sent_hot[j][t] && pushed_at[t]);
        end
        older_d[j][c] = (j != c) && (ahead_kept || (push[j] && ahead_pushed));
      end
    end
    for (int d = 0; d < 2; d++) begin
      int unsigned cls;
      cls = (d == 1) ? CiMemData : CiCacheData;
      full_d[d] = full_q[d];
      be_en_d[d] = be_en_q[d];
      if (room[cls]) begin
        full_d[d][wr_ptr_q[cls]] = tx_msg_i[cls].full;
        be_en_d[d][wr_ptr_q[cls]] = tx_msg_i[cls].be_en;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ahead_q <= '0;
      older_q <= '0;
      sent_q <= '0;
    end else if (ll_clear_i) begin
      ahead_q <= '0;
      older_q <= '0;
      sent_q <= '0;
    end else begin
      ahead_q <= ahead_d;
      older_q <= older_d;
      sent_q <= sent;
    end
  end

  // Register sizes at the next heads
  always_ff @(posedge clk_i) begin
    for (int d = 0; d < 2; d++) begin
      int unsigned cls;
      cls = (d == 1) ? CiMemData : CiCacheData;
      for (int o = 0; o < TxDepth; o++) begin
        logic full;
        logic be_en;
        full  = 1'b0;
        be_en = 1'b0;
        for (int t = 0; t <= MaxHdrPerClass; t++) begin
          if (sent_hot[cls][t]) begin
            full  = full | full_d[d][head_q[cls]+PtrWidth'(t+o)];
            be_en = be_en | be_en_d[d][head_q[cls]+PtrWidth'(t+o)];
          end
        end
        // Hold an absent class at zero. Its entries are never written, and the beat assignment
        // reads the sizes of the first data class even in a beat that places no data.
        head_full_q[d][o]  <= present[cls] && full;
        head_be_en_q[d][o] <= present[cls] && be_en;
      end
    end
  end

  // Count passes and flag starving classes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_q   <= '0;
      starve_q <= '0;
    end else if (ll_clear_i) begin
      pass_q   <= '0;
      starve_q <= '0;
    end else if ((build && !all_data) || (beat_build && beat_positions)) begin
      for (int c = 0; c < NumClasses; c++) begin
        if (!sent_hot[c][0]) begin
          pass_q[c]   <= '0;
          starve_q[c] <= 1'b0;
        end else if ((flit256_q ? beat_eligible[c] : eligible[c]) && !starve_q[c]) begin
          pass_q[c]   <= pass_q[c] + 1'b1;
          starve_q[c] <= (pass_q[c] == PassWidth'(StarveBound - 1));
        end
      end
    end
  end

  // Store messages without reset. The free entry takes the offered message in every cycle
  // with room, pushed or not, so the late valid only moves the pointers.
  always_ff @(posedge clk_i) begin
    for (int c = 0; c < NumClasses; c++) begin
      if (room[c]) hdr_q[c][wr_ptr_q[c]] <= tx_msg_i[c].hdr;
    end
    for (int d = 0; d < 2; d++) begin
      int unsigned cls;
      cls = (d == 1) ? CiMemData : CiCacheData;
      if (room[cls]) begin
        line_q[d][wr_ptr_q[cls]] <= tx_msg_i[cls].data;
        be_mask_q[d][wr_ptr_q[cls]] <= tx_msg_i[cls].be;
        full_q[d][wr_ptr_q[cls]] <= tx_msg_i[cls].full;
        be_en_q[d][wr_ptr_q[cls]] <= tx_msg_i[cls].be_en;
      end
    end
  end

  // Track the owed stream
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= '0;
      owed_items_q <= '0;
      owed_mem_q <= '0;
      owed_entry_q <= '0;
      owed_full_q <= '0;
      owed_be_en_q <= '0;
      owed_sent_q <= '0;
    end else if (ll_clear_i) begin
      owed_q <= '0;
      owed_items_q <= '0;
      owed_mem_q <= '0;
      owed_entry_q <= '0;
      owed_full_q <= '0;
      owed_be_en_q <= '0;
      owed_sent_q <= '0;
    end else if (build) begin
      owed_q <= owed_next;
      owed_items_q <= owed_items_next;
      owed_mem_q <= owed_mem_next;
      owed_entry_q <= owed_entry_next;
      owed_full_q <= owed_full_next;
      owed_be_en_q <= owed_be_en_next;
      owed_sent_q <= owed_sent_next;
    end else if (beat_build) begin
      owed_q <= beat_owed_next;
      owed_items_q <= beat_owed_items_next;
      owed_mem_q <= beat_owed_mem_next;
      owed_entry_q <= beat_owed_entry_next;
      owed_full_q <= beat_owed_full_next;
      owed_be_en_q <= beat_owed_be_en_next;
      owed_sent_q <= beat_owed_sent_next;
    end
  end

  // Register the assignment
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      asg_valid_q <= 1'b0;
      asg_all_data_q <= 1'b0;
      asg_be_q <= 1'b0;
      asg_sz_q <= 1'b0;
      asg_fmt_q <= {SlotsPerFlit{SF_EMPTY}};
      asg_pos_valid_q <= '0;
      asg_pos_class_q <= '0;
      asg_pos_entry_q <= '0;
      asg_chunk_mem_q <= '0;
      asg_chunk_entry_q <= '0;
      asg_chunk_num_q <= '0;
    end else begin
      asg_valid_q <= build || beat_build;
      if (build) begin
        asg_all_data_q <= all_data;
        asg_be_q <= be;
        asg_sz_q <= sz;
        asg_fmt_q <= fmt;
        asg_pos_valid_q <= {1'b0, pos_valid};
        asg_pos_class_q <= {3'b000, pos_class};
        asg_pos_entry_q <= {{PtrWidth{1'b0}}, pos_entry};
        asg_chunk_mem_q <= chunk_mem;
        asg_chunk_entry_q <= chunk_entry;
        asg_chunk_num_q <= chunk_num;
      end else if (beat_build) begin
        asg_all_data_q <= 1'b0;
        asg_be_q <= 1'b0;
        asg_sz_q <= 1'b0;
        asg_fmt_q <= beat_fmt;
        asg_pos_valid_q <= beat_pos_valid;
        asg_pos_class_q <= beat_pos_class;
        asg_pos_entry_q <= beat_pos_entry;
        asg_chunk_mem_q <= beat_chunk_mem;
        asg_chunk_entry_q <= beat_chunk_entry;
        asg_chunk_num_q <= beat_chunk_num;
      end
    end
  end

  // Build the payload from the registered assignment
  jy_pack_build #(
      .TxDepth(TxDepth)
  ) u_build (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .valid_i      (asg_valid_q),
      .beat_i       (flit256_q),
      .all_data_i   (asg_all_data_q),
      .be_i         (asg_be_q),
      .sz_i         (asg_sz_q),
      .fmt_i        (asg_fmt_q),
      .pos_valid_i  (asg_pos_valid_q),
      .pos_class_i  (asg_pos_class_q),
      .pos_entry_i  (asg_pos_entry_q),
      .chunk_mem_i  (asg_chunk_mem_q),
      .chunk_entry_i(asg_chunk_entry_q),
      .chunk_num_i  (asg_chunk_num_q),
      .hdr_i        (hdr_q),
      .line_i       (line_q),
      .be_mask_i    (be_mask_q),
      .full_i       (full_q),
      .payload_o    (flit_payload_o)
  );

  assign flit_valid_o = asg_valid_q;
  assign flit_all_data_o = asg_valid_q && asg_all_data_q;
  assign beat_fmt_o = (flit256_q && asg_valid_q) ? asg_fmt_q : {SlotsPerBeat{SF_EMPTY}};
  assign owed_zero_o = (owed_q == '0);

  // Bound the opcodes sent
  function automatic logic [OpcodeWidth-1:0] max_opcode(int unsigned cls);
    if (Role == ROLE_DEVICE) begin
      case (cls)
        CiCacheReq: return OpcodeWidth'(OP_DIRTY_EVICT);
        CiCacheRsp: return OpcodeWidth'(OP_COMP_ACK);
        CiCacheData: return OpcodeWidth'(OP_D2H_WB_DATA);
        CiMemReqRsp: return OpcodeWidth'(OP_CMP_INV);
        default: return OpcodeWidth'(OP_RD_DATA);
      endcase
    end else begin
      case (cls)
        CiCacheReq: return OpcodeWidth'(OP_SNP_INV);
        CiCacheRsp: return OpcodeWidth'(OP_GO_ERR);
        CiCacheData: return OpcodeWidth'(OP_H2D_DATA);
        CiMemReqRsp: return OpcodeWidth'(OP_MEM_INV);
        default: return OpcodeWidth'(OP_MEM_WR_PTL);
      endcase
    end
  endfunction

  for (genvar c = 0; c < NumClasses; c++) begin : g_class_checks
    `JY_ASSERT_HANDSHAKE_EN(tx_hs_a, tx_valid_i[c], tx_ready_o[c], tx_msg_i[c],
                            port_en_i && !ll_clear_i)
    `JY_ASSERT(tx_class_a, push[c] |-> (tx_msg_i[c].hdr.cls == msg_class_e'(c + 1)))
    `JY_ASSERT(tx_opcode_a, push[c] |-> (tx_msg_i[c].hdr.opcode <= max_opcode(c)))
    `JY_ASSERT(absent_idle_a, !present[c] |-> !tx_ready_o[c])
    `JY_ASSERT(queue_bound_a, (avail_q[c] <= used_q[c]) && (used_q[c] <= CountWidth'(TxDepth)))
    `JY_ASSERT(take_bound_a, credit_take_o[c] <= TakeWidth'(MaxHdrPerClass))
    `JY_ASSERT(take_credit_a, (credit_take_o[c] != '0) |-> credit_ge_i[c][credit_take_o[c]-1])
    `JY_ASSERT(take_avail_a, credit_take_o[c] <= TakeWidth'(avail_q[c]))
    `JY_ASSERT(starve_bound_a, pass_q[c] <= PassWidth'(StarveBound))
    `JY_ASSERT(starve_copy_a, starve_q[c] == (pass_q[c] >= PassWidth'(StarveBound)))
    `JY_ASSERT(sent_hot_a, sent_hot[c] == ((MaxHdrPerClass + 1)'(1) << sent[c]))
  end

  // Check the picks against the takes
  for (genvar c = 0; c < NumClasses; c++) begin : g_pick_checks
    `JY_ASSERT(head_pick_a, head_d[c] == head_q[c] + PtrWidth'(sent[c]))
    `JY_ASSERT(avail_pick_a, ll_clear_i ||
               (avail_d[c] == avail_q[c] + CountWidth'(push[c]) - CountWidth'(sent[c])))
    `JY_ASSERT(used_pick_a, ll_clear_i ||
               (used_d[c] == used_q[c] + CountWidth'(push[c]) - CountWidth'(freed_q[c])))
    `JY_ASSERT(ready_pick_a, ll_clear_i || (ready_d[c] == (push[c] ? ready_added[c] : ready_kept[c])))
    for (genvar j = 0; j < NumClasses; j++) begin : g_older
      `JY_ASSERT(older_pick_a, older_d[j][c] == ((j != c) &&
                 (ahead_d[c][head_q[c]+PtrWidth'(sent[c])][j] > AgeWidth'(sent[j]))))
    end
  end

  // Check head copies against entries
  for (genvar c = 0; c < NumClasses; c++) begin : g_head_checks
    for (genvar j = 0; j < NumClasses; j++) begin : g_ahead
      `JY_ASSERT(older_copy_a, older_q[j][c] ==
                               ((j != c) && (age_less(ahead_q[c][head_q[c]][j], sent_q[j]) != '0)))
    end
  end
  for (genvar d = 0; d < 2; d++) begin : g_head_size_checks
    localparam int unsigned Cls = (d == 1) ? CiMemData : CiCacheData;
    for (genvar o = 0; o < TxDepth; o++) begin : g_entry
      `JY_ASSERT(head_size_a, (avail_q[Cls] > CountWidth'(o)) |->
                 (head_full_q[d][o] == full_q[d][head_q[Cls]+PtrWidth'(o)]) &&
                 (head_be_en_q[d][o] == be_en_q[d][head_q[Cls]+PtrWidth'(o)]))
    end
  end
  // Check pushes land in free entries
  for (genvar c = 0; c < NumClasses; c++) begin : g_room_checks
    `JY_ASSERT(push_room_a, push[c] |-> room[c])
  end
  `JY_ASSERT(build_go_a, build |-> go_i && !ll_clear_i)
  `JY_ASSERT(beat_build_go_a, beat_build |-> go_i && !ll_clear_i && flit256_q)
  `JY_ASSERT(one_build_a, !(build && beat_build))
  `JY_ASSERT(beat_payload_a, flit256_q && flit_valid_o |-> (beat_fmt_o != {SlotsPerBeat{SF_EMPTY}}))
  `JY_ASSERT(beat_all_data_a, flit256_q |-> !flit_all_data_o)
  `JY_ASSERT(owed_bound_a, owed_q <= OwedWidth'(10))
  `JY_ASSERT(all_data_reserve_a, build && all_data |-> llr_free_i >= SeqCountWidth'(3))
  `JY_ASSERT(items_match_owed_a, (owed_items_q == '0) == (owed_q == '0))
  `JY_ASSERT_KNOWN(flit_valid_known_a, flit_valid_o)
  `JY_ASSERT_KNOWN(ready_known_a, tx_ready_o)

endmodule
