// Register block unit testbench

`timescale 1ns / 1ps

module tb_csr
  import jy_pkg::*;
  import jy_reg_pkg::*;
#(
  parameter bit CacheEn = 1'b1
);

  localparam int unsigned MaxCycles = 20000;

  logic clk;
  logic raw_por_n;
  logic raw_rst_n;
  logic por_rst_n;
  logic rst_n;
  logic sticky_we;
  logic port_en;
  longint cycle;
  int errors;

  logic                      psel;
  logic                      penable;
  logic                      pwrite;
  logic [ApbAddrWidth-1:0]   paddr;
  logic [ApbDataWidth-1:0]   pwdata;
  logic [ApbDataWidth/8-1:0] pstrb;
  logic                      pready;
  logic [ApbDataWidth-1:0]   prdata;
  logic                      pslverr;
  csr_ctrl_t                 ctrl;
  ll_status_t                ll_status;
  phy_status_t               phy_status;
  corr_events_t              corr_events;
  uncorr_event_t             uncorr_event;
  proto_events_t             proto_events;
  fec_event_t                fec_event;
  ide_ctrl_t                 ide_ctrl;
  ide_status_t               ide_status;
  logic                      irq;

  logic [31:0] read_data;
  logic        read_err;

  jy_rst_ctrl u_rst_ctrl (
    .clk_i      (clk),
    .por_rst_ni (raw_por_n),
    .rst_ni     (raw_rst_n),
    .por_rst_no (por_rst_n),
    .func_rst_no(rst_n),
    .sticky_we_o(sticky_we),
    .port_en_o  (port_en)
  );

  jy_csr #(
    .CacheEn(CacheEn)
  ) dut (
    .clk_i         (clk),
    .por_rst_ni    (por_rst_n),
    .rst_ni        (rst_n),
    .sticky_we_i   (sticky_we),
    .psel_i        (psel),
    .penable_i     (penable),
    .pwrite_i      (pwrite),
    .paddr_i       (paddr),
    .pwdata_i      (pwdata),
    .pstrb_i       (pstrb),
    .pprot_i       (3'b000),
    .pready_o      (pready),
    .prdata_o      (prdata),
    .pslverr_o     (pslverr),
    .ctrl_o        (ctrl),
    .ll_status_i   (ll_status),
    .phy_status_i  (phy_status),
    .corr_events_i (corr_events),
    .uncorr_event_i(uncorr_event),
    .proto_events_i(proto_events),
    .fec_event_i   (fec_event),
    .ide_ctrl_o    (ide_ctrl),
    .ide_status_i  (ide_status),
    .irq_o         (irq)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > MaxCycles) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  function automatic void fail(string text);
    errors++;
    $error("%s", text);
  endfunction

  // APB transfers, driven on the falling edge
  task automatic apb(bit write, logic [11:0] addr, logic [31:0] data, logic [3:0] strb);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = data;
    pstrb = write ? strb : 4'b0000;
    @(negedge clk);
    penable = 1'b1;
    #0.5;
    if (!pready) fail("PREADY low");
    read_data = prdata;
    read_err = pslverr;
    @(posedge clk);
    #0.1;
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic write_reg(logic [11:0] addr, logic [31:0] data);
    apb(1'b1, addr, data, 4'hF);
    if (read_err) fail($sformatf("write %h: PSLVERR", addr));
  endtask

  task automatic read_reg(logic [11:0] addr);
    apb(1'b0, addr, '0, 4'h0);
    if (read_err) fail($sformatf("read %h: PSLVERR", addr));
  endtask

  task automatic expect_reg(logic [11:0] addr, logic [31:0] value, string what);
    read_reg(addr);
    if (read_data !== value) begin
      fail($sformatf("%s: %h reads %h, expected %h", what, addr, read_data, value));
    end
  endtask

  task automatic pulse_por();
    @(negedge clk);
    raw_por_n = 1'b0;
    raw_rst_n = 1'b0;
    repeat (3) @(negedge clk);
    raw_por_n = 1'b1;
    raw_rst_n = 1'b1;
    @(posedge rst_n);
  endtask

  task automatic pulse_rst();
    @(negedge clk);
    raw_rst_n = 1'b0;
    repeat (4) @(negedge clk);
    raw_rst_n = 1'b1;
    @(posedge rst_n);
  endtask

  // Expected reset values
  localparam logic [31:0] CapLoReset = 32'h0000_FF01;
  localparam logic [31:0] RxCrdLoReset = CacheEn ? 32'h0401_0020 : 32'h0000_0000;
  localparam logic [31:0] RxCrdHiReset = 32'h0000_8020;
  localparam logic [31:0] AckTimerReset = 32'h0000_2010;
  localparam logic [31:0] BuildReset = {12'h0, 4'd7, 4'd8, 4'd8, 4'd2, 3'b0, CacheEn};

  // 256-byte flit registers as the specification lays them out
  localparam logic [11:0] FlitModeOffset = 12'h094;
  localparam logic [11:0] CntFecCorrOffset = 12'h098;
  localparam logic [11:0] CntFecUncorrOffset = 12'h09C;
  localparam logic [11:0] FecLogOffset = 12'h0A0;
  localparam logic [31:0] FecLogValid = 32'h8000_0000;
  localparam logic [31:0] FecLogUncorr = 32'h4000_0000;
  localparam logic [31:0] CorrFecCorrected = 32'h0000_0200;
  localparam logic [31:0] IrqCorrBit = 32'h0000_0002;
  localparam logic [31:0] IrqFecBit = 32'h0000_0010;

  task automatic check_reset_values(string when);
    $display("[%0d] reset values after %s", cycle, when);
    expect_reg(RegLlCapLo, CapLoReset, "LL capability low");
    expect_reg(RegLlCapHi, 32'h0, "LL capability high");
    expect_reg(RegLlCtrlLo, 32'h0, "LL control");
    expect_reg(RegLlCtrlHi, 32'h0, "LL control high");
    expect_reg(RegRxCrdCtrlLo, RxCrdLoReset, "Rx credit control low");
    expect_reg(RegRxCrdCtrlHi, RxCrdHiReset, "Rx credit control high");
    expect_reg(RegRxCrdRetLo, 32'h0, "Rx credit return low");
    expect_reg(RegTxCrdLo, 32'h0, "Tx credit low");
    expect_reg(RegAckTimerLo, AckTimerReset, "Ack timer");
    expect_reg(RegAckTimerHi, 32'h0, "Ack timer high");
    expect_reg(RegDefeatureLo, 32'h0, "Defeature");
    expect_reg(RegDefeatureHi, 32'h0, "Defeature high");
    expect_reg(RegLinkStatus, 32'h0, "link status");
    expect_reg(RegErrStatus, 32'h0, "error status");
    expect_reg(RegErrInfo, 32'h0, "error info");
    expect_reg(RegCorrStatus, 32'h0, "correctable status");
    expect_reg(RegProtoStatus, 32'h0, "protocol status");
    expect_reg(RegIrqEnable, 32'h0, "interrupt enable");
    expect_reg(RegIrqStatus, 32'h0, "interrupt status");
    for (int i = 0; i < 6; i++) expect_reg(12'(RegCntCrc + 4 * i), 32'h0, "counter");
    expect_reg(RegBuildConfig, BuildReset, "build configuration");
    expect_reg(RegTrainCtrl, 32'h0, "train control");
    expect_reg(FlitModeOffset, 32'h0, "flit mode");
    expect_reg(CntFecCorrOffset, 32'h0, "corrected flit counter");
    expect_reg(CntFecUncorrOffset, 32'h0, "uncorrectable flit counter");
    expect_reg(FecLogOffset, 32'h0, "FEC log");
    check_ide_reset_values(when);
    if (ctrl.flit256_en) fail("flit mode enable at reset");
    if (ctrl.rx_credits[CiMemData] != CrdMemDataDefault) fail("ctrl credits at reset");
    if (ctrl.ack_force_threshold != 8'h10 || ctrl.flush_timer != 10'h20) fail("ctrl timers");
  endtask

  // Hardware event pulses
  task automatic pulse_events(corr_events_t corr, proto_events_t proto);
    @(negedge clk);
    corr_events = corr;
    proto_events = proto;
    @(negedge clk);
    corr_events = '0;
    proto_events = '0;
  endtask

  task automatic pulse_uncorr(uncorr_cause_e cause, logic [31:0] info);
    @(negedge clk);
    uncorr_event = '{valid: 1'b1, cause: cause, info: info};
    @(negedge clk);
    uncorr_event = '0;
  endtask

  task automatic test_access_types();
    $display("[%0d] access types", cycle);

    // RO fields ignore writes
    write_reg(RegLlCapLo, 32'hFFFF_FFFF);
    expect_reg(RegLlCapLo, CapLoReset, "RO capability");
    write_reg(RegBuildConfig, 32'h0);
    expect_reg(RegBuildConfig, BuildReset, "RO build configuration");

    // Received values show through
    ll_status.version_rcvd = 4'h1;
    ll_status.wrap_rcvd = 8'hFF;
    ll_status.num_phy_reinit_rcvd = 5'h1F;
    ll_status.num_free_buf_rcvd = 8'hA5;
    ll_status.init_state = INIT_DONE;
    ll_status.retry_buffer_consumed = 8'h3C;
    expect_reg(RegLlCapLo, 32'hE0FF_FF11, "capability received");
    expect_reg(RegLlCapHi, 32'h0294_0003, "capability high received");
    expect_reg(RegLlCtrlLo, 32'h0000_0798, "INIT_State and consumed");

    // RWS fields
    write_reg(RegLlCtrlLo, 32'h0000_0006);
    expect_reg(RegLlCtrlLo, 32'h0000_079E, "stall bits");
    if (!ctrl.ll_init_stall || !ctrl.ll_crd_stall) fail("stall controls");
    write_reg(RegAckTimerLo, 32'hFFFF_FFFF);
    expect_reg(RegAckTimerLo, 32'h0003_FFFF, "Ack timer written");
    apb(1'b1, RegAckTimerLo, 32'h0000_3340, 4'b0001);
    expect_reg(RegAckTimerLo, 32'h0003_FF40, "Ack timer byte write");

    // Credits, bounded by the queue depth at the output
    write_reg(RegRxCrdCtrlLo, 32'h0000_0000);
    write_reg(RegRxCrdCtrlHi, 32'h0000_1010);
    expect_reg(RegRxCrdCtrlLo, 32'h0000_0000, "credits low written");
    expect_reg(RegRxCrdCtrlHi, 32'h0000_1010, "credits high written");
    if (ctrl.rx_credits[CiMemReqRsp] != 10'd64 || ctrl.rx_credits[CiMemData] != 10'd16) begin
      fail("credit controls");
    end
    write_reg(RegRxCrdCtrlLo, 32'hFFFF_FFFF);
    if (CacheEn) begin
      if (ctrl.rx_credits[CiCacheReq] != 10'd32 || ctrl.rx_credits[CiCacheRsp] != 10'd64)
        fail("credit controls not bounded");
    end else begin
      expect_reg(RegRxCrdCtrlLo, 32'hC000_0000, "cache credits not writable");
      if (ctrl.rx_credits[CiCacheReq] != 0) fail("cache credit control without cache");
    end

    // RW registers
    write_reg(RegIrqEnable, 32'hFFFF_FFFF);
    expect_reg(RegIrqEnable, 32'h0000_003F, "interrupt enable");
    write_reg(RegTrainCtrl, 32'hFFFF_FF00);
    expect_reg(RegTrainCtrl, 32'h03FF_FF00, "lane disable");
    if (ctrl.lane_disable != 18'h3FFFF) fail("lane disable control");
    write_reg(RegCntRepair, 32'h1234_5678);
    expect_reg(RegCntRepair, 32'h1234_5678, "counter written");
    write_reg(RegCntRepair, 32'h0);

    // Self-clearing retrain request
    fork
      write_reg(RegTrainCtrl, 32'h0000_0001);
      begin
        int seen;
        seen = 0;
        repeat (6) begin
          @(posedge clk);
          #0.1;
          if (ctrl.retrain_request) seen++;
        end
        if (seen != 1) fail($sformatf("retrain request high for %0d cycles", seen));
      end
    join
    expect_reg(RegTrainCtrl, 32'h0, "retrain self-cleared");

    // LL_Reset clears when the link layer reset finishes
    write_reg(RegLlCtrlLo, 32'h0000_0007);
    if (!ctrl.ll_reset) fail("LL_Reset control");
    ll_status.ll_reset_busy = 1'b1;
    repeat (5) @(posedge clk);
    read_reg(RegLlCtrlLo);
    if (!read_data[0]) fail("LL_Reset cleared while busy");
    @(negedge clk);
    ll_status.ll_reset_busy = 1'b0;
    repeat (2) @(posedge clk);
    read_reg(RegLlCtrlLo);
    if (read_data[0] || ctrl.ll_reset) fail("LL_Reset not cleared");

    // RW1C status and interrupts
    write_reg(RegIrqEnable, 32'h0000_0002);
    pulse_events(corr_events_t'(8'h81), proto_events_t'(6'h21));
    repeat (2) @(posedge clk);
    expect_reg(RegCorrStatus, 32'h0000_0081, "correctable status");
    expect_reg(RegProtoStatus, 32'h0000_0021, "protocol status");
    expect_reg(RegCntCrc, 32'h1, "CRC counter");
    expect_reg(RegCntDegrade, 32'h1, "degrade counter");
    expect_reg(RegIrqStatus, 32'h0000_0006, "interrupt status");
    if (!irq) fail("interrupt not raised");
    write_reg(RegCorrStatus, 32'h0000_0001);
    expect_reg(RegCorrStatus, 32'h0000_0080, "correctable W1C");
    write_reg(RegCorrStatus, 32'h0000_0080);
    repeat (2) @(posedge clk);
    if (irq) fail("interrupt still raised");
    write_reg(RegProtoStatus, 32'hFFFF_FFFF);
    expect_reg(RegProtoStatus, 32'h0, "protocol W1C");

    // First uncorrectable error and later ones
    pulse_uncorr(UE_MALFORMED, 32'hDEAD_0001);
    pulse_uncorr(UE_NO_CREDIT, 32'hDEAD_0002);
    expect_reg(RegErrStatus, 32'h0000_0053, "first error status");
    expect_reg(RegErrInfo, 32'hDEAD_0001, "first error info");
    write_reg(RegErrStatus, 32'h0000_0002);
    expect_reg(RegErrStatus, 32'h0000_0051, "multiple cleared");

    // Link state change
    @(negedge clk);
    ll_status.link_up = 1'b1;
    repeat (2) @(posedge clk);
    read_reg(RegIrqStatus);
    if (!read_data[3]) fail("link change not flagged");
    write_reg(RegIrqStatus, 32'h0000_0008);
    read_reg(RegIrqStatus);
    if (read_data[3]) fail("link change not cleared");
  endtask

  // One FEC event, with or without a corrected flit on the correctable events
  task automatic pulse_fec(bit uncorr, logic [3:0] cw_err, logic [7:0] byte_index);
    @(negedge clk);
    fec_event = '{valid: 1'b1, uncorr: uncorr, cw_err: cw_err, byte_index: byte_index};
    corr_events.fec_corrected = !uncorr;
    @(negedge clk);
    fec_event = '0;
    corr_events = '0;
  endtask

  // Clear the FEC log with an event in the access cycle of the clear
  task automatic clear_fec_log_with_event(bit uncorr, logic [3:0] cw_err, logic [7:0] byte_index);
    fork
      apb(1'b1, FecLogOffset, FecLogValid, 4'hF);
      begin
        repeat (2) @(negedge clk);
        fec_event = '{valid: 1'b1, uncorr: uncorr, cw_err: cw_err, byte_index: byte_index};
        @(negedge clk);
        fec_event = '0;
      end
    join
    if (read_err) fail("FEC log clear: PSLVERR");
  endtask

  // Flit mode control and status, FEC counters, log and interrupt
  task automatic test_flit256();
    $display("[%0d] flit mode register", cycle);
    write_reg(FlitModeOffset, 32'hFFFF_FFFF);
    expect_reg(FlitModeOffset, 32'h0000_0001, "flit mode enable written");
    if (!ctrl.flit256_en) fail("flit mode enable control");
    phy_status.flit256_cap = 1'b1;
    expect_reg(FlitModeOffset, 32'h0000_0101, "flit mode capable");
    phy_status.far_flit256_cap = 1'b1;
    expect_reg(FlitModeOffset, 32'h0000_0301, "far end capable");
    phy_status.far_flit256_en = 1'b1;
    expect_reg(FlitModeOffset, 32'h0000_0701, "far end enabled");
    phy_status.flit256 = 1'b1;
    expect_reg(FlitModeOffset, 32'h0001_0701, "mode active");
    write_reg(FlitModeOffset, 32'h0000_0000);
    expect_reg(FlitModeOffset, 32'h0001_0700, "flit mode enable cleared, status kept");
    if (ctrl.flit256_en) fail("flit mode enable control not cleared");
    apb(1'b1, FlitModeOffset, 32'h0000_0001, 4'b0010);
    expect_reg(FlitModeOffset, 32'h0001_0700, "flit mode enable outside the strobes");
    apb(1'b1, FlitModeOffset, 32'h0000_0001, 4'b0001);
    expect_reg(FlitModeOffset, 32'h0001_0701, "flit mode enable by byte");
    phy_status = '0;

    $display("[%0d] corrected flit: counter, log, status and interrupt", cycle);
    write_reg(RegIrqEnable, IrqFecBit);
    if (irq) fail("interrupt raised with the FEC log empty");
    pulse_fec(1'b0, 4'b0100, 8'h36);
    repeat (2) @(posedge clk);
    expect_reg(CntFecCorrOffset, 32'h1, "corrected flit counted");
    expect_reg(CntFecUncorrOffset, 32'h0, "corrected flit not counted as uncorrectable");
    expect_reg(FecLogOffset, FecLogValid | 32'h0000_0436, "log of a corrected flit");
    expect_reg(RegCorrStatus, CorrFecCorrected, "FEC_CORRECTED status");
    expect_reg(RegIrqStatus, IrqCorrBit | IrqFecBit, "FEC and CORR interrupt sources");
    expect_reg(RegCntCrc, 32'h0, "corrected flit not counted as a CRC error");
    if (!irq) fail("FEC interrupt not raised");

    $display("[%0d] uncorrectable flit while the log is full", cycle);
    pulse_fec(1'b1, 4'b1011, 8'h7F);
    expect_reg(CntFecUncorrOffset, 32'h1, "uncorrectable flit counted");
    expect_reg(CntFecCorrOffset, 32'h1, "uncorrectable flit not counted as corrected");
    expect_reg(FecLogOffset, FecLogValid | 32'h0000_0436, "log keeps the first flit");

    $display("[%0d] clearing the log", cycle);
    write_reg(FecLogOffset, 32'h7FFF_FFFF);
    expect_reg(FecLogOffset, FecLogValid | 32'h0000_0436, "log kept without VALID written");
    apb(1'b1, FecLogOffset, FecLogValid, 4'b0111);
    expect_reg(FecLogOffset, FecLogValid | 32'h0000_0436, "log kept with VALID's byte not strobed");
    write_reg(FecLogOffset, FecLogValid);
    expect_reg(FecLogOffset, 32'h0, "log cleared");
    expect_reg(RegIrqStatus, IrqCorrBit, "FEC interrupt source cleared");
    repeat (2) @(posedge clk);
    if (irq) fail("FEC interrupt still raised");
    write_reg(RegCorrStatus, CorrFecCorrected);
    expect_reg(RegCorrStatus, 32'h0, "FEC_CORRECTED cleared");
    expect_reg(RegIrqStatus, 32'h0, "interrupt sources clear");

    $display("[%0d] uncorrectable flit logged with no byte", cycle);
    pulse_fec(1'b1, 4'b1111, 8'hA5);
    expect_reg(FecLogOffset, FecLogValid | FecLogUncorr | 32'h0000_0F00, "log of an uncorrectable flit");
    expect_reg(RegCorrStatus, 32'h0, "uncorrectable flit sets no FEC_CORRECTED");
    expect_reg(CntFecUncorrOffset, 32'h2, "second uncorrectable flit counted");

    $display("[%0d] an event in the cycle of the clear is the next one logged", cycle);
    clear_fec_log_with_event(1'b0, 4'b0001, 8'hF0);
    expect_reg(FecLogOffset, FecLogValid | 32'h0000_01F0, "event logged over the clear");
    write_reg(FecLogOffset, FecLogValid);
    expect_reg(FecLogOffset, 32'h0, "log cleared again");

    $display("[%0d] an event without valid is ignored", cycle);
    @(negedge clk);
    fec_event = '{valid: 1'b0, uncorr: 1'b1, cw_err: 4'hF, byte_index: 8'hFF};
    @(negedge clk);
    fec_event = '0;
    expect_reg(FecLogOffset, 32'h0, "log empty after an invalid event");
    expect_reg(CntFecUncorrOffset, 32'h2, "invalid event not counted");

    $display("[%0d] FEC counters written and saturated", cycle);
    write_reg(CntFecCorrOffset, 32'hFFFF_FFFE);
    write_reg(CntFecUncorrOffset, 32'h0000_00FF);
    expect_reg(CntFecCorrOffset, 32'hFFFF_FFFE, "corrected counter written");
    pulse_fec(1'b0, 4'b0010, 8'h01);
    pulse_fec(1'b0, 4'b0010, 8'h01);
    pulse_fec(1'b1, 4'b0011, 8'h00);
    expect_reg(CntFecCorrOffset, 32'hFFFF_FFFF, "corrected counter saturated");
    expect_reg(CntFecUncorrOffset, 32'h0000_0100, "uncorrectable counter carried");

    $display("[%0d] the functional reset clears the mode enable, counters and log", cycle);
    write_reg(FlitModeOffset, 32'h1);
    pulse_rst();
    expect_reg(FlitModeOffset, 32'h0, "flit mode enable reset by rst_ni");
    if (ctrl.flit256_en) fail("flit mode enable control after rst_ni");
    expect_reg(CntFecCorrOffset, 32'h0, "corrected counter reset by rst_ni");
    expect_reg(CntFecUncorrOffset, 32'h0, "uncorrectable counter reset by rst_ni");
    expect_reg(FecLogOffset, 32'h0, "FEC log reset by rst_ni");
    expect_reg(RegCorrStatus, 32'h0, "correctable status reset by rst_ni");

    $display("[%0d] flit mode enable written in the first cycle after the warm reset", cycle);
    apb_after_reset(1'b1, FlitModeOffset, 32'h1);
    if (read_err) fail("flit mode write in the first cycle after reset: PSLVERR");
    if (!ctrl.flit256_en) fail("flit mode enable written in the first cycle after reset");
    write_reg(FlitModeOffset, 32'h0);
  endtask


  // Link encryption registers as the specification lays them out
  localparam logic [11:0] IdeCtrlOffset = 12'h100;
  localparam logic [11:0] IdeEpochOffset = 12'h104;
  localparam logic [11:0] IdeStatusOffset = 12'h108;
  localparam logic [11:0] IdeLogOffset = 12'h10C;
  localparam logic [11:0] CntIdeTagsOffset = 12'h110;
  localparam logic [11:0] KeyBaseOffset = 12'h120;
  localparam int unsigned KeySlotOffsets = 32;
  localparam logic [31:0] IdeEpochReset = 32'h0040_0020;
  localparam logic [31:0] IdeWriteRefused = 32'h0001_0000;
  localparam logic [31:0] IdeStartRefused = 32'h0002_0000;
  localparam logic [31:0] IrqIdeBit = 32'h0000_0020;
  localparam logic [3:0] UeCauseIde = 4'd14;

  // Start and key write pulses as the key and transmit units see them
  typedef struct {
    longint cycle;
    logic   slot;
  } start_seen_t;

  typedef struct {
    longint      cycle;
    logic        bank;
    logic        slot;
    logic [2:0]  word;
    logic [31:0] data;
    logic        full;
  } key_seen_t;

  start_seen_t starts_seen[$];
  key_seen_t   keys_seen[$];

  always @(posedge clk) begin
    if (ide_ctrl.tx_start) starts_seen.push_back('{cycle, ide_ctrl.tx_slot});
    if (ide_ctrl.key_wr_valid) begin
      keys_seen.push_back('{cycle, ide_ctrl.key_wr_bank, ide_ctrl.key_wr_slot,
                            ide_ctrl.key_wr_word, ide_ctrl.key_wr_data, ide_ctrl.key_wr_full});
    end
  end

  task automatic check_ide_reset_values(string when);
    expect_reg(IdeCtrlOffset, 32'h0, "IDE_CTRL");
    expect_reg(IdeEpochOffset, IdeEpochReset, "IDE_EPOCH");
    expect_reg(IdeStatusOffset, 32'h0, "IDE_STATUS");
    expect_reg(IdeLogOffset, 32'h0, "IDE_LOG");
    expect_reg(CntIdeTagsOffset, 32'h0, "CNT_IDE_TAGS");
    if (ide_ctrl.required || ide_ctrl.tx_slot || ide_ctrl.epoch_len != 8'h20 ||
        ide_ctrl.idle_close != 10'h040) begin
      fail($sformatf("IDE controls after %s: required %0b slot %0b epoch %h idle %h", when,
                     ide_ctrl.required, ide_ctrl.tx_slot, ide_ctrl.epoch_len,
                     ide_ctrl.idle_close));
    end
  endtask

  // Hardware status pulses of the link encryption units
  task automatic pulse_ide(ide_status_t value);
    @(negedge clk);
    ide_status = value;
    @(negedge clk);
    ide_status = '0;
  endtask

  function automatic ide_status_t ide_pulse(bit write_refused, bit start_refused, bit unverified,
                                            bit tag_match);
    ide_status_t value;
    value = '0;
    value.write_refused = write_refused;
    value.start_refused = start_refused;
    value.unverified = unverified;
    value.tag_match = tag_match;
    return value;
  endfunction

  // Write IDE_CTRL and check the start pulse that follows, or its absence
  task automatic check_start(logic [31:0] data, logic [3:0] strb, bit expect_start,
                             logic expect_slot);
    starts_seen.delete();
    apb(1'b1, IdeCtrlOffset, data, strb);
    if (read_err) fail("IDE_CTRL write: PSLVERR");
    repeat (3) @(posedge clk);
    if (starts_seen.size() != (expect_start ? 1 : 0)) begin
      fail($sformatf("IDE_CTRL write %h strobes %b: %0d start pulses, expected %0d", data, strb,
                     starts_seen.size(), expect_start));
    end else if (expect_start && starts_seen[0].slot !== expect_slot) begin
      fail($sformatf("start pulse with slot %0b, expected %0b", starts_seen[0].slot,
                     expect_slot));
    end
  endtask

  // Write one key word and check the write passed to the key unit
  task automatic check_key_write(logic [11:0] addr, logic [31:0] data, logic [3:0] strb);
    int unsigned index;
    index = (addr - KeyBaseOffset) / 4;
    keys_seen.delete();
    apb(1'b1, addr, data, strb);
    if (read_err) fail($sformatf("key write %h: PSLVERR", addr));
    repeat (3) @(posedge clk);
    if (keys_seen.size() != 1) begin
      fail($sformatf("key write %h: %0d writes passed on", addr, keys_seen.size()));
    end else if (keys_seen[0].bank !== 1'(index / 16) || keys_seen[0].slot !== 1'((index / 8) % 2)
                 || keys_seen[0].word !== 3'(index % 8) || keys_seen[0].data !== data ||
                 keys_seen[0].full !== (strb == 4'hF)) begin
      fail($sformatf("key write %h strobes %b: bank %0b slot %0b word %0d data %h full %0b",
                     addr, strb, keys_seen[0].bank, keys_seen[0].slot, keys_seen[0].word,
                     keys_seen[0].data, keys_seen[0].full));
    end
  endtask

  // Clear IDE_STATUS bits with a refused write pulse in the access cycle of the clear
  task automatic clear_status_with_event(logic [31:0] data, ide_status_t value);
    fork
      apb(1'b1, IdeStatusOffset, data, 4'hF);
      begin
        repeat (2) @(negedge clk);
        ide_status = value;
        @(negedge clk);
        ide_status = '0;
      end
    join
    if (read_err) fail("IDE_STATUS clear: PSLVERR");
  endtask

  task automatic test_ide();
    logic [31:0] data;
    logic [11:0] ide_unmapped[6] = '{12'h114, 12'h118, 12'h11C, 12'h122, 12'h1A0, 12'h1FC};

    $display("[%0d] IDE_CTRL: start pulses, slot and REQUIRED", cycle);
    check_start(32'h0000_0007, 4'hF, 1'b1, 1'b1);
    expect_reg(IdeCtrlOffset, 32'h0000_0006, "TX_START reads 0, TX_SLOT and REQUIRED set");
    if (!ide_ctrl.required || !ide_ctrl.tx_slot) fail("IDE controls after IDE_CTRL write");
    check_start(32'h0000_0001, 4'hF, 1'b1, 1'b0);
    expect_reg(IdeCtrlOffset, 32'h0000_0000, "TX_SLOT and REQUIRED cleared by the start write");
    check_start(32'h0000_0002, 4'hF, 1'b0, 1'b0);
    expect_reg(IdeCtrlOffset, 32'h0000_0002, "TX_SLOT set without a start");
    check_start(32'h0000_0005, 4'b1110, 1'b0, 1'b0);
    expect_reg(IdeCtrlOffset, 32'h0000_0002, "IDE_CTRL unchanged outside the strobes");
    check_start(32'hFFFF_FFF8, 4'hF, 1'b0, 1'b0);
    expect_reg(IdeCtrlOffset, 32'h0000_0000, "IDE_CTRL bits not listed read as zero");

    $display("[%0d] IDE_EPOCH: fields, strobes and controls", cycle);
    write_reg(IdeEpochOffset, 32'hFFFF_FFFF);
    expect_reg(IdeEpochOffset, 32'h03FF_00FF, "IDE_EPOCH all ones");
    if (ide_ctrl.epoch_len != 8'hFF || ide_ctrl.idle_close != 10'h3FF) fail("epoch controls");
    apb(1'b1, IdeEpochOffset, 32'h0012_0000, 4'b0100);
    expect_reg(IdeEpochOffset, 32'h0312_00FF, "IDLE_CLOSE low byte");
    apb(1'b1, IdeEpochOffset, 32'h0000_0003, 4'b0001);
    expect_reg(IdeEpochOffset, 32'h0312_0003, "EPOCH_LEN below 8 reads as written");
    if (ide_ctrl.epoch_len != 8'h03 || ide_ctrl.idle_close != 10'h312) fail("epoch controls");
    write_reg(IdeEpochOffset, IdeEpochReset);

    $display("[%0d] IDE_STATUS: status of the units", cycle);
    ide_status = '0;
    ide_status.tx_active = 1'b1;
    expect_reg(IdeStatusOffset, 32'h0000_0001, "TX_ACTIVE");
    ide_status.tx_key_slot = 1'b1;
    ide_status.tx_starting = 1'b1;
    expect_reg(IdeStatusOffset, 32'h0000_0007, "TX_KEY_SLOT and TX_STARTING");
    ide_status.rx_active = 1'b1;
    ide_status.rx_key_slot = 1'b1;
    expect_reg(IdeStatusOffset, 32'h0000_0037, "RX_ACTIVE and RX_KEY_SLOT");
    ide_status.tx_fresh = 2'b10;
    ide_status.rx_fresh = 2'b01;
    expect_reg(IdeStatusOffset, 32'h0000_0637, "fresh slots");
    write_reg(IdeStatusOffset, 32'hFFFF_FFFF);
    expect_reg(IdeStatusOffset, 32'h0000_0637, "RO status ignores writes");
    ide_status = '0;
    expect_reg(IdeStatusOffset, 32'h0, "status follows the units");

    $display("[%0d] IDE_STATUS: refused writes and starts, interrupt", cycle);
    write_reg(RegIrqEnable, IrqIdeBit);
    pulse_ide(ide_pulse(1'b1, 1'b0, 1'b0, 1'b0));
    expect_reg(IdeStatusOffset, IdeWriteRefused, "WRITE_REFUSED");
    expect_reg(RegIrqStatus, IrqIdeBit, "IDE interrupt source from WRITE_REFUSED");
    if (!irq) fail("IDE interrupt not raised by WRITE_REFUSED");
    pulse_ide(ide_pulse(1'b0, 1'b1, 1'b0, 1'b0));
    expect_reg(IdeStatusOffset, IdeWriteRefused | IdeStartRefused, "START_REFUSED");
    apb(1'b1, IdeStatusOffset, 32'h0003_0000, 4'b1011);
    expect_reg(IdeStatusOffset, IdeWriteRefused | IdeStartRefused, "W1C outside the strobes");
    write_reg(IdeStatusOffset, IdeWriteRefused);
    expect_reg(IdeStatusOffset, IdeStartRefused, "WRITE_REFUSED cleared alone");
    write_reg(IdeStatusOffset, IdeStartRefused);
    expect_reg(IdeStatusOffset, 32'h0, "START_REFUSED cleared");
    expect_reg(RegIrqStatus, 32'h0, "IDE interrupt source cleared");
    repeat (2) @(posedge clk);
    if (irq) fail("IDE interrupt still raised");
    pulse_ide(ide_pulse(1'b1, 1'b1, 1'b0, 1'b0));
    clear_status_with_event(IdeWriteRefused | IdeStartRefused, ide_pulse(1'b1, 1'b0, 1'b0, 1'b0));
    expect_reg(IdeStatusOffset, IdeWriteRefused, "refused write in the cycle of its clear wins");
    write_reg(IdeStatusOffset, IdeWriteRefused);

    $display("[%0d] IDE_LOG: unverified epoch", cycle);
    pulse_ide(ide_pulse(1'b0, 1'b0, 1'b1, 1'b0));
    expect_reg(IdeLogOffset, 32'h1, "UNVERIFIED");
    expect_reg(RegIrqStatus, IrqIdeBit, "IDE interrupt source from UNVERIFIED");
    write_reg(IdeLogOffset, 32'h0);
    expect_reg(IdeLogOffset, 32'h1, "UNVERIFIED kept by a write of 0");
    write_reg(IdeLogOffset, 32'h1);
    expect_reg(IdeLogOffset, 32'h0, "UNVERIFIED cleared");
    write_reg(RegIrqEnable, 32'h0);

    $display("[%0d] CNT_IDE_TAGS", cycle);
    repeat (3) pulse_ide(ide_pulse(1'b0, 1'b0, 1'b0, 1'b1));
    expect_reg(CntIdeTagsOffset, 32'h3, "matched tags counted");
    write_reg(CntIdeTagsOffset, 32'hFFFF_FFFE);
    repeat (2) pulse_ide(ide_pulse(1'b0, 1'b0, 1'b0, 1'b1));
    expect_reg(CntIdeTagsOffset, 32'hFFFF_FFFF, "tag counter saturates");
    write_reg(CntIdeTagsOffset, 32'h0);

    $display("[%0d] key words: write-only, passed on with their strobes", cycle);
    for (int w = 0; w < 4 * 8; w++) begin
      logic [11:0] addr;
      addr = KeyBaseOffset + 12'(4 * w);
      data = $urandom;
      check_key_write(addr, data, 4'hF);
      expect_reg(addr, 32'h0, "key word reads zero");
    end
    for (int trial = 0; trial < 16; trial++) begin
      logic [3:0] strb;
      strb = 4'($urandom_range(14));
      check_key_write(KeyBaseOffset + 12'(4 * $urandom_range(31)), $urandom, strb);
    end
    keys_seen.delete();
    foreach (ide_unmapped[i]) begin
      apb(1'b1, ide_unmapped[i], 32'hFFFF_FFFF, 4'hF);
      if (!read_err) fail($sformatf("write %h: no PSLVERR", ide_unmapped[i]));
      apb(1'b0, ide_unmapped[i], '0, 4'h0);
      if (!read_err) fail($sformatf("read %h: no PSLVERR", ide_unmapped[i]));
    end
    repeat (2) @(posedge clk);
    if (keys_seen.size() != 0) fail("a refused access passed a key write on");

    $display("[%0d] UE_CAUSE 14", cycle);
    write_reg(RegErrStatus, 32'h3);
    pulse_uncorr(uncorr_cause_e'(UeCauseIde), 32'h0012_3453);
    expect_reg(RegErrStatus, {24'h0, UeCauseIde, 4'h1}, "IDE error logged");
    expect_reg(RegErrInfo, 32'h0012_3453, "IDE error info");
    write_reg(RegErrStatus, 32'h1);
  endtask

  // IDE fields across resets, and accesses in the first cycle after the warm reset
  task automatic test_ide_resets();
    $display("[%0d] IDE fields across the warm reset", cycle);
    write_reg(IdeCtrlOffset, 32'h0000_0006);
    write_reg(IdeEpochOffset, 32'h0155_0009);
    pulse_ide(ide_pulse(1'b1, 1'b1, 1'b1, 1'b1));
    expect_reg(IdeStatusOffset, IdeWriteRefused | IdeStartRefused, "refused bits before reset");
    expect_reg(IdeLogOffset, 32'h1, "UNVERIFIED before reset");
    expect_reg(CntIdeTagsOffset, 32'h1, "tag counter before reset");

    // Clear UNVERIFIED, then pulse it while the registers are in reset, which must not log it
    write_reg(IdeLogOffset, 32'h1);
    @(negedge clk);
    raw_rst_n = 1'b0;
    repeat (2) @(negedge clk);
    ide_status = ide_pulse(1'b1, 1'b1, 1'b1, 1'b1);
    @(negedge clk);
    ide_status = '0;
    repeat (2) @(negedge clk);
    raw_rst_n = 1'b1;
    @(posedge rst_n);
    expect_reg(IdeCtrlOffset, 32'h0000_0004, "REQUIRED kept and TX_SLOT reset by rst_ni");
    expect_reg(IdeEpochOffset, 32'h0155_0009, "IDE_EPOCH kept over rst_ni");
    expect_reg(IdeStatusOffset, 32'h0, "refused bits reset by rst_ni");
    expect_reg(IdeLogOffset, 32'h0, "UNVERIFIED not set in reset");
    expect_reg(CntIdeTagsOffset, 32'h0, "tag counter reset by rst_ni");
    if (!ide_ctrl.required || ide_ctrl.epoch_len != 8'h09 || ide_ctrl.idle_close != 10'h155) begin
      fail("sticky IDE controls after rst_ni");
    end
    pulse_ide(ide_pulse(1'b0, 1'b0, 1'b1, 1'b0));
    pulse_rst();
    expect_reg(IdeLogOffset, 32'h1, "UNVERIFIED kept over rst_ni");

    $display("[%0d] key write and start in the first cycle after the warm reset", cycle);
    keys_seen.delete();
    apb_after_reset(1'b1, KeyBaseOffset + 12'h044, 32'hA5A5_5A5A);
    if (read_err) fail("key write in the first cycle after reset: PSLVERR");
    repeat (3) @(posedge clk);
    if (keys_seen.size() != 1 || keys_seen[0].data !== 32'hA5A5_5A5A || !keys_seen[0].full ||
        keys_seen[0].bank !== 1'b1 || keys_seen[0].slot !== 1'b0 || keys_seen[0].word !== 3'd1) begin
      fail("key write in the first cycle after reset not passed on");
    end
    starts_seen.delete();
    apb_after_reset(1'b1, IdeCtrlOffset, 32'h0000_0003);
    if (read_err) fail("start in the first cycle after reset: PSLVERR");
    repeat (3) @(posedge clk);
    if (starts_seen.size() != 1 || starts_seen[0].slot !== 1'b1) begin
      fail("start in the first cycle after reset not passed on");
    end

    $display("[%0d] IDE fields after the power-on reset", cycle);
    ll_status = '0;
    pulse_por();
    check_ide_reset_values("por_rst_ni after IDE writes");
  endtask

  task automatic test_slverr();
    logic [11:0] bad[5] = '{12'h038, 12'h03C, 12'h0A4, 12'h002, 12'hFFC};
    $display("[%0d] PSLVERR on unmapped offsets", cycle);
    foreach (bad[i]) begin
      apb(1'b0, bad[i], '0, 4'h0);
      if (!read_err) fail($sformatf("read %h: no PSLVERR", bad[i]));
      apb(1'b1, bad[i], 32'hFFFF_FFFF, 4'hF);
      if (!read_err) fail($sformatf("write %h: no PSLVERR", bad[i]));
    end
  endtask

  // Sticky fields survive rst_ni and not por_rst_ni; accesses in reset are refused
  task automatic test_sticky();
    $display("[%0d] sticky fields across resets", cycle);
    write_reg(RegAckTimerLo, 32'h0000_4020);
    write_reg(RegDefeatureLo, 32'h1);
    write_reg(RegIrqEnable, 32'h1);
    write_reg(RegCntCrc, 32'h55);
    if (ctrl.mdh_disable) fail("MDH Disable took effect before reset");
    expect_reg(RegErrStatus, 32'h0000_0051, "error status before reset");

    // Access during the warm reset
    @(negedge clk);
    raw_rst_n = 1'b0;
    repeat (4) @(negedge clk);
    apb(1'b1, RegAckTimerLo, 32'h0000_1111, 4'hF);
    if (!read_err) fail("write in reset: no PSLVERR");
    apb(1'b0, RegAckTimerLo, '0, 4'h0);
    if (!read_err || read_data != 0) fail("read in reset: no PSLVERR");
    pulse_uncorr(UE_TRAIN_FAIL, 32'h1);
    @(negedge clk);
    raw_rst_n = 1'b1;
    @(posedge rst_n);

    // First access right after reset
    expect_reg(RegAckTimerLo, 32'h0000_4020, "Ack timer kept over rst_ni");
    expect_reg(RegDefeatureLo, 32'h1, "MDH Disable kept over rst_ni");
    if (!ctrl.mdh_disable) fail("MDH Disable not in effect after reset");
    expect_reg(RegLlCtrlLo, 32'h0000_079E, "stall bits kept over rst_ni");
    expect_reg(RegErrStatus, 32'h0000_0051, "error log kept over rst_ni");
    expect_reg(RegErrInfo, 32'hDEAD_0001, "error info kept over rst_ni");
    expect_reg(RegIrqEnable, 32'h0, "interrupt enable reset by rst_ni");
    expect_reg(RegCntCrc, 32'h0, "counter reset by rst_ni");
    expect_reg(RegTrainCtrl, 32'h0, "lane disable reset by rst_ni");

    // Clearing the log re-arms it
    write_reg(RegErrStatus, 32'h1);
    expect_reg(RegErrStatus, 32'h0, "error status cleared");
    expect_reg(RegErrInfo, 32'h0, "error info cleared");
    pulse_uncorr(UE_REQ_RANGE, 32'hBEEF);
    expect_reg(RegErrStatus, 32'h0000_0061, "error log re-armed");

    // Power-on reset clears everything
    ll_status = '0;
    pulse_por();
    if (ctrl.mdh_disable) fail("MDH Disable kept over por_rst_ni");
    check_reset_values("por_rst_ni");
  endtask

  // Counter value after a write under byte strobes, with or without an event in the same cycle
  function automatic logic [31:0] counter_model(logic [31:0] held, logic [31:0] data,
                                                logic [3:0] strb, bit event_in);
    logic [31:0] value;
    for (int b = 0; b < 4; b++) value[8*b+:8] = strb[b] ? data[8*b+:8] : held[8*b+:8];
    if (event_in && value != 32'hFFFF_FFFF) value = value + 1;
    return value;
  endfunction

  // Write a counter, with a CRC error in the cycle that the write takes effect
  task automatic write_counter_event(logic [31:0] data, logic [3:0] strb, bit event_in);
    fork
      apb(1'b1, RegCntCrc, data, strb);
      begin
        repeat (2) @(negedge clk);
        corr_events.crc_error = event_in;
        @(negedge clk);
        corr_events = '0;
      end
    join
    if (read_err) fail("counter write: PSLVERR");
  endtask

  task automatic check_counter_write(logic [31:0] held, logic [31:0] data, logic [3:0] strb,
                                     bit event_in);
    logic [31:0] expected;
    expected = counter_model(held, data, strb, event_in);
    write_reg(RegCntCrc, held);
    write_counter_event(data, strb, event_in);
    read_reg(RegCntCrc);
    if (read_data !== expected) begin
      fail($sformatf("counter %h, write %h strobes %b event %0d: reads %h, expected %h", held,
                     data, strb, event_in, read_data, expected));
    end
  endtask

  // Byte writes meet events, with carries through written and held bytes and saturation
  task automatic test_counters();
    logic [31:0] held;
    logic [31:0] data;
    $display("[%0d] counter writes with events", cycle);
    check_counter_write(32'h12FF_FFFF, 32'hAAFF_FF00, 4'b0110, 1'b1);
    check_counter_write(32'h0000_FF00, 32'h0000_00FF, 4'b0001, 1'b1);
    check_counter_write(32'h00FF_FFFE, 32'h0000_00FF, 4'b0001, 1'b1);
    check_counter_write(32'hFFFF_FFFF, 32'h7F00_0000, 4'b1000, 1'b1);
    check_counter_write(32'h0000_0000, 32'hFFFF_FFFF, 4'b1111, 1'b1);
    check_counter_write(32'hFFFF_FF00, 32'h0000_00FF, 4'b0001, 1'b1);
    check_counter_write(32'hFFFF_FF00, 32'h0000_00FF, 4'b0000, 1'b1);
    check_counter_write(32'h00FF_00FF, 32'hFF00_FF00, 4'b1010, 1'b0);

    // Random bytes, mostly all ones or all zeros so that carries run far
    repeat (200) begin
      for (int b = 0; b < 4; b++) begin
        held[8*b+:8] = ($urandom_range(0, 2) == 0) ? 8'($urandom) :
            ($urandom_range(0, 1) == 0 ? 8'hFF : 8'h00);
        data[8*b+:8] = ($urandom_range(0, 2) == 0) ? 8'($urandom) :
            ($urandom_range(0, 1) == 0 ? 8'hFF : 8'h00);
      end
      check_counter_write(held, data, 4'($urandom), 1'($urandom));
    end

    // Saturation without a write
    write_reg(RegCntCrc, 32'hFFFF_FFFF);
    pulse_events(corr_events_t'(8'h01), '0);
    expect_reg(RegCntCrc, 32'hFFFF_FFFF, "counter saturated");
  endtask

  // Pulse the warm reset with the setup cycle of an access in its last cycle
  task automatic apb_after_reset(bit write, logic [11:0] addr, logic [31:0] data);
    @(negedge clk);
    raw_rst_n = 1'b0;
    repeat (4) @(negedge clk);
    raw_rst_n = 1'b1;
    fork
      apb(write, addr, data, 4'hF);
      begin
        @(negedge clk);
        #0.2;
        if (rst_n) fail("setup cycle not in reset");
        @(negedge clk);
        #0.2;
        if (!rst_n) fail("access cycle still in reset");
      end
    join
  endtask

  // Reads show the value held in the setup cycle, and an access set up in the last cycle of the
  // warm reset completes in the first cycle after it
  task automatic test_setup_cycle();
    $display("[%0d] read value taken in the setup cycle", cycle);
    write_reg(RegCntCrc, 32'h10);

    // Count an event in the setup cycle of a read
    fork
      read_reg(RegCntCrc);
      begin
        @(negedge clk);
        corr_events = corr_events_t'(8'h01);
        @(negedge clk);
        corr_events = '0;
      end
    join
    if (read_data !== 32'h10) fail($sformatf("read over a setup-cycle event: %h", read_data));
    expect_reg(RegCntCrc, 32'h11, "counter after the event");

    $display("[%0d] accesses in the first cycle after the warm reset", cycle);
    apb_after_reset(1'b1, RegAckTimerLo, 32'h0000_3333);
    if (read_err) fail("write in the first cycle after reset: PSLVERR");
    expect_reg(RegAckTimerLo, 32'h0000_3333, "Ack timer written in the first cycle after reset");
    apb_after_reset(1'b0, RegAckTimerLo, '0);
    if (read_err || read_data !== 32'h0000_3333) begin
      fail($sformatf("read in the first cycle after reset: %h, PSLVERR %0d", read_data, read_err));
    end
    apb_after_reset(1'b0, 12'h0A4, '0);
    if (!read_err || read_data !== '0) begin
      fail("unmapped read in the first cycle after reset: no PSLVERR");
    end
  endtask

  // Release por_rst_ni with rst_ni high and write a sticky field with its setup phase wait + 1
  // cycles after the release. The power-on reset ends three rising edges after the release, so at
  // wait 1 the setup phase lies in the last cycle of the reset and the write must be kept. With
  // late_stage, por_meta_q is held for one more edge, as if it resolved a cycle after warm_first_q,
  // which the same rising edge released; any write must then be refused or kept. In every cycle
  // up to the end of the access, neither the functional reset, the sticky writes nor the ports
  // may be released before the power-on reset.
  task automatic por_release_write(bit late_stage, int unsigned wait_cycles, logic [31:0] value);
    longint write_cycle;
    bit write_err;
    bit access_done;
    @(negedge clk);
    raw_por_n = 1'b0;
    repeat (3) @(negedge clk);
    if (late_stage) force u_rst_ctrl.por_meta_q = 1'b0;
    raw_por_n = 1'b1;
    access_done = 1'b0;
    fork
      begin
        repeat (wait_cycles) @(negedge clk);
        apb(1'b1, RegAckTimerLo, value, 4'hF);
        access_done = 1'b1;
      end
      begin
        @(negedge clk);
        if (late_stage) release u_rst_ctrl.por_meta_q;
      end
      begin
        write_cycle = cycle + wait_cycles + 2;
        while (!access_done) begin
          #0.2;
          if ((rst_n || sticky_we || port_en) && !por_rst_n) begin
            fail($sformatf("cycle %0d: functional reset %0d, sticky writes %0d or ports %0d released before the power-on reset",
                           cycle, rst_n, sticky_we, port_en));
          end
          @(negedge clk);
        end
      end
    join
    write_err = read_err;
    if (!rst_n) @(posedge rst_n);
    read_reg(RegAckTimerLo);
    $display("[%0d] write of %h with its access phase at cycle %0d: PSLVERR %0d, ACK_TIMER reads %h",
             cycle, value, write_cycle, write_err, read_data);
    if (!write_err && read_data !== value) begin
      fail($sformatf("write at cycle %0d taken without PSLVERR and lost: ACK_TIMER reads %h",
                     write_cycle, read_data));
    end
    if (write_err && read_data !== AckTimerReset) begin
      fail($sformatf("refused write at cycle %0d changed ACK_TIMER to %h", write_cycle, read_data));
    end
    if (!late_stage && wait_cycles >= 1 && write_err) begin
      fail("write in the first cycle after the power-on reset refused");
    end
  endtask

  task automatic finish_test();
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  endtask

  task automatic test_por_late_stage();
    for (int unsigned wait_cycles = 0; wait_cycles <= 2; wait_cycles++) begin
      $display("[%0d] sticky write %0d cycles after por_rst_ni, both first stages in the same cycle",
               cycle, wait_cycles + 1);
      por_release_write(1'b0, wait_cycles, 32'h0000_3350 + wait_cycles);
      $display("[%0d] sticky write %0d cycles after por_rst_ni, por_meta_q a cycle late", cycle,
               wait_cycles + 1);
      por_release_write(1'b1, wait_cycles, 32'h0000_2260 + wait_cycles);
    end
  endtask

  initial begin
    cycle = 0;
    errors = 0;
    raw_por_n = 1'b0;
    raw_rst_n = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    ll_status = '0;
    phy_status = '0;
    corr_events = '0;
    uncorr_event = '0;
    proto_events = '0;
    fec_event = '0;
    ide_status = '0;
    $display("tb_csr: CacheEn %0d", CacheEn);
    repeat (3) @(negedge clk);
    raw_por_n = 1'b1;
    raw_rst_n = 1'b1;
    @(posedge rst_n);
    check_reset_values("power-on");
    if ($test$plusargs("ide_only")) begin
      test_ide();
      test_ide_resets();
      if (errors == 0) $display("TEST PASSED");
      else $display("TEST FAILED: %0d errors", errors);
      $finish;
    end
    if ($test$plusargs("por_late_stage")) begin
      test_por_late_stage();
      finish_test();
    end
    if ($test$plusargs("flit256_only")) begin
      test_flit256();
      if (errors == 0) $display("TEST PASSED");
      else $display("TEST FAILED: %0d errors", errors);
      $finish;
    end
    test_access_types();
    test_slverr();
    test_sticky();
    test_counters();
    test_setup_cycle();
    test_flit256();
    test_ide();
    test_ide_resets();
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
