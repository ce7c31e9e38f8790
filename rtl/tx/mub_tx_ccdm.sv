// =============================================================================
// mub_tx_ccdm.sv : prespread buffer and codeset block product
// =============================================================================

module mub_tx_ccdm
  import mub_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,

    // Mapped symbols of one block
    input logic              i_sym_valid,
    input logic        [6:0] i_sym_idx,
    input logic              i_sym_last,
    input logic signed [8:0] i_sym_re,
    input logic signed [8:0] i_sym_im,
    input logic        [1:0] i_p_shift,
    input logic        [6:0] i_gain,

    // Block outputs, output n = 12 g + 3 pos + sub
    output logic              o_v_we,
    output logic        [2:0] o_v_g,
    output logic        [1:0] o_v_pos,
    output logic        [1:0] o_v_sub,
    output logic signed [5:0] o_v_re,
    output logic signed [5:0] o_v_im,
    output logic              o_done
);

  // ===========================================================================
  // Widths and types
  // ===========================================================================
  localparam int SYM_BITS = 9;
  localparam int TERM_BITS = SYM_BITS + 1;
  localparam int ACC_BITS = 16;
  localparam int PROD_BITS = 24;
  localparam int SETS = 8;
  localparam int ROWS = CCDM_SYMBOLS / SETS;
  localparam int STAGES = 9;

  localparam logic [3:0] LAST_ROW = 4'($unsigned(ROWS - 1));
  localparam logic [6:0] SYMBOLS = 7'($unsigned(CCDM_SYMBOLS));

  typedef struct packed {
    logic       valid;
    logic       first;
    logic       last;
    logic       done;
    logic [2:0] g;
    logic [1:0] pos;
    logic [1:0] sub;
  } ctl_t;

  typedef logic signed [SYM_BITS-1:0] sym_t;
  typedef logic signed [TERM_BITS-1:0] term_t;

  // ===========================================================================
  // Prespread buffer, eight symbols per row
  // ===========================================================================
  sym_t       p_re_r [ROWS][SETS];
  sym_t       p_im_r [ROWS][SETS];
  logic [6:0] p_addr;

  assign p_addr = i_sym_idx << i_p_shift;

  always_ff @(posedge i_clk) begin
    for (int row = 0; row < ROWS; row++) begin
      if (i_sym_valid && p_addr[6:3] == row[3:0]) begin
        p_re_r[row][p_addr[2:0]] <= i_sym_re;
        p_im_r[row][p_addr[2:0]] <= i_sym_im;
      end
    end
  end

  // ===========================================================================
  // Term counters
  // ===========================================================================
  logic       run_r;
  logic [3:0] nh_r;
  logic [2:0] j_r;
  logic [2:0] r_r;
  logic [2:0] g_r;
  logic [1:0] pos_r;
  logic [1:0] sub_r;
  logic [1:0] shift_r;
  logic [6:0] gain_r;
  logic       out_end;
  logic       run_end;

  assign out_end = (r_r == 3'd7);
  assign run_end = out_end && (j_r == 3'd7) && (nh_r == LAST_ROW);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      run_r   <= 1'b0;
      nh_r    <= '0;
      j_r     <= '0;
      r_r     <= '0;
      g_r     <= '0;
      pos_r   <= '0;
      sub_r   <= '0;
      shift_r <= '0;
      gain_r  <= '0;
    end else if (i_sym_valid && i_sym_last) begin
      run_r   <= 1'b1;
      nh_r    <= '0;
      j_r     <= '0;
      r_r     <= '0;
      g_r     <= '0;
      pos_r   <= '0;
      sub_r   <= '0;
      shift_r <= i_p_shift;
      gain_r  <= i_gain;
    end else if (run_r) begin
      r_r <= r_r + 1'b1;
      if (out_end) begin
        j_r <= j_r + 1'b1;
        if (j_r == 3'd7) begin
          nh_r <= nh_r + 1'b1;
        end
        if (sub_r == 2'd2) begin
          sub_r <= '0;
          pos_r <= pos_r + 1'b1;
          if (pos_r == 2'd3) begin
            g_r <= g_r + 1'b1;
          end
        end else begin
          sub_r <= sub_r + 1'b1;
        end
      end
      if (run_end) begin
        run_r <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Stage 0: row of the shifted sequence
  // ===========================================================================
  ctl_t       ctl_r   [STAGES];
  logic [3:0] ib_r;
  logic [2:0] ib_rr;
  logic [2:0] ib_j_r;
  logic [4:0] ib_diff;

  assign ib_diff = {1'b0, nh_r} - {2'b00, r_r};

  always_ff @(posedge i_clk) begin
    ib_r   <= ib_diff[4] ? 4'(ib_diff + 5'd12) : ib_diff[3:0];
    ib_rr  <= r_r;
    ib_j_r <= j_r;
  end

  // ===========================================================================
  // Stage 1: row read, codeset signs and prespread mask
  // ===========================================================================
  function automatic logic [2:0] rev3(input logic [2:0] x);
    return {x[0], x[1], x[2]};
  endfunction

  sym_t row_re_r[SETS];
  sym_t row_im_r[SETS];
  logic row_neg_r[SETS];

  sym_t row_re[SETS];
  sym_t row_im[SETS];
  logic row_keep[SETS];

  // Symbols between the prespread positions are masked, not cleared
  always_comb begin
    for (int m = 0; m < SETS; m++) begin
      row_re[m] = '0;
      row_im[m] = '0;
      row_keep[m] = (shift_r == 2'd0) || ((shift_r == 2'd1) && !m[0]) ||
                    ((shift_r == 2'd2) && (m[1:0] == 2'b00));
      for (int row = 0; row < ROWS; row++) begin
        if (ib_r == row[3:0]) begin
          row_re[m] = p_re_r[row][m];
          row_im[m] = p_im_r[row][m];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int m = 0; m < SETS; m++) begin
      row_re_r[m]  <= row_keep[m] ? row_re[m] : sym_t'(0);
      row_im_r[m]  <= row_keep[m] ? row_im[m] : sym_t'(0);
      row_neg_r[m] <= ^(ib_rr & rev3(m[2:0] ^ ib_j_r));
    end
  end

  // ===========================================================================
  // Stage 2: signed terms
  // ===========================================================================
  term_t term_re_r[SETS];
  term_t term_im_r[SETS];

  always_ff @(posedge i_clk) begin
    for (int m = 0; m < SETS; m++) begin
      term_re_r[m] <= row_neg_r[m] ? -TERM_BITS'(row_re_r[m]) : TERM_BITS'(row_re_r[m]);
      term_im_r[m] <= row_neg_r[m] ? -TERM_BITS'(row_im_r[m]) : TERM_BITS'(row_im_r[m]);
    end
  end

  // ===========================================================================
  // Stages 3 to 5: adder tree
  // ===========================================================================
  logic signed [  TERM_BITS:0] sum4_re_r [4];
  logic signed [  TERM_BITS:0] sum4_im_r [4];
  logic signed [TERM_BITS+1:0] sum2_re_r [2];
  logic signed [TERM_BITS+1:0] sum2_im_r [2];
  logic signed [TERM_BITS+2:0] sum1_re_r;
  logic signed [TERM_BITS+2:0] sum1_im_r;

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < 4; k++) begin
      sum4_re_r[k] <= (TERM_BITS + 1)'(term_re_r[2*k]) + (TERM_BITS + 1)'(term_re_r[2*k+1]);
      sum4_im_r[k] <= (TERM_BITS + 1)'(term_im_r[2*k]) + (TERM_BITS + 1)'(term_im_r[2*k+1]);
    end
    for (int k = 0; k < 2; k++) begin
      sum2_re_r[k] <= (TERM_BITS + 2)'(sum4_re_r[2*k]) + (TERM_BITS + 2)'(sum4_re_r[2*k+1]);
      sum2_im_r[k] <= (TERM_BITS + 2)'(sum4_im_r[2*k]) + (TERM_BITS + 2)'(sum4_im_r[2*k+1]);
    end
    sum1_re_r <= (TERM_BITS + 3)'(sum2_re_r[0]) + (TERM_BITS + 3)'(sum2_re_r[1]);
    sum1_im_r <= (TERM_BITS + 3)'(sum2_im_r[0]) + (TERM_BITS + 3)'(sum2_im_r[1]);
  end

  // ===========================================================================
  // Stage 6: accumulate eight rows of one output
  // ===========================================================================
  logic signed [ACC_BITS-1:0] acc_re_r;
  logic signed [ACC_BITS-1:0] acc_im_r;
  logic signed [ACC_BITS-1:0] acc_re_nxt;
  logic signed [ACC_BITS-1:0] acc_im_nxt;
  logic signed [ACC_BITS-1:0] y_re_r;
  logic signed [ACC_BITS-1:0] y_im_r;

  assign acc_re_nxt = (ctl_r[5].first ? ACC_BITS'(0) : acc_re_r) + ACC_BITS'(sum1_re_r);
  assign acc_im_nxt = (ctl_r[5].first ? ACC_BITS'(0) : acc_im_r) + ACC_BITS'(sum1_im_r);

  always_ff @(posedge i_clk) begin
    if (ctl_r[5].valid) begin
      acc_re_r <= acc_re_nxt;
      acc_im_r <= acc_im_nxt;
    end
    if (ctl_r[5].valid && ctl_r[5].last) begin
      y_re_r <= acc_re_nxt;
      y_im_r <= acc_im_nxt;
    end
  end

  // ===========================================================================
  // Stages 7 and 8: gain, rounding and saturation
  // ===========================================================================
  localparam logic signed [PROD_BITS-1:0] ROUND = PROD_BITS'(1) <<< (CCDM_SHIFT - 1);
  localparam int QBITS = PROD_BITS - CCDM_SHIFT;

  logic signed [PROD_BITS-1:0] prod_re_r;
  logic signed [PROD_BITS-1:0] prod_im_r;
  logic signed [    QBITS-1:0] q_re;
  logic signed [    QBITS-1:0] q_im;

  function automatic logic signed [5:0] saturate(input logic signed [QBITS-1:0] x);
    if (x > QBITS'(DAC_LIMIT)) return 6'(DAC_LIMIT);
    if (x < -QBITS'(DAC_LIMIT)) return -6'(DAC_LIMIT);
    return $signed(x[5:0]);
  endfunction

  always_ff @(posedge i_clk) begin
    prod_re_r <= PROD_BITS'(y_re_r) * PROD_BITS'($signed({1'b0, gain_r}));
    prod_im_r <= PROD_BITS'(y_im_r) * PROD_BITS'($signed({1'b0, gain_r}));
  end

  assign q_re = QBITS'((prod_re_r + ROUND) >>> CCDM_SHIFT);
  assign q_im = QBITS'((prod_im_r + ROUND) >>> CCDM_SHIFT);

  always_ff @(posedge i_clk) begin
    o_v_re <= saturate(q_re);
    o_v_im <= saturate(q_im);
  end

  // ===========================================================================
  // Control pipe
  // ===========================================================================
  ctl_t ctl_in;

  always_comb begin
    ctl_in.valid = run_r;
    ctl_in.first = (r_r == 3'd0);
    ctl_in.last  = out_end;
    ctl_in.done  = run_end;
    ctl_in.g     = g_r;
    ctl_in.pos   = pos_r;
    ctl_in.sub   = sub_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      for (int s = 0; s < STAGES; s++) begin
        ctl_r[s] <= '0;
      end
    end else begin
      ctl_r[0] <= ctl_in;
      for (int s = 1; s < STAGES; s++) begin
        ctl_r[s] <= ctl_r[s-1];
      end
      ctl_r[6].valid <= ctl_r[5].valid && ctl_r[5].last;
    end
  end

  assign o_v_we  = ctl_r[8].valid;
  assign o_v_g   = ctl_r[8].g;
  assign o_v_pos = ctl_r[8].pos;
  assign o_v_sub = ctl_r[8].sub;
  assign o_done  = ctl_r[8].valid && ctl_r[8].done;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_no_write_while_running :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) run_r |-> !i_sym_valid);

  a_address_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sym_valid |-> p_addr < SYMBOLS);
`endif

endmodule
