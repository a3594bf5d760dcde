// Cache tracker completion pick and output stage

`include "jy_assert.svh"

module jy_cachetrk_cmp
  import jy_pkg::*;
  import jy_cachetrk_pkg::*;
#(
  parameter  int unsigned Trackers   = 128,
  localparam int unsigned IndexWidth = (Trackers > 1) ? $clog2(Trackers) : 1
) (
  input  logic                                                clk_i,
  input  logic                                                rst_ni,
  input  logic                                                port_en_i,
  input  logic                                                link_down_i,
  input  entry_state_e    [  Trackers-1:0]                    state_i,
  input  logic            [  Trackers-1:0]                    cmp_request_i,
  input  cmp_fields_t     [  Trackers-1:0]                    fields_i,
  input  logic            [  Trackers-1:0][LineAddrWidth-1:0] addr_i,
  input  logic                                                data_write_i,
  input  logic            [IndexWidth-1:0]                    data_index_i,
  input  logic            [ LineWidth-1:0]                    data_line_i,
  output logic                                                cache_cmp_valid_o,
  input  logic                                                cache_cmp_ready_i,
  output cache_cmp_t                                          cache_cmp_o,
  output logic            [  Trackers-1:0]                    out_gnt_o,
  output cache_cmp_kind_e                                     out_kind_o,
  output logic                                                cmp_fire_o,
  output logic                                                ack_push_o,
  input  logic                                                ack_pop_i,
  output logic                                                ack_valid_o,
  output logic            [IndexWidth-1:0]                    ack_index_o
);

  localparam int unsigned AckDepth = 4;
  localparam int unsigned TreeLeaves = 1 << IndexWidth;
  localparam int unsigned LowBits = (IndexWidth > 1) ? IndexWidth / 2 : 1;
  localparam int unsigned LowCount = 1 << LowBits;
  localparam int unsigned HighCount = 1 << (IndexWidth - LowBits);
  localparam int unsigned Sets = 2;
  localparam int unsigned First = 0;
  localparam int unsigned Second = 1;

  `include "jy_cachetrk_pick.svh"

  // Mask the bits of a group above its lowest set bit
  function automatic logic [LowCount-1:0] low_above_one(logic [LowCount-1:0] request);
    logic [LowCount-1:0] above;
    above = request << 1;
    for (int shift = 1; shift < LowCount; shift = shift * 2) above = above | (above << shift);
    return above;
  endfunction

  // Find the lowest requester's index by a tree
  function automatic logic [IndexWidth-1:0] lowest_index(logic [TreeLeaves-1:0] request);
    logic [TreeLeaves-1:0] valid;
    logic [TreeLeaves-1:0][IndexWidth-1:0] index;
    for (int i = 0; i < TreeLeaves; i++) begin
      valid[i] = request[i];
      index[i] = IndexWidth'(i);
    end
    for (int level = 0; level < IndexWidth; level++) begin
      for (int j = 0; j < (TreeLeaves >> (level + 1)); j++) begin
        index[j] = valid[2*j] ? index[2*j] : index[2*j+1];
        valid[j] = valid[2*j] || valid[2*j+1];
      end
    end
    return index[0];
  endfunction

  // Mask the group flags above the lowest set one
  function automatic logic [HighCount-1:0] groups_above_one(logic [HighCount-1:0] request);
    logic [HighCount-1:0] above;
    above = request << 1;
    for (int shift = 1; shift < HighCount; shift = shift * 2) above = above | (above << shift);
    return above;
  endfunction

  // Gather the granted fields
  function automatic cmp_fields_t granted_fields(logic [Trackers-1:0] grant,
                                                 cmp_fields_t [Trackers-1:0] fields);
    cmp_fields_t gathered;
    gathered = '0;
    for (int i = 0; i < Trackers; i++) begin
      if (grant[i]) gathered = gathered | fields[i];
    end
    return gathered;
  endfunction

  // Grant round robin by prefix ORs
  function automatic logic [Trackers-1:0] round_robin_gnt(logic [Trackers-1:0] request,
                                                          logic [Trackers-1:0] mask);
    return ((request & mask) != '0) ? lowest_one(request & mask) : lowest_one(request);
  endfunction

  // Mask the bits above the lowest one
  function automatic logic [Trackers-1:0] above_one(logic [Trackers-1:0] request);
    logic [Trackers-1:0] below;
    below = request << 1;
    for (int shift = 1; shift < Trackers; shift = shift * 2) below = below | (below << shift);
    return below;
  endfunction

  // Completion pick
  logic            [          Trackers-1:0] cmp_request;
  pick_t                                    cmp_pick;
  logic                                     cmp_pick_fire;
  logic                                     cmp_any;
  logic                                     out_load;
  logic            [        IndexWidth-1:0] cmp_last_q;
  logic            [          Trackers-1:0] cmp_mask_q;
  logic                                     cmp_picked_q;
  logic            [          Trackers-1:0] cmp_gnt;
  logic            [          Trackers-1:0] cmp_mask_d;
  logic            [          Trackers-1:0] next_mask_q;
  logic            [          Trackers-1:0] next_below_q;
  logic            [        IndexWidth-1:0] cmp_index;
  logic [Sets-1:0][TreeLeaves-1:0]                set_request;
  logic [Sets-1:0][ HighCount-1:0]                set_group_any;
  logic [Sets-1:0][ HighCount-1:0]                set_group_hot;
  logic [Sets-1:0][ HighCount-1:0]                set_group_above;
  logic [Sets-1:0][ HighCount-1:0][ LowCount-1:0] set_low_hot;
  logic [Sets-1:0][ HighCount-1:0][ LowCount-1:0] set_low_above;
  logic [Sets-1:0][ HighCount-1:0][IndexWidth-1:0] set_low_index;
  cmp_fields_t [Sets-1:0][HighCount-1:0]          set_fields;
  logic [Sets-1:0][  LowCount-1:0]                pick_low_hot;
  logic [Sets-1:0][  LowCount-1:0]                pick_low_above;
  logic [Sets-1:0][IndexWidth-1:0]                pick_index;
  cmp_fields_t [Sets-1:0]                         pick_fields;
  logic                                           use_first;
  logic            [         HighCount-1:0] group_picked_q;
  cmp_fields_t                              cmp_fields;
  logic            [          LowCount-1:0] cmp_low_hot;
  logic            [          LowCount-1:0] cmp_low_above;
  logic            [         HighCount-1:0] cmp_high_hot;
  logic            [         HighCount-1:0] cmp_group_hot;
  logic            [         HighCount-1:0] cmp_group_above;
  logic            [         HighCount-1:0] cmp_group_below;
  logic            [         HighCount-1:0] cmp_high_gnt;
  logic            [         HighCount-1:0] cmp_high_above;
  logic            [         HighCount-1:0] cmp_high_below;
  logic            [          Trackers-1:0] next_mask_d;
  logic            [          Trackers-1:0] next_below_d;
  logic [Sets-1:0][  Trackers-1:0]                set_mask_d;
  logic [Sets-1:0][  Trackers-1:0]                set_below_d;

  // Output stage
  logic                                     out_valid_q;
  logic            [          LowCount-1:0] out_low_q;
  logic            [         HighCount-1:0] out_high_q;
  logic            [          Trackers-1:0] out_gnt;
  logic            [        IndexWidth-1:0] out_index;
  cache_cmp_kind_e                          out_kind_q;
  cache_state_e                             out_state_q;
  logic                                     out_err_q;
  logic                                     out_poison_q;
  logic            [         LineWidth-1:0] out_data;
  logic                                     cmp_fire;

  // CompAck queue
  logic                                     ack_push;
  logic                                     ack_in_ready;
  logic            [$clog2(AckDepth+1)-1:0] unused_ack_count;

  // Form the two request sets. Right after a pick the mask of that pick is not yet in
  // cmp_mask_q, so the sets come from the registered next masks instead. Each group reads its
  // own copy of cmp_picked_q, to keep one flop from driving every entry.
  always_comb begin
    for (int i = 0; i < Trackers; i++) begin
      cmp_request[i] = (state_i[i] == E_CMP);
    end
    set_request = '0;
    for (int i = 0; i < Trackers; i++) begin
      set_request[First][i] = cmp_request_i[i]
                              && (group_picked_q[i/LowCount] ? next_mask_q[i] : cmp_mask_q[i]);
      set_request[Second][i] = cmp_request_i[i]
                               && (!group_picked_q[i/LowCount] || next_below_q[i]);
    end
  end

  // Pick the lowest entry of every group
  always_comb begin
    for (int set = 0; set < Sets; set++) begin
      for (int high = 0; high < HighCount; high++) begin
        logic [LowCount-1:0] request;
        request = set_request[set][high*LowCount+:LowCount];
        set_group_any[set][high] = (request != '0);
        set_low_above[set][high] = low_above_one(request);
        set_low_hot[set][high] = request & ~set_low_above[set][high];
        set_low_index[set][high] = IndexWidth'(high * LowCount);
        set_fields[set][high] = '0;
        for (int low = 0; low < LowCount; low++) begin
          if (set_low_hot[set][high][low]) begin
            set_low_index[set][high] = set_low_index[set][high] | IndexWidth'(low);
            if (high * LowCount + low < Trackers) begin
              set_fields[set][high] = set_fields[set][high] | fields_i[high*LowCount+low];
            end
          end
        end
      end
    end
  end

  // Pick the lowest group of each set
  always_comb begin
    for (int set = 0; set < Sets; set++) begin
      set_group_above[set] = groups_above_one(set_group_any[set]);
      set_group_hot[set] = set_group_any[set] & ~set_group_above[set];
      pick_low_hot[set] = '0;
      pick_low_above[set] = '0;
      pick_index[set] = '0;
      pick_fields[set] = '0;
      for (int high = 0; high < HighCount; high++) begin
        if (set_group_hot[set][high]) begin
          pick_low_hot[set] = pick_low_hot[set] | set_low_hot[set][high];
          pick_low_above[set] = pick_low_above[set] | set_low_above[set][high];
          pick_index[set] = pick_index[set] | set_low_index[set][high];
          pick_fields[set] = pick_fields[set] | set_fields[set][high];
        end
      end
    end
  end

  // Take the first set if it has any request
  always_comb begin
    use_first = (set_group_any[First] != '0);
    cmp_any = use_first || (set_group_any[Second] != '0);
    cmp_group_hot = use_first ? set_group_hot[First] : set_group_hot[Second];
    cmp_group_above = use_first ? set_group_above[First] : set_group_above[Second];
    cmp_low_hot = use_first ? pick_low_hot[First] : pick_low_hot[Second];
    cmp_low_above = use_first ? pick_low_above[First] : pick_low_above[Second];
    // The RAM read index comes from a tree of its own, which synthesis keeps shallower than the
    // gathered codes
    cmp_index = use_first ? lowest_index(set_request[First]) : lowest_index(set_request[Second]);
    cmp_fields = use_first ? pick_fields[First] : pick_fields[Second];
    cmp_pick = round_robin(cmp_request & ~(cmp_picked_q ? out_gnt : '0), cmp_last_q);
  end

  // Decode the grant and its masks
  always_comb begin
    for (int high = 0; high < HighCount; high++) begin
      cmp_high_hot[high]   = ((cmp_index >> LowBits) == IndexWidth'(high));
      cmp_high_gnt[high]   = cmp_any && cmp_high_hot[high];
      cmp_high_above[high] = (IndexWidth'(high) > (cmp_index >> LowBits));
      cmp_high_below[high] = !cmp_high_above[high] && !cmp_high_hot[high];
    end
    cmp_group_below = ~(cmp_group_above | cmp_group_hot);
    for (int i = 0; i < Trackers; i++) begin
      cmp_gnt[i] = cmp_high_gnt[i/LowCount] && cmp_low_hot[i%LowCount];
      cmp_mask_d[i] = cmp_high_above[i/LowCount]
                      || (cmp_high_hot[i/LowCount] && cmp_low_above[i%LowCount]);
    end
  end

  // Load the output stage whenever it frees
  assign out_load = port_en_i && (!out_valid_q || cmp_fire);
  assign cmp_pick_fire = cmp_any && out_load;

  jy_ram_1r1w #(
    .Depth(Trackers),
    .Width(LineWidth)
  ) u_data_ram (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .we_i   (data_write_i),
    .waddr_i(data_index_i),
    .wdata_i(data_line_i),
    .re_i   (cmp_pick_fire),
    .raddr_i(cmp_index),
    .rdata_o(out_data)
  );

  // Register the output fields. The entry codes are picked beside the fields rather than decoded
  // from the index, to keep the index encode off the path to out_high_q and out_low_q. They are
  // read only after a pick.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_low_q <= '0;
      out_high_q <= '0;
      out_kind_q <= CK_READ;
      out_state_q <= CS_I;
      out_err_q <= 1'b0;
      out_poison_q <= 1'b0;
    end else if (out_load) begin
      out_valid_q <= cmp_any;
      out_low_q <= cmp_low_hot;
      out_high_q <= cmp_group_hot;
      out_kind_q <= cmp_fields.kind;
      out_state_q <= cmp_fields.state;
      out_err_q <= cmp_fields.err;
      out_poison_q <= cmp_fields.poison;
    end
  end

  // Decode the output entry
  always_comb begin
    for (int i = 0; i < Trackers; i++) begin
      out_gnt[i] = out_valid_q && out_high_q[i/LowCount] && out_low_q[i%LowCount];
    end
  end

  // Form the masks above and below the pick of each set from the entry's own group, which
  // keeps the gather of the picked group off the path. They are formed ahead of use_first, which
  // comes last from the request ORs and only picks the set.
  always_comb begin
    for (int set = 0; set < Sets; set++) begin
      logic [HighCount-1:0] group_below;
      group_below = ~(set_group_above[set] | set_group_hot[set]);
      for (int i = 0; i < Trackers; i++) begin
        set_mask_d[set][i] = set_group_above[set][i/LowCount]
                             || (set_group_hot[set][i/LowCount]
                                 && set_low_above[set][i/LowCount][i%LowCount]);
        set_below_d[set][i] = group_below[i/LowCount]
                              || (set_group_hot[set][i/LowCount]
                                  && !set_low_above[set][i/LowCount][i%LowCount]
                                  && !set_low_hot[set][i/LowCount][i%LowCount]);
      end
    end
    next_mask_d = use_first ? set_mask_d[First] : set_mask_d[Second];
    next_below_d = use_first ? set_below_d[First] : set_below_d[Second];
  end

  // Register the masks of the pick. They are kept apart from out_high_q and out_low_q, whose
  // load enable arrives late.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmp_picked_q <= 1'b0;
      group_picked_q <= '0;
      cmp_mask_q <= ~Trackers'(1);
      next_mask_q <= '0;
      next_below_q <= '0;
    end else begin
      cmp_picked_q <= cmp_pick_fire;
      group_picked_q <= {HighCount{cmp_pick_fire}};
      if (cmp_picked_q) cmp_mask_q <= next_mask_q;
      next_mask_q <= next_mask_d;
      next_below_q <= next_below_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmp_last_q <= '0;
    end else if (cmp_pick_fire) begin
      cmp_last_q <= cmp_index;
    end
  end

  // Present completions; a good read waits for CompAck room
  assign cache_cmp_valid_o = port_en_i && out_valid_q
                             && (out_kind_q != CK_READ || out_err_q || ack_in_ready);
  assign cmp_fire = cache_cmp_valid_o && cache_cmp_ready_i;

  // Gather the line address
  always_comb begin
    cache_cmp_o.kind = out_kind_q;
    cache_cmp_o.state = out_state_q;
    cache_cmp_o.err = out_err_q;
    cache_cmp_o.poison = (out_kind_q == CK_READ) && out_poison_q;
    cache_cmp_o.addr = '0;
    for (int i = 0; i < Trackers; i++) begin
      if (out_gnt[i]) cache_cmp_o.addr = cache_cmp_o.addr | addr_i[i];
    end
    cache_cmp_o.data = out_data;
  end

  // Queue CompAck
  assign ack_push  = cmp_fire && (out_kind_q == CK_READ) && !out_err_q && !link_down_i;
  assign out_index = onehot_index(out_gnt);

  jy_fifo #(
    .Depth(AckDepth),
    .Width(IndexWidth)
  ) u_ack_queue (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .clear_i    (1'b0),
    .in_valid_i (ack_push),
    .in_ready_o (ack_in_ready),
    .in_data_i  (out_index),
    .out_valid_o(ack_valid_o),
    .out_ready_i(ack_pop_i),
    .out_data_o (ack_index_o),
    .count_o    (unused_ack_count)
  );

  assign out_gnt_o  = out_gnt;
  assign out_kind_o = out_kind_q;
  assign cmp_fire_o = cmp_fire;
  assign ack_push_o = ack_push;

  // Handshakes
  `JY_ASSERT(cache_cmp_hold_a,
             (cache_cmp_valid_o && !cache_cmp_ready_i) |=> (cache_cmp_valid_o || !port_en_i))
  `JY_ASSERT(cache_cmp_stable_a, (cache_cmp_valid_o && !cache_cmp_ready_i) |=> ($stable
                                 (cache_cmp_o) || !port_en_i))

  // Invariants
  `JY_ASSERT(out_pick_a, out_load |-> (cmp_any == cmp_pick.valid))
  `JY_ASSERT(cmp_mask_a,
             (cmp_picked_q ? next_mask_q : cmp_mask_q) == (~Trackers'(0) << cmp_last_q << 1))
  `JY_ASSERT(
    cmp_below_a,
    cmp_picked_q |-> ((next_below_q | next_mask_q | out_gnt) == ~Trackers'(0)) && ((next_below_q & out_gnt) == '0))
  `JY_ASSERT(cmp_gnt_onehot_a, $onehot0(cmp_gnt) && ((cmp_gnt != '0) == cmp_any))
  `JY_ASSERT(cmp_gnt_round_robin_a, cmp_any |-> (cmp_index == cmp_pick.index))
  `JY_ASSERT(cmp_tree_valid_a, cmp_any == ((cmp_request_i & ~(cmp_picked_q ? out_gnt : '0)) != '0))
  `JY_ASSERT(cmp_tree_gnt_a, cmp_gnt == round_robin_gnt(
             cmp_request_i & ~(cmp_picked_q ? out_gnt : '0),
             cmp_picked_q ? next_mask_q : cmp_mask_q))
  `JY_ASSERT(cmp_tree_fields_a, cmp_fields == granted_fields(cmp_gnt, fields_i))
  `JY_ASSERT(cmp_request_reg_a, cmp_request_i == cmp_request)
  `JY_ASSERT(group_picked_a, group_picked_q == {HighCount{cmp_picked_q}})
  `JY_ASSERT(cmp_low_hot_a, cmp_any |-> (cmp_low_hot == LowCount'(1) << cmp_pick.index[LowBits-1:0]))
  `JY_ASSERT(cmp_low_above_a,
             cmp_any |-> (cmp_low_above == (~LowCount'(0) << cmp_pick.index[LowBits-1:0] << 1)))
  `JY_ASSERT(cmp_group_hot_a, cmp_any |-> (cmp_group_hot == cmp_high_hot))
  `JY_ASSERT(cmp_group_above_a, cmp_any |-> (cmp_group_above == cmp_high_above))
  `JY_ASSERT(cmp_group_below_a, cmp_any |-> (cmp_group_below == cmp_high_below))
  `JY_ASSERT(cmp_index_pick_a, cmp_any |-> (cmp_index == (use_first ? pick_index[First] :
             pick_index[Second])))
  `JY_ASSERT(next_mask_pick_a, cmp_any |-> (next_mask_d == cmp_mask_d))
  `JY_ASSERT(next_below_pick_a,
             cmp_any |-> (next_below_d == ~(cmp_mask_d | cmp_gnt)))
  `JY_ASSERT(cmp_mask_next_a, cmp_any |-> (cmp_mask_d == above_one(cmp_gnt)))
  `JY_ASSERT(out_gnt_onehot_a, $onehot0(out_gnt) && ((out_gnt != '0) == out_valid_q))
  `JY_ASSERT(out_gnt_entry_a,
             out_valid_q |-> (state_i[out_index] == (cmp_picked_q ? E_CMP : E_OUT)))
  `JY_ASSERT(out_gnt_above_a, cmp_picked_q |-> ((out_gnt & next_mask_q) == '0))
  `JY_ASSERT_KNOWN(cmp_valid_known_a, cache_cmp_valid_o)

endmodule
