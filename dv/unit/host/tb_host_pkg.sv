// =============================================================================
// tb_host_pkg.sv : host register map as the testbench expects it
// =============================================================================

package tb_host_pkg;

  // ===========================================================================
  // Offsets
  // ===========================================================================
  localparam logic [11:0] A_ID = 12'h000;
  localparam logic [11:0] A_CMD = 12'h004;
  localparam logic [11:0] A_STATUS = 12'h008;
  localparam logic [11:0] A_IRQ_STATUS = 12'h00C;
  localparam logic [11:0] A_IRQ_ENABLE = 12'h010;
  localparam logic [11:0] A_ERROR = 12'h014;
  localparam logic [11:0] A_TIME_LO = 12'h018;
  localparam logic [11:0] A_TIME_HI = 12'h01C;
  localparam logic [11:0] A_TIME_LOAD_LO = 12'h020;
  localparam logic [11:0] A_TIME_LOAD_HI = 12'h024;
  localparam logic [11:0] A_TX_TIME_LO = 12'h028;
  localparam logic [11:0] A_TX_TIME_HI = 12'h02C;
  localparam logic [11:0] A_COMMIT_TIME_LO = 12'h030;
  localparam logic [11:0] A_COMMIT_TIME_HI = 12'h034;
  localparam logic [11:0] A_RX_COUNTS = 12'h038;
  localparam logic [11:0] A_RX_TS_LO = 12'h03C;
  localparam logic [11:0] A_RX_TS_HI = 12'h040;
  localparam logic [11:0] A_RX_STS = 12'h044;
  localparam logic [11:0] A_RX_STS_CTR = 12'h048;
  localparam logic [11:0] A_RX_AOA = 12'h04C;
  localparam logic [11:0] A_TXS_INFO = 12'h050;
  localparam logic [11:0] A_TXS_TIME_LO = 12'h054;
  localparam logic [11:0] A_TXS_TIME_HI = 12'h058;
  localparam logic [11:0] A_TXS_ANT_TIME_LO = 12'h05C;
  localparam logic [11:0] A_TXS_ANT_TIME_HI = 12'h060;
  localparam logic [11:0] A_TXS_POP = 12'h064;
  localparam logic [11:0] A_RX_AOA_INFO = 12'h068;
  localparam logic [11:0] A_FRAME_CFG = 12'h080;
  localparam logic [11:0] A_RF_CFG = 12'h084;
  localparam logic [11:0] A_ANT_DELAY = 12'h088;
  localparam logic [11:0] A_LISTEN_TIMEOUT = 12'h08C;
  localparam logic [11:0] A_TURNAROUND = 12'h090;
  localparam logic [11:0] A_ACT_BASE = 12'h0A0;
  localparam logic [11:0] A_ACT_STS_TX_CTR = 12'h0B4;
  localparam logic [11:0] A_ACT_STS_RX_CTR = 12'h0B8;
  localparam logic [11:0] A_DET_THRESHOLD = 12'h0C0;
  localparam logic [11:0] A_FP_CTRL = 12'h0C4;
  localparam logic [11:0] A_AGC_CTRL = 12'h0C8;
  localparam logic [11:0] A_STS_CTRL = 12'h0CC;
  localparam logic [11:0] A_CIR_CTRL = 12'h0D0;
  localparam logic [11:0] A_CIR_RE = 12'h0D4;
  localparam logic [11:0] A_CIR_IM = 12'h0D8;
  localparam logic [11:0] A_CIR_INFO = 12'h0DC;
  localparam logic [11:0] A_AOA_CFG = 12'h0E0;
  localparam logic [11:0] A_AOA_CAL = 12'h0E4;
  localparam logic [11:0] A_AOA_CAL_CTRL = 12'h0E8;
  localparam logic [11:0] A_AOA_CAL_RES = 12'h0EC;
  localparam logic [11:0] A_STS_KEY0 = 12'h100;
  localparam logic [11:0] A_STS_TX_V0 = 12'h110;
  localparam logic [11:0] A_STS_RX_V0 = 12'h120;

  // ===========================================================================
  // Command, status and event bits
  // ===========================================================================
  localparam logic [31:0] C_TX_START = 32'h0000_0001;
  localparam logic [31:0] C_TX_START_AT = 32'h0000_0002;
  localparam logic [31:0] C_RX_START = 32'h0000_0004;
  localparam logic [31:0] C_RX_STOP = 32'h0000_0008;
  localparam logic [31:0] C_ABORT = 32'h0000_0010;
  localparam logic [31:0] C_COMMIT = 32'h0000_0100;
  localparam logic [31:0] C_COMMIT_AT = 32'h0000_0200;
  localparam logic [31:0] C_TIME_LOAD = 32'h0001_0000;

  localparam int ST_IDLE = 0;
  localparam int ST_TX_WAIT = 1;
  localparam int ST_TX_SEND = 2;
  localparam int ST_TURN = 3;
  localparam int ST_LISTEN = 4;
  localparam int ST_RX_FRAME = 5;
  localparam int ST_REARM = 6;

  localparam int I_TX_DONE = 0;
  localparam int I_TX_FAIL = 1;
  localparam int I_RX_ACQ = 2;
  localparam int I_RX_SFD = 3;
  localparam int I_RX_DONE = 4;
  localparam int I_RX_HDR_ERR = 5;
  localparam int I_RX_TIMEOUT = 6;
  localparam int I_COMMIT = 7;
  localparam int I_ABORT = 8;
  localparam int I_ERROR = 9;
  localparam int I_AOA_CAL_DONE = 10;

  localparam int E_TXS_OVERFLOW = 0;
  localparam int E_CMD_IGNORED = 1;
  localparam int E_RX_DROPPED = 2;
  localparam int E_RX_CUT = 3;
  localparam int E_STS_KEY = 4;
  localparam int E_STS_LIMIT = 5;

  localparam int S_STS_READY = 22;
  localparam int S_AOA_CAL_BUSY = 23;

  localparam int RX_STS_AOA_INVALID = 25;
  localparam int RX_STS_AOA_CLIP = 26;
  localparam int FRAME_AOA_MODE = 15;

  localparam int R_SENT = 0;
  localparam int R_LATE = 1;
  localparam int R_NO_PACKET = 2;
  localparam int R_BAD_LEN = 3;
  localparam int R_ABORTED = 4;

  // ===========================================================================
  // Register table: address, writable bits, reset value, read-only flag
  // ===========================================================================
  typedef struct {
    string       name;
    logic [11:0] addr;
    logic [31:0] mask;
    logic [31:0] reset;
    bit          read_only;
  } reg_desc_t;

  localparam int PLAIN_REGS = 26;

  function automatic reg_desc_t plain_reg(input int index);
    reg_desc_t table_[PLAIN_REGS];
    table_[0]  = '{"FRAME_CFG", A_FRAME_CFG, 32'h7FFF_F1F7, 32'h0810_0003, 1'b0};
    table_[1]  = '{"RF_CFG", A_RF_CFG, 32'h0007_1F01, 32'h0000_0D00, 1'b0};
    table_[2]  = '{"ANT_DELAY", A_ANT_DELAY, 32'hFFFF_FFFF, 32'h0, 1'b0};
    table_[3]  = '{"LISTEN_TIMEOUT", A_LISTEN_TIMEOUT, 32'hFFFF_FFFF, 32'h0, 1'b0};
    table_[4]  = '{"TURNAROUND", A_TURNAROUND, 32'h00FF_FFFF, 32'h0, 1'b0};
    table_[5]  = '{"DET_THRESHOLD", A_DET_THRESHOLD, 32'h0000_FFFF, 32'h0000_0800, 1'b0};
    table_[6]  = '{"FP_CTRL", A_FP_CTRL, 32'h0000_7FFF, 32'h0000_4040, 1'b0};
    table_[7]  = '{"AGC_CTRL", A_AGC_CTRL, 32'h3F3F_FF01, 32'h2020_8001, 1'b0};
    table_[8]  = '{"TIME_LOAD_LO", A_TIME_LOAD_LO, 32'hFFFF_FFFF, 32'h0, 1'b0};
    table_[9]  = '{"TIME_LOAD_HI", A_TIME_LOAD_HI, 32'h0000_00FF, 32'h0, 1'b0};
    table_[10] = '{"TX_TIME_LO", A_TX_TIME_LO, 32'hFFFF_FFFF, 32'h0, 1'b0};
    table_[11] = '{"TX_TIME_HI", A_TX_TIME_HI, 32'h0000_00FF, 32'h0, 1'b0};
    table_[12] = '{"COMMIT_TIME_LO", A_COMMIT_TIME_LO, 32'hFFFF_FFFF, 32'h0, 1'b0};
    table_[13] = '{"COMMIT_TIME_HI", A_COMMIT_TIME_HI, 32'h0000_00FF, 32'h0, 1'b0};
    table_[14] = '{"IRQ_ENABLE", A_IRQ_ENABLE, 32'h0000_07FF, 32'h0, 1'b0};
    table_[15] = '{"STS_CTRL", A_STS_CTRL, 32'h77FF_FFFF, 32'h4020_2080, 1'b0};
    for (int i = 0; i < 4; i++) begin
      table_[16+i] = '{$sformatf("STS_TX_V%0d", i), A_STS_TX_V0 + 12'(4 * i), 32'hFFFF_FFFF, 32'h0,
                       1'b0};
      table_[20+i] = '{$sformatf("STS_RX_V%0d", i), A_STS_RX_V0 + 12'(4 * i), 32'hFFFF_FFFF, 32'h0,
                       1'b0};
    end
    table_[24] = '{"AOA_CFG", A_AOA_CFG, 32'h0000_FFFF, 32'h0000_8000, 1'b0};
    table_[25] = '{"AOA_CAL", A_AOA_CAL, 32'h0000_FFFF, 32'h0, 1'b0};
    return table_[index];
  endfunction

  localparam int RO_REGS = 23;

  function automatic logic [11:0] ro_addr(input int index);
    logic [11:0] table_[RO_REGS];
    table_ = '{
        A_ID,
        A_STATUS,
        A_TIME_LO,
        A_TIME_HI,
        A_RX_TS_LO,
        A_RX_TS_HI,
        A_TXS_INFO,
        A_TXS_TIME_LO,
        A_TXS_TIME_HI,
        A_TXS_ANT_TIME_LO,
        A_TXS_ANT_TIME_HI,
        A_ACT_BASE,
        A_ACT_BASE + 12'h4,
        A_ACT_BASE + 12'h8,
        A_ACT_BASE + 12'hC,
        A_ACT_BASE + 12'h10,
        A_RX_STS,
        A_RX_STS_CTR,
        A_ACT_STS_TX_CTR,
        A_ACT_STS_RX_CTR,
        A_RX_AOA,
        A_RX_AOA_INFO,
        A_AOA_CAL_RES
    };
    return table_[index];
  endfunction

  // ===========================================================================
  // Frame settings as software writes them
  // ===========================================================================
  typedef struct packed {
    logic [2:0]  rate;
    logic [4:0]  mhr_len;
    logic [7:0]  n_rep;
    logic [6:0]  n_cir;
    logic        ant_sel;
    logic [4:0]  carrier_ratio2;
    logic        rx_continuous;
    logic        rx_rearm;
    logic        turnaround_en;
    logic [15:0] ant_delay0;
    logic [15:0] ant_delay1;
    logic [31:0] listen_timeout;
    logic [23:0] turnaround_delay;
    logic        sts_mode;
    logic [1:0]  sts_seg;
    logic        aoa_mode;
  } tb_bank_t;

  function automatic tb_bank_t reset_bank();
    tb_bank_t b;
    b = '0;
    b.rate = 3'd3;
    b.n_rep = 8'd16;
    b.n_cir = 7'd8;
    b.carrier_ratio2 = 5'd13;
    return b;
  endfunction

  function automatic logic [31:0] frame_word(input tb_bank_t b);
    return 32'(b.rate) | (32'(b.mhr_len) << 4) | (32'(b.sts_mode) << 12) | (32'(b.sts_seg) << 13)
      | (32'(b.aoa_mode) << FRAME_AOA_MODE) | (32'(b.n_rep) << 16) | (32'(b.n_cir) << 24);
  endfunction

  function automatic logic [31:0] rf_word(input tb_bank_t b);
    return 32'(b.ant_sel) | (32'(b.carrier_ratio2) << 8) | (32'(b.rx_continuous) << 16)
      | (32'(b.rx_rearm) << 17) | (32'(b.turnaround_en) << 18);
  endfunction

  // ===========================================================================
  // Limits of the frame settings
  // ===========================================================================
  function automatic bit frame_word_ok(input logic [31:0] word);
    int rate;
    int mhr_len;
    int n_rep;
    int n_cir;
    int sts_seg;
    sts_seg = int'(word[14:13]);
    rate    = int'(word[2:0]);
    mhr_len = int'(word[8:4]);
    n_rep   = int'(word[23:16]);
    n_cir   = int'(word[30:24]);
    return rate <= 5 && mhr_len <= 16 && n_rep >= 16 && n_rep <= 128 && n_cir >= 2 && n_cir <= 64
      && n_cir % 2 == 0 && n_rep >= n_cir + 8 && sts_seg <= 2;
  endfunction

  function automatic bit rf_word_ok(input logic [31:0] word);
    int ratio2;
    ratio2 = int'(word[12:8]);
    return ratio2 >= 6 && ratio2 <= 16;
  endfunction

  // Whether a write that leaves a register at this word is accepted
  function automatic bit word_ok(input logic [11:0] addr, input logic [31:0] word);
    if (addr == A_FRAME_CFG) return frame_word_ok(word);
    if (addr == A_RF_CFG) return rf_word_ok(word);
    return 1'b1;
  endfunction

endpackage
