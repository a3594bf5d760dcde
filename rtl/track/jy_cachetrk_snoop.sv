// Cache tracker snoop and write-back paths

`include "jy_assert.svh"

module jy_cachetrk_snoop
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
  input  logic                                                snp_valid_i,
  output logic                                                snp_ready_o,
  input  logic         [  OpcodeWidth-1:0]                    snp_opcode_i,
  input  logic         [     TagWidth-1:0]                    snp_tag_i,
  input  logic         [LineAddrWidth-1:0]                    snp_addr_i,
  output logic                                                rsp_valid_o,
  input  logic                                                rsp_ready_i,
  output link_msg_t                                           rsp_msg_o,
  output logic                                                dat_valid_o,
  input  logic                                                dat_ready_i,
  output link_msg_t                                           dat_msg_o,
  output logic                                                cache_snp_valid_o,
  input  logic                                                cache_snp_ready_i,
  output cache_snp_t                                          cache_snp_o,
  input  logic                                                cache_srsp_valid_i,
  output logic                                                cache_srsp_ready_o,
  input  cache_srsp_t                                         cache_srsp_i,
  input  logic                                                cache_dat_valid_i,
  output logic                                                cache_dat_ready_o,
  input  cache_dat_t                                          cache_dat_i,
  input  entry_state_e [     Trackers-1:0]                    state_i,
  input  logic         [     Trackers-1:0][LineAddrWidth-1:0] addr_i,
  input  logic         [     Trackers-1:0][      IdWidth-1:0] id_i,
  input  logic                                                ack_valid_i,
  input  logic         [   IndexWidth-1:0]                    ack_index_i,
  output logic                                                ack_pop_o,
  output logic         [     Trackers-1:0]                    wb_match_o,
  output logic                                                wb_take_o,
  output logic         [     Trackers-1:0]                    bogus_gnt_o,
  output logic                                                bogus_valid_o,
  output logic                                                bogus_pop_o,
  output logic         [   IndexWidth-1:0]                    bogus_index_o,
  output logic                                                give_away_o,
  output logic         [LineAddrWidth-1:0]                    give_addr_o,
  output logic                                                unknown_wb_o,
  output logic                                                idle_o
);

  localparam int unsigned SnoopEntries = 32;

  `include "jy_cachetrk_pick.svh"

  function automatic logic gives_line_away(d2h_rsp_op_e opcode);
    return (opcode == OP_RSP_I) || (opcode == OP_RSP_I_FWD_M);
  endfunction

  // Write-back data
  logic       [     Trackers-1:0] wb_match;
  logic       [   IndexWidth-1:0] wb_index;
  logic       [      IdWidth-1:0] wb_id;
  logic                           wb_hit;
  logic                           dat_is_wb;
  logic                           dat_take;
  logic                           dat_drop;
  logic                           dat_fire;
  logic       [     Trackers-1:0] bogus_request;
  pick_t                          bogus_pick;
  logic       [     Trackers-1:0] bogus_gnt;
  logic                           bogus_any;
  logic                           bogus_valid_q;
  logic       [   IndexWidth-1:0] bogus_index_q;
  logic                           bogus_pop;

  // Output muxes
  logic                           dat_hold_q;
  logic                           dat_sel_bogus_q;
  logic                           dat_prefer_bogus_q;
  logic                           dat_sel_bogus;
  logic                           rsp_hold_q;
  logic                           rsp_sel_ack_q;
  logic                           rsp_prefer_ack_q;
  logic                           rsp_sel_ack;
  logic                           srsp_fire;

  // Snoops
  logic                           snp_fire;
  logic                           snp_out_valid_q;
  cache_snp_t                     snp_out_q;
  logic                           table_full;
  logic                           table_empty;
  logic                           table_rsp_hit;
  logic       [LineAddrWidth-1:0] table_rsp_addr;
  logic                           table_data_hit;

  // Pick snoop responses or CompAck
  always_comb begin
    if (rsp_hold_q) begin
      rsp_sel_ack = rsp_sel_ack_q;
    end else if (ack_valid_i && cache_srsp_valid_i) begin
      rsp_sel_ack = rsp_prefer_ack_q;
    end else begin
      rsp_sel_ack = ack_valid_i;
    end
  end

  assign rsp_valid_o = port_en_i && !link_down_i && (rsp_sel_ack ? ack_valid_i : cache_srsp_valid_i);
  assign cache_srsp_ready_o = port_en_i && (link_down_i || (rsp_ready_i && !rsp_sel_ack));
  assign ack_pop_o = ack_valid_i && port_en_i && (link_down_i || (rsp_ready_i && rsp_sel_ack));
  assign srsp_fire = cache_srsp_valid_i && cache_srsp_ready_o;

  // Build the response message
  always_comb begin
    rsp_msg_o = '0;
    rsp_msg_o.full = 1'b1;
    rsp_msg_o.be = '1;
    rsp_msg_o.hdr.cls = MC_CACHE_RSP;
    if (rsp_sel_ack) begin
      rsp_msg_o.hdr.opcode = OP_COMP_ACK;
      rsp_msg_o.hdr.id = id_i[ack_index_i];
    end else begin
      rsp_msg_o.hdr.opcode = cache_srsp_i.opcode;
      rsp_msg_o.hdr.tag = cache_srsp_i.tag;
    end
  end

  // Alternate when both wait
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_hold_q <= 1'b0;
      rsp_sel_ack_q <= 1'b0;
      rsp_prefer_ack_q <= 1'b0;
    end else begin
      rsp_hold_q <= rsp_valid_o && !rsp_ready_i;
      rsp_sel_ack_q <= rsp_sel_ack;
      if (rsp_valid_o && rsp_ready_i && ack_valid_i && cache_srsp_valid_i) begin
        rsp_prefer_ack_q <= !rsp_sel_ack;
      end
    end
  end

  // Match write-back data by line address
  always_comb begin
    wb_index = '0;
    wb_id = '0;
    for (int i = 0; i < Trackers; i++) begin
      wb_match[i] = (state_i[i] == E_PULL) && (addr_i[i] == cache_dat_i.addr);
      if (wb_match[i]) begin
        wb_index = wb_index | IndexWidth'(i);
        wb_id = wb_id | id_i[i];
      end
    end
  end

  assign wb_hit    = |wb_match;
  assign dat_is_wb = (cache_dat_i.kind == DK_WB);
  assign dat_take  = cache_dat_valid_i && (!dat_is_wb || wb_hit);
  assign dat_drop  = cache_dat_valid_i && dat_is_wb && !wb_hit;

  // Pick bogus write-backs, lowest entry first
  always_comb begin
    for (int i = 0; i < Trackers; i++) bogus_request[i] = (state_i[i] == E_BOGUS);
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

  // Pick cache data or bogus write-back from state alone, so the ready to the cache never
  // waits on the cache's own data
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
  // Take and drop write-back data without an eviction whenever cache data could pass
  assign cache_dat_ready_o = port_en_i && (link_down_i || (dat_ready_i && !dat_sel_bogus));
  assign bogus_pop = bogus_valid_q && port_en_i && (link_down_i || (dat_ready_i && dat_sel_bogus));
  assign dat_fire = cache_dat_valid_i && cache_dat_ready_o && !dat_drop;

  // Build the data message
  always_comb begin
    dat_msg_o = '0;
    dat_msg_o.full = 1'b1;
    dat_msg_o.be = '1;
    dat_msg_o.hdr.cls = MC_CACHE_DATA;
    if (dat_sel_bogus) begin
      dat_msg_o.hdr.opcode = OP_D2H_WB_DATA;
      dat_msg_o.hdr.tag = TagWidth'(bogus_index_q);
      dat_msg_o.hdr.id = id_i[bogus_index_q];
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

  // Put a new bogus write-back first, then alternate
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dat_hold_q <= 1'b0;
      dat_sel_bogus_q <= 1'b0;
      dat_prefer_bogus_q <= 1'b0;
    end else begin
      dat_hold_q <= dat_valid_o && !dat_ready_i;
      dat_sel_bogus_q <= dat_sel_bogus;
      if (dat_valid_o && dat_ready_i && bogus_valid_q && cache_dat_valid_i) begin
        dat_prefer_bogus_q <= !dat_sel_bogus;
      end
    end
  end

  // Pass snoops through one register
  assign snp_ready_o = port_en_i && !link_down_i && !table_full
                       && (!snp_out_valid_q || cache_snp_ready_i);
  assign snp_fire = snp_valid_i && snp_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snp_out_valid_q <= 1'b0;
      snp_out_q <= '0;
    end else if (snp_fire) begin
      snp_out_valid_q <= 1'b1;
      snp_out_q.opcode <= h2d_snp_op_e'(snp_opcode_i);
      snp_out_q.tag <= snp_tag_i;
      snp_out_q.addr <= snp_addr_i;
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
    .alloc_tag_i(snp_tag_i),
    .alloc_addr_i(snp_addr_i),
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

  // Report a line given away
  assign give_away_o = srsp_fire && table_rsp_hit && gives_line_away(cache_srsp_i.opcode);
  assign give_addr_o = table_rsp_addr;

  assign wb_match_o = wb_match;
  assign wb_take_o = cache_dat_valid_i && cache_dat_ready_o && dat_is_wb;
  assign bogus_gnt_o = bogus_gnt;
  assign bogus_valid_o = bogus_valid_q;
  assign bogus_pop_o = bogus_pop;
  assign bogus_index_o = bogus_index_q;
  assign unknown_wb_o = dat_drop && cache_dat_ready_o && !link_down_i;
  assign idle_o = table_empty && !snp_out_valid_q && !bogus_valid_q;

  // Handshakes
  `JY_ASSERT_HANDSHAKE_EN(cache_srsp_in_a, cache_srsp_valid_i, cache_srsp_ready_o, cache_srsp_i,
                          port_en_i)
  `JY_ASSERT_HANDSHAKE_EN(cache_dat_in_a, cache_dat_valid_i, cache_dat_ready_o, cache_dat_i,
                          port_en_i)
  `JY_ASSERT(cache_snp_hold_a,
             (cache_snp_valid_o && !cache_snp_ready_i) |=> (cache_snp_valid_o || !port_en_i))
  `JY_ASSERT(cache_snp_stable_a, (cache_snp_valid_o && !cache_snp_ready_i) |=> ($stable
                                 (cache_snp_o) || !port_en_i))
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
  `JY_ASSERT(bogus_any_a, bogus_any == bogus_pick.valid)
  `JY_ASSERT(bogus_gnt_a, bogus_any |-> ($onehot(bogus_gnt) && (onehot_index(bogus_gnt
                          ) == bogus_pick.index)))
  `JY_ASSERT(wb_id_a, wb_hit |-> (wb_id == id_i[wb_index]))
  `JY_ASSERT(dat_drop_unsent_a, dat_drop |-> !(dat_valid_o && !dat_sel_bogus))
  `JY_ASSERT_KNOWN(snp_valid_known_a, cache_snp_valid_o)

endmodule
