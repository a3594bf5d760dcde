// Packer class queues

`include "jy_assert.svh"

module jy_pack_queue
  import jy_pkg::*;
#(
    parameter  role_e       Role       = ROLE_DEVICE,
    parameter  bit          CacheEn    = 1'b1,
    parameter  int unsigned TxDepth    = 4,
    localparam int unsigned PtrWidth   = $clog2(TxDepth),
    localparam int unsigned CountWidth = $clog2(TxDepth + 1),
    localparam int unsigned TakeWidth  = 3
) (
    input  logic                                                          clk_i,
    input  logic                                                          rst_ni,
    input  logic                                                          ll_clear_i,
    input  logic                                                          port_en_i,
    input  logic      [NumClasses-1:0]                                    tx_valid_i,
    output logic      [NumClasses-1:0]                                    tx_ready_o,
    input  link_msg_t [NumClasses-1:0]                                    tx_msg_i,
    input  logic                                                          header_open_i,
    input  logic                                                          data_open_i,
    input  logic      [NumClasses-1:0][     TakeWidth-1:0]                sent_i,
    input  logic      [NumClasses-1:0][  MaxHdrPerClass:0]                sent_hot_i,
    input  logic      [NumClasses-1:0][     TakeWidth-1:0]                freed_i,
    output logic      [NumClasses-1:0][    CountWidth-1:0]                avail_o,
    output logic      [NumClasses-1:0][MaxHdrPerClass-1:0]                ready_o,
    output logic      [NumClasses-1:0][      PtrWidth-1:0]                head_o,
    output logic      [NumClasses-1:0][    NumClasses-1:0]                older_o,
    output logic      [           1:0][       TxDepth-1:0]                head_full_o,
    output logic      [           1:0][       TxDepth-1:0]                head_be_en_o,
    output msg_t      [NumClasses-1:0][       TxDepth-1:0]                hdr_o,
    output logic      [           1:0][       TxDepth-1:0][LineWidth-1:0] line_o,
    output logic      [           1:0][       TxDepth-1:0][LineBytes-1:0] be_mask_o,
    output logic      [           1:0][       TxDepth-1:0]                full_o
);

  localparam int unsigned AgeWidth = CountWidth;

  // Class queue state
  logic [NumClasses-1:0][PtrWidth-1:0] wr_ptr_q;

  logic [NumClasses-1:0][PtrWidth-1:0] head_q;
  logic [NumClasses-1:0][CountWidth-1:0] avail_q;
  logic [NumClasses-1:0][CountWidth-1:0] used_q;
  logic [NumClasses-1:0][TxDepth-1:0][NumClasses-1:0][AgeWidth-1:0] ahead_q;
  msg_t [NumClasses-1:0][TxDepth-1:0] hdr_q;
  logic [1:0][TxDepth-1:0][LineWidth-1:0] line_q;
  logic [1:0][TxDepth-1:0][LineBytes-1:0] be_mask_q;
  logic [1:0][TxDepth-1:0] full_q;
  logic [1:0][TxDepth-1:0] be_en_q;
  logic [NumClasses-1:0][TakeWidth-1:0] freed_q;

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

  // Register head ages and data sizes
  // They load from the next state at the next heads, so the slot assignment reads registers
  // and not a pick by the head pointers.
  logic [NumClasses-1:0][NumClasses-1:0] older_q;
  logic [1:0][TxDepth-1:0] head_full_q;
  logic [1:0][TxDepth-1:0] head_be_en_q;
  logic [NumClasses-1:0][MaxHdrPerClass-1:0] ready_q;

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
        if (sent_hot_i[c][t]) begin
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

  // Flag the messages ready for the next flit, as thermometer codes of the unsent count with
  // the replay reserve applied. They are formed for every take and picked by it, so the next
  // assignment starts from registers.
  logic [NumClasses-1:0][MaxHdrPerClass-1:0] ready_d;

  logic [NumClasses-1:0][MaxHdrPerClass-1:0] ready_kept;
  logic [NumClasses-1:0][MaxHdrPerClass-1:0] ready_added;

  always_comb begin
    for (int c = 0; c < NumClasses; c++) begin
      logic open;
      open = present[c] && header_open_i && (!index_has_data(c) || data_open_i);
      ready_kept[c] = '0;
      ready_added[c] = '0;
      for (int t = 0; t <= MaxHdrPerClass; t++) begin
        for (int k = 0; k < MaxHdrPerClass; k++) begin
          logic kept;
          logic added;
          kept = {1'b0, avail_q[c]} > (CountWidth + 1)'(k + t);
          added = {1'b0, avail_q[c]} >= (CountWidth + 1)'(k + t);
          ready_kept[c][k] = ready_kept[c][k] || (sent_hot_i[c][t] && open && kept);
          ready_added[c][k] = ready_added[c][k] || (sent_hot_i[c][t] && open && added);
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
      freed_q <= freed_i;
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
            kept_at[t] = kept_at[t] || (sent_hot_i[c][s] && kept_by[s][t]);
            pushed_at[t] = pushed_at[t] || (sent_hot_i[c][s] && pushed_by[s][t]);
          end
        end
        ahead_kept = 1'b0;
        ahead_pushed = 1'b0;
        for (int t = 0; t <= MaxHdrPerClass; t++) begin
          ahead_kept = ahead_kept || (sent_hot_i[j][t] && kept_at[t]);
          ahead_pushed = ahead_pushed || (sent_hot_i[j][t] && pushed_at[t]);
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
      sent_q <= sent_i;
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
          if (sent_hot_i[cls][t]) begin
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

  assign avail_o = avail_q;
  assign ready_o = ready_q;
  assign head_o = head_q;
  assign older_o = older_q;
  assign head_full_o = head_full_q;
  assign head_be_en_o = head_be_en_q;
  assign hdr_o = hdr_q;
  assign line_o = line_q;
  assign be_mask_o = be_mask_q;
  assign full_o = full_q;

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
  end

  // Check the picks against the takes
  for (genvar c = 0; c < NumClasses; c++) begin : g_pick_checks
    `JY_ASSERT(head_pick_a, head_d[c] == head_q[c] + PtrWidth'(sent_i[c]))
    `JY_ASSERT(avail_pick_a, ll_clear_i ||
               (avail_d[c] == avail_q[c] + CountWidth'(push[c]) - CountWidth'(sent_i[c])))
    `JY_ASSERT(used_pick_a, ll_clear_i ||
               (used_d[c] == used_q[c] + CountWidth'(push[c]) - CountWidth'(freed_q[c])))
    `JY_ASSERT(ready_pick_a, ll_clear_i || (ready_d[c] == (push[c] ? ready_added[c] : ready_kept[c])))
    for (genvar j = 0; j < NumClasses; j++) begin : g_older
      `JY_ASSERT(older_pick_a, older_d[j][c] == ((j != c) &&
                 (ahead_d[c][head_q[c]+PtrWidth'(sent_i[c])][j] > AgeWidth'(sent_i[j]))))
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

endmodule
