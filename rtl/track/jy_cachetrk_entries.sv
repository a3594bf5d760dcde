// Cache tracker entry table

`include "jy_assert.svh"

module jy_cachetrk_entries
  import jy_pkg::*;
  import jy_cachetrk_pkg::*;
#(
  parameter  int unsigned Trackers   = 128,
  localparam int unsigned IndexWidth = (Trackers > 1) ? $clog2(Trackers) : 1
) (
  input  logic                                                   clk_i,
  input  logic                                                   rst_ni,
  input  logic                                                   port_en_i,
  input  logic                                                   link_down_i,
  input  logic                                                   go_valid_i,
  output logic                                                   go_ready_o,
  input  logic            [     TagWidth-1:0]                    go_tag_i,
  input  logic            [  OpcodeWidth-1:0]                    go_opcode_i,
  input  logic            [      IdWidth-1:0]                    go_id_i,
  input  logic                                                   data_valid_i,
  output logic                                                   data_ready_o,
  input  logic            [     TagWidth-1:0]                    data_tag_i,
  input  logic                                                   data_poison_i,
  output logic                                                   req_valid_o,
  input  logic                                                   req_ready_i,
  output link_msg_t                                              req_msg_o,
  input  logic                                                   cache_req_valid_i,
  output logic                                                   cache_req_ready_o,
  input  cache_req_t                                             cache_req_i,
  input  logic            [     Trackers-1:0]                    out_gnt_i,
  input  cache_cmp_kind_e                                        out_kind_i,
  input  logic                                                   cmp_fire_i,
  input  logic                                                   ack_push_i,
  input  logic                                                   ack_pop_i,
  input  logic            [   IndexWidth-1:0]                    ack_index_i,
  input  logic            [     Trackers-1:0]                    wb_match_i,
  input  logic                                                   wb_take_i,
  input  logic            [     Trackers-1:0]                    bogus_gnt_i,
  input  logic                                                   bogus_valid_i,
  input  logic                                                   bogus_pop_i,
  input  logic            [   IndexWidth-1:0]                    bogus_index_i,
  input  logic                                                   give_away_i,
  input  logic            [LineAddrWidth-1:0]                    give_addr_i,
  output entry_state_e    [     Trackers-1:0]                    state_o,
  output logic            [     Trackers-1:0]                    cmp_request_o,
  output cmp_fields_t     [     Trackers-1:0]                    fields_o,
  output logic            [     Trackers-1:0][LineAddrWidth-1:0] addr_o,
  output logic            [     Trackers-1:0][      IdWidth-1:0] id_o,
  output logic                                                   data_write_o,
  output logic            [   IndexWidth-1:0]                    data_index_o,
  output logic                                                   all_free_o,
  output logic                                                   second_req_o,
  output logic                                                   unknown_tag_o
);

  localparam int unsigned TagSpace = 1 << TagWidth;

  `include "jy_cachetrk_pick.svh"

  function automatic logic is_evict(d2h_req_op_e opcode);
    return (opcode == OP_CLEAN_EVICT) || (opcode == OP_DIRTY_EVICT);
  endfunction

  function automatic logic tag_in_range(logic [TagWidth-1:0] tag);
    return (Trackers >= TagSpace) || (int'(tag) < Trackers);
  endfunction

  // Entry table
  entry_state_e [     Trackers-1:0]                    state_q;
  logic         [     Trackers-1:0]                    evict_q;
  logic         [     Trackers-1:0]                    go_q;
  logic         [     Trackers-1:0]                    data_q;
  logic         [     Trackers-1:0]                    err_q;
  logic         [     Trackers-1:0]                    poison_q;
  logic         [     Trackers-1:0]                    mark_q;
  logic         [     Trackers-1:0]                    pull_q;
  logic         [     Trackers-1:0]                    wb_done_q;
  logic         [     Trackers-1:0][LineAddrWidth-1:0] addr_q;
  logic         [     Trackers-1:0][      IdWidth-1:0] id_q;
  cache_state_e [     Trackers-1:0]                    grant_q;
  logic         [     Trackers-1:0]                    cmp_request_q;

  // Request allocation
  logic         [     Trackers-1:0]                    entry_free;
  logic         [     Trackers-1:0]                    line_match;
  logic         [     Trackers-1:0]                    second_match;
  logic                                                out_freed;
  logic                                                second_other;
  logic                                                second_out;
  pick_t                                               free_pick;
  logic         [     Trackers-1:0]                    free_gnt;
  logic                                                free_any;
  logic         [     Trackers-1:0]                    alloc_target;
  logic         [     Trackers-1:0]                    alloc_vec;
  logic                                                req_second;
  logic                                                req_fire;
  logic                                                req_evict;
  logic                                                req_hold_q;
  logic         [   IndexWidth-1:0]                    req_index_q;
  logic         [   IndexWidth-1:0]                    req_index;
  logic                                                held_mark_q;

  // GO and read data
  logic                                                go_fire;
  logic                                                go_ok;
  logic         [   IndexWidth-1:0]                    go_index;
  h2d_go_op_e                                          go_opcode;
  logic         [     Trackers-1:0]                    go_target;
  logic         [     Trackers-1:0]                    go_here_vec;
  logic                                                data_fire;
  logic                                                data_ok;
  logic         [   IndexWidth-1:0]                    data_index;
  logic         [     Trackers-1:0]                    data_here_vec;

  // Snoop conflict compare
  logic                                                give_valid_q;
  logic         [LineAddrWidth-1:0]                    give_addr_q;
  logic         [     Trackers-1:0]                    give_hit;
  logic                                                give_hit_alloc;
  logic                                                give_hit_held;

  // Find free entries and pending lines
  always_comb begin
    for (int i = 0; i < Trackers; i++) begin
      entry_free[i]   = (state_q[i] == E_FREE);
      line_match[i]   = !entry_free[i] && (state_q[i] != E_ACK) && (addr_q[i] == cache_req_i.addr);
      // A read past its completion only waits to send CompAck, so its line is free
      second_match[i] = line_match[i] && !(out_freed && out_gnt_i[i]);
    end
    free_pick = round_robin(entry_free, '1);
  end

  // Match the output stage's entry apart, so its late completion take skips the wide OR
  assign out_freed = cmp_fire_i && (out_kind_i != CK_PULL);
  assign second_other = |(line_match & ~out_gnt_i);
  assign second_out = |(line_match & out_gnt_i);

  assign all_free_o = &entry_free;

  // Pick the lowest free entry
  assign free_gnt = lowest_one(entry_free);
  assign free_any = |entry_free;
  assign req_index = req_hold_q ? req_index_q : onehot_index(free_gnt);

  // Target the allocated entry
  always_comb begin
    for (int i = 0; i < Trackers; i++) begin
      alloc_target[i] = req_hold_q ? (req_index_q == IndexWidth'(i)) : free_gnt[i];
      alloc_vec[i] = req_fire && alloc_target[i];
    end
  end

  // Keep the index of a held request
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_hold_q  <= 1'b0;
      req_index_q <= '0;
    end else begin
      req_hold_q  <= req_valid_o && !req_ready_i;
      req_index_q <= req_index;
    end
  end

  // Take cache requests
  assign req_second = second_other || (second_out && !out_freed);
  assign req_evict = is_evict(cache_req_i.opcode);
  assign cache_req_ready_o = port_en_i && free_any && (link_down_i || req_ready_i);
  assign req_fire = cache_req_valid_i && cache_req_ready_o;
  assign req_valid_o = port_en_i && !link_down_i && cache_req_valid_i && free_any && !req_second;

  // Build the request message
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
  assign go_index   = IndexWidth'(go_tag_i);
  assign go_opcode  = h2d_go_op_e'(go_opcode_i);

  always_comb begin
    go_ok = tag_in_range(go_tag_i) && (state_q[go_index] == E_WAIT) && !go_q[go_index];
    if (evict_q[go_index]) begin
      go_ok = go_ok && (go_opcode inside {OP_GO_I, OP_GO_WRITEPULL, OP_GO_ERR});
    end else begin
      go_ok = go_ok && (go_opcode inside {OP_GO_S, OP_GO_E, OP_GO_I, OP_GO_ERR});
    end
  end

  // Decode GO and read data per entry
  always_comb begin
    for (int i = 0; i < Trackers; i++) begin
      logic go_op_ok;
      go_op_ok = evict_q[i] ? (go_opcode inside {OP_GO_I, OP_GO_WRITEPULL, OP_GO_ERR})
                            : (go_opcode inside {OP_GO_S, OP_GO_E, OP_GO_I, OP_GO_ERR});
      go_target[i] = (go_index == IndexWidth'(i)) && (state_q[i] == E_WAIT) && !go_q[i];
      go_here_vec[i] = go_fire && go_target[i] && tag_in_range(go_tag_i) && go_op_ok;
      data_here_vec[i] = data_fire && (data_index == IndexWidth'(i)) && tag_in_range(data_tag_i) &&
        (state_q[i] == E_WAIT) && !evict_q[i] && !data_q[i];
    end
  end

  // Decode read data
  assign data_ready_o = port_en_i;
  assign data_fire = data_valid_i && port_en_i && !link_down_i;
  assign data_index = IndexWidth'(data_tag_i);
  assign data_ok = tag_in_range(
    data_tag_i
  ) && (state_q[data_index] == E_WAIT) && !evict_q[data_index] && !data_q[data_index];

  assign data_write_o = data_fire && data_ok;
  assign data_index_o = data_index;

  // Compare a line given away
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
      give_valid_q <= give_away_i;
      give_addr_q  <= give_addr_i;
      if (req_fire || !cache_req_valid_i) held_mark_q <= 1'b0;
      else if (give_hit_held) held_mark_q <= 1'b1;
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
          // Load the next free entry's fields in every cycle, so the late request take only
          // reaches the state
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
              err_q[i] <= 1'b1;
            end else begin
              if (go_here) go_q[i] <= 1'b1;
              if (data_here) begin
                data_q[i]   <= 1'b1;
                poison_q[i] <= data_poison_i;
              end

              // End reads on GO and data, evictions on GO
              if (go_here && go_opcode == OP_GO_ERR) begin
                next_state = E_CMP;
                err_q[i] <= 1'b1;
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
                  pull_q[i] <= 1'b1;
                  next_state = marked ? E_BOGUS : E_CMP;
                end else begin
                  next_state = E_CMP;
                end
              end
            end
          end

          // Note that an entry stays in E_CMP for its first cycle in the output stage
          E_CMP, E_OUT: begin
            if (out_gnt_i[i]) begin
              next_state = E_OUT;
              if (cmp_fire_i) begin
                if (out_kind_i == CK_PULL) next_state = E_PULL;
                else if (ack_push_i) next_state = E_ACK;
                else next_state = E_FREE;
              end
            end else if (state_q[i] == E_CMP && link_down_i) begin
              err_q[i] <= 1'b1;
            end
          end

          E_ACK: begin
            if (ack_pop_i && ack_index_i == IndexWidth'(i)) next_state = E_FREE;
          end

          E_PULL: begin
            if (wb_take_i && wb_match_i[i]) begin
              next_state = E_CMP;
              wb_done_q[i] <= 1'b1;
              if (link_down_i) err_q[i] <= 1'b1;
            end
          end

          E_BOGUS: begin
            if (link_down_i) begin
              next_state = E_CMP;
              err_q[i] <= 1'b1;
            end else if (!bogus_valid_i && bogus_gnt_i[i]) begin
              next_state = E_WB_OUT;
            end
          end

          E_WB_OUT: begin
            if (link_down_i) begin
              next_state = E_CMP;
              err_q[i] <= 1'b1;
            end else if (bogus_pop_i && bogus_index_i == IndexWidth'(i)) begin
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

  // Store the address and GO id in every cycle, so the late takes skip these wide loads
  always_ff @(posedge clk_i) begin
    for (int i = 0; i < Trackers; i++) begin
      if (entry_free[i] && alloc_target[i]) addr_q[i] <= cache_req_i.addr;
    end
    for (int i = 0; i < Trackers; i++) begin
      if (go_valid_i && go_target[i]) id_q[i] <= go_id_i;
    end
  end

  // Form the completion fields
  always_comb begin
    for (int i = 0; i < Trackers; i++) begin
      if (!evict_q[i]) begin
        fields_o[i].kind = CK_READ;
      end else if (pull_q[i] && !wb_done_q[i] && !err_q[i]) begin
        fields_o[i].kind = CK_PULL;
      end else begin
        fields_o[i].kind = CK_EVICT;
      end
      fields_o[i].state = (!evict_q[i] && !err_q[i]) ? grant_q[i] : CS_I;
      fields_o[i].err = err_q[i];
      fields_o[i].poison = poison_q[i] || err_q[i];
    end
  end

  assign state_o = state_q;
  assign cmp_request_o = cmp_request_q;
  assign addr_o = addr_q;
  assign id_o = id_q;

  // Flag protocol errors
  assign second_req_o = req_fire && req_second && !link_down_i;
  assign unknown_tag_o = (go_fire && !go_ok) || (data_fire && !data_ok);

  // Handshakes
  `JY_ASSERT_HANDSHAKE_EN(cache_req_in_a, cache_req_valid_i, cache_req_ready_o, cache_req_i,
                          port_en_i)
  `JY_ASSERT(req_hold_a,
             (req_valid_o && !req_ready_i) |=> (req_valid_o || link_down_i || !port_en_i))
  `JY_ASSERT(req_stable_a, (req_valid_o && !req_ready_i) |=> ($stable(req_msg_o)
                           || link_down_i || !port_en_i))

  // Invariants
  `JY_ASSERT(go_here_match_a, (go_fire && go_ok) == (|go_here_vec))
  `JY_ASSERT(data_here_match_a, (data_fire && data_ok) == (|data_here_vec))
  `JY_ASSERT(free_any_a, free_any == free_pick.valid)
  `JY_ASSERT(free_gnt_a, free_any |-> ($onehot(free_gnt) && (onehot_index(free_gnt
                         ) == free_pick.index)))
  `JY_ASSERT(alloc_one_a, $onehot0(alloc_vec) && ((alloc_vec != '0) == req_fire))
  `JY_ASSERT(alloc_target_a, free_any |-> ($onehot(alloc_target)
                             && ((alloc_target & ~entry_free) == '0)))
  `JY_ASSERT(alloc_free_a, req_fire |-> (entry_free[req_index] && alloc_vec[req_index]))
  `JY_ASSERT(req_second_a, req_second == (|second_match))
  `JY_ASSERT(one_line_one_request_a, (req_valid_o && req_evict) |-> !(|second_match))
  `JY_ASSERT(mark_only_evictions_a, (mark_q & ~evict_q & ~entry_free) == '0)

endmodule
