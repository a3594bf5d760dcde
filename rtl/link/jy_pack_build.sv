// Packer payload build

`include "jy_assert.svh"

module jy_pack_build
  import jy_pkg::*;
#(
    parameter int unsigned TxDepth = 4,
    localparam int unsigned PtrWidth = $clog2(TxDepth),
    localparam int unsigned ChunkNumWidth = 3
) (
    input  logic                                                             clk_i,
    input  logic                                                             rst_ni,
    input  logic                                                             valid_i,
    input  logic                                                             beat_i,
    input  logic                                                             all_data_i,
    input  logic                                                             be_i,
    input  logic                                                             sz_i,
    input  slot_fmt_e [  SlotsPerFlit-1:0]                                   fmt_i,
    input  logic      [   MsgsPerBeat-1:0]                                   pos_valid_i,
    input  logic      [   MsgsPerBeat-1:0][              2:0]                pos_class_i,
    input  logic      [   MsgsPerBeat-1:0][     PtrWidth-1:0]                pos_entry_i,
    input  logic      [  SlotsPerFlit-1:0]                                   chunk_mem_i,
    input  logic      [  SlotsPerFlit-1:0][     PtrWidth-1:0]                chunk_entry_i,
    input  logic      [  SlotsPerFlit-1:0][ChunkNumWidth-1:0]                chunk_num_i,
    input  msg_t      [    NumClasses-1:0][      TxDepth-1:0]                hdr_i,
    input  logic      [               1:0][      TxDepth-1:0][LineWidth-1:0] line_i,
    input  logic      [               1:0][      TxDepth-1:0][LineBytes-1:0] be_mask_i,
    input  logic      [               1:0][      TxDepth-1:0]                full_i,
    output logic      [  PayloadWidth-1:0]                                   payload_o
);

  // Select messages by position
  msg_t [MsgsPerBeat-1:0] msg;

  always_comb begin
    for (int p = 0; p < MsgsPerBeat; p++) begin
      msg[p] = '0;
      for (int c = 0; c < NumClasses; c++) begin
        if (pos_valid_i[p] && pos_class_i[p] == 3'(c)) msg[p] = hdr_i[c][pos_entry_i[p]];
      end
    end
  end

  // Select chunks by slot. Each entry finds its own chunk from its own size and half, and the
  // entry select comes last, to keep the size lookup out of series with the wide mux.
  logic [SlotsPerFlit-1:0][ChunkWidth-1:0] chunk;

  always_comb begin
    for (int s = 0; s < SlotsPerFlit; s++) begin
      chunk[s] = '0;
      for (int d = 0; d < 2; d++) begin
        for (int e = 0; e < TxDepth; e++) begin
          logic [1:0] position;
          logic [ChunkWidth-1:0] entry_chunk;
          int unsigned cls;
          cls = (d == 1) ? CiMemData : CiCacheData;
          position = full_i[d][e] ? chunk_num_i[s][1:0] : {hdr_i[cls][e].flag, chunk_num_i[s][0]};
          if (fmt_i[s] == SF_BE) begin
            entry_chunk = {{(ChunkWidth - LineBytes) {1'b0}}, be_mask_i[d][e]};
          end else begin
            entry_chunk = line_i[d][e][ChunkWidth*position+:ChunkWidth];
          end
          if (chunk_mem_i[s] == 1'(d) && chunk_entry_i[s] == PtrWidth'(e)) begin
            chunk[s] = chunk[s] | entry_chunk;
          end
        end
      end
    end
  end

  // Encode the flit header and slots
  flit_hdr_t header;

  always_comb begin
    header = '0;
    header.ftype = 1'b0;
    header.be = be_i;
    header.sz = sz_i;
    header.fmt = fmt_i;
  end

  always_comb begin
    payload_o = '0;
    if (valid_i) begin
      if (all_data_i) begin
        for (int s = 0; s < SlotsPerFlit; s++) begin
          payload_o[SlotWidth*s+:SlotWidth] = chunk[s];
        end
      end else begin
        // Beat slot 0 is a generic slot, with its low message in the extra position
        if (!beat_i) begin
          payload_o[SlotWidth-1:0] = {msg[0], header};
        end else begin
          unique case (fmt_i[0])
            SF_MSG: payload_o[SlotWidth-1:0] = {msg[0], msg[MsgsPerBeat-1]};
            SF_DATA, SF_BE: payload_o[SlotWidth-1:0] = chunk[0];
            default: payload_o[SlotWidth-1:0] = '0;
          endcase
        end
        for (int s = 1; s < SlotsPerFlit; s++) begin
          unique case (fmt_i[s])
            SF_MSG: payload_o[SlotWidth*s+:SlotWidth] = {msg[2*s], msg[2*s-1]};
            SF_DATA, SF_BE: payload_o[SlotWidth*s+:SlotWidth] = chunk[s];
            default: payload_o[SlotWidth*s+:SlotWidth] = '0;
          endcase
        end
      end
    end
  end

  `JY_ASSERT(slot0_format_a, valid_i && !all_data_i && !beat_i |->
                             fmt_i[0] inside {SF_EMPTY, SF_MSG})
  `JY_ASSERT(slot0_message_a, valid_i && !all_data_i && !beat_i |->
                              ((fmt_i[0] == SF_MSG) == pos_valid_i[0]))
  `JY_ASSERT(flit_positions_a, valid_i && !beat_i |-> !pos_valid_i[MsgsPerBeat-1])
  `JY_ASSERT(beat_slot0_a, valid_i && beat_i |->
                           ((fmt_i[0] == SF_MSG) == (pos_valid_i[0] || pos_valid_i[MsgsPerBeat-1])))
  `JY_ASSERT_KNOWN(payload_known_a, payload_o)
  for (genvar p = 0; p < MaxMsgsPerFlit; p++) begin : g_position_checks
    `JY_ASSERT(class_range_a, pos_valid_i[p] |-> (32'(pos_class_i[p]) < NumClasses))
  end

endmodule
