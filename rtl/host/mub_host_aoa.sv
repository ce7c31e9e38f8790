// =============================================================================
// mub_host_aoa.sv : angle-of-arrival registers of the host
// =============================================================================

module mub_host_aoa
  import mub_pkg::*;
  import mub_reg_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Register writes as the register file decodes them
    input logic        i_wr_en,
    input logic [11:0] i_addr,
    input logic [31:0] i_wdata,
    input logic [31:0] i_strb_mask,

    // Calibration state and the AoA fields of each STS packet. The busy flag
    // goes to STATUS directly, and the frame flag is not stored.
    /* verilator lint_off UNUSEDSIGNAL */
    input mub_aoa_cal_s i_cal,
    input mub_aoa_res_s i_rx_aoa,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic         i_rx_load,

    output mub_aoa_ctrl_s        o_ctrl,
    output logic                 o_cal_done,
    output logic                 o_rx_invalid,
    output logic                 o_rx_clip,
    output logic          [31:0] o_rdata
);

  // ===========================================================================
  // Writes
  // ===========================================================================
  localparam bit [31:0] SPACING_MASK = field_mask(AOA_CFG_SPACING_LSB, AOA_CFG_SPACING_W);
  localparam bit [31:0] PHASE_MASK = field_mask(AOA_CAL_PHASE_LSB, AOA_CAL_PHASE_W);
  localparam bit [31:0] CAL_CTRL_MASK = (32'd1 << AOA_CAL_CTRL_LOAD_BIT) | field_mask(
      AOA_CAL_CTRL_LOG2N_LSB, AOA_CAL_CTRL_LOG2N_W
  );

  logic        cfg_wr;
  logic        cal_wr;
  logic        cal_ctrl_wr;
  logic        start;
  logic        start_r;
  logic        done;
  logic        load;
  logic [31:0] cfg_r;
  logic [31:0] cal_r;
  logic [31:0] cal_ctrl_r;

  // Register word after a write of its field bits under the byte strobes
  function automatic logic [31:0] written(input logic [31:0] word, input logic [31:0] field);
    return (word & ~(i_strb_mask & field)) | (i_wdata & i_strb_mask & field);
  endfunction

  assign cfg_wr = i_wr_en && (i_addr == REG_AOA_CFG);
  assign cal_wr = i_wr_en && (i_addr == REG_AOA_CAL);
  assign cal_ctrl_wr = i_wr_en && (i_addr == REG_AOA_CAL_CTRL);
  assign start = cal_ctrl_wr && i_strb_mask[AOA_CAL_CTRL_START_BIT]
    && i_wdata[AOA_CAL_CTRL_START_BIT];

  // The run restarts in the clock of cal_start, so a completion in that
  // clock is dropped
  assign done = i_cal.done && !start_r;
  assign load = done && i_cal.load;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_r      <= 32'(RST_AOA_SPACING) << AOA_CFG_SPACING_LSB;
      cal_r      <= '0;
      cal_ctrl_r <= '0;
      start_r    <= 1'b0;
    end else begin
      if (cfg_wr) begin
        cfg_r <= written(cfg_r, SPACING_MASK);
      end
      if (load) begin
        cal_r                                     <= '0;
        cal_r[AOA_CAL_PHASE_LSB+:AOA_CAL_PHASE_W] <= i_cal.mean;
      end else if (cal_wr) begin
        cal_r <= written(cal_r, PHASE_MASK);
      end
      if (cal_ctrl_wr) begin
        cal_ctrl_r <= written(cal_ctrl_r, CAL_CTRL_MASK);
      end
      start_r <= start;
    end
  end

  // cal_start follows the access clock, when LOAD and LOG2N hold the values written with START
  always_comb begin
    o_ctrl.spacing   = cfg_r[AOA_CFG_SPACING_LSB+:AOA_CFG_SPACING_W];
    o_ctrl.cal_phase = cal_r[AOA_CAL_PHASE_LSB+:AOA_CAL_PHASE_W];
    o_ctrl.cal_start = start_r;
    o_ctrl.cal_load  = cal_ctrl_r[AOA_CAL_CTRL_LOAD_BIT];
    o_ctrl.cal_log2n = cal_ctrl_r[AOA_CAL_CTRL_LOG2N_LSB+:AOA_CAL_CTRL_LOG2N_W];
  end

  assign o_cal_done = done;

  // ===========================================================================
  // Calibration result
  // ===========================================================================
  logic [     AOA_CAL_RES_MEAN_W-1:0] mean_r;
  logic [AOA_CAL_RES_COHERENCE_W-1:0] coherence_r;
  logic                               done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mean_r      <= '0;
      coherence_r <= '0;
      done_r      <= 1'b0;
    end else if (done) begin
      mean_r      <= i_cal.mean;
      coherence_r <= i_cal.coherence;
      done_r      <= 1'b1;
    end else if (start_r) begin
      done_r <= 1'b0;
    end
  end

  // ===========================================================================
  // AoA fields of the last STS packet
  // ===========================================================================
  logic [     RX_AOA_PDOA_W-1:0] rx_pdoa_r;
  logic [    RX_AOA_ANGLE_W-1:0] rx_angle_r;
  logic [RX_AOA_INFO_MAG0_W-1:0] rx_mag0_r;
  logic [RX_AOA_INFO_MAG1_W-1:0] rx_mag1_r;
  logic                          rx_invalid_r;
  logic                          rx_clip_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rx_pdoa_r    <= '0;
      rx_angle_r   <= '0;
      rx_mag0_r    <= '0;
      rx_mag1_r    <= '0;
      rx_invalid_r <= 1'b0;
      rx_clip_r    <= 1'b0;
    end else if (i_rx_load) begin
      rx_pdoa_r    <= i_rx_aoa.pdoa;
      rx_angle_r   <= i_rx_aoa.angle;
      rx_mag0_r    <= i_rx_aoa.mag0;
      rx_mag1_r    <= i_rx_aoa.mag1;
      rx_invalid_r <= i_rx_aoa.invalid;
      rx_clip_r    <= i_rx_aoa.clip;
    end
  end

  assign o_rx_invalid = rx_invalid_r;
  assign o_rx_clip    = rx_clip_r;

  // ===========================================================================
  // Read data
  // ===========================================================================
  always_comb begin
    o_rdata = '0;
    case (i_addr)
      REG_AOA_CFG:      o_rdata = cfg_r;
      REG_AOA_CAL:      o_rdata = cal_r;
      REG_AOA_CAL_CTRL: o_rdata = cal_ctrl_r;
      REG_AOA_CAL_RES: begin
        o_rdata[AOA_CAL_RES_MEAN_LSB+:AOA_CAL_RES_MEAN_W]           = mean_r;
        o_rdata[AOA_CAL_RES_COHERENCE_LSB+:AOA_CAL_RES_COHERENCE_W] = coherence_r;
        o_rdata[AOA_CAL_RES_DONE_BIT]                               = done_r;
      end
      REG_RX_AOA: begin
        o_rdata[RX_AOA_PDOA_LSB+:RX_AOA_PDOA_W]   = rx_pdoa_r;
        o_rdata[RX_AOA_ANGLE_LSB+:RX_AOA_ANGLE_W] = rx_angle_r;
      end
      REG_RX_AOA_INFO: begin
        o_rdata[RX_AOA_INFO_MAG0_LSB+:RX_AOA_INFO_MAG0_W] = rx_mag0_r;
        o_rdata[RX_AOA_INFO_MAG1_LSB+:RX_AOA_INFO_MAG1_W] = rx_mag1_r;
      end
      default:          ;
    endcase
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
  a_load_only_with_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cal.load |-> i_cal.done);
  // verilog_format: off
  a_load_wins :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    load |=> o_ctrl.cal_phase == $past(i_cal.mean));
  // verilog_format: on

endmodule
