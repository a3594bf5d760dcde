// Accelerator cache tracker

`include "jy_assert.svh"

module jy_cachetrk
  import jy_pkg::*;
  import jy_cachetrk_pkg::*;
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

  // Entry table
  entry_state_e    [     Trackers-1:0]                    state;
  logic            [     Trackers-1:0]                    cmp_request;
  cmp_fields_t     [     Trackers-1:0]                    fields;
  logic            [     Trackers-1:0][LineAddrWidth-1:0] addr;
  logic            [     Trackers-1:0][      IdWidth-1:0] id;
  logic                                                   data_write;
  logic            [   IndexWidth-1:0]                    data_index;
  logic                                                   all_free;
  logic                                                   second_req;
  logic                                                   unknown_tag;

  // Output stage and CompAck queue
  logic            [     Trackers-1:0]                    out_gnt;
  cache_cmp_kind_e                                        out_kind;
  logic                                                   cmp_fire;
  logic                                                   ack_push;
  logic                                                   ack_pop;
  logic                                                   ack_valid;
  logic            [   IndexWidth-1:0]                    ack_index;

  // Snoop and write-back paths
  logic            [     Trackers-1:0]                    wb_match;
  logic                                                   wb_take;
  logic            [     Trackers-1:0]                    bogus_gnt;
  logic                                                   bogus_valid;
  logic                                                   bogus_pop;
  logic            [   IndexWidth-1:0]                    bogus_index;
  logic                                                   give_away;
  logic            [LineAddrWidth-1:0]                    give_addr;
  logic                                                   unknown_wb;
  logic                                                   snoop_idle;

  // Flush and drain
  flush_state_e                                           flush_q;
  proto_events_t                                          proto_events_d;
  proto_events_t                                          proto_events_q;
  logic                                                   unused_bits;

  assign unused_bits = ^{snp_msg_i.data, snp_msg_i.be, snp_msg_i.be_en, snp_msg_i.full,
                         snp_msg_i.hdr.id, snp_msg_i.hdr.poison, snp_msg_i.hdr.flag,
                         snp_msg_i.hdr.cls, go_msg_i.data, go_msg_i.be, go_msg_i.be_en,
                         go_msg_i.full, go_msg_i.hdr.addr, go_msg_i.hdr.poison,
                         go_msg_i.hdr.flag, go_msg_i.hdr.cls, data_msg_i.be, data_msg_i.be_en,
                         data_msg_i.full, data_msg_i.hdr.addr, data_msg_i.hdr.id,
                         data_msg_i.hdr.flag, data_msg_i.hdr.cls, data_msg_i.hdr.opcode};

  jy_cachetrk_entries #(
    .Trackers(Trackers)
  ) u_entries (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .port_en_i        (port_en_i),
    .link_down_i      (link_down_i),
    .go_valid_i       (go_valid_i),
    .go_ready_o       (go_ready_o),
    .go_tag_i         (go_msg_i.hdr.tag),
    .go_opcode_i      (go_msg_i.hdr.opcode),
    .go_id_i          (go_msg_i.hdr.id),
    .data_valid_i     (data_valid_i),
    .data_ready_o     (data_ready_o),
    .data_tag_i       (data_msg_i.hdr.tag),
    .data_poison_i    (data_msg_i.hdr.poison),
    .req_valid_o      (req_valid_o),
    .req_ready_i      (req_ready_i),
    .req_msg_o        (req_msg_o),
    .cache_req_valid_i(cache_req_valid_i),
    .cache_req_ready_o(cache_req_ready_o),
    .cache_req_i      (cache_req_i),
    .out_gnt_i        (out_gnt),
    .out_kind_i       (out_kind),
    .cmp_fire_i       (cmp_fire),
    .ack_push_i       (ack_push),
    .ack_pop_i        (ack_pop),
    .ack_index_i      (ack_index),
    .wb_match_i       (wb_match),
    .wb_take_i        (wb_take),
    .bogus_gnt_i      (bogus_gnt),
    .bogus_valid_i    (bogus_valid),
    .bogus_pop_i      (bogus_pop),
    .bogus_index_i    (bogus_index),
    .give_away_i      (give_away),
    .give_addr_i      (give_addr),
    .state_o          (state),
    .cmp_request_o    (cmp_request),
    .fields_o         (fields),
    .addr_o           (addr),
    .id_o             (id),
    .data_write_o     (data_write),
    .data_index_o     (data_index),
    .all_free_o       (all_free),
    .second_req_o     (second_req),
    .unknown_tag_o    (unknown_tag)
  );

  jy_cachetrk_cmp #(
    .Trackers(Trackers)
  ) u_cmp (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .port_en_i        (port_en_i),
    .link_down_i      (link_down_i),
    .state_i          (state),
    .cmp_request_i    (cmp_request),
    .fields_i         (fields),
    .addr_i           (addr),
    .data_write_i     (data_write),
    .data_index_i     (data_index),
    .data_line_i      (data_msg_i.data),
    .cache_cmp_valid_o(cache_cmp_valid_o),
    .cache_cmp_ready_i(cache_cmp_ready_i),
    .cache_cmp_o      (cache_cmp_o),
    .out_gnt_o        (out_gnt),
    .out_kind_o       (out_kind),
    .cmp_fire_o       (cmp_fire),
    .ack_push_o       (ack_push),
    .ack_pop_i        (ack_pop),
    .ack_valid_o      (ack_valid),
    .ack_index_o      (ack_index)
  );

  jy_cachetrk_snoop #(
    .Trackers(Trackers)
  ) u_snoop (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .port_en_i         (port_en_i),
    .link_down_i       (link_down_i),
    .snp_valid_i       (snp_valid_i),
    .snp_ready_o       (snp_ready_o),
    .snp_opcode_i      (snp_msg_i.hdr.opcode),
    .snp_tag_i         (snp_msg_i.hdr.tag),
    .snp_addr_i        (snp_msg_i.hdr.addr),
    .rsp_valid_o       (rsp_valid_o),
    .rsp_ready_i       (rsp_ready_i),
    .rsp_msg_o         (rsp_msg_o),
    .dat_valid_o       (dat_valid_o),
    .dat_ready_i       (dat_ready_i),
    .dat_msg_o         (dat_msg_o),
    .cache_snp_valid_o (cache_snp_valid_o),
    .cache_snp_ready_i (cache_snp_ready_i),
    .cache_snp_o       (cache_snp_o),
    .cache_srsp_valid_i(cache_srsp_valid_i),
    .cache_srsp_ready_o(cache_srsp_ready_o),
    .cache_srsp_i      (cache_srsp_i),
    .cache_dat_valid_i (cache_dat_valid_i),
    .cache_dat_ready_o (cache_dat_ready_o),
    .cache_dat_i       (cache_dat_i),
    .state_i           (state),
    .addr_i            (addr),
    .id_i              (id),
    .ack_valid_i       (ack_valid),
    .ack_index_i       (ack_index),
    .ack_pop_o         (ack_pop),
    .wb_match_o        (wb_match),
    .wb_take_o         (wb_take),
    .bogus_gnt_o       (bogus_gnt),
    .bogus_valid_o     (bogus_valid),
    .bogus_pop_o       (bogus_pop),
    .bogus_index_o     (bogus_index),
    .give_away_o       (give_away),
    .give_addr_o       (give_addr),
    .unknown_wb_o      (unknown_wb),
    .idle_o            (snoop_idle)
  );

  // Run the flush handshake. Reset leaves it done, because the cache is reset with the block.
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
  assign drained_o = (flush_q == F_DONE) && all_free && snoop_idle && !ack_valid;

  // Log protocol errors
  always_comb begin
    proto_events_d = '0;
    proto_events_d.cache_second_req = second_req;
    proto_events_d.cache_unknown_tag = unknown_tag || unknown_wb;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      proto_events_q <= '0;
    end else begin
      proto_events_q <= proto_events_d;
    end
  end

  assign proto_events_o = proto_events_q;

  // Port checks
  `JY_ASSERT(flush_ack_handshake_a,
             (cache_flush_ack_i && !cache_flush_req_o && flush_q != F_DONE) |=> !cache_flush_req_o)
  `JY_ASSERT(
    closed_a,
    !port_en_i |-> !(cache_req_ready_o || cache_srsp_ready_o || cache_dat_ready_o || cache_cmp_valid_o || cache_snp_valid_o || snp_ready_o))
  `JY_ASSERT_KNOWN(link_valid_known_a, {req_valid_o, rsp_valid_o, dat_valid_o})
  `JY_ASSERT_KNOWN(flush_known_a, cache_flush_req_o)

endmodule
