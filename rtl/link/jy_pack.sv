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
    input  logic                               ide_hold_i,
    input  logic                               ide_msg_ok_i,
    input  logic                               ide_data_ok_i,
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
  localparam int unsigned PassWidth = $clog2(StarveBound + 1);

  // Class queue heads and entries
  logic [NumClasses-1:0][PtrWidth-1:0] head;
  logic [NumClasses-1:0][CountWidth-1:0] avail;
  msg_t [NumClasses-1:0][TxDepth-1:0] hdr;
  logic [1:0][TxDepth-1:0][LineWidth-1:0] line;
  logic [1:0][TxDepth-1:0][LineBytes-1:0] be_mask;
  logic [1:0][TxDepth-1:0] full;

  // Starvation state
  logic [NumClasses-1:0][PassWidth-1:0] pass_q;
  logic [NumClasses-1:0] starve_q;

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

  // Head ages and data sizes, registered in the queues
  logic [NumClasses-1:0][NumClasses-1:0] older;
  logic [1:0][TxDepth-1:0] head_full;
  logic [1:0][TxDepth-1:0] head_be_en;

  // Apply the replay reserve and the IDE.MAC bound
  logic finish_ok;
  logic header_ok;
  logic data_ok;
  logic header_open;
  logic data_open;

  jy_pack_hold u_hold (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .flit256_i    (flit256_q),
      .llr_free_i   (llr_free_i),
      .ide_hold_i   (ide_hold_i),
      .ide_msg_ok_i (ide_msg_ok_i),
      .ide_data_ok_i(ide_data_ok_i),
      .finish_ok_o  (finish_ok),
      .header_ok_o  (header_ok),
      .data_ok_o    (data_ok),
      .header_open_o(header_open),
      .data_open_o  (data_open)
  );

  // Assign slots from registered state
  logic [NumClasses-1:0][MaxHdrPerClass-1:0] ready;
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
      .avail_i          (avail),
      .ready_i          (ready),
      .head_i           (head),
      .older_i          (older),
      .starve_i         (starve_q),
      .pend_full_i      (head_full),
      .pend_be_en_i     (head_be_en),
      .owed_i           (owed_q),
      .owed_items_i     (owed_items_q),
      .owed_mem_i       (owed_mem_q),
      .owed_entry_i     (owed_entry_q),
      .owed_full_i      (owed_full_q),
      .owed_be_en_i     (owed_be_en_q),
      .owed_sent_i      (owed_sent_q),
      .finish_ok_i      (finish_ok),
      .header_ok_i      (header_ok),
      .data_ok_i        (data_ok),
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
      .ready_i          (ready),
      .head_i           (head),
      .older_i          (older),
      .starve_i         (starve_q),
      .pend_full_i      (head_full),
      .pend_be_en_i     (head_be_en),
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

  assign credit_take_o = sent;

  // Hold the class queues
  jy_pack_queue #(
      .Role   (Role),
      .CacheEn(CacheEn),
      .TxDepth(TxDepth)
  ) u_queue (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .ll_clear_i   (ll_clear_i),
      .port_en_i    (port_en_i),
      .tx_valid_i   (tx_valid_i),
      .tx_ready_o   (tx_ready_o),
      .tx_msg_i     (tx_msg_i),
      .header_open_i(header_open),
      .data_open_i  (data_open),
      .sent_i       (sent),
      .sent_hot_i   (sent_hot),
      .freed_i      (freed),
      .avail_o      (avail),
      .ready_o      (ready),
      .head_o       (head),
      .older_o      (older),
      .head_full_o  (head_full),
      .head_be_en_o (head_be_en),
      .hdr_o        (hdr),
      .line_o       (line),
      .be_mask_o    (be_mask),
      .full_o       (full)
  );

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
      .hdr_i        (hdr),
      .line_i       (line),
      .be_mask_i    (be_mask),
      .full_i       (full),
      .payload_o    (flit_payload_o)
  );

  assign flit_valid_o = asg_valid_q;
  assign flit_all_data_o = asg_valid_q && asg_all_data_q;
  assign beat_fmt_o = (flit256_q && asg_valid_q) ? asg_fmt_q : {SlotsPerBeat{SF_EMPTY}};
  assign owed_zero_o = (owed_q == '0);

  for (genvar c = 0; c < NumClasses; c++) begin : g_class_checks
    `JY_ASSERT(take_bound_a, credit_take_o[c] <= TakeWidth'(MaxHdrPerClass))
    `JY_ASSERT(take_credit_a, (credit_take_o[c] != '0) |-> credit_ge_i[c][credit_take_o[c]-1])
    `JY_ASSERT(take_avail_a, credit_take_o[c] <= TakeWidth'(avail[c]))
    `JY_ASSERT(starve_bound_a, pass_q[c] <= PassWidth'(StarveBound))
    `JY_ASSERT(starve_copy_a, starve_q[c] == (pass_q[c] >= PassWidth'(StarveBound)))
    `JY_ASSERT(sent_hot_a, sent_hot[c] == ((MaxHdrPerClass + 1)'(1) << sent[c]))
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
