// =============================================================================
// mub_tb_regs_pkg.sv : register map as seen by the testbench
// =============================================================================

package mub_tb_regs_pkg;

  // ===========================================================================
  // Addresses
  // ===========================================================================
  localparam logic [11:0] REG_ID                 = 12'h000;
  localparam logic [11:0] REG_CMD                = 12'h004;
  localparam logic [11:0] REG_STATUS             = 12'h008;
  localparam logic [11:0] REG_IRQ_STATUS         = 12'h00C;
  localparam logic [11:0] REG_IRQ_ENABLE         = 12'h010;
  localparam logic [11:0] REG_ERROR              = 12'h014;
  localparam logic [11:0] REG_TIME_LO            = 12'h018;
  localparam logic [11:0] REG_TIME_HI            = 12'h01C;
  localparam logic [11:0] REG_TIME_LOAD_LO       = 12'h020;
  localparam logic [11:0] REG_TIME_LOAD_HI       = 12'h024;
  localparam logic [11:0] REG_TX_TIME_LO         = 12'h028;
  localparam logic [11:0] REG_TX_TIME_HI         = 12'h02C;
  localparam logic [11:0] REG_COMMIT_TIME_LO     = 12'h030;
  localparam logic [11:0] REG_COMMIT_TIME_HI     = 12'h034;
  localparam logic [11:0] REG_RX_COUNTS          = 12'h038;
  localparam logic [11:0] REG_RX_TS_LO           = 12'h03C;
  localparam logic [11:0] REG_RX_TS_HI           = 12'h040;
  localparam logic [11:0] REG_RX_STS             = 12'h044;
  localparam logic [11:0] REG_RX_STS_CTR         = 12'h048;
  localparam logic [11:0] REG_RX_AOA             = 12'h04C;
  localparam logic [11:0] REG_TXS_INFO           = 12'h050;
  localparam logic [11:0] REG_TXS_TIME_LO        = 12'h054;
  localparam logic [11:0] REG_TXS_TIME_HI        = 12'h058;
  localparam logic [11:0] REG_TXS_ANT_TIME_LO    = 12'h05C;
  localparam logic [11:0] REG_TXS_ANT_TIME_HI    = 12'h060;
  localparam logic [11:0] REG_TXS_POP            = 12'h064;
  localparam logic [11:0] REG_RX_AOA_INFO        = 12'h068;
  localparam logic [11:0] REG_FRAME_CFG          = 12'h080;
  localparam logic [11:0] REG_RF_CFG             = 12'h084;
  localparam logic [11:0] REG_ANT_DELAY          = 12'h088;
  localparam logic [11:0] REG_LISTEN_TIMEOUT     = 12'h08C;
  localparam logic [11:0] REG_TURNAROUND         = 12'h090;
  localparam logic [11:0] REG_ACT_FRAME_CFG      = 12'h0A0;
  localparam logic [11:0] REG_ACT_RF_CFG         = 12'h0A4;
  localparam logic [11:0] REG_ACT_ANT_DELAY      = 12'h0A8;
  localparam logic [11:0] REG_ACT_LISTEN_TIMEOUT = 12'h0AC;
  localparam logic [11:0] REG_ACT_TURNAROUND     = 12'h0B0;
  localparam logic [11:0] REG_ACT_STS_TX_CTR     = 12'h0B4;
  localparam logic [11:0] REG_ACT_STS_RX_CTR     = 12'h0B8;
  localparam logic [11:0] REG_DET_THRESHOLD      = 12'h0C0;
  localparam logic [11:0] REG_FP_CTRL            = 12'h0C4;
  localparam logic [11:0] REG_AGC_CTRL           = 12'h0C8;
  localparam logic [11:0] REG_STS_CTRL           = 12'h0CC;
  localparam logic [11:0] REG_CIR_CTRL           = 12'h0D0;
  localparam logic [11:0] REG_CIR_RE             = 12'h0D4;
  localparam logic [11:0] REG_CIR_IM             = 12'h0D8;
  localparam logic [11:0] REG_CIR_INFO           = 12'h0DC;
  localparam logic [11:0] REG_AOA_CFG            = 12'h0E0;
  localparam logic [11:0] REG_AOA_CAL            = 12'h0E4;
  localparam logic [11:0] REG_AOA_CAL_CTRL       = 12'h0E8;
  localparam logic [11:0] REG_AOA_CAL_RES        = 12'h0EC;
  localparam logic [11:0] REG_STS_KEY0           = 12'h100;
  localparam logic [11:0] REG_STS_TX_V0          = 12'h110;
  localparam logic [11:0] REG_STS_RX_V0          = 12'h120;

  localparam logic [31:0] ID_VALUE               = 32'h4D55_4201;

  // ===========================================================================
  // Fields
  // ===========================================================================
  // CMD
  localparam int CMD_TX_START     = 0;
  localparam int CMD_TX_START_AT  = 1;
  localparam int CMD_RX_START     = 2;
  localparam int CMD_RX_STOP      = 3;
  localparam int CMD_ABORT        = 4;
  localparam int CMD_COMMIT       = 8;
  localparam int CMD_COMMIT_AT    = 9;
  localparam int CMD_TIME_LOAD    = 16;

  // STATUS
  localparam int STATUS_STATE_LSB = 0;
  localparam int STATUS_PKT_READY = 3;
  localparam int STATUS_PENDING   = 4;
  localparam int STATUS_TIMED     = 5;
  localparam int STATUS_GEN_LSB   = 8;
  localparam int STATUS_TXS_LSB   = 16;
  localparam int STATUS_STS_READY = 22;
  localparam int STATUS_AOA_BUSY  = 23;

  // sequencer states
  localparam int STATE_IDLE       = 0;
  localparam int STATE_TX_WAIT    = 1;
  localparam int STATE_TX_SEND    = 2;
  localparam int STATE_TURNAROUND = 3;
  localparam int STATE_LISTEN     = 4;
  localparam int STATE_RX_FRAME   = 5;
  localparam int STATE_REARM      = 6;

  // IRQ_STATUS and ERROR
  localparam int IRQ_TX_DONE      = 0;
  localparam int IRQ_TX_FAIL      = 1;
  localparam int IRQ_RX_ACQ       = 2;
  localparam int IRQ_RX_SFD       = 3;
  localparam int IRQ_RX_DONE      = 4;
  localparam int IRQ_RX_HDR_ERR   = 5;
  localparam int IRQ_RX_TIMEOUT   = 6;
  localparam int IRQ_COMMIT       = 7;
  localparam int IRQ_ABORT        = 8;
  localparam int IRQ_ERROR        = 9;
  localparam int IRQ_AOA_CAL_DONE = 10;
  localparam int ERROR_RX_DROPPED = 2;
  localparam int ERROR_RX_CUT     = 3;
  localparam int ERROR_STS_KEY    = 4;
  localparam int ERROR_STS_LIMIT  = 5;

  // FRAME_CFG
  localparam int FRAME_RATE_LSB   = 0;
  localparam int FRAME_MHR_LSB    = 4;
  localparam int FRAME_STS_MODE   = 12;
  localparam int FRAME_STS_SEG    = 13;
  localparam int FRAME_AOA_MODE   = 15;
  localparam int FRAME_NREP_LSB   = 16;
  localparam int FRAME_NCIR_LSB   = 24;

  // RF_CFG
  localparam int RF_ANT_SEL       = 0;
  localparam int RF_CARRIER_LSB   = 8;
  localparam int RF_CONTINUOUS    = 16;
  localparam int RF_REARM         = 17;
  localparam int RF_TURNAROUND_EN = 18;

  // STS_CTRL and RX_STS
  localparam int STS_THRESH_LSB   = 0;
  localparam int STS_MIN_QUAL_LSB = 8;
  localparam int STS_TOL_LSB      = 16;
  localparam int STS_FLOOR_LSB    = 28;
  localparam int RX_STS_DIFF_LSB  = 0;
  localparam int RX_STS_QUAL_LSB  = 16;
  localparam int RX_STS_FAIL      = 24;
  localparam int RX_STS_AOA_INV   = 25;
  localparam int RX_STS_AOA_CLIP  = 26;

  // AOA_CAL_CTRL, AOA_CAL_RES, RX_AOA and RX_AOA_INFO
  localparam int AOA_CAL_START    = 0;
  localparam int AOA_CAL_LOAD     = 1;
  localparam int AOA_CAL_LOG2N    = 4;
  localparam int AOA_RES_MEAN     = 0;
  localparam int AOA_RES_COH      = 16;
  localparam int AOA_RES_DONE     = 31;
  localparam int RX_AOA_PDOA      = 0;
  localparam int RX_AOA_ANGLE     = 16;
  localparam int RX_AOA_MAG0      = 0;
  localparam int RX_AOA_MAG1      = 16;

  // TXS_INFO
  localparam int TXS_VALID        = 0;
  localparam int TXS_RESULT_LSB   = 1;
  localparam int TXS_ANT          = 4;
  localparam int TXS_GEN_LSB      = 8;
  localparam int TXS_OCTETS_LSB   = 16;
  localparam int TXS_COUNT_LSB    = 28;

  // CIR_CTRL and CIR_INFO
  localparam int CIR_BIN_LSB      = 0;
  localparam int CIR_PEAK_LSB     = 0;
  localparam int CIR_PAIRS_LSB    = 16;
  localparam int CIR_VALID        = 24;

  // TX results
  localparam int TXR_SENT         = 0;
  localparam int TXR_LATE         = 1;
  localparam int TXR_NO_PACKET    = 2;
  localparam int TXR_BAD_LEN      = 3;
  localparam int TXR_ABORTED      = 4;

  // reset values of the shadow and active banks
  localparam logic [31:0] FRAME_CFG_RESET = 32'h0810_0003;
  localparam logic [31:0] RF_CFG_RESET    = 32'h0000_0D00;
  localparam int          GENERATION_RESET = 0;
  localparam logic [31:0] STS_CTRL_RESET  = 32'h4020_2080;
  localparam logic [31:0] AOA_CFG_RESET   = 32'h0000_8000;

endpackage
