// =============================================================================
// mub_reg_pkg.sv : host register offsets, fields and private types
// =============================================================================

package mub_reg_pkg;

  import mub_pkg::*;

  // ---------------------------------------------------------------------------
  // Register offsets (byte addresses)
  // ---------------------------------------------------------------------------
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_CMD = 12'h004;
  localparam logic [11:0] REG_STATUS = 12'h008;
  localparam logic [11:0] REG_IRQ_STATUS = 12'h00C;
  localparam logic [11:0] REG_IRQ_ENABLE = 12'h010;
  localparam logic [11:0] REG_ERROR = 12'h014;
  localparam logic [11:0] REG_TIME_LO = 12'h018;
  localparam logic [11:0] REG_TIME_HI = 12'h01C;
  localparam logic [11:0] REG_TIME_LOAD_LO = 12'h020;
  localparam logic [11:0] REG_TIME_LOAD_HI = 12'h024;
  localparam logic [11:0] REG_TX_TIME_LO = 12'h028;
  localparam logic [11:0] REG_TX_TIME_HI = 12'h02C;
  localparam logic [11:0] REG_COMMIT_TIME_LO = 12'h030;
  localparam logic [11:0] REG_COMMIT_TIME_HI = 12'h034;
  localparam logic [11:0] REG_RX_COUNTS = 12'h038;
  localparam logic [11:0] REG_RX_TS_LO = 12'h03C;
  localparam logic [11:0] REG_RX_TS_HI = 12'h040;
  localparam logic [11:0] REG_RX_STS = 12'h044;
  localparam logic [11:0] REG_RX_STS_CTR = 12'h048;
  localparam logic [11:0] REG_RX_AOA = 12'h04C;
  localparam logic [11:0] REG_TXS_INFO = 12'h050;
  localparam logic [11:0] REG_TXS_TIME_LO = 12'h054;
  localparam logic [11:0] REG_TXS_TIME_HI = 12'h058;
  localparam logic [11:0] REG_TXS_ANT_TIME_LO = 12'h05C;
  localparam logic [11:0] REG_TXS_ANT_TIME_HI = 12'h060;
  localparam logic [11:0] REG_TXS_POP = 12'h064;
  localparam logic [11:0] REG_RX_AOA_INFO = 12'h068;
  localparam logic [11:0] REG_FRAME_CFG = 12'h080;
  localparam logic [11:0] REG_RF_CFG = 12'h084;
  localparam logic [11:0] REG_ANT_DELAY = 12'h088;
  localparam logic [11:0] REG_LISTEN_TIMEOUT = 12'h08C;
  localparam logic [11:0] REG_TURNAROUND = 12'h090;
  localparam logic [11:0] REG_ACT_FRAME_CFG = 12'h0A0;
  localparam logic [11:0] REG_ACT_RF_CFG = 12'h0A4;
  localparam logic [11:0] REG_ACT_ANT_DELAY = 12'h0A8;
  localparam logic [11:0] REG_ACT_LISTEN_TIMEOUT = 12'h0AC;
  localparam logic [11:0] REG_ACT_TURNAROUND = 12'h0B0;
  localparam logic [11:0] REG_ACT_STS_TX_CTR = 12'h0B4;
  localparam logic [11:0] REG_ACT_STS_RX_CTR = 12'h0B8;
  localparam logic [11:0] REG_DET_THRESHOLD = 12'h0C0;
  localparam logic [11:0] REG_FP_CTRL = 12'h0C4;
  localparam logic [11:0] REG_AGC_CTRL = 12'h0C8;
  localparam logic [11:0] REG_STS_CTRL = 12'h0CC;
  localparam logic [11:0] REG_CIR_CTRL = 12'h0D0;
  localparam logic [11:0] REG_CIR_RE = 12'h0D4;
  localparam logic [11:0] REG_CIR_IM = 12'h0D8;
  localparam logic [11:0] REG_CIR_INFO = 12'h0DC;
  localparam logic [11:0] REG_AOA_CFG = 12'h0E0;
  localparam logic [11:0] REG_AOA_CAL = 12'h0E4;
  localparam logic [11:0] REG_AOA_CAL_CTRL = 12'h0E8;
  localparam logic [11:0] REG_AOA_CAL_RES = 12'h0EC;
  localparam logic [11:0] REG_STS_KEY0 = 12'h100;
  localparam logic [11:0] REG_STS_KEY1 = 12'h104;
  localparam logic [11:0] REG_STS_KEY2 = 12'h108;
  localparam logic [11:0] REG_STS_KEY3 = 12'h10C;
  localparam logic [11:0] REG_STS_TX_V0 = 12'h110;
  localparam logic [11:0] REG_STS_TX_V1 = 12'h114;
  localparam logic [11:0] REG_STS_TX_V2 = 12'h118;
  localparam logic [11:0] REG_STS_TX_V3 = 12'h11C;
  localparam logic [11:0] REG_STS_RX_V0 = 12'h120;
  localparam logic [11:0] REG_STS_RX_V1 = 12'h124;
  localparam logic [11:0] REG_STS_RX_V2 = 12'h128;
  localparam logic [11:0] REG_STS_RX_V3 = 12'h12C;

  localparam logic [31:0] ID_VALUE = 32'h4D55_4201;

  // ---------------------------------------------------------------------------
  // Field positions
  // ---------------------------------------------------------------------------
  // CMD
  localparam int CMD_TX_START_BIT = 0;
  localparam int CMD_TX_START_AT_BIT = 1;
  localparam int CMD_RX_START_BIT = 2;
  localparam int CMD_RX_STOP_BIT = 3;
  localparam int CMD_ABORT_BIT = 4;
  localparam int CMD_COMMIT_BIT = 8;
  localparam int CMD_COMMIT_AT_BIT = 9;
  localparam int CMD_TIME_LOAD_BIT = 16;

  // STATUS
  localparam int STATUS_STATE_LSB = 0;
  localparam int STATUS_STATE_W = 3;
  localparam int STATUS_PKT_READY_BIT = 3;
  localparam int STATUS_PENDING_BIT = 4;
  localparam int STATUS_TIMED_BIT = 5;
  localparam int STATUS_GEN_LSB = 8;
  localparam int STATUS_GEN_W = 8;
  localparam int STATUS_TXS_COUNT_LSB = 16;
  localparam int STATUS_TXS_COUNT_W = 4;
  localparam int STATUS_RF_TX_EN_BIT = 20;
  localparam int STATUS_RF_RX_EN_BIT = 21;
  localparam int STATUS_STS_READY_BIT = 22;
  localparam int STATUS_AOA_CAL_BUSY_BIT = 23;

  // IRQ_STATUS and IRQ_ENABLE
  localparam int IRQ_TX_DONE_BIT = 0;
  localparam int IRQ_TX_FAIL_BIT = 1;
  localparam int IRQ_RX_ACQ_BIT = 2;
  localparam int IRQ_RX_SFD_BIT = 3;
  localparam int IRQ_RX_DONE_BIT = 4;
  localparam int IRQ_RX_HDR_ERR_BIT = 5;
  localparam int IRQ_RX_TIMEOUT_BIT = 6;
  localparam int IRQ_COMMIT_BIT = 7;
  localparam int IRQ_ABORT_BIT = 8;
  localparam int IRQ_ERROR_BIT = 9;
  localparam int IRQ_AOA_CAL_DONE_BIT = 10;
  localparam int IRQ_BITS = 11;

  // ERROR
  localparam int ERROR_TXS_OVERFLOW_BIT = 0;
  localparam int ERROR_CMD_IGNORED_BIT = 1;
  localparam int ERROR_RX_DROPPED_BIT = 2;
  localparam int ERROR_RX_CUT_BIT = 3;
  localparam int ERROR_STS_KEY_BIT = 4;
  localparam int ERROR_STS_LIMIT_BIT = 5;
  localparam int ERROR_BITS = 6;

  // Upper time words (TIME_HI, TIME_LOAD_HI, TX_TIME_HI, COMMIT_TIME_HI, TXS_*_HI)
  localparam int TIME_HI_LSB = 0;
  localparam int TIME_HI_W = 8;

  // RX_COUNTS
  localparam int RX_COUNTS_FRAMES_LSB = 0;
  localparam int RX_COUNTS_FRAMES_W = 8;
  localparam int RX_COUNTS_HDR_ERRORS_LSB = 8;
  localparam int RX_COUNTS_HDR_ERRORS_W = 8;
  localparam int RX_COUNTS_FALSE_ALARMS_LSB = 16;
  localparam int RX_COUNTS_FALSE_ALARMS_W = 8;
  localparam int RX_COUNTS_DROPS_LSB = 24;
  localparam int RX_COUNTS_DROPS_W = 8;

  // RX_TS_HI
  localparam int RX_TS_INVALID_BIT = 8;
  localparam int RX_TS_FP_OFFSET_LSB = 16;
  localparam int RX_TS_FP_OFFSET_W = 16;

  // RX_STS
  localparam int RX_STS_DIFF_LSB = 0;
  localparam int RX_STS_DIFF_W = 12;
  localparam int RX_STS_QUALITY_LSB = 16;
  localparam int RX_STS_QUALITY_W = 8;
  localparam int RX_STS_FAIL_BIT = 24;
  localparam int RX_STS_AOA_INVALID_BIT = 25;
  localparam int RX_STS_AOA_CLIP_BIT = 26;

  // RX_AOA
  localparam int RX_AOA_PDOA_LSB = 0;
  localparam int RX_AOA_PDOA_W = 16;
  localparam int RX_AOA_ANGLE_LSB = 16;
  localparam int RX_AOA_ANGLE_W = 16;

  // RX_AOA_INFO
  localparam int RX_AOA_INFO_MAG0_LSB = 0;
  localparam int RX_AOA_INFO_MAG0_W = 16;
  localparam int RX_AOA_INFO_MAG1_LSB = 16;
  localparam int RX_AOA_INFO_MAG1_W = 16;

  // RX_STS_CTR
  localparam int RX_STS_CTR_LSB = 0;
  localparam int RX_STS_CTR_W = 32;

  // ACT_STS_TX_CTR and ACT_STS_RX_CTR
  localparam int ACT_STS_CTR_LSB = 0;
  localparam int ACT_STS_CTR_W = 32;

  // TXS_INFO
  localparam int TXS_VALID_BIT = 0;
  localparam int TXS_RESULT_LSB = 1;
  localparam int TXS_RESULT_W = 3;
  localparam int TXS_ANT_BIT = 4;
  localparam int TXS_GEN_LSB = 8;
  localparam int TXS_GEN_W = 8;
  localparam int TXS_OCTETS_LSB = 16;
  localparam int TXS_OCTETS_W = 11;
  localparam int TXS_COUNT_LSB = 28;
  localparam int TXS_COUNT_W = 4;

  // FRAME_CFG
  localparam int FRAME_CFG_RATE_LSB = 0;
  localparam int FRAME_CFG_RATE_W = 3;
  localparam int FRAME_CFG_MHR_LEN_LSB = 4;
  localparam int FRAME_CFG_MHR_LEN_W = 5;
  localparam int FRAME_CFG_STS_MODE_BIT = 12;
  localparam int FRAME_CFG_STS_SEG_LSB = 13;
  localparam int FRAME_CFG_STS_SEG_W = 2;
  localparam int FRAME_CFG_AOA_MODE_BIT = 15;
  localparam int FRAME_CFG_N_REP_LSB = 16;
  localparam int FRAME_CFG_N_REP_W = 8;
  localparam int FRAME_CFG_N_CIR_LSB = 24;
  localparam int FRAME_CFG_N_CIR_W = 7;

  // RF_CFG
  localparam int RF_CFG_ANT_SEL_BIT = 0;
  localparam int RF_CFG_CARRIER_RATIO2_LSB = 8;
  localparam int RF_CFG_CARRIER_RATIO2_W = 5;
  localparam int RF_CFG_RX_CONTINUOUS_BIT = 16;
  localparam int RF_CFG_RX_REARM_BIT = 17;
  localparam int RF_CFG_TURNAROUND_EN_BIT = 18;

  // ANT_DELAY
  localparam int ANT_DELAY0_LSB = 0;
  localparam int ANT_DELAY0_W = 16;
  localparam int ANT_DELAY1_LSB = 16;
  localparam int ANT_DELAY1_W = 16;

  // LISTEN_TIMEOUT
  localparam int LISTEN_TIMEOUT_LSB = 0;
  localparam int LISTEN_TIMEOUT_W = 32;

  // TURNAROUND
  localparam int TURNAROUND_DELAY_LSB = 0;
  localparam int TURNAROUND_DELAY_W = 24;

  // DET_THRESHOLD
  localparam int DET_THRESHOLD_LSB = 0;
  localparam int DET_THRESHOLD_W = 16;

  // FP_CTRL
  localparam int FP_FACTOR_LSB = 0;
  localparam int FP_FACTOR_W = 8;
  localparam int FP_WINDOW_LSB = 8;
  localparam int FP_WINDOW_W = 7;

  // AGC_CTRL
  localparam int AGC_ENABLE_BIT = 0;
  localparam int AGC_TARGET_LSB = 8;
  localparam int AGC_TARGET_W = 8;
  localparam int AGC_BLANK_LSB = 16;
  localparam int AGC_BLANK_W = 6;
  localparam int AGC_GAIN_MANUAL_LSB = 24;
  localparam int AGC_GAIN_MANUAL_W = 6;

  // STS_CTRL
  localparam int STS_CTRL_THRESH_LSB = 0;
  localparam int STS_CTRL_THRESH_W = 8;
  localparam int STS_CTRL_MIN_QUAL_LSB = 8;
  localparam int STS_CTRL_MIN_QUAL_W = 8;
  localparam int STS_CTRL_TOL_LSB = 16;
  localparam int STS_CTRL_TOL_W = 11;
  localparam int STS_CTRL_FLOOR_LSB = 28;
  localparam int STS_CTRL_FLOOR_W = 3;

  // CIR_CTRL
  localparam int CIR_CTRL_BIN_LSB = 0;
  localparam int CIR_CTRL_BIN_W = 10;

  // CIR_RE and CIR_IM
  localparam int CIR_RE_LSB = 0;
  localparam int CIR_RE_W = 32;
  localparam int CIR_IM_LSB = 0;
  localparam int CIR_IM_W = 32;

  // CIR_INFO
  localparam int CIR_INFO_PEAK_BIN_LSB = 0;
  localparam int CIR_INFO_PEAK_BIN_W = 10;
  localparam int CIR_INFO_PAIRS_LSB = 16;
  localparam int CIR_INFO_PAIRS_W = 7;
  localparam int CIR_INFO_VALID_BIT = 24;

  // AOA_CFG
  localparam int AOA_CFG_SPACING_LSB = 0;
  localparam int AOA_CFG_SPACING_W = 16;

  // AOA_CAL
  localparam int AOA_CAL_PHASE_LSB = 0;
  localparam int AOA_CAL_PHASE_W = 16;

  // AOA_CAL_CTRL
  localparam int AOA_CAL_CTRL_START_BIT = 0;
  localparam int AOA_CAL_CTRL_LOAD_BIT = 1;
  localparam int AOA_CAL_CTRL_LOG2N_LSB = 4;
  localparam int AOA_CAL_CTRL_LOG2N_W = 4;

  // AOA_CAL_RES
  localparam int AOA_CAL_RES_MEAN_LSB = 0;
  localparam int AOA_CAL_RES_MEAN_W = 16;
  localparam int AOA_CAL_RES_COHERENCE_LSB = 16;
  localparam int AOA_CAL_RES_COHERENCE_W = 8;
  localparam int AOA_CAL_RES_DONE_BIT = 31;

  // ---------------------------------------------------------------------------
  // Frame setting limits
  // ---------------------------------------------------------------------------
  localparam int LIMIT_RATE_MAX = 5;
  localparam int LIMIT_MHR_LEN_MAX = 16;
  localparam int LIMIT_N_REP_MIN = 16;
  localparam int LIMIT_N_REP_MAX = 128;
  localparam int LIMIT_N_CIR_MIN = 2;
  localparam int LIMIT_N_CIR_MAX = 64;
  localparam int LIMIT_N_REP_MARGIN = 8;
  localparam int LIMIT_CARRIER_RATIO2_MIN = 6;
  localparam int LIMIT_CARRIER_RATIO2_MAX = 16;
  localparam int LIMIT_STS_SEG_MAX = 2;

  function automatic logic [31:0] field_mask(input int lsb, input int width);
    return ((32'd1 << width) - 32'd1) << lsb;
  endfunction

  // ---------------------------------------------------------------------------
  // Reset values
  // ---------------------------------------------------------------------------
  localparam logic [2:0] RST_RATE = 3'd3;
  localparam logic [4:0] RST_MHR_LEN = 5'd0;
  localparam logic [7:0] RST_N_REP = 8'd16;
  localparam logic [6:0] RST_N_CIR = 7'd8;
  localparam logic [4:0] RST_CARRIER_RATIO2 = 5'd13;
  localparam logic [15:0] RST_DET_THRESHOLD = 16'h0800;
  localparam logic [7:0] RST_FP_FACTOR = 8'h40;
  localparam logic [6:0] RST_FP_WINDOW = 7'd64;
  localparam logic RST_AGC_ENABLE = 1'b1;
  localparam logic [7:0] RST_AGC_TARGET = 8'd128;
  localparam logic [5:0] RST_AGC_BLANK = 6'd32;
  localparam logic [5:0] RST_GAIN_MANUAL = 6'd32;
  localparam logic [7:0] RST_STS_THRESH = 8'h80;
  localparam logic [7:0] RST_STS_MIN_QUAL = 8'h20;
  localparam logic [10:0] RST_STS_TOL = 11'h020;
  localparam logic [2:0] RST_STS_FLOOR = 3'd4;
  localparam logic [15:0] RST_AOA_SPACING = 16'h8000;

  localparam mub_cfg_s RST_BANK = '{
      gen: 8'd0,
      rate: RST_RATE,
      mhr_len: RST_MHR_LEN,
      n_rep: RST_N_REP,
      n_cir: RST_N_CIR,
      ant_sel: 1'b0,
      ant_delay0: 16'd0,
      ant_delay1: 16'd0,
      listen_timeout: 32'd0,
      carrier_ratio2: RST_CARRIER_RATIO2,
      rx_continuous: 1'b0,
      rx_rearm: 1'b0,
      turnaround_en: 1'b0,
      turnaround_delay: 24'd0,
      sts_mode: 1'b0,
      sts_seg: 2'd0,
      aoa_mode: 1'b0
  };

  // ---------------------------------------------------------------------------
  // Sequencer states (STATUS.STATE)
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    SEQ_IDLE     = 3'd0,
    SEQ_TX_WAIT  = 3'd1,
    SEQ_TX_SEND  = 3'd2,
    SEQ_TURN     = 3'd3,
    SEQ_LISTEN   = 3'd4,
    SEQ_RX_FRAME = 3'd5,
    SEQ_REARM    = 3'd6
  } mub_seq_state_e;

  // ---------------------------------------------------------------------------
  // TX status record results (TXS_INFO.RESULT)
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    TXS_SENT      = 3'd0,
    TXS_LATE      = 3'd1,
    TXS_NO_PACKET = 3'd2,
    TXS_BAD_LEN   = 3'd3,
    TXS_ABORTED   = 3'd4
  } mub_txs_result_e;

  localparam int TXS_DEPTH = 8;

  // ---------------------------------------------------------------------------
  // STS key and counter values of one bank, with their written flags
  // ---------------------------------------------------------------------------
  // Values as the generators take them, byte 0 in bits 127:120
  typedef struct packed {
    logic [AES_W-1:0] key;
    logic [AES_W-1:0] tx_v;
    logic [AES_W-1:0] rx_v;
    logic             key_wr;
    logic             tx_v_wr;
    logic             rx_v_wr;
  } mub_sts_bank_s;

  localparam int STS_WORDS = AES_W / 32;

  typedef struct packed {
    mub_txs_result_e   result;
    logic              ant;
    logic [7:0]        gen;
    logic [10:0]       octets;
    logic [SIDX_W-1:0] sfd_sidx;
    logic [TIME_W-1:0] ant_time;
  } mub_txs_rec_s;

  // ---------------------------------------------------------------------------
  // Register block to the rest of the host
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic tx_start;
    logic tx_start_at;
    logic rx_start;
    logic rx_stop;
    logic abort_all;
    logic commit;
    logic commit_at;
    logic time_load;
    logic txs_pop;
  } mub_host_cmd_s;

  // Programmed times as sample indices, bits 5:0 of the registers dropped
  typedef struct packed {
    logic [SIDX_W-1:0] time_load;
    logic [SIDX_W-1:0] tx_time;
    logic [SIDX_W-1:0] commit_time;
  } mub_host_times_s;

  // Events that set IRQ, ERROR and RX_COUNTS bits
  typedef struct packed {
    logic tx_done;
    logic tx_fail;
    logic rx_timeout;
    logic commit;
    logic aborted;
    logic txs_overflow;
    logic cmd_ignored;
    logic sts_key;
    logic sts_limit;
  } mub_host_evt_s;

  // Read-only values seen through the register port
  typedef struct packed {
    logic [2:0]   state;
    logic         pending;
    logic         timed;
    logic [3:0]   txs_count;
    logic         rf_tx_en;
    logic         rf_rx_en;
    mub_txs_rec_s txs_head;
    mub_cfg_s     active;
    logic         sts_ready;
    logic [31:0]  sts_tx_ctr;
    logic [31:0]  sts_rx_ctr;
  } mub_host_view_s;

endpackage
