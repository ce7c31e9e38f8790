// =============================================================================
// mub_tx_spread.sv : preamble, pilots, MCIDS spreading and DAC lanes
// =============================================================================

module mub_tx_spread
  import mub_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_abort,

    // Frame launch, settings held for the frame
    input logic       i_launch,
    input logic [1:0] i_lane,
    input logic [7:0] i_nrep,
    input logic       i_blocks_valid,
    input logic [9:0] i_blocks,
    input logic       i_sts,
    input logic [1:0] i_sts_seg,

    // Block outputs from the codeset product
    input logic              i_v_we,
    input logic              i_v_buf,
    input logic        [2:0] i_v_g,
    input logic        [1:0] i_v_pos,
    input logic        [1:0] i_v_sub,
    input logic signed [5:0] i_v_re,
    input logic signed [5:0] i_v_im,

    // STS chips, the next one in bit 0, a set bit for a -1 chip
    input  logic [1:0] i_sts_valid,
    input  logic [1:0] i_sts_chip,
    output logic [1:0] o_sts_take,

    // Block reads in progress
    output logic       o_read_data_a,
    output logic [9:0] o_read_blk_a,
    output logic       o_read_data_b,
    output logic [9:0] o_read_blk_b,

    // DAC port
    output logic [LANES-1:0]            o_dac_valid,
    output logic [LANES-1:0][DAC_W-1:0] o_dac_re,
    output logic [LANES-1:0][DAC_W-1:0] o_dac_im,
    output logic                        o_done
);

  // ===========================================================================
  // Widths and constants
  // ===========================================================================
  localparam int SMP_W = 24;
  localparam int CHIP_W = SMP_W - 1;
  // Start register, launch register and five output stages make up the rest
  localparam int LEAD = TX_LATENCY - 7;
  localparam int GROUPS = 8;
  localparam int POSITIONS = 4;
  localparam int SUBS = 3;

  // Bit of the chip index that carries delay D_t, stage t at index t-1
  localparam int GOLAY_BIT[GOLAY_STAGES] = '{0, 3, 1, 5, 2, 6, 4, 7, 8};

  typedef logic signed [SMP_W-1:0] smp_t;
  typedef logic [CHIP_W-1:0] chip_t;

  localparam logic [8:0] SFD_PAIRS_U = 9'($unsigned(SFD_PAIRS));

  // STS segment span and its silent gap, in chips
  localparam int GAP_CHIPS = STS_GAP_SAMPLES / 2;
  localparam int SPAN_CHIPS = STS_SEG_SAMPLES / 2;

  typedef struct packed {
    logic       pre;
    logic       sts;
    logic       quiet;
    logic       pilot;
    logic       neg;
    logic       buf_sel;
    logic [2:0] g;
    logic [1:0] pos;
    logic [1:0] sub;
    logic [9:0] blk;
  } chip_ref_t;

  typedef struct packed {
    logic              neg;
    logic signed [5:0] re;
    logic signed [5:0] im;
  } chip_val_t;

  // ===========================================================================
  // Block output buffers
  // ===========================================================================
  logic signed [5:0] v_re_r[2][GROUPS][POSITIONS][SUBS];
  logic signed [5:0] v_im_r[2][GROUPS][POSITIONS][SUBS];

  always_ff @(posedge i_clk) begin
    for (int sub = 0; sub < SUBS; sub++) begin
      if (i_v_we && i_v_sub == sub[1:0]) begin
        v_re_r[i_v_buf][i_v_g][i_v_pos][sub] <= i_v_re;
        v_im_r[i_v_buf][i_v_g][i_v_pos][sub] <= i_v_im;
      end
    end
  end

  // ===========================================================================
  // Frame lengths
  // ===========================================================================
  logic [       7:0] nrep_r;
  logic [       1:0] lane_r;
  logic [CHIP_W-1:0] pre_chips_r;
  smp_t              pre_last_r;
  smp_t              last_smp_r;
  logic              sts_r;
  logic [       2:0] sts_segs_r;
  logic [       2:0] segs;
  smp_t              sts_samples;
  smp_t              sts_last;

  // Code 3 is refused at the register port and counts as four segments here
  always_comb begin
    case (i_sts_seg)
      2'd0: begin
        segs        = 3'd1;
        sts_samples = smp_t'(STS_SEG_SAMPLES);
      end
      2'd1: begin
        segs        = 3'd2;
        sts_samples = smp_t'(2 * STS_SEG_SAMPLES);
      end
      default: begin
        segs        = 3'd4;
        sts_samples = smp_t'(STS_SEG_MAX * STS_SEG_SAMPLES);
      end
    endcase
  end

  assign sts_last = smp_t'({i_nrep, 11'd0}) + smp_t'(SFD_PAIRS * PAIR_SAMPLES - 1) + sts_samples;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      nrep_r      <= '0;
      lane_r      <= '0;
      pre_chips_r <= '0;
      pre_last_r  <= '0;
      last_smp_r  <= '1;
      sts_r       <= 1'b0;
      sts_segs_r  <= '0;
    end else if (i_launch) begin
      nrep_r      <= i_nrep;
      lane_r      <= i_lane;
      pre_chips_r <= CHIP_W'({{1'b0, i_nrep} + SFD_PAIRS_U, 10'd0});
      pre_last_r  <= smp_t'({i_nrep, 11'd0}) + smp_t'(SFD_PAIRS * PAIR_SAMPLES - 1);
      sts_r       <= i_sts;
      sts_segs_r  <= segs;
      // A data frame's end stays open until the last block is built, which
      // happens at least one block ahead of the spreader
      if (i_sts) begin
        last_smp_r <= sts_last;
      end else begin
        last_smp_r <= {2'b00, {(SMP_W - 2) {1'b1}}};
      end
    end else if (i_blocks_valid) begin
      last_smp_r <= pre_last_r + smp_t'({i_blocks, 12'd0});
    end
  end

  // ===========================================================================
  // Sample counter
  // ===========================================================================
  logic [      2:0] wait_r;
  logic             run_r;
  smp_t             base_r;
  smp_t             remain;

  logic [SMP_W-1:0] base_bits;

  assign base_bits = $unsigned(base_r);
  assign remain = last_smp_r - base_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      wait_r <= '0;
      run_r  <= 1'b0;
      base_r <= '0;
    end else if (i_launch) begin
      wait_r <= 3'(LEAD);
      run_r  <= 1'b0;
    end else begin
      if (wait_r != '0) begin
        wait_r <= wait_r - 1'b1;
      end
      if (wait_r == 3'd1) begin
        run_r  <= 1'b1;
        base_r <= -smp_t'(lane_r);
      end else if (run_r) begin
        base_r <= base_r + smp_t'(LANES);
        if (remain < smp_t'(LANES)) begin
          run_r <= 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // Stage 1: chip indices and lane valids
  // ===========================================================================
  logic  [LANES-1:0] s1_valid_r;
  logic              s1_last_r;
  logic              s1_odd_r;
  chip_t             s1_chip_r  [2];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      s1_valid_r <= '0;
      s1_last_r  <= 1'b0;
    end else begin
      for (int k = 0; k < LANES; k++) begin
        s1_valid_r[k] <= run_r && (base_r >= -smp_t'(k)) && (remain >= smp_t'(k));
      end
      s1_last_r <= run_r && (remain >= 0) && (remain < smp_t'(LANES));
    end
  end

  always_ff @(posedge i_clk) begin
    s1_odd_r     <= base_bits[0];
    s1_chip_r[0] <= base_bits[SMP_W-1:1];
    s1_chip_r[1] <= base_bits[SMP_W-1:1] + 1'b1;
  end

  // ===========================================================================
  // Stage 2: preamble and data offsets
  // ===========================================================================
  logic  [LANES-1:0] s2_valid_r;
  logic              s2_last_r;
  logic              s2_odd_r;
  logic              s2_pre_r     [2];
  logic  [      9:0] s2_pos_r     [2];
  logic              s2_odd_pair_r[2];
  logic              s2_sfd_r     [2];
  logic  [      2:0] s2_sfd_idx_r [2];
  chip_t             s2_data_r    [2];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      s2_valid_r <= '0;
      s2_last_r  <= 1'b0;
    end else begin
      s2_valid_r <= s1_valid_r;
      s2_last_r  <= s1_last_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s2_odd_r <= s1_odd_r;
    for (int c = 0; c < 2; c++) begin
      s2_data_r[c]     <= s1_chip_r[c] - pre_chips_r;
      s2_pre_r[c]      <= $signed(s1_chip_r[c]) < $signed(pre_chips_r);
      s2_pos_r[c]      <= s1_chip_r[c][9:0];
      s2_odd_pair_r[c] <= s1_chip_r[c][10];
      s2_sfd_r[c]      <= s1_chip_r[c][18:10] >= {1'b0, nrep_r};
      s2_sfd_idx_r[c]  <= s1_chip_r[c][12:10] - nrep_r[2:0];
    end
  end

  // ===========================================================================
  // Stage 3: chip signs and buffer addresses
  // ===========================================================================
  function automatic logic golay_neg(input logic [9:0] pos);
    logic x_prev;
    logic x;
    logic neg;
    x_prev = 1'b0;
    neg    = 1'b0;
    for (int t = 0; t < GOLAY_STAGES; t++) begin
      x      = pos[GOLAY_BIT[t]];
      neg    = neg ^ (x & (GOLAY_WEIGHT_NEG[t] ^ x_prev));
      x_prev = x;
    end
    // Second half is b, which differs from a where the last delay bit is set
    return neg ^ (pos[9] & pos[8]);
  endfunction

  // STS chips and gaps after the SFD
  logic s2_sts[2];
  logic s2_quiet[2];

  always_comb begin
    for (int c = 0; c < 2; c++) begin
      logic in_gap;
      logic in_frame;
      in_gap = 1'b0;
      for (int k = 0; k < STS_SEG_MAX; k++) begin
        if (s2_data_r[c] >= chip_t'(k * SPAN_CHIPS) &&
            s2_data_r[c] < chip_t'(k * SPAN_CHIPS + GAP_CHIPS)) begin
          in_gap = 1'b1;
        end
      end
      case (sts_segs_r)
        3'd1:    in_frame = s2_data_r[c] < chip_t'(SPAN_CHIPS);
        3'd2:    in_frame = s2_data_r[c] < chip_t'(2 * SPAN_CHIPS);
        default: in_frame = s2_data_r[c] < chip_t'(STS_SEG_MAX * SPAN_CHIPS);
      endcase
      s2_sts[c]   = sts_r && !s2_pre_r[c] && in_frame && !in_gap;
      s2_quiet[c] = sts_r && !s2_pre_r[c] && !s2_sts[c];
    end
  end

  logic      [LANES-1:0] s3_valid_r;
  logic                  s3_last_r;
  logic                  s3_odd_r;
  chip_ref_t             s3_ref_r   [2];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      s3_valid_r <= '0;
      s3_last_r  <= 1'b0;
    end else begin
      s3_valid_r <= s2_valid_r;
      s3_last_r  <= s2_last_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s3_odd_r <= s2_odd_r;
    for (int c = 0; c < 2; c++) begin
      logic [3:0] m;
      logic [3:0] j;
      logic       sfd_neg;
      m       = s2_data_r[c][3:0];
      j       = s2_data_r[c][7:4];
      sfd_neg = s2_sfd_r[c] && SFD_NEG[s2_sfd_idx_r[c]];
      s3_ref_r[c].pre     <= s2_pre_r[c];
      s3_ref_r[c].sts     <= s2_sts[c];
      s3_ref_r[c].quiet   <= s2_quiet[c];
      s3_ref_r[c].pilot   <= (m[1:0] == 2'b00);
      s3_ref_r[c].buf_sel <= s2_data_r[c][11];
      s3_ref_r[c].g       <= s2_data_r[c][10:8];
      s3_ref_r[c].pos     <= m[3:2];
      s3_ref_r[c].sub     <= m[1:0] - 2'd1;
      s3_ref_r[c].blk     <= s2_data_r[c][20:11];
      if (s2_pre_r[c]) begin
        s3_ref_r[c].neg <= golay_neg(s2_pos_r[c]) ^ (s2_pos_r[c][9] & s2_odd_pair_r[c]) ^ sfd_neg;
      end else begin
        s3_ref_r[c].neg <= (^(j & m)) ^ ((m[1:0] == 2'b00) & m[2]);
      end
    end
  end

  // Chip 0 feeds lane 0, and lane 1 on an even base; chip 1 the other lanes
  logic s3_use_a;
  logic s3_use_b;

  assign s3_use_a      = s3_valid_r[0] || (s3_valid_r[1] && !s3_odd_r);
  assign s3_use_b      = s3_valid_r[2] || (s3_valid_r[1] && s3_odd_r);
  assign o_read_data_a = s3_use_a && !s3_ref_r[0].pre && !sts_r;
  assign o_read_blk_a  = s3_ref_r[0].blk;
  assign o_read_data_b = s3_use_b && !s3_ref_r[1].pre && !sts_r;
  assign o_read_blk_b  = s3_ref_r[1].blk;

  // STS chips from the generator
  // Both chips are new on an even base. On an odd base chip 0 is the previous
  // clock's chip 1, whose sign is held here.
  logic       s3_run;
  logic       sts_new_a;
  logic       sts_held_r;
  logic [1:0] sts_neg;

  assign s3_run    = (s3_valid_r != '0);
  assign sts_new_a = s3_ref_r[0].sts && !s3_odd_r;

  always_comb begin
    o_sts_take = '0;
    if (s3_run) begin
      o_sts_take = 2'(sts_new_a) + 2'(s3_ref_r[1].sts);
    end
    sts_neg[0] = s3_odd_r ? sts_held_r : i_sts_chip[0];
    sts_neg[1] = sts_new_a ? i_sts_chip[1] : i_sts_chip[0];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      sts_held_r <= 1'b0;
    end else if (s3_run) begin
      sts_held_r <= sts_neg[1];
    end
  end

  // ===========================================================================
  // Stage 4: chip values
  // ===========================================================================
  logic      [LANES-1:0] s4_valid_r;
  logic                  s4_last_r;
  logic                  s4_odd_r;
  chip_val_t             s4_val_r   [2];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      s4_valid_r <= '0;
      s4_last_r  <= 1'b0;
    end else begin
      s4_valid_r <= s3_valid_r;
      s4_last_r  <= s3_last_r;
    end
  end

  logic signed [5:0] stored_re[2];
  logic signed [5:0] stored_im[2];

  always_comb begin
    for (int c = 0; c < 2; c++) begin
      stored_re[c] = '0;
      stored_im[c] = '0;
      for (int sub = 0; sub < SUBS; sub++) begin
        if (s3_ref_r[c].sub == sub[1:0]) begin
          stored_re[c] = v_re_r[s3_ref_r[c].buf_sel][s3_ref_r[c].g][s3_ref_r[c].pos][sub];
          stored_im[c] = v_im_r[s3_ref_r[c].buf_sel][s3_ref_r[c].g][s3_ref_r[c].pos][sub];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    s4_odd_r <= s3_odd_r;
    for (int c = 0; c < 2; c++) begin
      s4_val_r[c].neg <= s3_ref_r[c].sts ? sts_neg[c] : s3_ref_r[c].neg;
      if (s3_ref_r[c].pre) begin
        s4_val_r[c].re <= 6'(PREAMBLE_AMP);
        s4_val_r[c].im <= '0;
      end else if (s3_ref_r[c].sts) begin
        s4_val_r[c].re <= 6'(STS_AMP);
        s4_val_r[c].im <= '0;
      end else if (s3_ref_r[c].quiet) begin
        s4_val_r[c].re <= '0;
        s4_val_r[c].im <= '0;
      end else if (s3_ref_r[c].pilot) begin
        s4_val_r[c].re <= 6'(PREAMBLE_AMP);
        s4_val_r[c].im <= '0;
      end else begin
        s4_val_r[c].re <= stored_re[c];
        s4_val_r[c].im <= stored_im[c];
      end
    end
  end

  // ===========================================================================
  // Stage 5: signs and lane placement
  // ===========================================================================
  logic signed [5:0] chip_re[2];
  logic signed [5:0] chip_im[2];

  always_comb begin
    for (int c = 0; c < 2; c++) begin
      chip_re[c] = s4_val_r[c].neg ? -s4_val_r[c].re : s4_val_r[c].re;
      chip_im[c] = s4_val_r[c].neg ? -s4_val_r[c].im : s4_val_r[c].im;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      o_dac_valid <= '0;
      o_dac_re    <= '0;
      o_dac_im    <= '0;
      o_done      <= 1'b0;
    end else begin
      for (int k = 0; k < LANES; k++) begin
        logic use_b;
        use_b = (k + int'(s4_odd_r)) >= 2;
        o_dac_valid[k] <= s4_valid_r[k];
        o_dac_re[k]    <= s4_valid_r[k] ? $unsigned(use_b ? chip_re[1] : chip_re[0]) : '0;
        o_dac_im[k]    <= s4_valid_r[k] ? $unsigned(use_b ? chip_im[1] : chip_im[0]) : '0;
      end
      o_done <= s4_last_r;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  initial begin
    if (LEAD < 1) $fatal(1, "TX_LATENCY too small for the lane pipeline");
  end

  a_continuous_lanes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_dac_valid != 3'b101) && (o_dac_valid != 3'b010));

  a_full_until_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (|o_dac_valid) && !o_done |-> o_dac_valid[LANES-1]);

  a_no_gap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_dac_valid[LANES-1] && !o_done && !i_abort |=> o_dac_valid[0]);

  a_done_on_sample :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |-> |o_dac_valid);

  a_sts_chips_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((o_sts_take != 2'd2) || (i_sts_valid == 2'b11)) && ((o_sts_take != 2'd1) || i_sts_valid[0]));

  a_levels :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_dac_re[0] != 6'h20) && (o_dac_re[1] != 6'h20) && (o_dac_re[2] != 6'h20) &&
    (o_dac_im[0] != 6'h20) && (o_dac_im[1] != 6'h20) && (o_dac_im[2] != 6'h20));
`endif

endmodule
