// Lane PHY constants and helpers

package jy_phy_pkg;
  import jy_pkg::*;

  // Scrambler
  localparam int unsigned LfsrWidth = 23;
  localparam logic [LfsrWidth-1:0] LfsrPoly = 23'h210125;
  localparam logic [LfsrWidth-1:0] LfsrSeedBase = 23'h1DBFBC;
  localparam logic [LfsrWidth-1:0] LfsrSeedStep = 23'h0A1B3;

  // Training words
  localparam logic [15:0] LockSymbol = 16'hB38F;
  localparam logic [15:0] DeskewSymbol = 16'hC6A5;
  localparam logic [5:0] MarkFill = 6'h2C;
  localparam logic [LaneWidth-1:0] SodWord = 32'h7E3C_4DB2;
  localparam logic [LaneWidth-1:0] IdleWord = 32'h0000_0000;
  localparam logic [LaneIdWidth-1:0] LaneNone = '1;

  // Alignment and deskew
  localparam int unsigned LockConfirm = 4;
  localparam int unsigned LockLoss = 16;
  localparam int unsigned DeskewPeriod = 16;
  localparam int unsigned DeskewDepth = MaxSkew + 1;
  localparam int unsigned DeskewWindow = 2 * DeskewPeriod;
  localparam int unsigned DeskewSeekLimit = 4 * DeskewPeriod;
  localparam int unsigned MarkSeqWidth = 6;

  // Gearbox in 16-bit units
  localparam int unsigned UnitWidth = 16;
  localparam int unsigned FlitUnits = FlitWidth / UnitWidth;
  localparam int unsigned WordUnits = WordWidth / UnitWidth;
  localparam int unsigned WordUnitsX8 = WordUnits / 2;
  localparam int unsigned FillWidth = $clog2(WordUnits + 1);
  localparam int unsigned GearPhaseWidth = $clog2(FlitUnits);

  // Sideband
  localparam int unsigned SbBitCycles = 8;
  localparam int unsigned SbIdleBits = 11;
  localparam int unsigned SbArmBits = 10;
  localparam int unsigned SbCrcWidth = 8;
  localparam logic [SbCrcWidth-1:0] SbCrcPoly = 8'h07;
  localparam logic [SbCrcWidth-1:0] SbCrcInit = 8'hFF;

  // Flit mode bits in the lanes good field of HELLO and LOCK frames (message bits 6 and 7)
  localparam int unsigned SbCapableBit = 0;
  localparam int unsigned SbEnabledBit = 1;

  // Training states, also the sideband message type
  typedef enum logic [3:0] {
    TS_RESET    = 4'd0,
    TS_HELLO    = 4'd1,
    TS_LOCK     = 4'd2,
    TS_REPORT   = 4'd3,
    TS_MAP      = 4'd4,
    TS_DESKEW   = 4'd5,
    TS_DESKEWED = 4'd6,
    TS_ACTIVE   = 4'd7,
    TS_FAILED   = 4'd8
  } train_state_e;

  typedef struct packed {
    logic [MaxPhyLanes-1:0] lanes_good;
    logic                   x8;
    logic                   fresh;
    train_state_e           state;
  } sb_body_t;

  localparam int unsigned SbBodyWidth = $bits(sb_body_t);
  localparam int unsigned SbMsgWidth = SbBodyWidth + SbCrcWidth;

  // Seed of a logical lane
  function automatic logic [LfsrWidth-1:0] lfsr_seed(int unsigned lane);
    return LfsrSeedBase ^ LfsrWidth'(lane * int'(LfsrSeedStep));
  endfunction

  // Keystream of one lane word, bit 0 first
  function automatic logic [LaneWidth-1:0] lfsr_bits(logic [LfsrWidth-1:0] state);
    logic [LaneWidth-1:0] bits;
    logic [LfsrWidth-1:0] lfsr;
    lfsr = state;
    for (int i = 0; i < LaneWidth; i++) begin
      bits[i] = lfsr[LfsrWidth-1];
      lfsr = {lfsr[LfsrWidth-2:0], 1'b0} ^ (lfsr[LfsrWidth-1] ? LfsrPoly : '0);
    end
    return bits;
  endfunction

  // State after one lane word
  function automatic logic [LfsrWidth-1:0] lfsr_next(logic [LfsrWidth-1:0] state);
    logic [LfsrWidth-1:0] lfsr;
    lfsr = state;
    for (int i = 0; i < LaneWidth; i++) begin
      lfsr = {lfsr[LfsrWidth-2:0], 1'b0} ^ (lfsr[LfsrWidth-1] ? LfsrPoly : '0);
    end
    return lfsr;
  endfunction

  // Build and check marked training words
  function automatic logic [LaneWidth-1:0] lock_word(logic [LaneIdWidth-1:0] lane);
    return {LockSymbol, MarkFill, ~lane, lane};
  endfunction

  function automatic logic [LaneWidth-1:0] deskew_word(logic [MarkSeqWidth-1:0] seq,
                                                       logic [LaneIdWidth-1:0] lane);
    return {DeskewSymbol, seq, ~lane, lane};
  endfunction

  function automatic logic is_lock(logic [LaneWidth-1:0] word);
    return (word[31:16] == LockSymbol) && (word[15:10] == MarkFill) && (word[9:5] == ~word[4:0]);
  endfunction

  // Leave the sequence field to the caller
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic is_deskew(logic [LaneWidth-1:0] word);
    return (word[31:16] == DeskewSymbol) && (word[9:5] == ~word[4:0]);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Transmit gearbox schedule
  function automatic logic gear_takes(logic [GearPhaseWidth-1:0] phase, logic x8);
    if (int'(phase) == FlitUnits - 1) return 1'b0;
    return x8 ? !phase[0] : 1'b1;
  endfunction

  // Sideband CRC over the body, bit 0 first
  function automatic logic [SbCrcWidth-1:0] sb_crc(logic [SbBodyWidth-1:0] body);
    logic [SbCrcWidth-1:0] crc;
    logic                  feedback;
    crc = SbCrcInit;
    for (int i = 0; i < SbBodyWidth; i++) begin
      feedback = crc[SbCrcWidth-1] ^ body[i];
      crc = {crc[SbCrcWidth-2:0], 1'b0} ^ (feedback ? SbCrcPoly : '0);
    end
    return crc;
  endfunction

  // Retry.Idle flit, sent when the link layer offers nothing on a take
  function automatic logic [FlitWidth-1:0] retry_idle_flit();
    retry_req_slot_t                    slot;
    logic            [PayloadWidth-1:0] payload;
    slot = '0;
    slot.ftype = 1'b1;
    slot.ctype = CT_RETRY;
    slot.subtype = RT_IDLE;
    slot.marker = CtlMarker;
    payload = '0;
    payload[SlotWidth-1:0] = slot;
    return {crc16(payload) ^ RetryCrcMark, payload};
  endfunction

endpackage
