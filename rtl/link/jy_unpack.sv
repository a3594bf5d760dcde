// Flit unpacker and receive queues

`include "jy_assert.svh"

module jy_unpack
  import jy_pkg::*;
#(
  parameter role_e Role = ROLE_DEVICE,
  parameter bit    CacheEn = 1'b1
) (
  input  logic                         clk_i,
  input  logic                         rst_ni,
  input  logic                         ll_clear_i,
  input  logic                         flit256_i = 1'b0,
  input  logic                         flit_valid_i,
  input  logic      [PayloadWidth-1:0] flit_payload_i,
  input  slot_fmt_e [SlotsPerBeat-1:0] flit_fmt_i = {SlotsPerBeat{SF_EMPTY}},
  input  logic                         flit_sz_i = 1'b0,
  input  logic                         flit_be_i = 1'b0,
  input  logic                         flit_all_data_i,
  input  logic      [   OwedWidth-1:0] flit_owed_i,
  output logic      [  NumClasses-1:0] rx_valid_o,
  input  logic      [  NumClasses-1:0] rx_ready_i,
  output link_msg_t [  NumClasses-1:0] rx_msg_o,
  output logic      [  NumClasses-1:0] free_o,
  output logic                         overflow_o
);

  localparam int unsigned Pending = 2;
  localparam int unsigned ChunkNumWidth = 3;
  localparam int unsigned HdrCountWidth = $clog2(MaxHdrPerClass + 1);
  localparam int unsigned DataCountWidth = $clog2(Pending + 1);
  localparam int unsigned DataWidth = $bits(link_msg_t);

  // Queue depths at the default credits
  localparam int unsigned QueueDepth[NumClasses] = '{32, 64, 64, 128, 128};

  // Lines waiting for chunks
  logic [Pending-1:0] pend_valid_q;
  msg_t [Pending-1:0] pend_hdr_q;
  logic [Pending-1:0] pend_sz_q;
  logic [Pending-1:0] pend_be_en_q;
  logic [Pending-1:0][ChunkNumWidth-1:0] pend_got_q;
  logic [Pending-1:0][ChunkNumWidth-1:0] pend_left_q;
  logic [Pending-1:0][LineWidth-1:0] pend_line_q;
  logic [Pending-1:0][LineBytes-1:0] pend_be_q;

  logic [Pending-1:0] pend_valid_d;
  msg_t [Pending-1:0] pend_hdr_d;
  logic [Pending-1:0] pend_sz_d;
  logic [Pending-1:0] pend_be_en_d;
  logic [Pending-1:0][ChunkNumWidth-1:0] pend_got_d;
  logic [Pending-1:0][ChunkNumWidth-1:0] pend_left_d;
  logic [Pending-1:0][LineWidth-1:0] pend_line_d;
  logic [Pending-1:0][LineBytes-1:0] pend_be_d;
  logic [NumClasses-1:0][HdrCountWidth-1:0] hdr_count;
  msg_t [NumClasses-1:0][MaxHdrPerClass-1:0] hdr_msg;
  logic [1:0][DataCountWidth-1:0] data_count;
  link_msg_t [1:0][Pending-1:0] data_msg;

  // Open the queues a cycle after the link layer leaves its cleared states.
  // A flit arrives a cycle after the link layer took it in INIT or ACTIVE, so this register
  // covers every flit and keeps the link layer state off the RAM enables.
  logic decode_valid;
  logic open_q;

  assign decode_valid = flit_valid_i && !ll_clear_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
    end else begin
      open_q <= !ll_clear_i;
    end
  end

  // Register the mode.
  // The mode only changes while the link layer is down, so a local copy keeps the training unit's
  // register and its wire off the decode paths.
  logic flit256_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flit256_q <= 1'b0;
    end else begin
      flit256_q <= flit256_i;
    end
  end

  jy_unpack_decode u_decode (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .flit256_i      (flit256_q),
    .flit_valid_i   (decode_valid),
    .flit_payload_i (flit_payload_i),
    .flit_fmt_i     (flit_fmt_i),
    .flit_sz_i      (flit_sz_i),
    .flit_be_i      (flit_be_i),
    .flit_all_data_i(flit_all_data_i),
    .flit_owed_i    (flit_owed_i),
    .pend_valid_i   (pend_valid_q),
    .pend_hdr_i     (pend_hdr_q),
    .pend_sz_i      (pend_sz_q),
    .pend_be_en_i   (pend_be_en_q),
    .pend_got_i     (pend_got_q),
    .pend_left_i    (pend_left_q),
    .pend_line_i    (pend_line_q),
    .pend_be_i      (pend_be_q),
    .pend_valid_o   (pend_valid_d),
    .pend_hdr_o     (pend_hdr_d),
    .pend_sz_o      (pend_sz_d),
    .pend_be_en_o   (pend_be_en_d),
    .pend_got_o     (pend_got_d),
    .pend_left_o    (pend_left_d),
    .pend_line_o    (pend_line_d),
    .pend_be_o      (pend_be_d),
    .hdr_count_o    (hdr_count),
    .hdr_msg_o      (hdr_msg),
    .data_count_o   (data_count),
    .data_msg_o     (data_msg)
  );

  // Register pending line control
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_valid_q <= '0;
      pend_sz_q <= '0;
      pend_be_en_q <= '0;
      pend_got_q <= '0;
      pend_left_q <= '0;
    end else if (ll_clear_i) begin
      pend_valid_q <= '0;
      pend_sz_q <= '0;
      pend_be_en_q <= '0;
      pend_got_q <= '0;
      pend_left_q <= '0;
    end else if (flit_valid_i) begin
      pend_valid_q <= pend_valid_d;
      pend_sz_q <= pend_sz_d;
      pend_be_en_q <= pend_be_en_d;
      pend_got_q <= pend_got_d;
      pend_left_q <= pend_left_d;
    end
  end

  // Register pending line contents.
  // The flit valid comes from link layer registers and the state compare, so it can drive these
  // enables. The decode no longer sees it and would change waiting lines without a flit.
  always_ff @(posedge clk_i) begin
    if (flit_valid_i) begin
      pend_hdr_q  <= pend_hdr_d;
      pend_line_q <= pend_line_d;
      pend_be_q   <= pend_be_d;
    end
  end

  // Queue each class
  logic [NumClasses-1:0] overflow;

  for (genvar c = 0; c < NumClasses; c++) begin : g_queue
    if (!CacheEn && index_is_cache(c)) begin : g_absent
      // Drop cache messages
      assign rx_valid_o[c] = 1'b0;
      assign rx_msg_o[c] = '0;
      assign free_o[c] = 1'b0;
      assign overflow[c] = 1'b0;

      logic unused_class;
      assign unused_class = ^{hdr_count[c], hdr_msg[c]};
    end else if (index_has_data(c)) begin : g_data
      localparam int unsigned D = (c == CiMemData) ? 1 : 0;
      logic [DataWidth-1:0] out_data;
      logic unused_headers;

      // Take data headers from line assembly
      assign unused_headers = ^{hdr_count[c], hdr_msg[c]};

      jy_rxq #(
        .Depth(QueueDepth[c]),
        .Width(DataWidth),
        .Ports(Pending)
      ) u_rxq (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .clear_i    (ll_clear_i),
        .in_hint_i  (open_q),
        .in_count_i (data_count[D]),
        .in_data_i  (data_msg[D]),
        .out_valid_o(rx_valid_o[c]),
        .out_ready_i(rx_ready_i[c]),
        .out_data_o (out_data),
        .free_o     (free_o[c]),
        .overflow_o (overflow[c])
      );

      assign rx_msg_o[c] = link_msg_t'(out_data);
    end else begin : g_header
      logic [MsgWidth-1:0] out_data;

      jy_rxq #(
        .Depth(QueueDepth[c]),
        .Width(MsgWidth),
        .Ports(MaxHdrPerClass)
      ) u_rxq (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .clear_i    (ll_clear_i),
        .in_hint_i  (open_q),
        .in_count_i (hdr_count[c]),
        .in_data_i  (hdr_msg[c]),
        .out_valid_o(rx_valid_o[c]),
        .out_ready_i(rx_ready_i[c]),
        .out_data_o (out_data),
        .free_o     (free_o[c]),
        .overflow_o (overflow[c])
      );

      always_comb begin
        rx_msg_o[c] = '0;
        rx_msg_o[c].hdr = msg_t'(out_data);
      end
    end
  end

  // Report a message without a credit
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      overflow_o <= 1'b0;
    end else begin
      overflow_o <= |overflow;
    end
  end

  // Bound the opcodes this role receives
  function automatic logic [OpcodeWidth-1:0] max_opcode(int unsigned cls);
    if (Role == ROLE_HOST) begin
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
        // Memory opcodes pass on to the memory tracker, which drops unknown ones
        default: return '1;
      endcase
    end
  endfunction

  for (genvar c = 0; c < NumClasses; c++) begin : g_class_checks
    `JY_ASSERT(rx_opcode_a, rx_valid_o[c] |-> (rx_msg_o[c].hdr.opcode <= max_opcode(c)))
    `JY_ASSERT(rx_class_a, rx_valid_o[c] |-> (rx_msg_o[c].hdr.cls == msg_class_e'(c + 1)))
    `JY_ASSERT(free_one_a, free_o[c] |-> rx_valid_o[c] && rx_ready_i[c])
  end

  // Check the open register and waiting lines
  `JY_ASSERT(open_covers_a, decode_valid |-> open_q)
  for (genvar i = 0; i < Pending; i++) begin : g_pend_checks
    `JY_ASSERT(pend_hold_a, !flit_valid_i && pend_valid_q[i] |=> $stable(
               {pend_hdr_q[i], pend_line_q[i], pend_be_q[i]}))
  end
  `JY_ASSERT(mode_stable_a, !$stable(flit256_i) |-> (pend_valid_q == '0))
  `JY_ASSERT(mode_copy_a, flit_valid_i |-> (flit256_q == flit256_i))
  `JY_ASSERT(data_two_a, (data_count[0] <= 2'(Pending)) && (data_count[1] <= 2'(Pending)))
  `JY_ASSERT_KNOWN(rx_valid_known_a, rx_valid_o)
  `JY_ASSERT_KNOWN(overflow_known_a, overflow_o)

endmodule
