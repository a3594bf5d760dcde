// Accelerator cache tracker

`include "jy_assert.svh"

module jy_cachetrk
  import jy_pkg::*;
#(
    parameter int unsigned Trackers = 128
) (
    input  logic          clk_i,
    input  logic          rst_ni,
    input  logic          port_en_i,
    input  logic          link_down_i,
    input  logic          snp_valid_i,
    output logic          snp_ready_o,
    input  link_msg_t     snp_msg_i,
    input  logic          go_valid_i,
    output logic          go_ready_o,
    input  link_msg_t     go_msg_i,
    input  logic          data_valid_i,
    output logic          data_ready_o,
    input  link_msg_t     data_msg_i,
    output logic          req_valid_o,
    input  logic          req_ready_i,
    output link_msg_t     req_msg_o,
    output logic          rsp_valid_o,
    input  logic          rsp_ready_i,
    output link_msg_t     rsp_msg_o,
    output logic          dat_valid_o,
    input  logic          dat_ready_i,
    output link_msg_t     dat_msg_o,
    input  logic          cache_req_valid_i,
    output logic          cache_req_ready_o,
    input  cache_req_t    cache_req_i,
    output logic          cache_snp_valid_o,
    input  logic          cache_snp_ready_i,
    output cache_snp_t    cache_snp_o,
    output logic          cache_cmp_valid_o,
    input  logic          cache_cmp_ready_i,
    output cache_cmp_t    cache_cmp_o,
    input  logic          cache_srsp_valid_i,
    output logic          cache_srsp_ready_o,
    input  cache_srsp_t   cache_srsp_i,
    input  logic          cache_dat_valid_i,
    output logic          cache_dat_ready_o,
    input  cache_dat_t    cache_dat_i,
    output logic          cache_flush_req_o,
    input  logic          cache_flush_ack_i,
    output logic          drained_o,
    output proto_events_t proto_events_o
);

  localparam int unsigned IndexWidth = (Trackers > 1) ? $clog2(Trackers) : 1;
  localparam int unsigned TagSpace = 1 << TagWidth;
  localparam int unsigned SnoopEntries = 32;
  localparam int unsigned AckDepth = 4;
  localparam int unsigned TreeLeaves = 1 << IndexWidth;
  localparam int unsigned LowBits = (IndexWidth + 1) / 2;
  localparam int unsigned LowCount = 1 << LowBits;
  localparam int unsigned HighCount = 1 << (IndexWidth - LowBits);

  typedef enum logic [2:0] {
    E_FREE   = 3'd0,
    E_WAIT   = 3'd1,
    E_CMP    = 3'd2,
    E_OUT    = 3'd3,
    E_PULL   = 3'd4,
    E_BOGUS  = 3'd5,
    E_WB_OUT = 3'd6,
    E_ACK    = 3'd7
  } entry_state_e;

  typedef enum logic [1:0] {
    F_IDLE = 2'd0,
    F_REQ  = 2'd1,
    F_DONE = 2'd2
  } flush_state_e;

  typedef struct packed {
    logic                  valid;
    logic [IndexWidth-1:0] index;
  } pick_t;

  // Completion fields of one entry, as the output stage takes them
  typedef struct packed {
    cache_cmp_kind_e kind;
    cache_state_e    state;
    logic            err;
    logic            poison;
  } cmp_fields_t;

  typedef struct packed {
    logic                  valid;
    logic [IndexWidth-1:0] index;
    cmp_fields_t           fields;
  } cmp_node_t;

  // Lowest requester above the last grant, else the lowest one
  function automatic pick_t round_robin(logic [Trackers-1:0] request, logic [IndexWidth-1:0] last);
    pick_t above;
    pick_t any;
    above = '0;
    any   = '0;
    for (int i = Trackers - 1; i >= 0; i--) begin
      if (request[i]) begin
        if (IndexWidth'(i) > last) above = '{valid: 1'b1, index: IndexWidth'(i)};
        any = '{valid: 1'b1, index: IndexWidth'(i)};
      end
    end
    return above.valid ? above : any;
  endfunction

  // The lowest requester with its index and fields, by a tree of two-way picks in which each node
  // keeps its lower half when that half has a requester. No node waits for a one-hot grant.
  function automatic cmp_node_t lowest_node(logic [Trackers-1:0] request,
                                            cmp_fields_t [Trackers-1:0] fields);
    cmp_node_t [TreeLeaves-1:0] node;
    for (int i = 0; i < TreeLeaves; i++) begin
      node[i] = '0;
      node[i].index = IndexWidth'(i);
      if (i < Trackers && request[i]) begin
        node[i].valid  = 1'b1;
        node[i].fields = fields[i];
      end
    end
    for (int level = 0; level < IndexWidth; level++) begin
      for (int j = 0; j < (TreeLeaves >> (level + 1)); j++) begin
        node[j] = node[2*j].valid ? node[2*j] : node[2*j+1];
      end
    end
    return node[0];
  endfunction

  // The fields of the granted entries ORed together, as a check of the pick trees
  function automatic cmp_fields_t granted_fields(logic [Trackers-1:0] grant,
                                                 cmp_fields_t [Trackers-1:0] fields);
    cmp_fields_t gathered;
    gathered = '0;
    for (int i = 0; i < Trackers; i++) begin
      if (grant[i]) gathered = gathered | fields[i];
    end
    return gathered;
  endfunction

  // The round-robin grant by prefix ORs, as a check of the pick trees
  function automatic logic [Trackers-1:0] round_robin_gnt(logic [Trackers-1:0] request,
                                                          logic [Trackers-1:0] mask);
    return ((request & mask) != '0) ? lowest_one(request & mask) : lowest_one(request);
  endfunction

  // The lowest set bit, by a prefix OR of logarithmic depth
  function automatic logic [Trackers-1:0] lowest_one(logic [Trackers-1:0] request);
    logic [Trackers-1:0] below;
    below = request << 1;
    for (int shift = 1; shift < Trackers; shift = shift * 2) below = below | (below << shift);
    return request & ~below;
  endfunction

  // The bits above the lowest set bit, by a prefix OR
  function automatic logic [Trackers-1:0] above_one(logic [Trackers-1:0] request);
    logic [Trackers-1:0] below;
    below = request << 1;
    for (int shift = 1; shift < Trackers; shift = shift * 2) below = below | (below << shift);
    return below;
  endfunction

  // The index of a one-hot vector
  function automatic logic [IndexWidth-1:0] onehot_index(logic [Trackers-1:0] onehot);
    logic [IndexWidth-1:0] index;
    index = '0;
    for (int i = 0; i < Trackers; i++) begin
      if (onehot[i]) index = index | IndexWidth'(i);
    end
    return index;
  endfunction

  function automatic logic is_evict(d2h_req_op_e opcode);
    return (opcode == OP_CLEAN_EVICT) || (opcode == OP_DIRTY_EVICT);
  endfunction

  function automatic logic gives_line_away(d2h_rsp_op_e opcode);
    return (opcode == OP_RSP_I) || (opcode == OP_RSP_I_FWD_M);
  endfunction

  function automatic logic tag_in_range(logic [TagWidth-1:0] tag);
    return (Trackers >= TagSpace) || (int'(tag) < Trackers);
  endfunction

  // Entry table
  entry_state_e    [          Trackers-1:0]                    state_q;
  logic            [          Trackers-1:0]                    evict_q;
  logic            [          Trackers-1:0]                    go_q;
  logic            [          Trackers-1:0]                    data_q;
  logic            [          Trackers-1:0]                    err_q;
  logic            [          Trackers-1:0]                    poison_q;
  logic            [          Trackers-1:0]                    mark_q;
  logic            [          Trackers-1:0]                    pull_q;
  logic            [          Trackers-1:0]                    wb_done_q;
  logic            [          Trackers-1:0][LineAddrWidth-1:0] addr_q;
  logic            [          Trackers-1:0][      IdWidth-1:0] id_q;
  cache_state_e    [          Trackers-1:0]                    grant_q;

  // Request allocation
  logic            [          Trackers-1:0]                    entry_free;
  logic            [          Trackers-1:0]                    second_match;
  pick_t                                                       free_pick;
  logic                                                        req_second;
  logic                                                        req_fire;
  logic                                                        req_evict;
  logic                                                        req_hold_q;
  logic            [        IndexWidth-1:0]                    req_index_q;
  logic            [        IndexWidth-1:0]                    req_index;
  logic                                                        held_mark_q;

  // Host completions and data
  logic                                                        go_fire;
  logic                                                        go_ok;
  logic            [        IndexWidth-1:0]                    go_index;
  h2d_go_op_e                                                  go_opcode;
  logic                                                        data_fire;
  logic                                                        data_ok;
  logic            [        IndexWidth-1:0]                    data_index;

  // Snoop conflict compare, one cycle after the snoop response
  logic                                                        give_valid_q;
  logic            [     LineAddrWidth-1:0]                    give_addr_q;
  logic            [          Trackers-1:0]                    give_hit;
  logic                                                        give_hit_alloc;
  logic                                                        give_hit_held;

  // Completion output stage
  logic            [          Trackers-1:0]                    cmp_request;
  pick_t                                                       cmp_pick;
  logic                                                        cmp_pick_fire;
  logic                                                        cmp_any;
  logic                                                        out_load;
  logic            [        IndexWidth-1:0]                    cmp_last_q;
  logic            [          Trackers-1:0]                    cmp_mask_q;
  logic            [          LowCount-1:0]                    out_low_q;
  logic            [         HighCount-1:0]                    out_high_q;
  logic            [          LowCount-1:0]                    next_low_above_q;
  logic            [          LowCount-1:0]                    next_low_below_q;
  logic                                                        cmp_picked_q;
  logic            [         HighCount-1:0]                    next_high_hot_q;
  logic            [         HighCount-1:0]                    next_high_above_q;
  logic            [         HighCount-1:0]                    next_high_below_q;
  logic            [          Trackers-1:0]                    cmp_request_q;
  logic                                                        out_valid_q;
  logic            [          Trackers-1:0]                    out_gnt;
  logic            [        IndexWidth-1:0]                    out_index;
  cache_cmp_kind_e                                             out_kind_q;
  cache_state_e                                                out_state_q;
  logic                                                        out_err_q;
  logic                                                        out_poison_q;
  logic            [         LineWidth-1:0]                    out_data;
  logic                                                        cmp_fire;

  // CompAck queue
  logic                                                        ack_push;
  logic                                                        ack_in_ready;
  logic                                                        ack_valid;
  logic                                                        ack_pop;
  logic            [        IndexWidth-1:0]                    ack_index;

  // Write-back data
  logic            [          Trackers-1:0]                    wb_match;
  logic            [        IndexWidth-1:0]                    wb_index;
  logic            [           IdWidth-1:0]                    wb_id;
  logic                                                        wb_hit;
  logic                                                        dat_is_wb;
  logic                                                        dat_take;
  logic                                                        dat_drop;
  logic                                                        dat_fire;
  logic            [          Trackers-1:0]                    bogus_request;
  pick_t                                                       bogus_pick;
  logic                                                        bogus_valid_q;
  logic            [        IndexWidth-1:0]                    bogus_index_q;
  logic                                                        bogus_pop;

  // Output muxes
  logic                                                        dat_hold_q;
  logic                                                        dat_sel_bogus_q;
  logic                                                        dat_prefer_bogus_q;
  logic                                                        dat_sel_bogus;
  logic                                                        rsp_hold_q;
  logic                                                        rsp_sel_ack_q;
  logic                                                        rsp_prefer_ack_q;
  logic                                                        rsp_sel_ack;
  logic                                                        srsp_fire;

  // Snoops
  logic                                                        snp_fire;
  logic                                                        snp_out_valid_q;
  cache_snp_t                                                  snp_out_q;
  logic                                                        table_full;
  logic                                                        table_empty;
  logic                                                        table_rsp_hit;
  logic            [     LineAddrWidth-1:0]                    table_rsp_addr;
  logic                                                        table_data_hit;

  // Flush and drain
  flush_state_e                                                flush_q;
  logic                                                        all_free;

  proto_events_t                                               proto_events_d;
  proto_events_t                                               proto_events_q;
  logic                                                        unused_bits;
  logic            [$clog2(AckDepth+1)-1:0]                    unused_ack_count;

  assign unused_bits = ^{snp_msg_i.data, snp_msg_i.be, snp_msg_i.be_en, snp_msg_i.full,
                         snp_msg_i.hdr.id, snp_msg_i.hdr.poison, snp_msg_i.hdr.flag,
                         snp_msg_i.hdr.cls, go_msg_i.data, go_msg_i.be, go_msg_i.be_en,
                         go_msg_i.full, go_msg_i.hdr.addr, go_msg_i.hdr.poison,
                         go_msg_i.hdr.flag, go_msg_i.hdr.cls, data_msg_i.be, data_msg_i.be_en,
                         data_msg_i.full, data_msg_i.hdr.addr, data_msg_i.hdr.id,
                         data_msg_i.hdr.flag, data_msg_i.hdr.cls, data_msg_i.hdr.opcode};

  // Entries free and lines pending
  logic [Trackers-1:0] line_match;
  logic                out_freed;
  logic                second_other;
  logic                second_out;

  always_comb begin
    for (int i = 0; i < Trackers; i++) begin
      entry_free[i] = (state_q[i] == E_FREE);
      line_match[i] = !entry_free[i] && (state_q[i] != E_ACK) && (addr_q[i] == cache_req_i.addr);
      // A read whose completion the cache took only waits to send CompAck, so its line is free
      second_match[i] = line_match[i] && !(out_freed && out_gnt[i]);
    end
    free_pick = round_robin(entry_free, '1);
  end

  // Match the entry at the output apart from the others, so the late take of its completion only
  // picks at the end and does not pass the wide OR
  assign out_freed = cmp_fire && (out_kind_q != CK_PULL);
  assign second_other = |(line_match & ~out_gnt);
  assign second_out = |(line_match & out_gnt);

  assign all_free  = &entry_free;

  // Keep the index of a request shown to the link and not yet taken
  // The lowest free entry as a one-hot grant; each entry sees its own allocation from it
  // without an index compare, and a held request's entry from the registered index
  logic [Trackers-1:0] free_gnt;
  logic                free_any;
  logic [Trackers-1:0] alloc_target;
  logic [Trackers-1:0] alloc_vec;

  assign free_gnt = lowest_one(entry_free);
  assign free_any = |entry_free;
  assign req_index = req_hold_q ? req_index_q : onehot_index(free_gnt);

  always_comb begin
    for (int i = 0; i < Trackers; i++) begin
      alloc_target[i] = req_hold_q ? (req_index_q == IndexWidth'(i)) : free_gnt[i];
      alloc_vec[i] = req_fire && alloc_target[i];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_hold_q  <= 1'b0;
      req_index_q <= '0;
    end else begin
      req_hold_q  <= req_valid_o && !req_ready_i;
      req_index_q <= req_index;
    end
  end

  // Take cache requests; during link down they are completed with an error
  assign req_second = second_other || (second_out && !out_freed);
  assign req_evict = is_evict(cache_req_i.opcode);
  assign cache_req_ready_o = port_en_i && free_any && (link_down_i || req_ready_i);
  assign req_fire = cache_req_valid_i && cache_req_ready_o;
  assign req_valid_o       = port_en_i && !link_down_i && cache_req_valid_i && free_any
                             && !req_second;

  always_comb begin
    req_msg_o = '0;
    req_msg_o.full = 1'b1;
    req_msg_o.be = '1;
    req_msg_o.hdr.cls = MC_CACHE_REQ;
    req_msg_o.hdr.opcode = cache_req_i.opcode;
    req_msg_o.hdr.tag = TagWidth'(req_index);
    req_msg_o.hdr.addr = cache_req_i.addr;
  end

  // Decode GO
  assign go_ready_o = port_en_i;
  assign go_fire    = go_valid_i && port_en_i && !link_down_i;
  assign go_index   = IndexWidth'(go_msg_i.hdr.tag);
  assign go_opcode  = h2d_go_op_e'(go_msg_i.hdr.opcode);

  always_comb begin
    go_ok = tag_in_range(go_msg_i.hdr.tag) && (state_q[go_index] == E_WAIT) && !go_q[go_index];
    if (evict_q[go_index]) begin
      go_ok = go_ok && (go_opcode inside {OP_GO_I, OP_GO_WRITEPULL, OP_GO_ERR});
    end else begin
      go_ok = go_ok && (go_opcode inside {OP_GO_S, OP_GO_E, OP_GO_I, OP_GO_ERR});
    end
  end

  // Decode GO and read data for each entry from its own state, without the indexed reads
  logic [Trackers-1:0] go_target;
  logic [Trackers-1:0] go_here_vec;
  logic [Trackers-1:0] data_here_vec;

  always_comb begin
    for (int i = 0; i < Trackers; i++) begin
      logic go_op_ok;
      go_op_ok = evict_q[i] ? (go_opcode inside {OP_GO_I, OP_GO_WRITEPULL, OP_GO_ERR})
                            : (go_opcode inside {OP_GO_S, OP_GO_E, OP_GO_I, OP_GO_ERR});
      go_target[i] = (go_index == IndexWidth'(i)) && (state_q[i] == E_WAIT) && !go_q[i];
      go_here_vec[i] = go_fire && go_target[i] && tag_in_range(go_msg_i.hdr.tag) && go_op_ok;
      data_here_vec[i] = data_fire && (data_index == IndexWidth'(i))
                         && tag_in_range(data_msg_i.hdr.tag) && (state_q[i] == E_WAIT)
                         && !evict_q[i] && !data_q[i];
    end
  end

  // Decode read data
  assign data_ready_o = port_en_i;
  assign data_fire = data_valid_i && port_en_i && !link_down_i;
  assign data_index = IndexWidth'(data_msg_i.hdr.tag);
  assign data_ok = tag_in_range(
      data_msg_i.hdr.tag
  ) && (state_q[data_index] == E_WAIT) && !evict_q[data_index] && !data_q[data_index];

  // Compare a line given away with pending evictions, an allocation and a held request
  always_comb begin
    for (int i = 0; i < Trackers; i++) begin
      give_hit[i] = give_valid_q && evict_q[i] && (state_q[i] == E_WAIT)
                    && (addr_q[i] == give_addr_q);
    end
  end

  assign give_hit_alloc = give_valid_q && req_evict && (cache_req_i.addr == give_addr_q);
  assign give_hit_held  = give_hit_alloc && cache_req_valid_i && !req_fire;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      give_valid_q <= 1'b0;
      give_addr_q  <= '0;
      held_mark_q  <= 1'b0;
    end else begin
      give_valid_q <= srsp_fire && table_rsp_hit && gives_line_away(cache_srsp_i.opcode);
      give_addr_q  <= table_rsp_addr;
      if (req_fire || !cache_req_valid_i) held_mark_q <= 1'b0;
      else if (give_hit_held) held_mark_q <= 1'b1;
    end
  end

  // Pick the next completion for the cache, round robin. Pick trees give the RAM read address and
  // the narrow fields directly. The index is split in two halves and registered as one-hot and
  // thermometer codes, from which the grant and the masks of the next round are decoded in the
  // next cycle, so the pick drives no wide decode.
  //
  // A picked entry leaves E_CMP in its first cycle in the output stage (cmp_picked_q). The mask of
  // its own pick is not yet in cmp_mask_q, since loading it there would need the pick, which waits
  // for the cache's ready, to enable every bit. In that cycle two more trees take the requests
  // above and below the picked entry, which leaves it out.
  logic [Trackers-1:0] cmp_above;
  logic [Trackers-1:0] cmp_gnt;
  logic [Trackers-1:0] cmp_mask_d;
  logic [Trackers-1:0] cmp_mask_next;
  logic [Trackers-1:0] cmp_below_next;
  logic [IndexWidth-1:0] cmp_index;
  cmp_fields_t [Trackers-1:0] entry_fields;
  cmp_node_t cmp_node_above;
  cmp_node_t cmp_node_all;
  cmp_node_t cmp_node_next_above;
  cmp_node_t cmp_node_next_below;
  cmp_node_t cmp_node;
  cmp_fields_t cmp_fields;
  logic [LowCount-1:0] cmp_low_hot;
  logic [LowCount-1:0] cmp_low_above;
  logic [LowCount-1:0] cmp_low_below;
  logic [HighCount-1:0] cmp_high_hot;
  logic [HighCount-1:0] cmp_high_gnt;
  logic [HighCount-1:0] cmp_high_above;
  logic [HighCount-1:0] cmp_high_below;

  // Form each entry's completion fields from its own flags
  always_comb begin
    for (int i = 0; i < Trackers; i++) begin
      if (!evict_q[i]) begin
        entry_fields[i].kind = CK_READ;
      end else if (pull_q[i] && !wb_done_q[i] && !err_q[i]) begin
        entry_fields[i].kind = CK_PULL;
      end else begin
        entry_fields[i].kind = CK_EVICT;
      end
      entry_fields[i].state = (!evict_q[i] && !err_q[i]) ? grant_q[i] : CS_I;
      entry_fields[i].err = err_q[i];
      entry_fields[i].poison = poison_q[i] || err_q[i];
    end
  end

  // Pick the index and fields
  always_comb begin
    for (int i = 0; i < Trackers; i++) begin
      cmp_request[i] = (state_q[i] == E_CMP);
    end
    cmp_above = cmp_request_q & cmp_mask_q;
    cmp_node_above = lowest_node(cmp_above, entry_fields);
    cmp_node_all = lowest_node(cmp_request_q, entry_fields);
    cmp_node_next_above = lowest_node(cmp_request_q & cmp_mask_next, entry_fields);
    cmp_node_next_below = lowest_node(cmp_request_q & cmp_below_next, entry_fields);
    if (cmp_picked_q) begin
      cmp_node = cmp_node_next_above.valid ? cmp_node_next_above : cmp_node_next_below;
    end else begin
      cmp_node = cmp_node_above.valid ? cmp_node_above : cmp_node_all;
    end
    cmp_index = cmp_node.index;
    cmp_fields = cmp_node.fields;
    cmp_pick = round_robin(cmp_request & ~(cmp_picked_q ? out_gnt : '0), cmp_last_q);
  end

  // Decode the grant and the entries above and below it
  always_comb begin
    for (int low = 0; low < LowCount; low++) begin
      cmp_low_hot[low] = (cmp_index[LowBits-1:0] == LowBits'(low));
      cmp_low_above[low] = (LowBits'(low) > cmp_index[LowBits-1:0]);
      cmp_low_below[low] = !cmp_low_above[low] && !cmp_low_hot[low];
    end
    for (int high = 0; high < HighCount; high++) begin
      cmp_high_hot[high] = ((cmp_index >> LowBits) == IndexWidth'(high));
      cmp_high_gnt[high] = cmp_any && cmp_high_hot[high];
      cmp_high_above[high] = (IndexWidth'(high) > (cmp_index >> LowBits));
      cmp_high_below[high] = !cmp_high_above[high] && !cmp_high_hot[high];
    end
    for (int i = 0; i < Trackers; i++) begin
      cmp_gnt[i] = cmp_high_gnt[i/LowCount] && cmp_low_hot[i%LowCount];
      cmp_mask_d[i] = cmp_high_above[i/LowCount]
                      || (cmp_high_hot[i/LowCount] && cmp_low_above[i%LowCount]);
    end
  end

  // The output stage takes a new completion whenever it frees; the pick only fills it
  assign cmp_any = cmp_node.valid;
  assign out_load = port_en_i && (!out_valid_q || cmp_fire);
  assign cmp_pick_fire = cmp_any && out_load;

  jy_ram_1r1w #(
      .Depth(Trackers),
      .Width(LineWidth)
  ) u_data_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (data_fire && data_ok),
      .waddr_i(data_index),
      .wdata_i(data_msg_i.data),
      .re_i   (cmp_pick_fire),
      .raddr_i(cmp_index),
      .rdata_o(out_data)
  );

  // The fields load with every free slot, also without a pick, when the stage stays empty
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
      out_high_q <= cmp_high_gnt;
      out_kind_q <= cmp_fields.kind;
      out_state_q <= cmp_fields.state;
      out_err_q <= cmp_fields.err;
      out_poison_q <= cmp_fields.poison;
    end
  end

  // Decode the entry in the output stage, and the entries above and below the last pick
  always_comb begin
    for (int i = 0; i < Trackers; i++) begin
      out_gnt[i] = out_high_q[i/LowCount] && out_low_q[i%LowCount];
      cmp_mask_next[i] = next_high_above_q[i/LowCount]
                         || (next_high_hot_q[i/LowCount] && next_low_above_q[i%LowCount]);
      cmp_below_next[i] = next_high_below_q[i/LowCount]
                          || (next_high_hot_q[i/LowCount] && next_low_below_q[i%LowCount]);
    end
  end

  // Register the codes of every cycle's pick, and take its mask into the round's mask a cycle
  // after the pick fired. The group code is kept apart from out_high_q, which has the late load
  // enable of the output stage, so that neither register drives both decodes.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmp_picked_q <= 1'b0;
      cmp_mask_q <= ~Trackers'(1);
      next_low_above_q <= '0;
      next_low_below_q <= '0;
      next_high_hot_q <= '0;
      next_high_above_q <= '0;
      next_high_below_q <= '0;
    end else begin
      cmp_picked_q <= cmp_pick_fire;
      if (cmp_picked_q) cmp_mask_q <= cmp_mask_next;
      next_low_above_q <= cmp_low_above;
      next_low_below_q <= cmp_low_below;
      next_high_hot_q <= cmp_high_hot;
      next_high_above_q <= cmp_high_above;
      next_high_below_q <= cmp_high_below;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmp_last_q <= '0;
    end else if (cmp_pick_fire) begin
      cmp_last_q <= cmp_index;
    end
  end

  // Present completions; a successful read waits for room to queue its CompAck
  assign cache_cmp_valid_o = port_en_i && out_valid_q
                             && (out_kind_q != CK_READ || out_err_q || ack_in_ready);
  assign cmp_fire = cache_cmp_valid_o && cache_cmp_ready_i;

  // Gather the line address by the registered grant. An entry's address holds while it is in the
  // output stage.
  always_comb begin
    cache_cmp_o.kind = out_kind_q;
    cache_cmp_o.state = out_state_q;
    cache_cmp_o.err = out_err_q;
    cache_cmp_o.poison = (out_kind_q == CK_READ) && out_poison_q;
    cache_cmp_o.addr = '0;
    for (int i = 0; i < Trackers; i++) begin
      if (out_gnt[i]) cache_cmp_o.addr = cache_cmp_o.addr | addr_q[i];
    end
    cache_cmp_o.data = out_data;
  end

  // Queue CompAck once the cache holds the line; the entry frees when CompAck leaves
  assign ack_push = cmp_fire && (out_kind_q == CK_READ) && !out_err_q && !link_down_i;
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
      .out_valid_o(ack_valid),
      .out_ready_i(ack_pop),
      .out_data_o (ack_index),
      .count_o    (unused_ack_count)
  );

  // Pick snoop responses or CompAck, keeping a choice shown and not taken
  always_comb begin
    if (rsp_hold_q) begin
      rsp_sel_ack = rsp_sel_ack_q;
    end else if (ack_valid && cache_srsp_valid_i) begin
      rsp_sel_ack = rsp_prefer_ack_q;
    end else begin
      rsp_sel_ack = ack_valid;
    end
  end

  assign rsp_valid_o = port_en_i && !link_down_i && (rsp_sel_ack ? ack_valid : cache_srsp_valid_i);
  assign cache_srsp_ready_o = port_en_i && (link_down_i || (rsp_ready_i && !rsp_sel_ack));
  assign ack_pop = ack_valid && port_en_i && (link_down_i || (rsp_ready_i && rsp_sel_ack));
  assign srsp_fire = cache_srsp_valid_i && cache_srsp_ready_o;

  always_comb begin
    rsp_msg_o = '0;
    rsp_msg_o.full = 1'b1;
    rsp_msg_o.be = '1;
    rsp_msg_o.hdr.cls = MC_CACHE_RSP;
    if (rsp_sel_ack) begin
      rsp_msg_o.hdr.opcode = OP_COMP_ACK;
      rsp_msg_o.hdr.id = id_q[ack_index];
    end else begin
      rsp_msg_o.hdr.opcode = cache_srsp_i.opcode;
      rsp_msg_o.hdr.tag = cache_srsp_i.tag;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_hold_q <= 1'b0;
      rsp_sel_ack_q <= 1'b0;
      rsp_prefer_ack_q <= 1'b0;
    end else begin
      rsp_hold_q <= rsp_valid_o && !rsp_ready_i;
      rsp_sel_ack_q <= rsp_sel_ack;
      if (rsp_valid_o && rsp_ready_i && ack_valid && cache_srsp_valid_i) begin
        rsp_prefer_ack_q <= !rsp_sel_ack;
      end
    end
  end

  // Match write-back data to its eviction by line address; the id is gathered by the match
  // itself, beside the index
  always_comb begin
    wb_index = '0;
    wb_id = '0;
    for (int i = 0; i < Trackers; i++) begin
      wb_match[i] = (state_q[i] == E_PULL) && (addr_q[i] == cache_dat_i.addr);
      if (wb_match[i]) begin
        wb_index = wb_index | IndexWidth'(i);
        wb_id = wb_id | id_q[i];
      end
    end
  end

  assign wb_hit    = |wb_match;
  assign dat_is_wb = (cache_dat_i.kind == DK_WB);
  assign dat_take  = cache_dat_valid_i && (!dat_is_wb || wb_hit);
  assign dat_drop  = cache_dat_valid_i && dat_is_wb && !wb_hit;

  // Bogus write-back for evictions whose line a snoop took, the lowest entry first as a one-hot
  // grant
  logic [Trackers-1:0] bogus_gnt;
  logic                bogus_any;

  always_comb begin
    for (int i = 0; i < Trackers; i++) bogus_request[i] = (state_q[i] == E_BOGUS);
    bogus_pick = round_robin(bogus_request, '1);
  end

  assign bogus_gnt = lowest_one(bogus_request);
  assign bogus_any = |bogus_request;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bogus_valid_q <= 1'b0;
      bogus_index_q <= '0;
    end else if (bogus_pop) begin
      bogus_valid_q <= 1'b0;
    end else if (!bogus_valid_q && bogus_any && !link_down_i) begin
      bogus_valid_q <= 1'b1;
      bogus_index_q <= onehot_index(bogus_gnt);
    end
  end

  // Pick cache data or bogus write-back from state alone, so that the ready to the cache
  // never waits on the cache's own data; while a bogus write-back waits, the two take turns
  always_comb begin
    if (dat_hold_q) begin
      dat_sel_bogus = dat_sel_bogus_q;
    end else if (bogus_valid_q && cache_dat_valid_i) begin
      dat_sel_bogus = dat_prefer_bogus_q;
    end else begin
      dat_sel_bogus = bogus_valid_q;
    end
  end

  assign dat_valid_o = port_en_i && !link_down_i && (dat_sel_bogus ? bogus_valid_q : dat_take);
  // Write-back data without its eviction is taken and dropped when cache data could pass
  assign cache_dat_ready_o = port_en_i && (link_down_i || (dat_ready_i && !dat_sel_bogus));
  assign bogus_pop = bogus_valid_q && port_en_i && (link_down_i || (dat_ready_i && dat_sel_bogus));
  assign dat_fire = cache_dat_valid_i && cache_dat_ready_o && !dat_drop;

  always_comb begin
    dat_msg_o = '0;
    dat_msg_o.full = 1'b1;
    dat_msg_o.be = '1;
    dat_msg_o.hdr.cls = MC_CACHE_DATA;
    if (dat_sel_bogus) begin
      dat_msg_o.hdr.opcode = OP_D2H_WB_DATA;
      dat_msg_o.hdr.tag = TagWidth'(bogus_index_q);
      dat_msg_o.hdr.id = id_q[bogus_index_q];
      dat_msg_o.hdr.flag = 1'b1;
    end else if (dat_is_wb) begin
      dat_msg_o.hdr.opcode = OP_D2H_WB_DATA;
      dat_msg_o.hdr.tag = TagWidth'(wb_index);
      dat_msg_o.hdr.id = wb_id;
      dat_msg_o.hdr.poison = cache_dat_i.poison;
      dat_msg_o.data = cache_dat_i.data;
    end else begin
      dat_msg_o.hdr.opcode = OP_D2H_SNP_DATA;
      dat_msg_o.hdr.tag = cache_dat_i.tag;
      dat_msg_o.hdr.poison = cache_dat_i.poison;
      dat_msg_o.data = cache_dat_i.data;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dat_hold_q <= 1'b0;
      dat_sel_bogus_q <= 1'b0;
      dat_prefer_bogus_q <= 1'b0;
    end else begin
      dat_hold_q <= dat_valid_o && !dat_ready_i;
      dat_sel_bogus_q <= dat_sel_bogus;
      // A new bogus write-back goes first; then the sides alternate after each cycle that
      // leaves no choice shown and not taken
      if (dat_valid_o && dat_ready_i && bogus_valid_q && cache_dat_valid_i) begin
        dat_prefer_bogus_q <= !dat_sel_bogus;
      end
    end
  end

  // Update the entry table
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= '{default: E_FREE};
      cmp_request_q <= '0;
      evict_q <= '0;
      go_q <= '0;
      data_q <= '0;
      err_q <= '0;
      poison_q <= '0;
      mark_q <= '0;
      pull_q <= '0;
      wb_done_q <= '0;
      grant_q <= '{default: CS_I};
    end else begin
      for (int i = 0; i < Trackers; i++) begin
        logic go_here;
        logic data_here;
        logic marked;
        entry_state_e next_state;
        next_state = state_q[i];
        go_here = go_here_vec[i];
        data_here = data_here_vec[i];
        marked = mark_q[i] || give_hit[i];
        if (give_hit[i]) mark_q[i] <= 1'b1;

        unique case (state_q[i])
          // The fields of the next free entry load in every cycle, so that the late take of the
          // request reaches only the state
          E_FREE: begin
            if (alloc_vec[i]) next_state = (link_down_i || req_second) ? E_CMP : E_WAIT;
            if (alloc_target[i]) begin
              evict_q[i] <= req_evict;
              go_q[i] <= 1'b0;
              data_q[i] <= 1'b0;
              err_q[i] <= link_down_i || req_second;
              poison_q[i] <= 1'b0;
              mark_q[i] <= held_mark_q || give_hit_alloc;
              pull_q[i] <= 1'b0;
              wb_done_q[i] <= 1'b0;
              grant_q[i] <= CS_I;
            end
          end

          E_WAIT: begin
            if (link_down_i) begin
              next_state = E_CMP;
              err_q[i]   <= 1'b1;
            end else begin
              if (go_here) go_q[i] <= 1'b1;
              if (data_here) begin
                data_q[i]   <= 1'b1;
                poison_q[i] <= data_msg_i.hdr.poison;
              end

              // Reads end when both GO and data are in; evictions on GO
              if (go_here && go_opcode == OP_GO_ERR) begin
                next_state = E_CMP;
                err_q[i]   <= 1'b1;
              end else if (!evict_q[i]) begin
                if (go_here) begin
                  unique case (go_opcode)
                    OP_GO_S: grant_q[i] <= CS_S;
                    OP_GO_E: grant_q[i] <= CS_E;
                    default: grant_q[i] <= CS_I;
                  endcase
                end
                if ((go_q[i] || go_here) && (data_q[i] || data_here)) next_state = E_CMP;
              end else if (go_here) begin
                if (go_opcode == OP_GO_WRITEPULL) begin
                  pull_q[i]  <= 1'b1;
                  next_state = marked ? E_BOGUS : E_CMP;
                end else begin
                  next_state = E_CMP;
                end
              end
            end
          end

          // An entry in the output stage is still in E_CMP in its first cycle there
          E_CMP, E_OUT: begin
            if (out_gnt[i]) begin
              next_state = E_OUT;
              if (cmp_fire) begin
                if (out_kind_q == CK_PULL) next_state = E_PULL;
                else if (ack_push) next_state = E_ACK;
                else next_state = E_FREE;
              end
            end else if (state_q[i] == E_CMP && link_down_i) begin
              err_q[i] <= 1'b1;
            end
          end

          E_ACK: begin
            if (ack_pop && ack_index == IndexWidth'(i)) next_state = E_FREE;
          end

          E_PULL: begin
            if (cache_dat_valid_i && cache_dat_ready_o && dat_is_wb && wb_match[i]) begin
              next_state = E_CMP;
              wb_done_q[i] <= 1'b1;
              if (link_down_i) err_q[i] <= 1'b1;
            end
          end

          E_BOGUS: begin
            if (link_down_i) begin
              next_state = E_CMP;
              err_q[i]   <= 1'b1;
            end else if (!bogus_valid_q && bogus_gnt[i]) begin
              next_state = E_WB_OUT;
            end
          end

          E_WB_OUT: begin
            if (link_down_i) begin
              next_state = E_CMP;
              err_q[i]   <= 1'b1;
            end else if (bogus_pop && bogus_index_q == IndexWidth'(i)) begin
              next_state = E_CMP;
              wb_done_q[i] <= 1'b1;
            end
          end

        endcase

        state_q[i] <= next_state;
        cmp_request_q[i] <= (next_state == E_CMP);
      end
    end
  end

  // Store request fields. An entry takes the address while it is the next free one and the
  // GO id while it waits for GO, in every cycle, so the late takes do not enable these wide loads.
  always_ff @(posedge clk_i) begin
    for (int i = 0; i < Trackers; i++) begin
      if (entry_free[i] && alloc_target[i]) addr_q[i] <= cache_req_i.addr;
    end
    for (int i = 0; i < Trackers; i++) begin
      if (go_valid_i && go_target[i]) id_q[i] <= go_msg_i.hdr.id;
    end
  end

  // Pass snoops on through one register
  assign snp_ready_o = port_en_i && !link_down_i && !table_full
                       && (!snp_out_valid_q || cache_snp_ready_i);
  assign snp_fire = snp_valid_i && snp_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snp_out_valid_q <= 1'b0;
      snp_out_q <= '0;
    end else if (snp_fire) begin
      snp_out_valid_q <= 1'b1;
      snp_out_q.opcode <= h2d_snp_op_e'(snp_msg_i.hdr.opcode);
      snp_out_q.tag <= snp_msg_i.hdr.tag;
      snp_out_q.addr <= snp_msg_i.hdr.addr;
    end else if (cache_snp_valid_o && cache_snp_ready_i) begin
      snp_out_valid_q <= 1'b0;
    end
  end

  assign cache_snp_valid_o = snp_out_valid_q && port_en_i;
  assign cache_snp_o = snp_out_q;

  jy_snoop_table #(
      .Entries(SnoopEntries)
  ) u_snoop_table (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .alloc_i(snp_fire),
      .alloc_tag_i(snp_msg_i.hdr.tag),
      .alloc_addr_i(snp_msg_i.hdr.addr),
      .full_o(table_full),
      .rsp_i(srsp_fire),
      .rsp_tag_i(cache_srsp_i.tag),
      .rsp_forward_i((cache_srsp_i.opcode == OP_RSP_I_FWD_M)
                   || (cache_srsp_i.opcode == OP_RSP_S_FWD_M)),
      .rsp_hit_o(table_rsp_hit),
      .rsp_addr_o(table_rsp_addr),
      .data_i(dat_fire && !dat_is_wb),
      .data_tag_i(cache_dat_i.tag),
      .data_hit_o(table_data_hit),
      .empty_o(table_empty)
  );

  // Ask the cache to drop every host line once the link is down and the entries are done.
  // Reset leaves the state flushed, because the cache is reset with the block.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_q <= F_DONE;
    end else begin
      unique case (flush_q)
        F_IDLE:  if (link_down_i && all_free && !cache_flush_ack_i) flush_q <= F_REQ;
        F_REQ:   if (cache_flush_ack_i) flush_q <= F_DONE;
        F_DONE:  if (!link_down_i) flush_q <= F_IDLE;
        default: flush_q <= F_IDLE;
      endcase
    end
  end

  assign cache_flush_req_o = (flush_q == F_REQ);
  assign drained_o = (flush_q == F_DONE) && all_free && table_empty && !snp_out_valid_q
                     && !ack_valid && !bogus_valid_q;

  // Log protocol errors
  always_comb begin
    proto_events_d = '0;
    proto_events_d.cache_second_req = req_fire && req_second && !link_down_i;
    proto_events_d.cache_unknown_tag = (go_fire && !go_ok) || (data_fire && !data_ok)
                                       || (dat_drop && cache_dat_ready_o && !link_down_i);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      proto_events_q <= '0;
    end else begin
      proto_events_q <= proto_events_d;
    end
  end

  assign proto_events_o = proto_events_q;

  // Handshakes on the cache side
  `JY_ASSERT_HANDSHAKE_EN(cache_req_in_a, cache_req_valid_i, cache_req_ready_o, cache_req_i, port_en_i)
  `JY_ASSERT_HANDSHAKE_EN(cache_srsp_in_a, cache_srsp_valid_i, cache_srsp_ready_o, cache_srsp_i, port_en_i)
  `JY_ASSERT_HANDSHAKE_EN(cache_dat_in_a, cache_dat_valid_i, cache_dat_ready_o, cache_dat_i, port_en_i)
  `JY_ASSERT(cache_snp_hold_a,
             (cache_snp_valid_o && !cache_snp_ready_i) |=> (cache_snp_valid_o || !port_en_i))
  `JY_ASSERT(cache_snp_stable_a, (cache_snp_valid_o && !cache_snp_ready_i) |=> ($stable
                                 (cache_snp_o) || !port_en_i))
  `JY_ASSERT(cache_cmp_hold_a,
             (cache_cmp_valid_o && !cache_cmp_ready_i) |=> (cache_cmp_valid_o || !port_en_i))
  `JY_ASSERT(cache_cmp_stable_a, (cache_cmp_valid_o && !cache_cmp_ready_i) |=> ($stable
                                 (cache_cmp_o) || !port_en_i))

  // Handshakes on the link side, dropped only when the link goes down
  `JY_ASSERT(req_hold_a,
             (req_valid_o && !req_ready_i) |=> (req_valid_o || link_down_i || !port_en_i))
  `JY_ASSERT(req_stable_a, (req_valid_o && !req_ready_i) |=> ($stable(req_msg_o)
                           || link_down_i || !port_en_i))
  `JY_ASSERT(rsp_hold_a,
             (rsp_valid_o && !rsp_ready_i) |=> (rsp_valid_o || link_down_i || !port_en_i))
  `JY_ASSERT(rsp_stable_a, (rsp_valid_o && !rsp_ready_i) |=> ($stable(rsp_msg_o)
                           || link_down_i || !port_en_i))
  `JY_ASSERT(dat_hold_a,
             (dat_valid_o && !dat_ready_i) |=> (dat_valid_o || link_down_i || !port_en_i))
  `JY_ASSERT(dat_stable_a, (dat_valid_o && !dat_ready_i) |=> ($stable(dat_msg_o)
                           || link_down_i || !port_en_i))

  // Invariants
  `JY_ASSERT(wb_unique_a, $onehot0(wb_match))
  `JY_ASSERT(wb_known_a, (cache_dat_valid_i && dat_is_wb) |-> wb_hit)
  `JY_ASSERT(srsp_known_a, cache_srsp_valid_i |-> table_rsp_hit)
  `JY_ASSERT(snoop_data_known_a, (cache_dat_valid_i && !dat_is_wb) |-> table_data_hit)
  `JY_ASSERT(go_here_match_a, (go_fire && go_ok) == (|go_here_vec))
  `JY_ASSERT(data_here_match_a, (data_fire && data_ok) == (|data_here_vec))
  `JY_ASSERT(out_pick_a, out_load |-> (cmp_any == cmp_pick.valid))
  `JY_ASSERT(free_any_a, free_any == free_pick.valid)
  `JY_ASSERT(bogus_any_a, bogus_any == bogus_pick.valid)
  `JY_ASSERT(bogus_gnt_a, bogus_any |-> ($onehot(bogus_gnt) && (onehot_index(bogus_gnt) == bogus_pick.index)))
  `JY_ASSERT(free_gnt_a, free_any |-> ($onehot(free_gnt) && (onehot_index(free_gnt) == free_pick.index)))
  `JY_ASSERT(alloc_one_a, $onehot0(alloc_vec) && ((alloc_vec != '0) == req_fire))
  `JY_ASSERT(alloc_target_a, free_any |-> ($onehot(alloc_target) && ((alloc_target & ~entry_free) == '0)))
  `JY_ASSERT(alloc_free_a, req_fire |-> (entry_free[req_index] && alloc_vec[req_index]))
  `JY_ASSERT(cmp_mask_a, (cmp_picked_q ? cmp_mask_next : cmp_mask_q)
                        == (~Trackers'(0) << cmp_last_q << 1))
  `JY_ASSERT(cmp_below_a, cmp_picked_q |-> ((cmp_below_next | cmp_mask_next | out_gnt)
                                            == ~Trackers'(0)) && ((cmp_below_next & out_gnt) == '0))
  `JY_ASSERT(cmp_gnt_onehot_a, $onehot0(cmp_gnt) && ((cmp_gnt != '0) == cmp_any))
  `JY_ASSERT(cmp_gnt_round_robin_a, cmp_any |-> (cmp_index == cmp_pick.index))
  `JY_ASSERT(cmp_tree_valid_a, cmp_any == ((cmp_request_q & ~(cmp_picked_q ? out_gnt : '0)) != '0))
  `JY_ASSERT(cmp_tree_gnt_a, cmp_gnt == round_robin_gnt(
             cmp_request_q & ~(cmp_picked_q ? out_gnt : '0),
             cmp_picked_q ? cmp_mask_next : cmp_mask_q))
  `JY_ASSERT(cmp_tree_fields_a, cmp_fields == granted_fields(cmp_gnt, entry_fields))
  `JY_ASSERT(cmp_request_reg_a, cmp_request_q == cmp_request)
  `JY_ASSERT(req_second_a, req_second == (|second_match))
  `JY_ASSERT(cmp_mask_next_a, cmp_any |-> (cmp_mask_d == above_one(cmp_gnt)))
  `JY_ASSERT(out_gnt_onehot_a, $onehot0(out_gnt) && ((out_gnt != '0) == out_valid_q))
  `JY_ASSERT(out_gnt_entry_a,
             out_valid_q |-> (state_q[out_index] == (cmp_picked_q ? E_CMP : E_OUT)))
  `JY_ASSERT(out_gnt_above_a, cmp_picked_q |-> ((out_gnt & cmp_mask_next) == '0))
  `JY_ASSERT(wb_id_a, wb_hit |-> (wb_id == id_q[wb_index]))
  `JY_ASSERT(dat_drop_unsent_a, dat_drop |-> !(dat_valid_o && !dat_sel_bogus))
  `JY_ASSERT(one_line_one_request_a, (req_valid_o && req_evict) |-> !(|second_match))
  `JY_ASSERT(mark_only_evictions_a, (mark_q & ~evict_q & ~entry_free) == '0)
  `JY_ASSERT(flush_ack_handshake_a,
             (cache_flush_ack_i && !cache_flush_req_o && flush_q != F_DONE) |=> !cache_flush_req_o)
  `JY_ASSERT(
      closed_a,
      !port_en_i |-> !(cache_req_ready_o || cache_srsp_ready_o || cache_dat_ready_o || cache_cmp_valid_o || cache_snp_valid_o || snp_ready_o))
  `JY_ASSERT_KNOWN(cmp_valid_known_a, cache_cmp_valid_o)
  `JY_ASSERT_KNOWN(snp_valid_known_a, cache_snp_valid_o)
  `JY_ASSERT_KNOWN(link_valid_known_a, {req_valid_o, rsp_valid_o, dat_valid_o})
  `JY_ASSERT_KNOWN(flush_known_a, cache_flush_req_o)

endmodule
