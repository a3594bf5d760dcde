// Packer owed stream update

`include "jy_assert.svh"

module jy_pack_owed
  import jy_pkg::*;
#(
    parameter  int unsigned TxDepth        = 4,
    parameter  int unsigned OwedItems      = 2,
    localparam int unsigned PtrWidth       = $clog2(TxDepth),
    localparam int unsigned TakeWidth      = 3,
    localparam int unsigned ChunkNumWidth  = 3,
    localparam int unsigned ItemCountWidth = $clog2(OwedItems + 1),
    localparam int unsigned GenericSlots   = SlotsPerFlit - 1
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  logic                                     build_i,
    input  logic                                     all_data_i,
    input  logic [     OwedWidth-1:0]                owed_i,
    input  logic [ItemCountWidth-1:0]                owed_items_i,
    input  logic [     OwedItems-1:0]                owed_mem_i,
    input  logic [     OwedItems-1:0][ PtrWidth-1:0] owed_entry_i,
    input  logic [     OwedItems-1:0]                owed_full_i,
    input  logic [     OwedItems-1:0]                owed_be_en_i,
    input  logic [ ChunkNumWidth-1:0]                owed_sent_i,
    input  logic                                     lead_mem_i,
    input  logic [      PtrWidth-1:0]                lead_head_i,
    input  logic [      PtrWidth-1:0]                other_head_i,
    input  logic [MaxHdrPerClass-1:0]                lead_gt_i,
    input  logic [MaxHdrPerClass-1:0]                other_gt_i,
    input  logic                                     data_placed_i,
    input  logic [               1:0]                msg_slots_i,
    input  logic [  GenericSlots:0]                  msg_slots_hot_i,
    input  logic                                     group_full_i,
    input  logic                                     group_be_i,
    output logic [               1:0][TakeWidth-1:0] release_o,
    output logic [     OwedWidth-1:0]                owed_next_o,
    output logic [ItemCountWidth-1:0]                owed_items_next_o,
    output logic [     OwedItems-1:0]                owed_mem_next_o,
    output logic [     OwedItems-1:0][ PtrWidth-1:0] owed_entry_next_o,
    output logic [     OwedItems-1:0]                owed_full_next_o,
    output logic [     OwedItems-1:0]                owed_be_en_next_o,
    output logic [ ChunkNumWidth-1:0]                owed_sent_next_o
);

  localparam int unsigned NewDataMax = 3;

  // Count the chunks of one data message
  function automatic logic [ChunkNumWidth-1:0] chunk_count(logic full, logic be_en);
    return (full ? ChunkNumWidth'(4) : ChunkNumWidth'(2)) + ChunkNumWidth'(be_en);
  endfunction

  // Count the set bits of a thermometer code
  function automatic logic [TakeWidth-1:0] thermo_count(logic [MaxHdrPerClass-1:0] gt);
    return {gt[3], gt[1] && !gt[3], (gt[0] && !gt[1]) || (gt[2] && !gt[3])};
  endfunction

  // Count data messages and first chunks
  logic [1:0] owed_low;
  logic [ChunkNumWidth-1:0] group_chunks;
  logic [ChunkNumWidth-1:0] front_left;
  logic [MaxHdrPerClass:0] lead_hot;
  logic [TakeWidth-1:0] lead_taken;
  logic [TakeWidth-1:0] other_taken;
  logic [2:0] new_count;
  logic [ChunkNumWidth-1:0] new_chunks;
  logic [GenericSlots:0] done_by_slots;
  logic first_done;

  assign owed_low = owed_i[1:0];
  assign group_chunks = chunk_count(group_full_i, group_be_i);
  assign front_left = chunk_count(owed_full_i[0], owed_be_en_i[0]) - owed_sent_i;
  assign lead_taken = thermo_count(lead_gt_i);
  assign other_taken = thermo_count(other_gt_i);
  assign new_count = 3'(lead_taken + other_taken);
  assign new_chunks = data_placed_i ?
      ChunkNumWidth'(GenericSlots) - ChunkNumWidth'(msg_slots_i) - ChunkNumWidth'(owed_low) : '0;

  always_comb begin
    lead_hot[0] = !lead_gt_i[0];
    for (int t = 1; t < MaxHdrPerClass; t++) lead_hot[t] = lead_gt_i[t-1] && !lead_gt_i[t];
    lead_hot[MaxHdrPerClass] = lead_gt_i[MaxHdrPerClass-1];
    first_done = 1'b0;
    for (int m = 0; m <= GenericSlots; m++) begin
      done_by_slots[m] = (ChunkNumWidth'(GenericSlots - m) - ChunkNumWidth'(owed_low)) ==
                         group_chunks;
      first_done = first_done || (data_placed_i && msg_slots_hot_i[m] && done_by_slots[m]);
    end
  end

  // Count chunks owed after the flit. The count is formed for every number of new data
  // messages and every slot count, and the takes pick one, because they arrive last.
  logic [NewDataMax:1] new_ge;
  logic [NewDataMax:1] new_hot;
  logic [NewDataMax:1][GenericSlots:0][OwedWidth-1:0] owed_by_count;

  always_comb begin
    logic [MaxHdrPerClass:0] lead_ge;
    logic [MaxHdrPerClass:0] other_ge;
    logic [OwedWidth-1:0] added;
    lead_ge  = {lead_gt_i, 1'b1};
    other_ge = {other_gt_i, 1'b1};
    for (int n = 1; n <= NewDataMax; n++) begin
      new_ge[n] = 1'b0;
      for (int l = 0; l <= n; l++) begin
        new_ge[n] = new_ge[n] || (lead_ge[l] && other_ge[n-l]);
      end
    end
    for (int n = 1; n <= NewDataMax; n++) begin
      new_hot[n] = new_ge[n] && ((n == NewDataMax) || !new_ge[n%NewDataMax+1]);
    end
    added = OwedWidth'(owed_low) - OwedWidth'(GenericSlots);
    for (int n = 1; n <= NewDataMax; n++) begin
      added = added + OwedWidth'(group_chunks);
      for (int m = 0; m <= GenericSlots; m++) begin
        owed_by_count[n][m] = added + OwedWidth'(m);
      end
    end
    if (all_data_i) begin
      owed_next_o = owed_i - OwedWidth'(SlotsPerFlit);
    end else begin
      owed_next_o = '0;
      for (int n = 1; n <= NewDataMax; n++) begin
        for (int m = 0; m <= GenericSlots; m++) begin
          if (new_hot[n] && msg_slots_hot_i[m]) owed_next_o = owed_next_o | owed_by_count[n][m];
        end
      end
    end
  end

  // Update the owed list
  always_comb begin
    logic [ChunkNumWidth-1:0] second_left;
    logic [TakeWidth-1:0] skip;
    owed_items_next_o = owed_items_i;
    owed_mem_next_o = owed_mem_i;
    owed_entry_next_o = owed_entry_i;
    owed_full_next_o = owed_full_i;
    owed_be_en_next_o = owed_be_en_i;
    owed_sent_next_o = owed_sent_i;
    release_o = '0;
    second_left = chunk_count(owed_full_i[1], owed_be_en_i[1]);
    skip = '0;

    if (all_data_i) begin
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
      // Release chunks owed at start
      for (int i = 0; i < OwedItems; i++) begin
        if (ItemCountWidth'(i) < owed_items_i) begin
          release_o[owed_mem_i[i]] = release_o[owed_mem_i[i]] + 1'b1;
        end
      end

      // Queue the new data messages
      owed_sent_next_o = first_done ? '0 : new_chunks;
      if (first_done) begin
        release_o[lead_mem_i] = release_o[lead_mem_i] + 1'b1;
        skip = TakeWidth'(1);
      end
      owed_items_next_o = ItemCountWidth'(new_count - skip);

      // Pick each item from entries formed for every lead take
      for (int i = 0; i < OwedItems; i++) begin
        for (int s = 0; s < 2; s++) begin
          if (first_done == (s == 1) && new_ge[i+s+1]) begin
            if (lead_gt_i[i+s]) begin
              owed_mem_next_o[i] = lead_mem_i;
              owed_entry_next_o[i] = lead_head_i + PtrWidth'(i + s);
            end else begin
              owed_mem_next_o[i] = !lead_mem_i;
              owed_entry_next_o[i] = '0;
              for (int t = 0; t <= i + s; t++) begin
                if (lead_hot[t]) begin
                  owed_entry_next_o[i] = owed_entry_next_o[i] | (other_head_i + PtrWidth'(i + s - t));
                end
              end
            end
            owed_full_next_o[i]  = group_full_i;
            owed_be_en_next_o[i] = group_be_i;
          end
        end
      end
    end
  end

  `JY_ASSERT(owed_items_bound_a, build_i |-> (owed_items_next_o <= ItemCountWidth'(OwedItems)))
  `JY_ASSERT(new_data_bound_a, build_i && !all_data_i |-> (new_count <= 3'(NewDataMax)))
  `JY_ASSERT(new_items_bound_a, build_i && !all_data_i && !first_done |->
             (new_count <= 3'(OwedItems)))
  `JY_ASSERT(owed_after_bound_a, build_i && (new_count != '0) |-> (owed_next_o <= OwedWidth'(10)))
  `JY_ASSERT(data_placed_a, !all_data_i |-> (data_placed_i == (new_count != '0)))
  `JY_ASSERT(new_count_a, !all_data_i |-> (new_ge == {new_count >= 3'd3, new_count >= 3'd2,
                                                       new_count >= 3'd1}))
  `JY_ASSERT(lead_first_a, !all_data_i && data_placed_i |-> (lead_taken != '0))
  for (genvar t = 1; t < MaxHdrPerClass; t++) begin : g_thermo_checks
    `JY_ASSERT(lead_thermo_a, lead_gt_i[t] |-> lead_gt_i[t-1])
    `JY_ASSERT(other_thermo_a, other_gt_i[t] |-> other_gt_i[t-1])
  end

  // Check the picks against the direct forms
  `JY_ASSERT(first_done_pick_a, first_done == (data_placed_i && (new_chunks == group_chunks)))
  `JY_ASSERT(owed_pick_a, !all_data_i |-> (owed_next_o == ((new_count == '0) ? '0 :
             OwedWidth'(new_count) * OwedWidth'(group_chunks) - OwedWidth'(new_chunks))))
  for (genvar i = 0; i < OwedItems; i++) begin : g_item_checks
    `JY_ASSERT(owed_entry_pick_a, !all_data_i && (TakeWidth'(i) + TakeWidth'(first_done) <
               new_count) |-> ((TakeWidth'(i) + TakeWidth'(first_done) < lead_taken) ?
               (owed_mem_next_o[i] == lead_mem_i && owed_entry_next_o[i] == lead_head_i +
                PtrWidth'(i) + PtrWidth'(first_done)) :
               (owed_mem_next_o[i] == !lead_mem_i && owed_entry_next_o[i] == other_head_i +
                PtrWidth'(i) + PtrWidth'(first_done) - PtrWidth'(lead_taken))))
  end

endmodule
