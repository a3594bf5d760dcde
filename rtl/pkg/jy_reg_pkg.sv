// Jerycho-C2C register fields

package jy_reg_pkg;

  import jy_pkg::*;

  localparam int unsigned ApbAddrWidth = 12;
  localparam int unsigned ApbDataWidth = 32;

  // Register offsets
  localparam logic [ApbAddrWidth-1:0] RegLlCapLo = 12'h000;
  localparam logic [ApbAddrWidth-1:0] RegLlCapHi = 12'h004;
  localparam logic [ApbAddrWidth-1:0] RegLlCtrlLo = 12'h008;
  localparam logic [ApbAddrWidth-1:0] RegLlCtrlHi = 12'h00C;
  localparam logic [ApbAddrWidth-1:0] RegRxCrdCtrlLo = 12'h010;
  localparam logic [ApbAddrWidth-1:0] RegRxCrdCtrlHi = 12'h014;
  localparam logic [ApbAddrWidth-1:0] RegRxCrdRetLo = 12'h018;
  localparam logic [ApbAddrWidth-1:0] RegRxCrdRetHi = 12'h01C;
  localparam logic [ApbAddrWidth-1:0] RegTxCrdLo = 12'h020;
  localparam logic [ApbAddrWidth-1:0] RegTxCrdHi = 12'h024;
  localparam logic [ApbAddrWidth-1:0] RegAckTimerLo = 12'h028;
  localparam logic [ApbAddrWidth-1:0] RegAckTimerHi = 12'h02C;
  localparam logic [ApbAddrWidth-1:0] RegDefeatureLo = 12'h030;
  localparam logic [ApbAddrWidth-1:0] RegDefeatureHi = 12'h034;
  localparam logic [ApbAddrWidth-1:0] RegLinkStatus = 12'h040;
  localparam logic [ApbAddrWidth-1:0] RegLaneStatus = 12'h044;
  localparam logic [ApbAddrWidth-1:0] RegLaneGood = 12'h048;
  localparam logic [ApbAddrWidth-1:0] RegLaneMap0 = 12'h04C;
  localparam logic [ApbAddrWidth-1:0] RegLaneMap1 = 12'h050;
  localparam logic [ApbAddrWidth-1:0] RegLaneMap2 = 12'h054;
  localparam logic [ApbAddrWidth-1:0] RegErrStatus = 12'h058;
  localparam logic [ApbAddrWidth-1:0] RegErrInfo = 12'h05C;
  localparam logic [ApbAddrWidth-1:0] RegCorrStatus = 12'h060;
  localparam logic [ApbAddrWidth-1:0] RegProtoStatus = 12'h064;
  localparam logic [ApbAddrWidth-1:0] RegIrqEnable = 12'h068;
  localparam logic [ApbAddrWidth-1:0] RegIrqStatus = 12'h06C;
  localparam logic [ApbAddrWidth-1:0] RegCntCrc = 12'h070;
  localparam logic [ApbAddrWidth-1:0] RegCntRetry = 12'h074;
  localparam logic [ApbAddrWidth-1:0] RegCntTimeout = 12'h078;
  localparam logic [ApbAddrWidth-1:0] RegCntPhyReinit = 12'h07C;
  localparam logic [ApbAddrWidth-1:0] RegCntRepair = 12'h080;
  localparam logic [ApbAddrWidth-1:0] RegCntDegrade = 12'h084;
  localparam logic [ApbAddrWidth-1:0] RegBuildConfig = 12'h088;
  localparam logic [ApbAddrWidth-1:0] RegTrainCtrl = 12'h08C;
  localparam logic [ApbAddrWidth-1:0] RegCntTrainRestart = 12'h090;
  localparam logic [ApbAddrWidth-1:0] RegFlitMode = 12'h094;
  localparam logic [ApbAddrWidth-1:0] RegCntFecCorr = 12'h098;
  localparam logic [ApbAddrWidth-1:0] RegCntFecUncorr = 12'h09C;
  localparam logic [ApbAddrWidth-1:0] RegFecLog = 12'h0A0;
  localparam logic [ApbAddrWidth-1:0] RegIdeCtrl = 12'h100;
  localparam logic [ApbAddrWidth-1:0] RegIdeEpoch = 12'h104;
  localparam logic [ApbAddrWidth-1:0] RegIdeStatus = 12'h108;
  localparam logic [ApbAddrWidth-1:0] RegIdeLog = 12'h10C;
  localparam logic [ApbAddrWidth-1:0] RegCntIdeTags = 12'h110;
  localparam logic [ApbAddrWidth-1:0] RegTxKey0 = 12'h120;
  localparam logic [ApbAddrWidth-1:0] RegTxKey1 = 12'h140;
  localparam logic [ApbAddrWidth-1:0] RegRxKey0 = 12'h160;
  localparam logic [ApbAddrWidth-1:0] RegRxKey1 = 12'h180;

  // Defaults
  localparam logic [7:0] AckForceDefault = 8'h10;
  localparam logic [9:0] FlushTimerDefault = 10'h020;
  localparam logic [CreditWidth-1:0] CrdCacheReqDefault = 10'd32;
  localparam logic [CreditWidth-1:0] CrdCacheRspDefault = 10'd64;
  localparam logic [CreditWidth-1:0] CrdCacheDataDefault = 10'd64;
  localparam logic [CreditWidth-1:0] CrdMemReqRspDefault = 10'd128;
  localparam logic [CreditWidth-1:0] CrdMemDataDefault = 10'd128;

  // Controls from the registers to the units
  typedef struct packed {
    logic                                   ll_reset;
    logic                                   ll_init_stall;
    logic                                   ll_crd_stall;
    logic [NumClasses-1:0][CreditWidth-1:0] rx_credits;
    logic [7:0]                             ack_force_threshold;
    logic [9:0]                             flush_timer;
    logic                                   mdh_disable;
    logic                                   retrain_request;
    logic [MaxPhyLanes-1:0]                 lane_disable;
    logic                                   flit256_en;
  } csr_ctrl_t;

  // Link encryption controls from the registers; tx_start and key_wr_valid are pulses
  typedef struct packed {
    logic        tx_start;
    logic        tx_slot;
    logic        required;
    logic [7:0]  epoch_len;
    logic [9:0]  idle_close;
    logic        key_wr_valid;
    logic        key_wr_bank;
    logic        key_wr_slot;
    logic [2:0]  key_wr_word;
    logic [31:0] key_wr_data;
    logic        key_wr_full;
  } ide_ctrl_t;

  // Link encryption status to the registers; write_refused, start_refused, unverified (set
  // IDE_LOG.UNVERIFIED) and tag_match are pulses
  typedef struct packed {
    logic       tx_active;
    logic       tx_key_slot;
    logic       tx_starting;
    logic       rx_active;
    logic       rx_key_slot;
    logic [1:0] tx_fresh;
    logic [1:0] rx_fresh;
    logic       write_refused;
    logic       start_refused;
    logic       unverified;
    logic       tag_match;
  } ide_status_t;

  // Link layer status to the registers
  typedef struct packed {
    logic [3:0]                             version_rcvd;
    logic [SeqWidth-1:0]                    wrap_rcvd;
    logic [RetryCountWidth-1:0]             num_retry_rcvd;
    logic [RetryCountWidth-1:0]             num_phy_reinit_rcvd;
    logic [SeqWidth-1:0]                    wr_ptr_rcvd;
    logic [SeqWidth-1:0]                    echo_eseq_rcvd;
    logic [SeqWidth-1:0]                    num_free_buf_rcvd;
    init_state_e                            init_state;
    logic [SeqWidth-1:0]                    retry_buffer_consumed;
    logic [NumClasses-1:0][CreditWidth-1:0] rx_credit_return;
    logic [NumClasses-1:0][CreditWidth-1:0] tx_credit;
    logic                                   ll_reset_busy;
    logic                                   link_up;
    logic                                   ll_active;
    logic                                   drain_busy;
  } ll_status_t;

  // Training and lane status to the registers
  typedef struct packed {
    logic [3:0]                              train_state;
    logic [3:0]                              timeout_state;
    logic                                    width_x8;
    logic                                    train_failed;
    logic [MaxPhyLanes-1:0]                  lanes_locked;
    logic [MaxPhyLanes-1:0]                  lanes_good;
    logic [Lanes-1:0][LaneIdWidth-1:0]       lane_map;
    logic                                    flit256_cap;
    logic                                    far_flit256_cap;
    logic                                    far_flit256_en;
    logic                                    flit256;
  } phy_status_t;

endpackage
