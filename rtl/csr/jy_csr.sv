// Registers over APB

`include "jy_assert.svh"

module jy_csr
  import jy_pkg::*;
  import jy_reg_pkg::*;
#(
    parameter bit          CacheEn       = 1'b1,
    parameter int unsigned SpareLanes    = 2,
    parameter int unsigned LlrbDepth     = 256,
    parameter int unsigned MemTrackers   = 256,
    parameter int unsigned CacheTrackers = 128
) (
    input  logic                               clk_i,
    input  logic                               por_rst_ni,
    input  logic                               rst_ni,
    input  logic                               sticky_we_i,
    input  logic                               psel_i,
    input  logic                               penable_i,
    input  logic                               pwrite_i,
    input  logic          [  ApbAddrWidth-1:0] paddr_i,
    input  logic          [  ApbDataWidth-1:0] pwdata_i,
    input  logic          [ApbDataWidth/8-1:0] pstrb_i,
    input  logic          [               2:0] pprot_i,
    output logic                               pready_o,
    output logic          [  ApbDataWidth-1:0] prdata_o,
    output logic                               pslverr_o,
    output csr_ctrl_t                          ctrl_o,
    input  ll_status_t                         ll_status_i,
    input  phy_status_t                        phy_status_i,
    input  corr_events_t                       corr_events_i,
    input  uncorr_event_t                      uncorr_event_i,
    input  proto_events_t                      proto_events_i,
    input  fec_event_t                         fec_event_i,
    output ide_ctrl_t                          ide_ctrl_o,
    input  ide_status_t                        ide_status_i,
    output logic                               irq_o
);

  localparam int unsigned PhyLanes = Lanes + SpareLanes;
  localparam int unsigned CounterWidth = 32;
  localparam int unsigned NumCounters = 10;
  localparam int unsigned IrqBits = 6;
  localparam int unsigned CorrBits = $bits(corr_events_t);
  localparam int unsigned ProtoBits = $bits(proto_events_t);
  localparam int unsigned MapLanesPerWord = 6;

  // Counter indices
  localparam int unsigned CntCrc = 0;
  localparam int unsigned CntRetry = 1;
  localparam int unsigned CntTimeout = 2;
  localparam int unsigned CntPhyReinit = 3;
  localparam int unsigned CntRepair = 4;
  localparam int unsigned CntDegrade = 5;
  localparam int unsigned CntTrainRestart = 6;
  localparam int unsigned CntFecCorr = 7;
  localparam int unsigned CntFecUncorr = 8;
  localparam int unsigned CntIdeTags = 9;

  // Interrupt sources
  localparam int unsigned IrqUncorr = 0;
  localparam int unsigned IrqCorr = 1;
  localparam int unsigned IrqProto = 2;
  localparam int unsigned IrqLinkChange = 3;
  localparam int unsigned IrqFec = 4;
  localparam int unsigned IrqIde = 5;

  typedef logic [NumClasses-1:0][CreditWidth-1:0] credits_t;
  typedef logic [ApbDataWidth-1:0] word_t;

  // Reset values of the credit fields, zero for absent cache classes
  function automatic credits_t credit_defaults();
    credits_t value;
    value[CiCacheReq]  = CacheEn ? CrdCacheReqDefault : '0;
    value[CiCacheRsp]  = CacheEn ? CrdCacheRspDefault : '0;
    value[CiCacheData] = CacheEn ? CrdCacheDataDefault : '0;
    value[CiMemReqRsp] = CrdMemReqRspDefault;
    value[CiMemData]   = CrdMemDataDefault;
    return value;
  endfunction

  localparam credits_t CreditDefaults = credit_defaults();

  // Counter offsets in counter order
  function automatic logic [ApbAddrWidth-1:0] counter_offset(int unsigned index);
    return (index == CntTrainRestart) ? RegCntTrainRestart :
        (index == CntFecCorr) ? RegCntFecCorr :
        (index == CntFecUncorr) ? RegCntFecUncorr :
        (index == CntIdeTags) ? RegCntIdeTags : RegCntCrc + ApbAddrWidth'(4 * index);
  endfunction

  // Apply a write under byte strobes
  function automatic word_t write_bytes(word_t old_value, word_t data,
                                        logic [ApbDataWidth/8-1:0] strb);
    word_t result;
    for (int b = 0; b < ApbDataWidth / 8; b++) begin
      result[8*b+:8] = strb[b] ? data[8*b+:8] : old_value[8*b+:8];
    end
    return result;
  endfunction

  // Bits that a write-one-to-clear access clears
  function automatic word_t clear_bits(word_t data, logic [ApbDataWidth/8-1:0] strb);
    word_t result;
    for (int b = 0; b < ApbDataWidth / 8; b++) begin
      result[8*b+:8] = strb[b] ? data[8*b+:8] : 8'h00;
    end
    return result;
  endfunction

  // Count an event under a write
  // Form each byte's increment and all-ones flag ahead of the strobes, so the late strobes only
  // pick bytes and carries and feed no adder.
  function automatic word_t count_bytes(word_t held, word_t data, logic [ApbDataWidth/8-1:0] strb,
                                        logic event_in);
    word_t result;
    logic [ApbDataWidth/8:0] carry;
    logic full;
    carry[0] = event_in;
    full = 1'b1;
    for (int b = 0; b < ApbDataWidth / 8; b++) begin
      logic byte_ones;
      byte_ones = strb[b] ? (&data[8*b+:8]) : (&held[8*b+:8]);
      carry[b+1] = carry[b] && byte_ones;
      full = full && byte_ones;
    end

    // Step the bytes that take a carry, unless the counter saturates
    for (int b = 0; b < ApbDataWidth / 8; b++) begin
      logic step;
      step = carry[b] && !full;
      if (strb[b]) begin
        result[8*b+:8] = step ? data[8*b+:8] + 8'd1 : data[8*b+:8];
      end else begin
        result[8*b+:8] = step ? held[8*b+:8] + 8'd1 : held[8*b+:8];
      end
    end
    return result;
  endfunction

  // APB decode
  logic                                         access;
  logic                                         mapped;
  logic                                         refused;
  logic                                         write_en;
  word_t                                        write_value;
  word_t                                        clear_value;
  word_t                                        read_value;

  // Sticky state
  logic                                         init_stall_q;
  logic                                         crd_stall_q;
  credits_t                                     rx_credits_q;
  logic     [            7:0]                   ack_force_q;
  logic     [            9:0]                   flush_timer_q;
  logic                                         mdh_field_q;
  logic                                         mdh_active_q;
  logic                                         ue_valid_q;
  logic                                         ue_multiple_q;
  logic     [            3:0]                   ue_cause_q;
  logic     [           31:0]                   ue_info_q;

  // Functional state
  logic                                         ll_reset_q;
  logic                                         ll_reset_busy_q;
  logic     [   CorrBits-1:0]                   corr_status_q;
  logic     [  ProtoBits-1:0]                   proto_status_q;
  logic     [    IrqBits-1:0]                   irq_enable_q;
  logic                                         link_change_q;
  logic                                         link_up_q;
  logic     [NumCounters-1:0][CounterWidth-1:0] counters_q;
  logic     [NumCounters-1:0]                   count_events;
  logic     [NumCounters-1:0][CounterWidth-1:0] counter_base;
  logic     [NumCounters-1:0][CounterWidth-1:0] counter_next;
  logic                                         retrain_q;
  logic     [MaxPhyLanes-1:0]                   lane_disable_q;
  logic     [    IrqBits-1:0]                   irq_status;
  logic                                         irq_q;

  // Register views
  logic     [           63:0]                   cap_view;
  logic     [           63:0]                   rx_credits_view;
  logic     [           63:0]                   credit_return_view;
  logic     [           63:0]                   tx_credit_view;
  logic     [           63:0]                   rx_credits_write;
  logic     [MaxPhyLanes-1:0]                   lane_writable;
  logic                                         unused_pprot;
  logic                                         flit256_en_q;

  // FEC log
  logic                                         fec_valid_q;
  logic                                         fec_uncorr_q;
  logic     [ FecCodewords-1:0]                 fec_cw_err_q;
  logic     [            7:0]                   fec_byte_q;

  // Link encryption registers
  logic                                         ide_mapped;
  word_t                                        ide_read_value;
  logic                                         ide_irq;

  assign unused_pprot = ^pprot_i;

  // Decode the access
  always_comb begin
    unique case (paddr_i)
      RegLlCapLo, RegLlCapHi, RegLlCtrlLo, RegLlCtrlHi, RegRxCrdCtrlLo, RegRxCrdCtrlHi,
      RegRxCrdRetLo, RegRxCrdRetHi, RegTxCrdLo, RegTxCrdHi, RegAckTimerLo, RegAckTimerHi,
      RegDefeatureLo, RegDefeatureHi, RegLinkStatus, RegLaneStatus, RegLaneGood, RegLaneMap0,
      RegLaneMap1, RegLaneMap2, RegErrStatus, RegErrInfo, RegCorrStatus, RegProtoStatus,
      RegIrqEnable, RegIrqStatus, RegCntCrc, RegCntRetry, RegCntTimeout, RegCntPhyReinit,
      RegCntRepair, RegCntDegrade, RegBuildConfig, RegTrainCtrl, RegCntTrainRestart,
      RegFlitMode, RegCntFecCorr, RegCntFecUncorr, RegFecLog, RegCntIdeTags:
      mapped = 1'b1;
      default: mapped = ide_mapped;
    endcase
  end

  // Register the decode and the read value in the setup cycle
  // The access cycle then drives prdata_o and pslverr_o from registers, because the port budgets
  // leave too little of the cycle for the address decode and the read multiplexer. These registers
  // have no reset and load in every cycle, also in the last cycle of either reset, where the
  // registers hold the values that the first cycle after it shows, so an access in that first
  // cycle completes. A reset of them would refuse it.
  logic  setup;
  logic  setup_ok_q;
  logic  read_ok_q;
  word_t read_data_q;

  assign setup = psel_i && !penable_i;

  always_ff @(posedge clk_i) begin
    setup_ok_q  <= setup && mapped;
    read_ok_q   <= setup && mapped && !pwrite_i;
    read_data_q <= (setup && !pwrite_i) ? read_value : '0;
  end

  // Refuse every access while the registers are in reset or about to enter it
  assign refused   = !rst_ni || !sticky_we_i || !setup_ok_q;
  assign access    = psel_i && penable_i;
  assign write_en  = access && pwrite_i && !refused;
  assign pready_o  = 1'b1;
  assign pslverr_o = access && refused;
  assign prdata_o  = (access && rst_ni && sticky_we_i && read_ok_q) ? read_data_q : '0;

  // Assemble 64-bit registers
  always_comb begin
    cap_view = '0;
    cap_view[3:0] = LinkVersion;
    cap_view[7:4] = ll_status_i.version_rcvd;
    cap_view[15:8] = 8'(LlrbDepth - 1);
    cap_view[23:16] = ll_status_i.wrap_rcvd;
    cap_view[28:24] = ll_status_i.num_retry_rcvd;
    cap_view[33:29] = ll_status_i.num_phy_reinit_rcvd;
    cap_view[41:34] = ll_status_i.wr_ptr_rcvd;
    cap_view[49:42] = ll_status_i.echo_eseq_rcvd;
    cap_view[57:50] = ll_status_i.num_free_buf_rcvd;
    cap_view[58] = 1'b0;
  end

  assign rx_credits_view    = 64'(rx_credits_q);
  assign credit_return_view = 64'(ll_status_i.rx_credit_return);
  assign tx_credit_view     = 64'(ll_status_i.tx_credit);

  always_comb begin
    lane_writable = '0;
    lane_writable[PhyLanes-1:0] = '1;
  end

  always_comb begin
    irq_status = '0;
    irq_status[IrqUncorr] = ue_valid_q;
    irq_status[IrqCorr] = |corr_status_q;
    irq_status[IrqProto] = |proto_status_q;
    irq_status[IrqLinkChange] = link_change_q;
    irq_status[IrqFec] = fec_valid_q;
    irq_status[IrqIde] = ide_irq;
  end

  // Read multiplexer
  always_comb begin
    read_value = '0;
    unique case (paddr_i)
      RegLlCapLo: read_value = cap_view[31:0];
      RegLlCapHi: read_value = cap_view[63:32];
      RegLlCtrlLo: begin
        read_value[0] = ll_reset_q;
        read_value[1] = init_stall_q;
        read_value[2] = crd_stall_q;
        read_value[4:3] = ll_status_i.init_state;
        read_value[12:5] = ll_status_i.retry_buffer_consumed;
      end
      RegRxCrdCtrlLo: read_value = rx_credits_view[31:0];
      RegRxCrdCtrlHi: read_value = rx_credits_view[63:32];
      RegRxCrdRetLo: read_value = credit_return_view[31:0];
      RegRxCrdRetHi: read_value = credit_return_view[63:32];
      RegTxCrdLo: read_value = tx_credit_view[31:0];
      RegTxCrdHi: read_value = tx_credit_view[63:32];
      RegAckTimerLo: read_value = {14'b0, flush_timer_q, ack_force_q};
      RegDefeatureLo: read_value[0] = mdh_field_q;
      RegLinkStatus: begin
        read_value[0] = ll_status_i.link_up;
        read_value[1] = ll_status_i.ll_active;
        read_value[2] = ll_status_i.drain_busy;
        read_value[3] = ll_status_i.ll_reset_busy;
        read_value[4] = phy_status_i.width_x8;
        read_value[5] = phy_status_i.train_failed;
        read_value[6] = mdh_active_q;
        read_value[11:8] = phy_status_i.train_state;
        read_value[15:12] = phy_status_i.timeout_state;
      end
      RegLaneStatus: read_value = 32'(phy_status_i.lanes_locked);
      RegLaneGood: read_value = 32'(phy_status_i.lanes_good);
      RegLaneMap0: begin
        for (int lane = 0; lane < MapLanesPerWord; lane++) begin
          read_value[LaneIdWidth*lane+:LaneIdWidth] = phy_status_i.lane_map[lane];
        end
      end
      RegLaneMap1: begin
        for (int lane = 0; lane < MapLanesPerWord; lane++) begin
          read_value[LaneIdWidth*lane+:LaneIdWidth] = phy_status_i.lane_map[MapLanesPerWord+lane];
        end
      end
      RegLaneMap2: begin
        for (int lane = 0; lane < Lanes - 2 * MapLanesPerWord; lane++) begin
          read_value[LaneIdWidth*lane+:LaneIdWidth] = phy_status_i.lane_map[2*MapLanesPerWord+lane];
        end
      end
      RegErrStatus: begin
        read_value[0]   = ue_valid_q;
        read_value[1]   = ue_multiple_q;
        read_value[7:4] = ue_cause_q;
      end
      RegErrInfo: read_value = ue_info_q;
      RegCorrStatus: read_value = 32'(corr_status_q);
      RegProtoStatus: read_value = 32'(proto_status_q);
      RegIrqEnable: read_value = 32'(irq_enable_q);
      RegIrqStatus: read_value = 32'(irq_status);
      RegCntCrc: read_value = counters_q[CntCrc];
      RegCntRetry: read_value = counters_q[CntRetry];
      RegCntTimeout: read_value = counters_q[CntTimeout];
      RegCntPhyReinit: read_value = counters_q[CntPhyReinit];
      RegCntRepair: read_value = counters_q[CntRepair];
      RegCntDegrade: read_value = counters_q[CntDegrade];
      RegCntTrainRestart: read_value = counters_q[CntTrainRestart];
      RegBuildConfig: begin
        read_value[0] = CacheEn;
        read_value[7:4] = 4'(SpareLanes);
        read_value[11:8] = 4'($clog2(LlrbDepth));
        read_value[15:12] = 4'($clog2(MemTrackers));
        read_value[19:16] = 4'($clog2(CacheTrackers));
      end
      RegTrainCtrl: read_value[8+:MaxPhyLanes] = lane_disable_q;
      RegFlitMode: begin
        read_value[0]  = flit256_en_q;
        read_value[8]  = phy_status_i.flit256_cap;
        read_value[9]  = phy_status_i.far_flit256_cap;
        read_value[10] = phy_status_i.far_flit256_en;
        read_value[16] = phy_status_i.flit256;
      end
      RegCntFecCorr: read_value = counters_q[CntFecCorr];
      RegCntFecUncorr: read_value = counters_q[CntFecUncorr];
      RegCntIdeTags: read_value = counters_q[CntIdeTags];
      RegFecLog: begin
        read_value[7:0] = fec_byte_q;
        read_value[8+:FecCodewords] = fec_cw_err_q;
        read_value[30] = fec_uncorr_q;
        read_value[31] = fec_valid_q;
      end
      default: read_value = '0;
    endcase
    if (ide_mapped) read_value = ide_read_value;
  end

  assign write_value = write_bytes(read_value, pwdata_i, pstrb_i);
  assign clear_value = clear_bits(pwdata_i, pstrb_i);

  // Merge a write into the credit fields
  always_comb begin
    rx_credits_write = rx_credits_view;
    if (paddr_i == RegRxCrdCtrlLo) rx_credits_write[31:0] = write_value;
    if (paddr_i == RegRxCrdCtrlHi) rx_credits_write[63:32] = write_value;
  end

  // Sticky control fields
  always_ff @(posedge clk_i or negedge por_rst_ni) begin
    if (!por_rst_ni) begin
      init_stall_q  <= 1'b0;
      crd_stall_q   <= 1'b0;
      rx_credits_q  <= CreditDefaults;
      ack_force_q   <= AckForceDefault;
      flush_timer_q <= FlushTimerDefault;
      mdh_field_q   <= 1'b0;
    end else if (write_en) begin
      if (paddr_i == RegLlCtrlLo) begin
        init_stall_q <= write_value[1];
        crd_stall_q  <= write_value[2];
      end
      if (paddr_i == RegRxCrdCtrlLo || paddr_i == RegRxCrdCtrlHi) begin
        for (int c = 0; c < NumClasses; c++) begin
          if (CacheEn || !index_is_cache(c)) begin
            rx_credits_q[c] <= rx_credits_write[CreditWidth*c+:CreditWidth];
          end
        end
      end
      if (paddr_i == RegAckTimerLo) begin
        ack_force_q   <= write_value[7:0];
        flush_timer_q <= write_value[17:8];
      end
      if (paddr_i == RegDefeatureLo) mdh_field_q <= write_value[0];
    end
  end

  // Take MDH Disable into effect while the functional reset is asserted
  always_ff @(posedge clk_i or negedge por_rst_ni) begin
    if (!por_rst_ni) begin
      mdh_active_q <= 1'b0;
    end else if (!rst_ni) begin
      mdh_active_q <= mdh_field_q;
    end
  end

  // First uncorrectable error log
  always_ff @(posedge clk_i or negedge por_rst_ni) begin
    if (!por_rst_ni) begin
      ue_valid_q <= 1'b0;
      ue_multiple_q <= 1'b0;
      ue_cause_q <= '0;
      ue_info_q <= '0;
    end else if (sticky_we_i) begin
      if (write_en && paddr_i == RegErrStatus) begin
        if (clear_value[0]) begin
          ue_valid_q <= 1'b0;
          ue_cause_q <= '0;
          ue_info_q  <= '0;
        end
        if (clear_value[1]) ue_multiple_q <= 1'b0;
      end
      if (uncorr_event_i.valid) begin
        if (ue_valid_q && !(write_en && paddr_i == RegErrStatus && clear_value[0])) begin
          ue_multiple_q <= 1'b1;
        end else begin
          ue_valid_q <= 1'b1;
          ue_cause_q <= uncorr_event_i.cause;
          ue_info_q  <= uncorr_event_i.info;
        end
      end
    end
  end

  // Counted events
  always_comb begin
    count_events = '0;
    count_events[CntCrc] = corr_events_i.crc_error;
    count_events[CntRetry] = corr_events_i.retry_req_sent;
    count_events[CntTimeout] = corr_events_i.retry_timeout;
    count_events[CntPhyReinit] = corr_events_i.phy_reinit;
    count_events[CntRepair] = corr_events_i.repair;
    count_events[CntDegrade] = corr_events_i.degrade;
    count_events[CntTrainRestart] = corr_events_i.train_restart;
    count_events[CntFecCorr] = corr_events_i.fec_corrected;
    count_events[CntFecUncorr] = fec_event_i.valid && fec_event_i.uncorr;
    count_events[CntIdeTags] = ide_status_i.tag_match;
  end

  // Functional registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ll_reset_q <= 1'b0;
      ll_reset_busy_q <= 1'b0;
      corr_status_q <= '0;
      proto_status_q <= '0;
      irq_enable_q <= '0;
      flit256_en_q <= 1'b0;
      link_change_q <= 1'b0;
      link_up_q <= 1'b0;
      counters_q <= '0;
      fec_valid_q <= 1'b0;
      fec_uncorr_q <= 1'b0;
      fec_cw_err_q <= '0;
      fec_byte_q <= '0;
      retrain_q <= 1'b0;
      lane_disable_q <= '0;
      irq_q <= 1'b0;
    end else begin
      ll_reset_busy_q <= ll_status_i.ll_reset_busy;
      link_up_q <= ll_status_i.link_up;
      retrain_q <= 1'b0;
      irq_q <= |(irq_status & irq_enable_q);

      // Clear LL_Reset once the link layer reset has finished
      // Ignore a new request while one runs, so the clear on completion always wins
      if (ll_reset_busy_q && !ll_status_i.ll_reset_busy) begin
        ll_reset_q <= 1'b0;
      end else if (write_en && paddr_i == RegLlCtrlLo && write_value[0] && !ll_reset_q) begin
        ll_reset_q <= 1'b1;
      end

      // Status bits, set wins over clear
      if (write_en && paddr_i == RegCorrStatus) begin
        corr_status_q <= (corr_status_q & ~clear_value[CorrBits-1:0]) | corr_events_i;
      end else begin
        corr_status_q <= corr_status_q | corr_events_i;
      end
      if (write_en && paddr_i == RegProtoStatus) begin
        proto_status_q <= (proto_status_q & ~clear_value[ProtoBits-1:0]) | proto_events_i;
      end else begin
        proto_status_q <= proto_status_q | proto_events_i;
      end
      if (write_en && paddr_i == RegIrqStatus && clear_value[IrqLinkChange]) begin
        link_change_q <= (ll_status_i.link_up != link_up_q);
      end else begin
        link_change_q <= link_change_q || (ll_status_i.link_up != link_up_q);
      end

      if (write_en && paddr_i == RegIrqEnable) irq_enable_q <= write_value[IrqBits-1:0];
      if (write_en && paddr_i == RegFlitMode) flit256_en_q <= write_value[0];

      // Log the first FEC event, an event in the cycle of a clear being the next one
      if (fec_event_i.valid &&
          (!fec_valid_q || (write_en && paddr_i == RegFecLog && clear_value[31]))) begin
        fec_valid_q  <= 1'b1;
        fec_uncorr_q <= fec_event_i.uncorr;
        fec_cw_err_q <= fec_event_i.cw_err;
        fec_byte_q   <= fec_event_i.uncorr ? '0 : fec_event_i.byte_index;
      end else if (write_en && paddr_i == RegFecLog && clear_value[31]) begin
        fec_valid_q  <= 1'b0;
        fec_uncorr_q <= 1'b0;
        fec_cw_err_q <= '0;
        fec_byte_q   <= '0;
      end

      // Training control
      if (write_en && paddr_i == RegTrainCtrl) begin
        retrain_q <= write_value[0];
        lane_disable_q <= write_value[8+:MaxPhyLanes] & lane_writable;
      end

      // Step the saturating counters. An event in a write's cycle counts on the written value.
      for (int i = 0; i < NumCounters; i++) begin
        counters_q[i] <= counter_next[i];
      end
    end
  end

  // Next counter values. A counter write merges into the counter's own value, and the written and
  // the held value are counted side by side, so the address decode only picks.
  logic [NumCounters-1:0] counter_write;
  logic [NumCounters-1:0] counter_select_q;

  // Decode the counter address in the setup cycle, like the read, to keep paddr_i off the counters
  always_ff @(posedge clk_i) begin
    for (int i = 0; i < NumCounters; i++) begin
      counter_select_q[i] <= setup && (paddr_i == counter_offset(i));
    end
  end

  always_comb begin
    for (int i = 0; i < NumCounters; i++) begin
      // The counter addresses are mapped, so the full decode is not needed here
      counter_write[i] = access && pwrite_i && rst_ni && sticky_we_i && counter_select_q[i];
      counter_base[i] = counter_write[i] ? write_bytes(counters_q[i], pwdata_i, pstrb_i)
                                         : counters_q[i];
      counter_next[i] = counter_write[i] ? count_bytes(counters_q[i], pwdata_i, pstrb_i,
                                                       count_events[i])
                                         : count_bytes(counters_q[i], pwdata_i, '0,
                                                       count_events[i]);
    end
  end

  // Drive the unit controls. Advertised credits never exceed the queue depth.
  always_comb begin
    ctrl_o = '0;
    ctrl_o.ll_reset = ll_reset_q;
    ctrl_o.ll_init_stall = init_stall_q;
    ctrl_o.ll_crd_stall = crd_stall_q;
    for (int c = 0; c < NumClasses; c++) begin
      ctrl_o.rx_credits[c] = (rx_credits_q[c] > CreditDefaults[c]) ? CreditDefaults[c]
                                                                    : rx_credits_q[c];
    end
    ctrl_o.ack_force_threshold = ack_force_q;
    ctrl_o.flush_timer = flush_timer_q;
    ctrl_o.mdh_disable = mdh_active_q;
    ctrl_o.retrain_request = retrain_q;
    ctrl_o.lane_disable = lane_disable_q;
    ctrl_o.flit256_en = flit256_en_q;
  end

  assign irq_o = irq_q;

  jy_csr_ide u_ide (
    .clk_i       (clk_i),
    .por_rst_ni  (por_rst_ni),
    .rst_ni      (rst_ni),
    .sticky_we_i (sticky_we_i),
    .paddr_i     (paddr_i),
    .pwdata_i    (pwdata_i),
    .pstrb_i     (pstrb_i),
    .setup_i     (setup),
    .write_en_i  (write_en),
    .mapped_o    (ide_mapped),
    .read_value_o(ide_read_value),
    .ide_ctrl_o  (ide_ctrl_o),
    .ide_status_i(ide_status_i),
    .irq_o       (ide_irq)
  );

  // Protocol checks
  `JY_ASSERT(apb_enable_after_setup_a, (psel_i && !penable_i) |=> (psel_i && penable_i))
  `JY_ASSERT(apb_stable_a, (psel_i && !penable_i) |=> $stable({paddr_i, pwrite_i, pwdata_i}))
  `JY_ASSERT(no_write_in_reset_a, write_en |-> (rst_ni && sticky_we_i))

  // The setup registers match the combinational decode and read of the access cycle, the read
  // whenever the read value held still
  `JY_ASSERT(setup_ok_a, 1'b1 |=> (setup_ok_q == $past(setup && mapped)))
  `JY_ASSERT(read_ok_a, 1'b1 |=> (read_ok_q == $past(setup && mapped && !pwrite_i)))
  `JY_ASSERT(read_data_a, (setup && !pwrite_i) |=> (read_data_q == $past(read_value)))
  `JY_ASSERT(refused_as_before_a, (access && $past(setup)
                                  ) |-> (refused == (!rst_ni || !sticky_we_i || !mapped)))
  `JY_ASSERT(read_as_before_a,
             (access && $past(setup) && $stable(read_value)
             ) |-> (prdata_o == ((rst_ni && sticky_we_i && mapped && !pwrite_i) ? read_value : '0)))
  `JY_ASSERT(access_after_setup_only_a, (access && !$past(setup)) |-> !write_en && !(|prdata_o))
  if (!CacheEn) begin : g_no_cache_checks
    `JY_ASSERT(cache_credits_absent_a, rx_credits_q[CiCacheData:CiCacheReq] == '0)
  end
  // A counter write merges into the value that the read multiplexer shows for its address
  for (genvar i = 0; i < NumCounters; i++) begin : g_counter_checks
    `JY_ASSERT(counter_write_value_a, counter_write[i] |-> (counter_base[i] == write_value))
    `JY_ASSERT(counter_write_en_a, counter_write[i] == (write_en && (paddr_i == counter_offset(i))))
    `JY_ASSERT(counter_step_a, counter_next[i] == ((count_events[i] && !(&counter_base[i])) ?
                                                   counter_base[i] + 1'b1 : counter_base[i]))
  end
  `JY_ASSERT(credits_bounded_a, ctrl_o.rx_credits[CiMemData] <= CrdMemDataDefault)
  `JY_ASSERT_KNOWN(pslverr_known_a, pslverr_o)
  `JY_ASSERT_KNOWN(irq_known_a, irq_o)
  `JY_ASSERT_CLK(sticky_known_a, !$isunknown({init_stall_q, crd_stall_q, ue_valid_q}), clk_i,
                 por_rst_ni)

endmodule
