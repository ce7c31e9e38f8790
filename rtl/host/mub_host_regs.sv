// =============================================================================
// mub_host_regs.sv : APB4 slave and host register file
// =============================================================================

module mub_host_regs
  import mub_pkg::*;
  import mub_reg_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic        i_psel,
    input  logic        i_penable,
    input  logic        i_pwrite,
    // PADDR bits 1:0 are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [11:0] i_paddr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [31:0] i_pwdata,
    input  logic [ 3:0] i_pstrb,
    input  logic [ 2:0] i_pprot,
    output logic [31:0] o_prdata,
    output logic        o_pready,
    output logic        o_pslverr,
    output logic        o_irq,

    input logic           [TIME_W-1:0] i_time,
    input mub_host_view_s              i_view,
    input mub_host_evt_s               i_evt,
    input logic                        i_pkt_ready,
    // Shared event structs carry fields that only other units use
    /* verilator lint_off UNUSEDSIGNAL */
    input mub_acq_evt_s                i_acq_evt,
    input mub_rx_evt_s                 i_rx_evt,
    /* verilator lint_on UNUSEDSIGNAL */
    input mub_ts_s                     i_ts,
    input mub_rx_sts_s                 i_rx_sts,
    input mub_aoa_res_s                i_rx_aoa,
    input mub_aoa_cal_s                i_aoa_cal,
    input mub_cir_rsp_s                i_cir_rsp,

    output mub_cir_req_s    o_cir_req,
    output mub_cfg_s        o_shadow,
    output mub_sts_bank_s   o_sts_shadow,
    output mub_live_s       o_live,
    output mub_sts_ctrl_s   o_sts_ctrl,
    output mub_aoa_ctrl_s   o_aoa_ctrl,
    output mub_host_times_s o_times,
    output mub_host_cmd_s   o_cmd
);

  // ===========================================================================
  // Access phase
  // ===========================================================================
  logic        out_of_reset_r;
  logic        access;
  logic        wr_en;
  logic        rd_en;
  logic [11:0] addr;
  logic [ 3:0] strb;
  logic [31:0] strb_mask;
  logic [31:0] wdata_masked;
  logic        addr_valid;
  logic        addr_writable;
  logic        cfg_refused;
  logic        cir_re_sel;
  logic        cir_re_refused;
  logic        cir_re_hold;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) out_of_reset_r <= 1'b0;
    else out_of_reset_r <= 1'b1;
  end

  // PREADY stays low in reset and in the clock in which reset is released
  assign access = i_psel && i_penable && i_rst_n && out_of_reset_r;
  assign addr = {i_paddr[11:2], 2'b00};
  assign wr_en = access && i_pwrite && addr_valid && addr_writable && !cfg_refused;
  assign rd_en = access && !i_pwrite && addr_valid && !cir_re_hold && !cir_re_refused;
  // Strobes are zero outside an access, so an unknown PSTRB between accesses
  // stays out of the write paths of a gate-level netlist
  assign strb = access ? i_pstrb : 4'b0000;
  assign strb_mask = {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  assign wdata_masked = i_pwdata & strb_mask;

  // ===========================================================================
  // Address decode
  // ===========================================================================
  always_comb begin
    addr_valid    = 1'b1;
    addr_writable = 1'b0;
    case (addr)
      REG_ID, REG_STATUS, REG_TIME_LO, REG_TIME_HI, REG_RX_TS_LO, REG_RX_TS_HI,
      REG_RX_STS, REG_RX_STS_CTR, REG_TXS_INFO, REG_TXS_TIME_LO, REG_TXS_TIME_HI,
      REG_TXS_ANT_TIME_LO, REG_TXS_ANT_TIME_HI, REG_ACT_FRAME_CFG, REG_ACT_RF_CFG,
      REG_ACT_ANT_DELAY, REG_ACT_LISTEN_TIMEOUT, REG_ACT_TURNAROUND, REG_ACT_STS_TX_CTR,
      REG_ACT_STS_RX_CTR, REG_CIR_RE, REG_CIR_IM, REG_CIR_INFO, REG_RX_AOA, REG_RX_AOA_INFO,
      REG_AOA_CAL_RES:
      addr_writable = 1'b0;
      REG_CMD, REG_IRQ_STATUS, REG_IRQ_ENABLE, REG_ERROR, REG_TIME_LOAD_LO,
      REG_TIME_LOAD_HI, REG_TX_TIME_LO, REG_TX_TIME_HI, REG_COMMIT_TIME_LO,
      REG_COMMIT_TIME_HI, REG_RX_COUNTS, REG_TXS_POP, REG_FRAME_CFG, REG_RF_CFG,
      REG_ANT_DELAY, REG_LISTEN_TIMEOUT, REG_TURNAROUND, REG_DET_THRESHOLD,
      REG_FP_CTRL, REG_AGC_CTRL, REG_STS_CTRL, REG_CIR_CTRL, REG_STS_KEY0, REG_STS_KEY1,
      REG_STS_KEY2, REG_STS_KEY3, REG_STS_TX_V0, REG_STS_TX_V1, REG_STS_TX_V2, REG_STS_TX_V3,
      REG_STS_RX_V0, REG_STS_RX_V1, REG_STS_RX_V2, REG_STS_RX_V3, REG_AOA_CFG, REG_AOA_CAL,
      REG_AOA_CAL_CTRL:
      addr_writable = 1'b1;
      default: addr_valid = 1'b0;
    endcase
  end

  function automatic logic [31:0] merge(input logic [31:0] old_value, input logic [31:0] mask,
                                        input logic [31:0] value);
    return (old_value & ~mask) | (value & mask);
  endfunction

  function automatic logic wr_hit(input logic [11:0] a, input logic [11:0] reg_addr,
                                  input logic en);
    return en && (a == reg_addr);
  endfunction

  // ===========================================================================
  // Commands
  // ===========================================================================
  logic        cmd_wr;
  logic [31:0] cmd_bits;

  assign cmd_wr   = wr_hit(addr, REG_CMD, wr_en);
  assign cmd_bits = cmd_wr ? wdata_masked : 32'd0;

  always_comb begin
    o_cmd.tx_start    = cmd_bits[CMD_TX_START_BIT];
    o_cmd.tx_start_at = cmd_bits[CMD_TX_START_AT_BIT];
    o_cmd.rx_start    = cmd_bits[CMD_RX_START_BIT];
    o_cmd.rx_stop     = cmd_bits[CMD_RX_STOP_BIT];
    o_cmd.abort_all   = cmd_bits[CMD_ABORT_BIT];
    o_cmd.commit      = cmd_bits[CMD_COMMIT_BIT];
    o_cmd.commit_at   = cmd_bits[CMD_COMMIT_AT_BIT];
    o_cmd.time_load   = cmd_bits[CMD_TIME_LOAD_BIT];
    o_cmd.txs_pop     = wr_hit(addr, REG_TXS_POP, wr_en);
  end

  // ===========================================================================
  // Plain read-write registers
  // ===========================================================================
  logic [31:0] frame_cfg_r;
  logic [31:0] rf_cfg_r;
  logic [31:0] ant_delay_r;
  logic [31:0] listen_timeout_r;
  logic [31:0] turnaround_r;
  logic [31:0] det_threshold_r;
  logic [31:0] fp_ctrl_r;
  logic [31:0] agc_ctrl_r;
  logic [31:0] sts_ctrl_r;
  logic [31:0] time_load_lo_r;
  logic [31:0] time_load_hi_r;
  logic [31:0] tx_time_lo_r;
  logic [31:0] tx_time_hi_r;
  logic [31:0] commit_time_lo_r;
  logic [31:0] commit_time_hi_r;
  logic [31:0] irq_enable_r;

  // Writable bits
  localparam bit [31:0] RATE_MASK = field_mask(FRAME_CFG_RATE_LSB, FRAME_CFG_RATE_W);
  localparam bit [31:0] MHR_LEN_MASK = field_mask(FRAME_CFG_MHR_LEN_LSB, FRAME_CFG_MHR_LEN_W);
  localparam bit [31:0] N_REP_MASK = field_mask(FRAME_CFG_N_REP_LSB, FRAME_CFG_N_REP_W);
  localparam bit [31:0] N_CIR_MASK = field_mask(FRAME_CFG_N_CIR_LSB, FRAME_CFG_N_CIR_W);
  localparam bit [31:0] STS_MODE_MASK = 32'd1 << FRAME_CFG_STS_MODE_BIT;
  localparam bit [31:0] STS_SEG_MASK = field_mask(FRAME_CFG_STS_SEG_LSB, FRAME_CFG_STS_SEG_W);
  localparam bit [31:0] AOA_MODE_MASK = 32'd1 << FRAME_CFG_AOA_MODE_BIT;
  localparam bit [31:0] RATIO_MASK = field_mask(RF_CFG_CARRIER_RATIO2_LSB, RF_CFG_CARRIER_RATIO2_W);
  localparam bit [31:0] RF_FLAGS_MASK = (32'd1 << RF_CFG_ANT_SEL_BIT)
    | (32'd1 << RF_CFG_RX_CONTINUOUS_BIT) | (32'd1 << RF_CFG_RX_REARM_BIT)
    | (32'd1 << RF_CFG_TURNAROUND_EN_BIT);
  localparam bit [31:0] FACTOR_MASK = field_mask(FP_FACTOR_LSB, FP_FACTOR_W);
  localparam bit [31:0] WINDOW_MASK = field_mask(FP_WINDOW_LSB, FP_WINDOW_W);
  localparam bit [31:0] ENABLE_MASK = 32'd1 << AGC_ENABLE_BIT;
  localparam bit [31:0] TARGET_MASK = field_mask(AGC_TARGET_LSB, AGC_TARGET_W);
  localparam bit [31:0] BLANK_MASK = field_mask(AGC_BLANK_LSB, AGC_BLANK_W);
  localparam bit [31:0] GAIN_MASK = field_mask(AGC_GAIN_MANUAL_LSB, AGC_GAIN_MANUAL_W);
  localparam bit [31:0] THRESH_MASK = field_mask(STS_CTRL_THRESH_LSB, STS_CTRL_THRESH_W);
  localparam bit [31:0] MIN_QUAL_MASK = field_mask(STS_CTRL_MIN_QUAL_LSB, STS_CTRL_MIN_QUAL_W);
  localparam bit [31:0] TOL_MASK = field_mask(STS_CTRL_TOL_LSB, STS_CTRL_TOL_W);
  localparam bit [31:0] FLOOR_MASK = field_mask(STS_CTRL_FLOOR_LSB, STS_CTRL_FLOOR_W);

  localparam bit [31:0] FRAME_CFG_MASK = RATE_MASK | MHR_LEN_MASK | N_REP_MASK | N_CIR_MASK
    | STS_MODE_MASK | STS_SEG_MASK | AOA_MODE_MASK;
  localparam bit [31:0] RF_CFG_MASK = RF_FLAGS_MASK | RATIO_MASK;
  localparam bit [31:0] TURN_MASK = field_mask(TURNAROUND_DELAY_LSB, TURNAROUND_DELAY_W);
  localparam bit [31:0] DET_MASK = field_mask(DET_THRESHOLD_LSB, DET_THRESHOLD_W);
  localparam bit [31:0] FP_CTRL_MASK = FACTOR_MASK | WINDOW_MASK;
  localparam bit [31:0] AGC_CTRL_MASK = ENABLE_MASK | TARGET_MASK | BLANK_MASK | GAIN_MASK;
  localparam bit [31:0] STS_CTRL_MASK = THRESH_MASK | MIN_QUAL_MASK | TOL_MASK | FLOOR_MASK;
  localparam bit [31:0] HI_MASK = field_mask(TIME_HI_LSB, TIME_HI_W);
  localparam bit [31:0] IRQ_MASK = field_mask(0, IRQ_BITS);

  localparam logic [31:0] FRAME_CFG_RST =
    (32'(RST_RATE) << FRAME_CFG_RATE_LSB) | (32'(RST_MHR_LEN) << FRAME_CFG_MHR_LEN_LSB) |
    (32'(RST_N_REP) << FRAME_CFG_N_REP_LSB) | (32'(RST_N_CIR) << FRAME_CFG_N_CIR_LSB);
  localparam logic [31:0] RF_CFG_RST = 32'(RST_CARRIER_RATIO2) << RF_CFG_CARRIER_RATIO2_LSB;
  localparam logic [31:0] FP_CTRL_RST =
    (32'(RST_FP_FACTOR) << FP_FACTOR_LSB) | (32'(RST_FP_WINDOW) << FP_WINDOW_LSB);
  localparam logic [31:0] AGC_CTRL_RST =
    (32'(RST_AGC_ENABLE) << AGC_ENABLE_BIT) | (32'(RST_AGC_TARGET) << AGC_TARGET_LSB) |
    (32'(RST_AGC_BLANK) << AGC_BLANK_LSB) | (32'(RST_GAIN_MANUAL) << AGC_GAIN_MANUAL_LSB);
  localparam logic [31:0] STS_CTRL_RST =
    (32'(RST_STS_THRESH) << STS_CTRL_THRESH_LSB) | (32'(RST_STS_MIN_QUAL) << STS_CTRL_MIN_QUAL_LSB) |
    (32'(RST_STS_TOL) << STS_CTRL_TOL_LSB) | (32'(RST_STS_FLOOR) << STS_CTRL_FLOOR_LSB);

  // ===========================================================================
  // Frame setting limits
  // ===========================================================================
  logic [31:0] frame_cfg_merged;
  logic [31:0] rf_cfg_merged;
  logic        frame_cfg_wr;
  logic        rf_cfg_wr;

  function automatic logic frame_cfg_in_range(
      input logic [FRAME_CFG_RATE_W-1:0] rate, input logic [FRAME_CFG_MHR_LEN_W-1:0] mhr_len,
      input logic [FRAME_CFG_N_REP_W-1:0] n_rep, input logic [FRAME_CFG_N_CIR_W-1:0] n_cir,
      input logic [FRAME_CFG_STS_SEG_W-1:0] sts_seg);
    return (int'(rate) <= LIMIT_RATE_MAX) && (int'(mhr_len) <= LIMIT_MHR_LEN_MAX)
      && (int'(n_rep) >= LIMIT_N_REP_MIN) && (int'(n_rep) <= LIMIT_N_REP_MAX)
      && (int'(n_cir) >= LIMIT_N_CIR_MIN) && (int'(n_cir) <= LIMIT_N_CIR_MAX) && !n_cir[0]
      && (int'(n_rep) >= int'(n_cir) + LIMIT_N_REP_MARGIN)
      && (int'(sts_seg) <= LIMIT_STS_SEG_MAX);
  endfunction

  function automatic logic ratio_in_range(input logic [RF_CFG_CARRIER_RATIO2_W-1:0] ratio2);
    return (int'(ratio2) >= LIMIT_CARRIER_RATIO2_MIN) && (int'(ratio2) <= LIMIT_CARRIER_RATIO2_MAX);
  endfunction

  // Checked on the word as the byte strobes leave it
  assign frame_cfg_merged = merge(frame_cfg_r, strb_mask & FRAME_CFG_MASK, i_pwdata);
  assign rf_cfg_merged = merge(rf_cfg_r, strb_mask & RF_CFG_MASK, i_pwdata);
  assign frame_cfg_wr = access && i_pwrite && (addr == REG_FRAME_CFG);
  assign rf_cfg_wr = access && i_pwrite && (addr == REG_RF_CFG);
  assign cfg_refused = (frame_cfg_wr && !frame_cfg_in_range(
      frame_cfg_merged[FRAME_CFG_RATE_LSB+:FRAME_CFG_RATE_W],
      frame_cfg_merged[FRAME_CFG_MHR_LEN_LSB+:FRAME_CFG_MHR_LEN_W],
      frame_cfg_merged[FRAME_CFG_N_REP_LSB+:FRAME_CFG_N_REP_W],
      frame_cfg_merged[FRAME_CFG_N_CIR_LSB+:FRAME_CFG_N_CIR_W],
      frame_cfg_merged[FRAME_CFG_STS_SEG_LSB+:FRAME_CFG_STS_SEG_W]
  )) || (rf_cfg_wr && !ratio_in_range(
      rf_cfg_merged[RF_CFG_CARRIER_RATIO2_LSB+:RF_CFG_CARRIER_RATIO2_W]
  ));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frame_cfg_r      <= FRAME_CFG_RST;
      rf_cfg_r         <= RF_CFG_RST;
      ant_delay_r      <= 32'd0;
      listen_timeout_r <= 32'd0;
      turnaround_r     <= 32'd0;
      det_threshold_r  <= 32'(RST_DET_THRESHOLD);
      fp_ctrl_r        <= FP_CTRL_RST;
      agc_ctrl_r       <= AGC_CTRL_RST;
      sts_ctrl_r       <= STS_CTRL_RST;
      time_load_lo_r   <= 32'd0;
      time_load_hi_r   <= 32'd0;
      tx_time_lo_r     <= 32'd0;
      tx_time_hi_r     <= 32'd0;
      commit_time_lo_r <= 32'd0;
      commit_time_hi_r <= 32'd0;
      irq_enable_r     <= 32'd0;
    end else if (wr_en) begin
      case (addr)
        REG_FRAME_CFG: frame_cfg_r <= frame_cfg_merged;
        REG_RF_CFG: rf_cfg_r <= rf_cfg_merged;
        REG_ANT_DELAY: ant_delay_r <= merge(ant_delay_r, strb_mask, i_pwdata);
        REG_LISTEN_TIMEOUT: listen_timeout_r <= merge(listen_timeout_r, strb_mask, i_pwdata);
        REG_TURNAROUND: turnaround_r <= merge(turnaround_r, strb_mask & TURN_MASK, i_pwdata);
        REG_DET_THRESHOLD:
        det_threshold_r <= merge(det_threshold_r, strb_mask & DET_MASK, i_pwdata);
        REG_FP_CTRL: fp_ctrl_r <= merge(fp_ctrl_r, strb_mask & FP_CTRL_MASK, i_pwdata);
        REG_AGC_CTRL: agc_ctrl_r <= merge(agc_ctrl_r, strb_mask & AGC_CTRL_MASK, i_pwdata);
        REG_STS_CTRL: sts_ctrl_r <= merge(sts_ctrl_r, strb_mask & STS_CTRL_MASK, i_pwdata);
        REG_TIME_LOAD_LO: time_load_lo_r <= merge(time_load_lo_r, strb_mask, i_pwdata);
        REG_TIME_LOAD_HI: time_load_hi_r <= merge(time_load_hi_r, strb_mask & HI_MASK, i_pwdata);
        REG_TX_TIME_LO: tx_time_lo_r <= merge(tx_time_lo_r, strb_mask, i_pwdata);
        REG_TX_TIME_HI: tx_time_hi_r <= merge(tx_time_hi_r, strb_mask & HI_MASK, i_pwdata);
        REG_COMMIT_TIME_LO: commit_time_lo_r <= merge(commit_time_lo_r, strb_mask, i_pwdata);
        REG_COMMIT_TIME_HI:
        commit_time_hi_r <= merge(commit_time_hi_r, strb_mask & HI_MASK, i_pwdata);
        REG_IRQ_ENABLE: irq_enable_r <= merge(irq_enable_r, strb_mask & IRQ_MASK, i_pwdata);
        default: ;
      endcase
    end
  end

  // ===========================================================================
  // Shadow bank, live settings and times
  // ===========================================================================
  always_comb begin
    o_shadow                  = '0;
    o_shadow.rate             = frame_cfg_r[FRAME_CFG_RATE_LSB+:FRAME_CFG_RATE_W];
    o_shadow.mhr_len          = frame_cfg_r[FRAME_CFG_MHR_LEN_LSB+:FRAME_CFG_MHR_LEN_W];
    o_shadow.n_rep            = frame_cfg_r[FRAME_CFG_N_REP_LSB+:FRAME_CFG_N_REP_W];
    o_shadow.n_cir            = frame_cfg_r[FRAME_CFG_N_CIR_LSB+:FRAME_CFG_N_CIR_W];
    o_shadow.sts_mode         = frame_cfg_r[FRAME_CFG_STS_MODE_BIT];
    o_shadow.sts_seg          = frame_cfg_r[FRAME_CFG_STS_SEG_LSB+:FRAME_CFG_STS_SEG_W];
    o_shadow.aoa_mode         = frame_cfg_r[FRAME_CFG_AOA_MODE_BIT];
    o_shadow.ant_sel          = rf_cfg_r[RF_CFG_ANT_SEL_BIT];
    o_shadow.carrier_ratio2   = rf_cfg_r[RF_CFG_CARRIER_RATIO2_LSB+:RF_CFG_CARRIER_RATIO2_W];
    o_shadow.rx_continuous    = rf_cfg_r[RF_CFG_RX_CONTINUOUS_BIT];
    o_shadow.rx_rearm         = rf_cfg_r[RF_CFG_RX_REARM_BIT];
    o_shadow.turnaround_en    = rf_cfg_r[RF_CFG_TURNAROUND_EN_BIT];
    o_shadow.ant_delay0       = ant_delay_r[ANT_DELAY0_LSB+:ANT_DELAY0_W];
    o_shadow.ant_delay1       = ant_delay_r[ANT_DELAY1_LSB+:ANT_DELAY1_W];
    o_shadow.listen_timeout   = listen_timeout_r[LISTEN_TIMEOUT_LSB+:LISTEN_TIMEOUT_W];
    o_shadow.turnaround_delay = turnaround_r[TURNAROUND_DELAY_LSB+:TURNAROUND_DELAY_W];

    o_live.det_threshold      = det_threshold_r[DET_THRESHOLD_LSB+:DET_THRESHOLD_W];
    o_live.fp_factor          = fp_ctrl_r[FP_FACTOR_LSB+:FP_FACTOR_W];
    o_live.fp_window          = fp_ctrl_r[FP_WINDOW_LSB+:FP_WINDOW_W];
    o_live.agc_enable         = agc_ctrl_r[AGC_ENABLE_BIT];
    o_live.agc_target         = agc_ctrl_r[AGC_TARGET_LSB+:AGC_TARGET_W];
    o_live.agc_blank          = agc_ctrl_r[AGC_BLANK_LSB+:AGC_BLANK_W];
    o_live.gain_manual        = agc_ctrl_r[AGC_GAIN_MANUAL_LSB+:AGC_GAIN_MANUAL_W];

    o_sts_ctrl.thresh         = sts_ctrl_r[STS_CTRL_THRESH_LSB+:STS_CTRL_THRESH_W];
    o_sts_ctrl.floor_shift    = sts_ctrl_r[STS_CTRL_FLOOR_LSB+:STS_CTRL_FLOOR_W];
    o_sts_ctrl.tol            = sts_ctrl_r[STS_CTRL_TOL_LSB+:STS_CTRL_TOL_W];
    o_sts_ctrl.min_qual       = sts_ctrl_r[STS_CTRL_MIN_QUAL_LSB+:STS_CTRL_MIN_QUAL_W];

    o_times.time_load         = {time_load_hi_r[TIME_HI_W-1:0], time_load_lo_r[31:6]};
    o_times.tx_time           = {tx_time_hi_r[TIME_HI_W-1:0], tx_time_lo_r[31:6]};
    o_times.commit_time       = {commit_time_hi_r[TIME_HI_W-1:0], commit_time_lo_r[31:6]};
  end

  // ===========================================================================
  // STS key and counter values
  // ===========================================================================
  logic [STS_WORDS-1:0][31:0] key_words_r;
  logic [STS_WORDS-1:0][31:0] tx_v_words_r;
  logic [STS_WORDS-1:0][31:0] rx_v_words_r;
  logic                       key_wr;
  logic                       tx_v_wr;
  logic                       rx_v_wr;
  logic                       key_flag_r;
  logic                       tx_v_flag_r;
  logic                       rx_v_flag_r;
  logic                       commit_request;
  logic [$clog2(STS_WORDS)-1:0] sts_word;

  assign sts_word = addr[2+:$clog2(STS_WORDS)];
  assign key_wr = wr_en && (addr[11:4] == REG_STS_KEY0[11:4]);
  assign tx_v_wr = wr_en && (addr[11:4] == REG_STS_TX_V0[11:4]);
  assign rx_v_wr = wr_en && (addr[11:4] == REG_STS_RX_V0[11:4]);
  assign commit_request = o_cmd.commit || o_cmd.commit_at;

  // Word 0 holds bytes 0 to 3, so it lands in the top bits of the value
  function automatic logic [AES_W-1:0] value_of(input logic [STS_WORDS-1:0][31:0] words);
    logic [AES_W-1:0] value;
    for (int i = 0; i < STS_WORDS; i++) value[AES_W-1-32*i-:32] = words[i];
    return value;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      key_words_r  <= '0;
      tx_v_words_r <= '0;
      rx_v_words_r <= '0;
      key_flag_r   <= 1'b0;
      tx_v_flag_r  <= 1'b0;
      rx_v_flag_r  <= 1'b0;
    end else begin
      if (key_wr) key_words_r[sts_word] <= merge(key_words_r[sts_word], strb_mask, i_pwdata);
      if (tx_v_wr) tx_v_words_r[sts_word] <= merge(tx_v_words_r[sts_word], strb_mask, i_pwdata);
      if (rx_v_wr) rx_v_words_r[sts_word] <= merge(rx_v_words_r[sts_word], strb_mask, i_pwdata);

      // A write sets its flag whatever its strobes, a commit request hands the flags on
      if (commit_request) begin
        key_flag_r  <= 1'b0;
        tx_v_flag_r <= 1'b0;
        rx_v_flag_r <= 1'b0;
      end else begin
        if (key_wr) key_flag_r <= 1'b1;
        if (tx_v_wr) tx_v_flag_r <= 1'b1;
        if (rx_v_wr) rx_v_flag_r <= 1'b1;
      end
    end
  end

  always_comb begin
    o_sts_shadow.key     = value_of(key_words_r);
    o_sts_shadow.tx_v    = value_of(tx_v_words_r);
    o_sts_shadow.rx_v    = value_of(rx_v_words_r);
    o_sts_shadow.key_wr  = key_flag_r;
    o_sts_shadow.tx_v_wr = tx_v_flag_r;
    o_sts_shadow.rx_v_wr = rx_v_flag_r;
  end

  // ===========================================================================
  // Angle-of-arrival registers
  // ===========================================================================
  logic        aoa_cal_done;
  logic        rx_aoa_invalid;
  logic        rx_aoa_clip;
  logic [31:0] aoa_rdata;

  mub_host_aoa u_aoa (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_wr_en     (wr_en),
      .i_addr      (addr),
      .i_wdata     (i_pwdata),
      .i_strb_mask (strb_mask),
      .i_cal       (i_aoa_cal),
      .i_rx_load   (i_rx_sts.valid),
      .i_rx_aoa    (i_rx_aoa),
      .o_ctrl      (o_aoa_ctrl),
      .o_cal_done  (aoa_cal_done),
      .o_rx_invalid(rx_aoa_invalid),
      .o_rx_clip   (rx_aoa_clip),
      .o_rdata     (aoa_rdata)
  );

  // ===========================================================================
  // Interrupt status and errors
  // ===========================================================================
  logic [  IRQ_BITS-1:0] irq_status_r;
  logic [  IRQ_BITS-1:0] irq_set;
  logic [  IRQ_BITS-1:0] irq_clear;
  logic [ERROR_BITS-1:0] error_r;
  logic [ERROR_BITS-1:0] error_set;
  logic [ERROR_BITS-1:0] error_clear;

  always_comb begin
    error_set = '0;
    error_set[ERROR_TXS_OVERFLOW_BIT] = i_evt.txs_overflow;
    error_set[ERROR_CMD_IGNORED_BIT] = i_evt.cmd_ignored;
    error_set[ERROR_RX_DROPPED_BIT] = i_rx_evt.dropped;
    error_set[ERROR_RX_CUT_BIT] = i_rx_evt.cut;
    error_set[ERROR_STS_KEY_BIT] = i_evt.sts_key;
    error_set[ERROR_STS_LIMIT_BIT] = i_evt.sts_limit;

    irq_set = '0;
    irq_set[IRQ_TX_DONE_BIT] = i_evt.tx_done;
    irq_set[IRQ_TX_FAIL_BIT] = i_evt.tx_fail;
    irq_set[IRQ_RX_ACQ_BIT] = i_acq_evt.acquired;
    irq_set[IRQ_RX_SFD_BIT] = i_acq_evt.sfd_found;
    irq_set[IRQ_RX_DONE_BIT] = i_rx_evt.frame_done;
    irq_set[IRQ_RX_HDR_ERR_BIT] = i_rx_evt.hdr_err;
    irq_set[IRQ_RX_TIMEOUT_BIT] = i_evt.rx_timeout;
    irq_set[IRQ_COMMIT_BIT] = i_evt.commit;
    irq_set[IRQ_ABORT_BIT] = i_evt.aborted;
    irq_set[IRQ_ERROR_BIT] = |error_set;
    irq_set[IRQ_AOA_CAL_DONE_BIT] = aoa_cal_done;

    irq_clear = wr_hit(addr, REG_IRQ_STATUS, wr_en) ? wdata_masked[IRQ_BITS-1:0] : '0;
    error_clear = wr_hit(addr, REG_ERROR, wr_en) ? wdata_masked[ERROR_BITS-1:0] : '0;
  end

  // A bit that is set and cleared in one clock stays set, so no event is lost
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_status_r <= '0;
      error_r      <= '0;
    end else begin
      irq_status_r <= (irq_status_r & ~irq_clear) | irq_set;
      error_r      <= (error_r & ~error_clear) | error_set;
    end
  end

  assign o_irq = |(irq_status_r & irq_enable_r[IRQ_BITS-1:0]);

  // ===========================================================================
  // Receive counters and timestamp
  // ===========================================================================
  logic [      RX_COUNTS_FRAMES_W-1:0] frames_r;
  logic [  RX_COUNTS_HDR_ERRORS_W-1:0] hdr_errors_r;
  logic [RX_COUNTS_FALSE_ALARMS_W-1:0] false_alarms_r;
  logic [       RX_COUNTS_DROPS_W-1:0] drops_r;
  logic                                counts_wr;
  logic [                  TIME_W-1:0] rx_ts_r;
  logic                                rx_ts_invalid_r;
  logic [       RX_TS_FP_OFFSET_W-1:0] rx_ts_offset_r;
  logic [           RX_STS_DIFF_W-1:0] rx_sts_diff_r;
  logic [        RX_STS_QUALITY_W-1:0] rx_sts_quality_r;
  logic                                rx_sts_fail_r;
  logic [            RX_STS_CTR_W-1:0] rx_sts_ctr_r;

  // Saturating count, restarted by a clear that lands with its event
  function automatic logic [7:0] count_next(input logic [7:0] count, input logic event_in,
                                            input logic clear);
    if (clear) return 8'(event_in);
    if (event_in && (count != 8'hFF)) return count + 8'd1;
    return count;
  endfunction

  assign counts_wr = wr_hit(addr, REG_RX_COUNTS, wr_en);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frames_r        <= '0;
      hdr_errors_r    <= '0;
      false_alarms_r  <= '0;
      drops_r         <= '0;
      rx_ts_r         <= '0;
      rx_ts_invalid_r <= 1'b0;
      rx_ts_offset_r  <= '0;
      rx_sts_diff_r    <= '0;
      rx_sts_quality_r <= '0;
      rx_sts_fail_r    <= 1'b0;
      rx_sts_ctr_r     <= '0;
    end else begin
      frames_r <= count_next(
          frames_r, i_rx_evt.frame_done, counts_wr && strb[RX_COUNTS_FRAMES_LSB/8]
      );
      hdr_errors_r <= count_next(
          hdr_errors_r, i_rx_evt.hdr_err, counts_wr && strb[RX_COUNTS_HDR_ERRORS_LSB/8]
      );
      false_alarms_r <= count_next(
          false_alarms_r, i_acq_evt.sfd_timeout, counts_wr && strb[RX_COUNTS_FALSE_ALARMS_LSB/8]
      );
      drops_r <= count_next(drops_r, i_rx_evt.dropped, counts_wr && strb[RX_COUNTS_DROPS_LSB/8]);
      if (i_ts.valid) begin
        rx_ts_r         <= i_ts.ts;
        rx_ts_invalid_r <= i_ts.invalid;
        rx_ts_offset_r  <= i_ts.fp_offset;
      end
      if (i_rx_sts.valid) begin
        rx_sts_diff_r    <= i_rx_sts.diff;
        rx_sts_quality_r <= i_rx_sts.quality;
        rx_sts_fail_r    <= i_rx_sts.fail;
        rx_sts_ctr_r     <= i_rx_sts.ctr;
      end
    end
  end

  // ===========================================================================
  // Channel estimate readout
  // ===========================================================================
  localparam bit [31:0] CIR_BIN_MASK = field_mask(CIR_CTRL_BIN_LSB, CIR_CTRL_BIN_W);

  logic                      cir_re_issue;
  logic                      cir_re_done;
  logic                      cir_im_rd;
  logic                      cir_ctrl_wr;
  logic                      cir_wait_r;
  logic [CIR_CTRL_BIN_W-1:0] cir_bin_r;
  logic [CIR_CTRL_BIN_W-1:0] cir_bin_merged;
  logic [              31:0] cir_im_r;
  logic [              31:0] cir_info_word;

  // A CIR_RE read waits from its first access clock until the bin arrives
  assign cir_re_sel = access && !i_pwrite && (addr == REG_CIR_RE);
  assign cir_re_refused = cir_re_sel && !cir_wait_r && !i_cir_rsp.readable;
  assign cir_re_issue = cir_re_sel && !cir_wait_r && i_cir_rsp.readable;
  assign cir_re_done = cir_re_sel && cir_wait_r && i_cir_rsp.valid;
  assign cir_re_hold = cir_re_sel && !cir_re_refused && !cir_re_done;
  assign cir_im_rd = access && !i_pwrite && (addr == REG_CIR_IM);
  assign cir_ctrl_wr = wr_hit(addr, REG_CIR_CTRL, wr_en);
  assign cir_bin_merged = CIR_CTRL_BIN_W'(merge(
      32'(cir_bin_r) << CIR_CTRL_BIN_LSB, strb_mask & CIR_BIN_MASK, i_pwdata
  ) >> CIR_CTRL_BIN_LSB);

  function automatic logic [31:0] bin_word(input logic [CIR_W-1:0] rail);
    return {{(32 - CIR_W) {rail[CIR_W-1]}}, rail};
  endfunction

  assign o_cir_req.valid = cir_re_issue;
  assign o_cir_req.bin   = cir_bin_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cir_wait_r <= 1'b0;
      cir_bin_r  <= '0;
      cir_im_r   <= '0;
    end else begin
      if (cir_re_issue) begin
        cir_wait_r <= 1'b1;
      end else if (i_cir_rsp.valid) begin
        cir_wait_r <= 1'b0;
      end

      if (cir_ctrl_wr) begin
        cir_bin_r <= cir_bin_merged;
      end else if (cir_im_rd) begin
        cir_bin_r <= cir_bin_r + 1'b1;
      end

      if (cir_re_done) begin
        cir_im_r[CIR_IM_LSB+:CIR_IM_W] <= bin_word(i_cir_rsp.value.im);
      end
    end
  end

  always_comb begin
    cir_info_word                                             = '0;
    cir_info_word[CIR_INFO_PEAK_BIN_LSB+:CIR_INFO_PEAK_BIN_W] = i_cir_rsp.peak_bin;
    cir_info_word[CIR_INFO_PAIRS_LSB+:CIR_INFO_PAIRS_W]       = i_cir_rsp.pairs;
    cir_info_word[CIR_INFO_VALID_BIT]                         = i_cir_rsp.readable;
  end

  // ===========================================================================
  // Read data
  // ===========================================================================
  logic [TIME_HI_W-1:0] time_hi_snap_r;
  logic [         31:0] rdata;
  logic [         31:0] status_word;
  logic [         31:0] txs_info_word;
  logic [   SIDX_W+5:0] txs_time;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) time_hi_snap_r <= '0;
    else if (rd_en && (addr == REG_TIME_LO)) time_hi_snap_r <= i_time[TIME_W-1:32];
  end

  // The generation is read through STATUS, not through the bank words
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [31:0] bank_word(input mub_cfg_s bank, input logic [11:0] offset);
    logic [31:0] word;
    word = '0;
    case (offset)
      REG_FRAME_CFG: begin
        word[FRAME_CFG_RATE_LSB+:FRAME_CFG_RATE_W]       = bank.rate;
        word[FRAME_CFG_MHR_LEN_LSB+:FRAME_CFG_MHR_LEN_W] = bank.mhr_len;
        word[FRAME_CFG_N_REP_LSB+:FRAME_CFG_N_REP_W]     = bank.n_rep;
        word[FRAME_CFG_N_CIR_LSB+:FRAME_CFG_N_CIR_W]     = bank.n_cir;
        word[FRAME_CFG_STS_MODE_BIT]                     = bank.sts_mode;
        word[FRAME_CFG_STS_SEG_LSB+:FRAME_CFG_STS_SEG_W] = bank.sts_seg;
        word[FRAME_CFG_AOA_MODE_BIT]                     = bank.aoa_mode;
      end
      REG_RF_CFG: begin
        word[RF_CFG_ANT_SEL_BIT]                                 = bank.ant_sel;
        word[RF_CFG_CARRIER_RATIO2_LSB+:RF_CFG_CARRIER_RATIO2_W] = bank.carrier_ratio2;
        word[RF_CFG_RX_CONTINUOUS_BIT]                           = bank.rx_continuous;
        word[RF_CFG_RX_REARM_BIT]                                = bank.rx_rearm;
        word[RF_CFG_TURNAROUND_EN_BIT]                           = bank.turnaround_en;
      end
      REG_ANT_DELAY:      word = {bank.ant_delay1, bank.ant_delay0};
      REG_LISTEN_TIMEOUT: word = bank.listen_timeout;
      REG_TURNAROUND:     word[TURNAROUND_DELAY_LSB+:TURNAROUND_DELAY_W] = bank.turnaround_delay;
      default:            ;
    endcase
    return word;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    status_word                                           = '0;
    status_word[STATUS_STATE_LSB+:STATUS_STATE_W]         = i_view.state;
    status_word[STATUS_PKT_READY_BIT]                     = i_pkt_ready;
    status_word[STATUS_PENDING_BIT]                       = i_view.pending;
    status_word[STATUS_TIMED_BIT]                         = i_view.timed;
    status_word[STATUS_GEN_LSB+:STATUS_GEN_W]             = i_view.active.gen;
    status_word[STATUS_TXS_COUNT_LSB+:STATUS_TXS_COUNT_W] = i_view.txs_count;
    status_word[STATUS_RF_TX_EN_BIT]                      = i_view.rf_tx_en;
    status_word[STATUS_RF_RX_EN_BIT]                      = i_view.rf_rx_en;
    status_word[STATUS_STS_READY_BIT]                     = i_view.sts_ready;
    status_word[STATUS_AOA_CAL_BUSY_BIT]                  = i_aoa_cal.busy;

    txs_info_word                                         = '0;
    txs_info_word[TXS_VALID_BIT]                          = (i_view.txs_count != 4'd0);
    txs_info_word[TXS_RESULT_LSB+:TXS_RESULT_W]           = i_view.txs_head.result;
    txs_info_word[TXS_ANT_BIT]                            = i_view.txs_head.ant;
    txs_info_word[TXS_GEN_LSB+:TXS_GEN_W]                 = i_view.txs_head.gen;
    txs_info_word[TXS_OCTETS_LSB+:TXS_OCTETS_W]           = i_view.txs_head.octets;
    txs_info_word[TXS_COUNT_LSB+:TXS_COUNT_W]             = i_view.txs_count;
    txs_time                                              = {i_view.txs_head.sfd_sidx, 6'd0};

    case (addr)
      REG_ID:                 rdata = ID_VALUE;
      REG_STATUS:             rdata = status_word;
      REG_IRQ_STATUS:         rdata = 32'(irq_status_r);
      REG_IRQ_ENABLE:         rdata = irq_enable_r;
      REG_ERROR:              rdata = 32'(error_r);
      REG_TIME_LO:            rdata = i_time[31:0];
      REG_TIME_HI:            rdata = 32'(time_hi_snap_r);
      REG_TIME_LOAD_LO:       rdata = time_load_lo_r;
      REG_TIME_LOAD_HI:       rdata = time_load_hi_r;
      REG_TX_TIME_LO:         rdata = tx_time_lo_r;
      REG_TX_TIME_HI:         rdata = tx_time_hi_r;
      REG_COMMIT_TIME_LO:     rdata = commit_time_lo_r;
      REG_COMMIT_TIME_HI:     rdata = commit_time_hi_r;
      REG_RX_COUNTS: begin
        rdata                                                       = '0;
        rdata[RX_COUNTS_FRAMES_LSB+:RX_COUNTS_FRAMES_W]             = frames_r;
        rdata[RX_COUNTS_HDR_ERRORS_LSB+:RX_COUNTS_HDR_ERRORS_W]     = hdr_errors_r;
        rdata[RX_COUNTS_FALSE_ALARMS_LSB+:RX_COUNTS_FALSE_ALARMS_W] = false_alarms_r;
        rdata[RX_COUNTS_DROPS_LSB+:RX_COUNTS_DROPS_W]               = drops_r;
      end
      REG_RX_TS_LO:           rdata = rx_ts_r[31:0];
      REG_RX_TS_HI: begin
        rdata                                         = 32'(rx_ts_r[TIME_W-1:32]);
        rdata[RX_TS_INVALID_BIT]                      = rx_ts_invalid_r;
        rdata[RX_TS_FP_OFFSET_LSB+:RX_TS_FP_OFFSET_W] = rx_ts_offset_r;
      end
      REG_RX_STS: begin
        rdata                                       = '0;
        rdata[RX_STS_DIFF_LSB+:RX_STS_DIFF_W]       = rx_sts_diff_r;
        rdata[RX_STS_QUALITY_LSB+:RX_STS_QUALITY_W] = rx_sts_quality_r;
        rdata[RX_STS_FAIL_BIT]                      = rx_sts_fail_r;
        rdata[RX_STS_AOA_INVALID_BIT]               = rx_aoa_invalid;
        rdata[RX_STS_AOA_CLIP_BIT]                  = rx_aoa_clip;
      end
      REG_RX_STS_CTR: begin
        rdata                                   = '0;
        rdata[RX_STS_CTR_LSB+:RX_STS_CTR_W]     = rx_sts_ctr_r;
      end
      REG_TXS_INFO:           rdata = txs_info_word;
      REG_TXS_TIME_LO:        rdata = txs_time[31:0];
      REG_TXS_TIME_HI:        rdata = 32'(txs_time[TIME_W-1:32]);
      REG_TXS_ANT_TIME_LO:    rdata = i_view.txs_head.ant_time[31:0];
      REG_TXS_ANT_TIME_HI:    rdata = 32'(i_view.txs_head.ant_time[TIME_W-1:32]);
      REG_FRAME_CFG:          rdata = frame_cfg_r;
      REG_RF_CFG:             rdata = rf_cfg_r;
      REG_ANT_DELAY:          rdata = ant_delay_r;
      REG_LISTEN_TIMEOUT:     rdata = listen_timeout_r;
      REG_TURNAROUND:         rdata = turnaround_r;
      REG_ACT_FRAME_CFG:      rdata = bank_word(i_view.active, REG_FRAME_CFG);
      REG_ACT_RF_CFG:         rdata = bank_word(i_view.active, REG_RF_CFG);
      REG_ACT_ANT_DELAY:      rdata = bank_word(i_view.active, REG_ANT_DELAY);
      REG_ACT_LISTEN_TIMEOUT: rdata = bank_word(i_view.active, REG_LISTEN_TIMEOUT);
      REG_ACT_TURNAROUND:     rdata = bank_word(i_view.active, REG_TURNAROUND);
      REG_ACT_STS_TX_CTR: begin
        rdata                                   = '0;
        rdata[ACT_STS_CTR_LSB+:ACT_STS_CTR_W]   = i_view.sts_tx_ctr;
      end
      REG_ACT_STS_RX_CTR: begin
        rdata                                   = '0;
        rdata[ACT_STS_CTR_LSB+:ACT_STS_CTR_W]   = i_view.sts_rx_ctr;
      end
      REG_DET_THRESHOLD:      rdata = det_threshold_r;
      REG_FP_CTRL:            rdata = fp_ctrl_r;
      REG_AGC_CTRL:           rdata = agc_ctrl_r;
      REG_STS_CTRL:           rdata = sts_ctrl_r;
      REG_STS_TX_V0, REG_STS_TX_V1, REG_STS_TX_V2, REG_STS_TX_V3:
      rdata = tx_v_words_r[sts_word];
      REG_STS_RX_V0, REG_STS_RX_V1, REG_STS_RX_V2, REG_STS_RX_V3:
      rdata = rx_v_words_r[sts_word];
      REG_CIR_CTRL:           rdata = 32'(cir_bin_r) << CIR_CTRL_BIN_LSB;
      REG_CIR_RE: begin
        rdata                       = '0;
        rdata[CIR_RE_LSB+:CIR_RE_W] = bin_word(i_cir_rsp.value.re);
      end
      REG_CIR_IM:             rdata = cir_im_r;
      REG_CIR_INFO:           rdata = cir_info_word;
      REG_RX_AOA, REG_RX_AOA_INFO, REG_AOA_CFG, REG_AOA_CAL, REG_AOA_CAL_CTRL, REG_AOA_CAL_RES:
      rdata = aoa_rdata;
      default:                rdata = 32'd0;
    endcase
  end

  // ===========================================================================
  // APB response
  // ===========================================================================
  assign o_pready = access && !cir_re_hold;
  assign o_pslverr = access && (!addr_valid || (i_pwrite && !addr_writable) || cfg_refused ||
                                cir_re_refused);
  assign o_prdata = rd_en ? rdata : 32'd0;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  a_ready_in_access :
  assert property (@(posedge i_clk) o_pready |-> i_psel && i_penable);
  a_err_with_ready :
  assert property (@(posedge i_clk) o_pslverr |-> o_pready);
  a_no_ready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_pready);
  a_prot_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_psel |-> !$isunknown(i_pprot));
  a_no_write_on_error :
  assert property (@(posedge i_clk) o_pslverr |-> !wr_en);
  a_frame_cfg_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) frame_cfg_in_range(
      o_shadow.rate, o_shadow.mhr_len, o_shadow.n_rep, o_shadow.n_cir, o_shadow.sts_seg
  ));
  a_cir_wait_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (access && !o_pready) [* 8] |=> o_pready);
  a_cir_bin_awaited :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cir_rsp.valid |-> cir_wait_r);
  a_cir_issue_readable :
  assert property (@(posedge i_clk) o_cir_req.valid |-> i_cir_rsp.readable && !o_pready);
  a_rf_cfg_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ratio_in_range(o_shadow.carrier_ratio2));

endmodule
