// Jerycho-C2C shared types

package jy_pkg;

  // Lanes
  localparam int unsigned Lanes = 16;
  localparam int unsigned LanesX8 = 8;
  localparam int unsigned LaneWidth = 32;
  localparam int unsigned MaxPhyLanes = 18;
  localparam int unsigned LaneIdWidth = 5;
  localparam int unsigned MaxSkew = 6;
  localparam int unsigned SkewWidth = 3;

  // Flit geometry
  localparam int unsigned SlotWidth = 128;
  localparam int unsigned SlotsPerFlit = 4;
  localparam int unsigned PayloadWidth = SlotWidth * SlotsPerFlit;
  localparam int unsigned CrcWidth = 16;
  localparam int unsigned FlitWidth = PayloadWidth + CrcWidth;
  localparam int unsigned WordWidth = Lanes * LaneWidth;
  localparam int unsigned MsgWidth = 64;
  localparam int unsigned FlitHdrWidth = 64;
  localparam int unsigned MsgsPerSlot = SlotWidth / MsgWidth;
  localparam int unsigned MaxMsgsPerFlit = 1 + (SlotsPerFlit - 1) * MsgsPerSlot;
  localparam int unsigned MaxHdrPerClass = 4;
  localparam int unsigned SlotFmtWidth = 3;

  // 256-byte flits
  localparam int unsigned BeatWidth = PayloadWidth;
  localparam int unsigned BeatsPerFlit256 = 4;
  localparam int unsigned BeatIndexWidth = 2;
  localparam int unsigned Flit256Width = BeatWidth * BeatsPerFlit256;
  localparam int unsigned Flit256Bytes = Flit256Width / 8;
  localparam int unsigned Flit256Slots = 14;
  localparam int unsigned SlotsPerBeat = BeatWidth / SlotWidth;
  localparam int unsigned SlotsLastBeat = Flit256Slots - (BeatsPerFlit256 - 1) * SlotsPerBeat;
  localparam int unsigned MsgsPerBeat = SlotsPerBeat * MsgsPerSlot;
  localparam int unsigned TrailerUnit = 14;
  localparam int unsigned Crc64Width = 64;
  localparam int unsigned Crc64Bytes = 240;
  localparam int unsigned FecCodewords = 4;
  localparam int unsigned FecCheckBytes = 2 * FecCodewords;
  localparam int unsigned FecSymbols = Flit256Bytes / FecCodewords;
  localparam int unsigned Flit256Wrap = 63;

  // Data
  localparam int unsigned LineWidth = 512;
  localparam int unsigned LineBytes = LineWidth / 8;
  localparam int unsigned ChunkWidth = 128;
  localparam int unsigned ChunksPerLine = LineWidth / ChunkWidth;
  localparam int unsigned OwedWidth = 6;
  localparam int unsigned PhysAddrWidth = 45;
  localparam int unsigned LineAddrWidth = PhysAddrWidth - 6;

  // Message fields
  localparam int unsigned TagWidth = 8;
  localparam int unsigned IdWidth = 8;
  localparam int unsigned OpcodeWidth = 4;

  // Sequence numbers and replay
  localparam int unsigned SeqWidth = 8;
  localparam int unsigned SeqCountWidth = SeqWidth + 1;
  localparam int unsigned DefaultWrap = 9;
  // Least wrap value a far end may announce, the least Ack Force Threshold (0x10) plus 6
  localparam int unsigned MinWrap = 22;
  localparam int unsigned InitActivateFlits = 8;
  localparam int unsigned RetryFrames = 4;
  localparam int unsigned RetryTimeout = 512;
  localparam int unsigned RetryLimit = 8;
  localparam int unsigned PhyReinitLimit = 4;
  localparam int unsigned RetryCountWidth = 5;
  localparam int unsigned LlcrdReserve = 2;
  localparam int unsigned AckPerAk = 8;
  localparam int unsigned AckWidth = 8;

  // Credits
  localparam int unsigned NumClasses = 5;
  localparam int unsigned CreditWidth = 10;
  localparam int unsigned HdrCreditWidth = 4;
  localparam int unsigned StarveBound = 8;

  // CRC
  localparam logic [CrcWidth-1:0] CrcPoly = 16'h8BB7;
  localparam logic [CrcWidth-1:0] CrcInit = 16'hFFFF;
  localparam logic [CrcWidth-1:0] RetryCrcMark = 16'h5AC3;
  localparam logic [15:0] CtlMarker = 16'hC35A;
  localparam logic [Crc64Width-1:0] Crc64Poly = 64'h42F0_E1EB_A9EA_3693;
  localparam logic [Crc64Width-1:0] Crc64Init = '1;
  localparam logic [Crc64Width-1:0] RetryCrc64Mark = 64'h5AC3_96E1_0F87_C3A5;
  localparam logic [8:0] GfPoly = 9'h11D;

  // Build roles
  typedef enum logic {
    ROLE_DEVICE = 1'b0,
    ROLE_HOST   = 1'b1
  } role_e;

  // Message classes as carried in a header
  typedef enum logic [2:0] {
    MC_NONE        = 3'd0,
    MC_CACHE_REQ   = 3'd1,
    MC_CACHE_RSP   = 3'd2,
    MC_CACHE_DATA  = 3'd3,
    MC_MEM_REQ_RSP = 3'd4,
    MC_MEM_DATA    = 3'd5
  } msg_class_e;

  // Class indices for per-class arrays
  localparam int unsigned CiCacheReq = 0;
  localparam int unsigned CiCacheRsp = 1;
  localparam int unsigned CiCacheData = 2;
  localparam int unsigned CiMemReqRsp = 3;
  localparam int unsigned CiMemData = 4;

  function automatic int unsigned class_index(msg_class_e cls);
    return int'(cls) - 1;
  endfunction

  function automatic logic class_has_data(msg_class_e cls);
    return (cls == MC_CACHE_DATA) || (cls == MC_MEM_DATA);
  endfunction

  function automatic logic index_has_data(int unsigned idx);
    return (idx == CiCacheData) || (idx == CiMemData);
  endfunction

  function automatic logic index_is_cache(int unsigned idx);
    return idx <= CiCacheData;
  endfunction

  // Host to device opcodes
  typedef enum logic [3:0] {
    OP_SNP_DATA = 4'd0,
    OP_SNP_INV  = 4'd1
  } h2d_snp_op_e;

  typedef enum logic [3:0] {
    OP_GO_S         = 4'd0,
    OP_GO_E         = 4'd1,
    OP_GO_I         = 4'd2,
    OP_GO_WRITEPULL = 4'd3,
    OP_GO_ERR       = 4'd4
  } h2d_go_op_e;

  typedef enum logic [3:0] {OP_H2D_DATA = 4'd0} h2d_data_op_e;

  typedef enum logic [3:0] {
    OP_MEM_RD  = 4'd0,
    OP_MEM_INV = 4'd1
  } h2d_mem_req_op_e;

  typedef enum logic [3:0] {
    OP_MEM_WR     = 4'd0,
    OP_MEM_WR_PTL = 4'd1
  } h2d_mem_data_op_e;

  // Device to host opcodes
  typedef enum logic [3:0] {
    OP_RD_SHARED   = 4'd0,
    OP_RD_OWN      = 4'd1,
    OP_CLEAN_EVICT = 4'd2,
    OP_DIRTY_EVICT = 4'd3
  } d2h_req_op_e;

  typedef enum logic [3:0] {
    OP_RSP_I        = 4'd0,
    OP_RSP_S        = 4'd1,
    OP_RSP_I_FWD_M  = 4'd2,
    OP_RSP_S_FWD_M  = 4'd3,
    OP_COMP_ACK     = 4'd4
  } d2h_rsp_op_e;

  typedef enum logic [3:0] {
    OP_D2H_SNP_DATA = 4'd0,
    OP_D2H_WB_DATA  = 4'd1
  } d2h_data_op_e;

  typedef enum logic [3:0] {
    OP_CMP     = 4'd0,
    OP_CMP_INV = 4'd1
  } d2h_mem_rsp_op_e;

  typedef enum logic [3:0] {OP_RD_DATA = 4'd0} d2h_mem_data_op_e;

  // Message header, one half slot
  typedef struct packed {
    logic [LineAddrWidth-1:0] addr;
    logic                     flag;
    logic                     poison;
    logic [IdWidth-1:0]       id;
    logic [TagWidth-1:0]      tag;
    logic [OpcodeWidth-1:0]   opcode;
    msg_class_e               cls;
  } msg_t;

  // Message with its data at an on-chip port
  typedef struct packed {
    msg_t                  hdr;
    logic                  full;
    logic                  be_en;
    logic [LineBytes-1:0]  be;
    logic [LineWidth-1:0]  data;
  } link_msg_t;

  // Slot formats
  typedef enum logic [SlotFmtWidth-1:0] {
    SF_EMPTY = 3'd0,
    SF_MSG   = 3'd1,
    SF_DATA  = 3'd2,
    SF_BE    = 3'd3
  } slot_fmt_e;

  // Protocol flit header, low half of slot 0
  typedef struct packed {
    logic [27:0]                                   rsvd;
    logic [NumClasses-1:0][HdrCreditWidth-1:0]     crd;
    slot_fmt_e [SlotsPerFlit-1:0]                  fmt;
    logic                                          sz;
    logic                                          be;
    logic                                          ak;
    logic                                          ftype;
  } flit_hdr_t;

  // Protocol flit header of a 256-byte flit, unit 14
  typedef struct packed {
    logic [13:0]                                 rsvd_top;
    logic [NumClasses-1:0][CreditWidth-1:0]      crd;
    logic [5:0]                                  rsvd_fmt;
    slot_fmt_e [Flit256Slots-1:0]                fmt;
    logic [AckWidth-1:0]                         ack;
    logic [3:0]                                  rsvd_hi;
    logic                                        sz;
    logic                                        be;
    logic                                        rsvd_lo;
    logic                                        ftype;
  } flit256_hdr_t;

  // Control flits
  typedef enum logic [3:0] {
    CT_LLCRD = 4'd0,
    CT_RETRY = 4'd1,
    CT_INIT  = 4'd2
  } ctl_type_e;

  typedef enum logic [3:0] {
    RT_IDLE  = 4'd0,
    RT_REQ   = 4'd1,
    RT_ACK   = 4'd2,
    RT_FRAME = 4'd3
  } retry_sub_e;

  localparam logic [3:0] InitSubParam = 4'd1;
  localparam logic [3:0] LlcrdSubAck = 4'd0;
  localparam logic [3:0] LinkVersion = 4'd1;

  typedef struct packed {
    logic [15:0]                               marker;
    logic [37:0]                               rsvd;
    logic [NumClasses-1:0][CreditWidth-1:0]    crd;
    logic [AckWidth-1:0]                       ack;
    logic [3:0]                                rsvd_hi;
    logic [3:0]                                subtype;
    ctl_type_e                                 ctype;
    logic [1:0]                                rsvd_lo;
    logic                                      ak;
    logic                                      ftype;
  } llcrd_slot_t;

  typedef struct packed {
    logic [15:0]         marker;
    logic [83:0]         rsvd;
    logic [SeqWidth-1:0] wrap;
    logic [3:0]          version;
    logic [3:0]          rsvd_hi;
    logic [3:0]          subtype;
    ctl_type_e           ctype;
    logic [1:0]          rsvd_lo;
    logic                ak;
    logic                ftype;
  } init_slot_t;

  typedef struct packed {
    logic [15:0]                marker;
    logic [77:0]                rsvd;
    logic [RetryCountWidth-1:0] num_phy_reinit;
    logic [RetryCountWidth-1:0] num_retry;
    logic [SeqWidth-1:0]        eseq;
    logic [3:0]                 rsvd_hi;
    logic [3:0]                 subtype;
    ctl_type_e                  ctype;
    logic [1:0]                 rsvd_lo;
    logic                       ak;
    logic                       ftype;
  } retry_req_slot_t;

  typedef struct packed {
    logic [15:0]                marker;
    logic [66:0]                rsvd;
    logic [RetryCountWidth-1:0] num_retry;
    logic [SeqWidth-1:0]        num_free_buf;
    logic [SeqWidth-1:0]        echo_eseq;
    logic [SeqWidth-1:0]        wr_ptr;
    logic [3:0]                 rsvd_hi;
    logic [3:0]                 subtype;
    ctl_type_e                  ctype;
    logic [1:0]                 rsvd_lo;
    logic                       ak;
    logic                       ftype;
  } retry_ack_slot_t;

  // Full_Ack from an LLCRD slot
  function automatic logic [AckWidth-1:0] full_ack(llcrd_slot_t slot);
    return {slot.ack[7:4], slot.ak, slot.ack[2:0]};
  endfunction

  // Parallel CRC over the payload, bit 511 first
  function automatic logic [CrcWidth-1:0] crc16(logic [PayloadWidth-1:0] payload);
    logic [CrcWidth-1:0] crc;
    logic                feedback;
    crc = CrcInit;
    for (int i = PayloadWidth - 1; i >= 0; i--) begin
      feedback = crc[CrcWidth-1] ^ payload[i];
      crc = {crc[CrcWidth-2:0], 1'b0};
      if (feedback) crc = crc ^ CrcPoly;
    end
    return crc;
  endfunction

  // Link layer initialization state
  typedef enum logic [1:0] {
    INIT_NOT_RDY    = 2'd0,
    INIT_PARAM_EX   = 2'd1,
    INIT_CRD_STALL  = 2'd2,
    INIT_DONE       = 2'd3
  } init_state_e;

  // Transmit training pattern select
  typedef enum logic [2:0] {
    TP_IDLE   = 3'd0,
    TP_LOCK   = 3'd1,
    TP_DESKEW = 3'd2,
    TP_SOD    = 3'd3,
    TP_DATA   = 3'd4
  } tx_pattern_e;

  // Transmit flit source in the final mux
  typedef enum logic [1:0] {
    SRC_RETRY    = 2'd0,
    SRC_REPLAY   = 2'd1,
    SRC_CONTROL  = 2'd2,
    SRC_PROTOCOL = 2'd3
  } tx_source_e;

  // Correctable events, one pulse each
  typedef struct packed {
    logic fec_corrected;
    logic train_restart;
    logic degrade;
    logic repair;
    logic retrain;
    logic phy_reinit;
    logic retry_timeout;
    logic retry_req_sent;
    logic retry_req_rcvd;
    logic crc_error;
  } corr_events_t;

  // Uncorrectable events, one pulse each
  typedef enum logic [3:0] {
    UE_NONE          = 4'd0,
    UE_EARLY_PROTO   = 4'd1,
    UE_SECOND_INIT   = 4'd2,
    UE_UNKNOWN_CTL   = 4'd3,
    UE_NO_CREDIT     = 4'd4,
    UE_MALFORMED     = 4'd5,
    UE_REQ_RANGE     = 4'd6,
    UE_REINIT_LIMIT  = 4'd7,
    UE_TRAIN_FAIL    = 4'd8,
    UE_FAR_RESET     = 4'd9,
    UE_ACK_RANGE     = 4'd10,
    UE_RETRY_ACK     = 4'd11,
    UE_WRAP_VALUE    = 4'd12,
    UE_MSG_FIELD     = 4'd13,
    UE_IDE           = 4'd14
  } uncorr_cause_e;

  typedef struct packed {
    logic          valid;
    uncorr_cause_e cause;
    logic [31:0]   info;
  } uncorr_event_t;

  // A flit that the FEC corrected or could not correct, for the log
  typedef struct packed {
    logic                    valid;
    logic                    uncorr;
    logic [FecCodewords-1:0] cw_err;
    logic [7:0]              byte_index;
  } fec_event_t;

  // Logged protocol errors that do not take the link down
  typedef struct packed {
    logic cache_second_req;
    logic cache_class_absent;
    logic cache_unknown_tag;
    logic mem_unknown_opcode;
    logic mem_tag_range;
    logic mem_tag_reuse;
  } proto_events_t;

  // Accelerator cache port
  typedef enum logic [1:0] {
    CS_I = 2'd0,
    CS_S = 2'd1,
    CS_E = 2'd2,
    CS_M = 2'd3
  } cache_state_e;

  typedef enum logic [1:0] {
    CK_READ  = 2'd0,
    CK_EVICT = 2'd1,
    CK_PULL  = 2'd2
  } cache_cmp_kind_e;

  typedef enum logic {
    DK_SNOOP = 1'b0,
    DK_WB    = 1'b1
  } cache_dat_kind_e;

  typedef struct packed {
    d2h_req_op_e              opcode;
    logic [LineAddrWidth-1:0] addr;
  } cache_req_t;

  typedef struct packed {
    h2d_snp_op_e              opcode;
    logic [TagWidth-1:0]      tag;
    logic [LineAddrWidth-1:0] addr;
  } cache_snp_t;

  typedef struct packed {
    cache_cmp_kind_e          kind;
    cache_state_e             state;
    logic                     err;
    logic                     poison;
    logic [LineAddrWidth-1:0] addr;
    logic [LineWidth-1:0]     data;
  } cache_cmp_t;

  typedef struct packed {
    d2h_rsp_op_e              opcode;
    logic [TagWidth-1:0]      tag;
  } cache_srsp_t;

  typedef struct packed {
    cache_dat_kind_e          kind;
    logic [TagWidth-1:0]      tag;
    logic [LineAddrWidth-1:0] addr;
    logic                     poison;
    logic [LineWidth-1:0]     data;
  } cache_dat_t;

  // AXI manager
  localparam int unsigned AxiIdWidth = 8;
  localparam int unsigned AxiAddrWidth = PhysAddrWidth;
  localparam int unsigned AxiDataWidth = LineWidth;
  localparam int unsigned AxiStrbWidth = LineBytes;
  localparam logic [1:0] AxiRespOkay = 2'b00;
  localparam logic [1:0] AxiRespSlvErr = 2'b10;
  localparam logic [1:0] AxiRespDecErr = 2'b11;
  localparam logic [2:0] AxiSizeLine = 3'd6;
  localparam logic [1:0] AxiBurstIncr = 2'b01;

endpackage
