// Host end of the link in the C model

module tb_hend
  import jy_reg_pkg::*;
  import tb_model_pkg::*;
#(
  parameter int unsigned PhyLanes = 18
) (
  input  logic                        clk_i,
  input  logic                        rst_ni,
  input  longint                      cycle_i,
  input  logic   [PhyLanes-1:0][31:0] lane_data_i,
  input  logic   [PhyLanes-1:0]       lane_lock_i,
  output logic   [PhyLanes-1:0][31:0] lane_data_o,
  input  logic                        sb_rx_i,
  output logic                        sb_tx_o,
  output logic                        link_down_o
);

  bit [575:0] rx_words;
  bit [575:0] tx_words;
  int         sb_tx;

  // Late start: the host end stays in reset for hold_cycles after the first release of rst_ni
  longint     hold_cycles = 0;
  longint     hold_end = -1;

  initial begin
    longint frames;
    void'($value$plusargs("far_hold=%d", hold_cycles));
    if (hold_cycles > 0) $display("hend: host end held in reset for %0d cycles after release", hold_cycles);
    if ($value$plusargs("hend_stale_frames=%d", frames)) jy_model_set("hend_stale_frames", frames);
    if ($test$plusargs("check_reports")) jy_model_set("hend_check_reports", 1);
  end

  // Device alone while the host end is held. Training restarts from HELLO at the HELLO time limit, so each
  // check falls half a limit after a restart. The APB tasks of the testbench top are free while it waits for
  // the link.
  localparam longint HelloLimit = 15_616;
  localparam logic [ApbDataWidth-1:0] StatusMask = 32'h0000_ff21;
  localparam logic [ApbDataWidth-1:0] CorrTrainRestart = 32'h0000_0100;
  localparam logic [ApbDataWidth-1:0] IrqCorr = 32'h0000_0002;

  task automatic expect_device(input logic [ApbAddrWidth-1:0] addr, input logic [ApbDataWidth-1:0] expected,
                               input logic [ApbDataWidth-1:0] mask, input string name);
    logic [ApbDataWidth-1:0] data;
    tb.apb_read(addr, data);
    $display("hend: %s reads %h at cycle %0d with the host end held", name, data, cycle_i);
    if ((data & mask) !== (expected & mask)) begin
      $error("hend: %s reads %h with the host end held, expected %h under mask %h", name, data, expected, mask);
    end
  endtask

  task automatic expect_irq(input logic level, input string when);
    repeat (2) @(posedge clk_i);
    if (tb.irq !== level) $error("hend: irq_o is %b %s, expected %b", tb.irq, when, level);
  endtask

  // Restart count, state fields and CORR_STATUS half a limit after the restarts-th restart
  task automatic check_alone(input longint restarts, input bit irq_checks);
    longint release_cycle;
    release_cycle = hold_end - hold_cycles;
    while (cycle_i < release_cycle + restarts * HelloLimit + HelloLimit / 2) @(posedge clk_i);
    expect_device(RegCntTrainRestart, 32'(restarts), '1, "CNT_TRAIN_RESTART");
    expect_device(RegLinkStatus, 32'h0000_1100, StatusMask, "LINK_STATUS");
    expect_device(RegCorrStatus, CorrTrainRestart, '1, "CORR_STATUS");
    if (!irq_checks) return;

    // Raise the interrupt with IRQ_ENABLE.CORR, then clear the status and see it fall
    if (restarts > 1) expect_irq(1'b1, "after the next restart with IRQ_ENABLE.CORR still set");
    tb.apb_write(RegIrqEnable, IrqCorr);
    expect_irq(1'b1, "with CORR_STATUS.TRAIN_RESTART and IRQ_ENABLE.CORR set");
    expect_device(RegIrqEnable, IrqCorr, '1, "IRQ_ENABLE");
    expect_device(RegIrqStatus, IrqCorr, IrqCorr, "IRQ_STATUS");
    tb.apb_write(RegCorrStatus, CorrTrainRestart);
    expect_irq(1'b0, "after CORR_STATUS was cleared");
    expect_device(RegCorrStatus, '0, '1, "CORR_STATUS after the clear");
  endtask

  initial begin
    int checks;
    if ($value$plusargs("far_hold_checks=%d", checks)) begin
      wait (hold_end >= 0);
      for (int restarts = 1; restarts <= checks; restarts++) check_alone(restarts, checks > 1);
      if (checks > 1) begin
        tb.apb_write(RegIrqEnable, '0);
        expect_irq(1'b0, "after IRQ_ENABLE was cleared");
      end
      if (cycle_i >= hold_end) $error("hend: the checks with the host end held ran past the hold");
      $display("hend: device checks with the host end held done at cycle %0d", cycle_i);
    end
  end

  // Lanes and sideband are registered, as at a link end's pins
  always @(posedge clk_i or negedge rst_ni) begin
    if (rst_ni && hold_end < 0) hold_end = cycle_i + hold_cycles;
    if (!rst_ni || cycle_i < hold_end) begin
      jy_hend_reset(1);
      lane_data_o <= '0;
      sb_tx_o <= 1'b1;
      link_down_o <= 1'b1;
    end else begin
      rx_words = 576'(lane_data_i);
      jy_hend_tick(cycle_i, rx_words, int'(lane_lock_i), int'(sb_rx_i), tx_words, sb_tx);
      lane_data_o <= tx_words[PhyLanes*32-1:0];
      sb_tx_o <= sb_tx[0];
      link_down_o <= jy_hend_link_down() != 0;
    end
  end

endmodule
