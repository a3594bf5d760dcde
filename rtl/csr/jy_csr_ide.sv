// Link encryption registers

`include "jy_assert.svh"

module jy_csr_ide
  import jy_reg_pkg::*;
  import jy_ide_pkg::*;
(
  input  logic                             clk_i,
  input  logic                             por_rst_ni,
  input  logic                             rst_ni,
  input  logic                             sticky_we_i,
  input  logic        [  ApbAddrWidth-1:0] paddr_i,
  input  logic        [  ApbDataWidth-1:0] pwdata_i,
  input  logic        [ApbDataWidth/8-1:0] pstrb_i,
  input  logic                             setup_i,
  input  logic                             write_en_i,
  output logic                             mapped_o,
  output logic        [  ApbDataWidth-1:0] read_value_o,
  output ide_ctrl_t                        ide_ctrl_o,
  // The register block counts the tag matches
  /* verilator lint_off UNUSEDSIGNAL */
  input  ide_status_t                      ide_status_i,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic                             irq_o
);

  localparam int unsigned KeySlotBytes = KeyWords * KeyWordWidth / 8;
  localparam int unsigned KeyRegionBytes = 2 * KeySlots * KeySlotBytes;
  localparam int unsigned StrobeBits = ApbDataWidth / 8;
  localparam int unsigned KeyIndexWidth = $clog2(KeyRegionBytes) - 2;

  // Field positions
  localparam int unsigned CtrlTxStart = 0;
  localparam int unsigned CtrlTxSlot = 1;
  localparam int unsigned CtrlRequired = 2;
  localparam int unsigned EpochLenLow = 0;
  localparam int unsigned IdleCloseLow = 16;
  localparam int unsigned StatusTxActive = 0;
  localparam int unsigned StatusTxKeySlot = 1;
  localparam int unsigned StatusTxStarting = 2;
  localparam int unsigned StatusRxActive = 4;
  localparam int unsigned StatusRxKeySlot = 5;
  localparam int unsigned StatusTxFresh = 8;
  localparam int unsigned StatusRxFresh = 10;
  localparam int unsigned StatusWriteRefused = 16;
  localparam int unsigned StatusStartRefused = 17;
  localparam int unsigned LogUnverified = 0;

  typedef logic [ApbDataWidth-1:0] word_t;

  // Bits that a write under the strobes changes
  function automatic word_t strobed(word_t data, logic [StrobeBits-1:0] strb);
    word_t result;
    for (int b = 0; b < StrobeBits; b++) result[8*b+:8] = strb[b] ? data[8*b+:8] : 8'h00;
    return result;
  endfunction

  function automatic word_t strobe_mask(logic [StrobeBits-1:0] strb);
    word_t result;
    for (int b = 0; b < StrobeBits; b++) result[8*b+:8] = {8{strb[b]}};
    return result;
  endfunction

  // Sticky fields
  logic                              required_q;
  logic      [    EpochLenWidth-1:0] epoch_len_q;
  logic      [   IdleCloseWidth-1:0] idle_close_q;
  logic                              unverified_q;

  // Functional fields and pulses
  logic                              tx_slot_q;
  logic                              tx_start_q;
  logic                              write_refused_q;
  logic                              start_refused_q;
  logic                              key_wr_valid_q;
  key_bank_e                         key_wr_bank_q;
  logic                              key_wr_slot_q;
  logic      [KeyWordIndexWidth-1:0] key_wr_word_q;
  logic      [     KeyWordWidth-1:0] key_wr_data_q;
  logic                              key_wr_full_q;

  // Decode the key words, four slots of eight words from TX_KEY0
  logic      [     ApbAddrWidth-1:0] key_offset;
  logic                              key_mapped;
  assign key_offset = paddr_i - RegTxKey0;
  assign key_mapped = (key_offset < ApbAddrWidth'(KeyRegionBytes)) && (paddr_i[1:0] == '0);

  logic register_mapped;
  always_comb begin
    unique case (paddr_i)
      RegIdeCtrl, RegIdeEpoch, RegIdeStatus, RegIdeLog: register_mapped = 1'b1;
      default: register_mapped = 1'b0;
    endcase
  end

  assign mapped_o = register_mapped || key_mapped;

  // Read the fields, the key words as zero
  always_comb begin
    read_value_o = '0;
    unique case (paddr_i)
      RegIdeCtrl: begin
        read_value_o[CtrlTxSlot]   = tx_slot_q;
        read_value_o[CtrlRequired] = required_q;
      end
      RegIdeEpoch: begin
        read_value_o[EpochLenLow+:EpochLenWidth]   = epoch_len_q;
        read_value_o[IdleCloseLow+:IdleCloseWidth] = idle_close_q;
      end
      RegIdeStatus: begin
        read_value_o[StatusTxActive] = ide_status_i.tx_active;
        read_value_o[StatusTxKeySlot] = ide_status_i.tx_key_slot;
        read_value_o[StatusTxStarting] = ide_status_i.tx_starting;
        read_value_o[StatusRxActive] = ide_status_i.rx_active;
        read_value_o[StatusRxKeySlot] = ide_status_i.rx_key_slot;
        read_value_o[StatusTxFresh+:KeySlots] = ide_status_i.tx_fresh;
        read_value_o[StatusRxFresh+:KeySlots] = ide_status_i.rx_fresh;
        read_value_o[StatusWriteRefused] = write_refused_q;
        read_value_o[StatusStartRefused] = start_refused_q;
      end
      RegIdeLog: read_value_o[LogUnverified] = unverified_q;
      default:   read_value_o = '0;
    endcase
  end

  // Decode the address in the setup cycle, as the counters do, so the access cycle only picks
  // These registers load in every cycle and need no reset, because a write needs the setup cycle
  // before it.
  logic                     ctrl_select_q;
  logic                     epoch_select_q;
  logic                     status_select_q;
  logic                     log_select_q;
  logic                     key_select_q;
  logic [KeyIndexWidth-1:0] key_index_q;

  always_ff @(posedge clk_i) begin
    ctrl_select_q   <= setup_i && (paddr_i == RegIdeCtrl);
    epoch_select_q  <= setup_i && (paddr_i == RegIdeEpoch);
    status_select_q <= setup_i && (paddr_i == RegIdeStatus);
    log_select_q    <= setup_i && (paddr_i == RegIdeLog);
    key_select_q    <= setup_i && key_mapped;
    key_index_q     <= key_offset[2+:KeyIndexWidth];
  end

  // Decode the write
  word_t written;
  word_t write_mask;
  logic  ctrl_write;
  logic  epoch_write;
  logic  status_write;
  logic  log_write;
  logic  key_write;
  assign written = strobed(pwdata_i, pstrb_i);
  assign write_mask = strobe_mask(pstrb_i);
  assign ctrl_write = write_en_i && ctrl_select_q;
  assign epoch_write = write_en_i && epoch_select_q;
  assign status_write = write_en_i && status_select_q;
  assign log_write = write_en_i && log_select_q;
  assign key_write = write_en_i && key_select_q;

  // Keep REQUIRED, EPOCH_LEN and IDLE_CLOSE over the functional reset
  always_ff @(posedge clk_i or negedge por_rst_ni) begin
    if (!por_rst_ni) begin
      required_q   <= 1'b0;
      epoch_len_q  <= EpochLenDefault;
      idle_close_q <= IdleCloseDefault;
    end else begin
      if (ctrl_write && write_mask[CtrlRequired]) required_q <= written[CtrlRequired];
      for (int i = 0; i < EpochLenWidth; i++) begin
        if (epoch_write && write_mask[EpochLenLow+i]) epoch_len_q[i] <= written[EpochLenLow+i];
      end
      for (int i = 0; i < IdleCloseWidth; i++) begin
        if (epoch_write && write_mask[IdleCloseLow+i]) idle_close_q[i] <= written[IdleCloseLow+i];
      end
    end
  end

  // Log an unverified epoch only while the block is out of reset, set winning over a clear
  always_ff @(posedge clk_i or negedge por_rst_ni) begin
    if (!por_rst_ni) begin
      unverified_q <= 1'b0;
    end else if (sticky_we_i) begin
      if (ide_status_i.unverified) begin
        unverified_q <= 1'b1;
      end else if (log_write && written[LogUnverified]) begin
        unverified_q <= 1'b0;
      end
    end
  end

  // Functional fields, start and key write pulses
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tx_slot_q <= 1'b0;
      tx_start_q <= 1'b0;
      write_refused_q <= 1'b0;
      start_refused_q <= 1'b0;
      key_wr_valid_q <= 1'b0;
      key_wr_bank_q <= BANK_TX;
      key_wr_slot_q <= 1'b0;
      key_wr_word_q <= '0;
      key_wr_data_q <= '0;
      key_wr_full_q <= 1'b0;
    end else begin
      tx_start_q <= ctrl_write && written[CtrlTxStart];
      if (ctrl_write && write_mask[CtrlTxSlot]) tx_slot_q <= written[CtrlTxSlot];

      if (ide_status_i.write_refused) begin
        write_refused_q <= 1'b1;
      end else if (status_write && written[StatusWriteRefused]) begin
        write_refused_q <= 1'b0;
      end
      if (ide_status_i.start_refused) begin
        start_refused_q <= 1'b1;
      end else if (status_write && written[StatusStartRefused]) begin
        start_refused_q <= 1'b0;
      end

      // Pass every key write on, with all four strobes as a full word
      key_wr_valid_q <= key_write;
      if (key_write) begin
        key_wr_bank_q <= key_bank_e'(key_index_q[KeyIndexWidth-1]);
        key_wr_slot_q <= key_index_q[KeyWordIndexWidth];
        key_wr_word_q <= key_index_q[KeyWordIndexWidth-1:0];
        key_wr_data_q <= pwdata_i;
        key_wr_full_q <= &pstrb_i;
      end
    end
  end

  // Drive the controls
  always_comb begin
    ide_ctrl_o = '0;
    ide_ctrl_o.tx_start = tx_start_q;
    ide_ctrl_o.tx_slot = tx_slot_q;
    ide_ctrl_o.required = required_q;
    ide_ctrl_o.epoch_len = epoch_len_q;
    ide_ctrl_o.idle_close = idle_close_q;
    ide_ctrl_o.key_wr_valid = key_wr_valid_q;
    ide_ctrl_o.key_wr_bank = key_wr_bank_q;
    ide_ctrl_o.key_wr_slot = key_wr_slot_q;
    ide_ctrl_o.key_wr_word = key_wr_word_q;
    ide_ctrl_o.key_wr_data = key_wr_data_q;
    ide_ctrl_o.key_wr_full = key_wr_full_q;
  end

  assign irq_o = unverified_q || write_refused_q || start_refused_q;

  // Pulses of one cycle, each from one accepted write
  `JY_ASSERT(start_pulse_a, tx_start_q |=> !tx_start_q)
  `JY_ASSERT(key_pulse_a, key_wr_valid_q |=> !key_wr_valid_q)
  `JY_ASSERT(start_from_write_a, tx_start_q |-> $past(ctrl_write))
  `JY_ASSERT(key_from_write_a, key_wr_valid_q |-> $past(key_write))
  `JY_ASSERT(write_out_of_reset_a, write_en_i |-> (rst_ni && sticky_we_i))
  `JY_ASSERT(ctrl_decode_a, ctrl_write == (write_en_i && (paddr_i == RegIdeCtrl)))
  `JY_ASSERT(epoch_decode_a, epoch_write == (write_en_i && (paddr_i == RegIdeEpoch)))
  `JY_ASSERT(status_decode_a, status_write == (write_en_i && (paddr_i == RegIdeStatus)))
  `JY_ASSERT(log_decode_a, log_write == (write_en_i && (paddr_i == RegIdeLog)))
  `JY_ASSERT(key_decode_a, key_write == (write_en_i && key_mapped))
  `JY_ASSERT(key_index_a, key_write |-> (key_index_q == key_offset[2+:KeyIndexWidth]))
  `JY_ASSERT(key_apart_a, !(register_mapped && key_mapped))
  `JY_ASSERT(unverified_set_a,
             (!unverified_q && !(sticky_we_i && ide_status_i.unverified)) |=> !unverified_q)
  `JY_ASSERT_CLK(sticky_known_a, !$isunknown
                 ({required_q, epoch_len_q, idle_close_q, unverified_q}), clk_i, por_rst_ni)

endmodule
