// =============================================================================
// mub_cir_ctrl.sv : estimate schedule, pair placement and signs
// =============================================================================

module mub_cir_ctrl
  import mub_pkg::*;
  import mub_cir_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    // Shared structs carry fields for other units
    // verilator lint_off UNUSEDSIGNAL
    input  mub_cfg_s                   i_cfg,
    input  mub_rx_cmd_s                i_rx_cmd,
    input  mub_tl_s                    i_tl,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                       i_head_valid,
    input  logic          [SIDX_W-1:0] i_head_idx,
    input  logic                       i_scan_done,
    output mub_cir_slot_s              o_cur,
    output mub_cir_slot_s              o_next,
    output logic                       o_abort,
    output logic                       o_scan_start,
    output logic          [       6:0] o_pairs,
    output logic                       o_short,
    output logic                       o_empty,
    output logic          [SIDX_W-1:0] o_anchor,
    output logic signed   [       7:0] o_step_sum,
    output logic signed   [      11:0] o_step_acc
);

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_WAIT_EST,
    ST_ACCUM,
    ST_DRAIN,
    ST_READ,
    ST_DONE
  } state_e;

  localparam int PAIR_LAST = PAIR_SAMPLES - 3;
  localparam int SEG_LAST = SEG_SAMPLES - 3;
  localparam int DRAIN_CLKS = 15;

  state_e                     state_r;
  logic          [       6:0] n_cir_r;
  logic          [       6:0] n_r;
  logic          [       5:0] folded_r;
  logic          [SIDX_W-1:0] anchor_r;
  logic          [       5:0] anchor_frac_r;
  logic          [SIDX_W-1:0] base_nom_r;
  logic signed   [       7:0] offset_r;
  logic signed   [       7:0] group_offset_r;
  logic signed   [       7:0] step_sum_r;
  logic signed   [      11:0] step_acc_r;
  logic          [       6:0] pairs_r;
  logic                       short_r;
  logic                       empty_r;
  logic          [       3:0] drain_r;

  mub_cir_slot_s              cur_r;
  mub_cir_slot_s              next_r;
  logic                       cur_pending_r;
  logic                       next_pending_r;
  logic          [SIDX_W-1:0] pending_off_r;

  logic                       abort;
  logic                       end_hit;
  logic          [SIDX_W-1:0] end_diff;

  // ===========================================================================
  // Frame control
  // ===========================================================================
  assign abort   = i_rx_cmd.abort || i_tl.abort;
  assign o_abort = abort || i_tl.frame_start;

  // ---------------------------------------------------------------------------
  // Timeline pulses, registered twice before use
  // ---------------------------------------------------------------------------
  logic              p0_pulse_r;
  logic              p0_first_r;
  logic              p0_neg_r;
  logic              p0_known_r;
  logic              p0_b_neg_r;
  logic              p0_sfd_r;
  logic [SIDX_W-1:0] p0_peak_r;
  logic [       5:0] p0_frac_r;

  logic              p1_pulse_r;
  logic              p1_first_r;
  logic              p1_neg_r;
  logic              p1_known_r;
  logic              p1_b_neg_r;
  logic              p1_sfd_r;
  logic [SIDX_W-1:0] p1_err_r;
  logic [SIDX_W-1:0] p1_base0_r;
  logic [SIDX_W-1:0] p1_peak_r;
  logic [       5:0] p1_frac_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || o_abort) begin
      p0_pulse_r <= 1'b0;
      p0_first_r <= 1'b0;
      p0_neg_r   <= 1'b0;
      p0_known_r <= 1'b0;
      p0_sfd_r   <= 1'b0;
      p1_pulse_r <= 1'b0;
      p1_first_r <= 1'b0;
      p1_neg_r   <= 1'b0;
      p1_known_r <= 1'b0;
      p1_sfd_r   <= 1'b0;
    end else begin
      p0_pulse_r <= i_tl.pair;
      p0_first_r <= i_tl.pair && i_tl.est_start;
      p0_neg_r   <= i_tl.sign_valid && i_tl.sign_neg;
      p0_known_r <= i_tl.sign_valid;
      p0_sfd_r   <= i_tl.sfd;
      p1_pulse_r <= p0_pulse_r;
      p1_first_r <= p0_first_r;
      p1_neg_r   <= p0_neg_r;
      p1_known_r <= p0_known_r;
      p1_sfd_r   <= p0_sfd_r;
    end
  end

  always_ff @(posedge i_clk) begin
    p0_peak_r  <= i_tl.peak_idx;
    p0_frac_r  <= i_tl.peak_frac;
    p0_b_neg_r <= i_tl.b_neg;
    p1_err_r   <= p0_peak_r - base_nom_r - SIDX_W'(PAIR_SAMPLES + CIR_PEAK_BIN);
    p1_base0_r <= p0_peak_r - SIDX_W'(CIR_PEAK_BIN);
    p1_peak_r  <= p0_peak_r;
    p1_frac_r  <= p0_frac_r;
    p1_b_neg_r <= p0_b_neg_r;
  end

  // ---------------------------------------------------------------------------
  // Bin step, taken only at the first pair of a group
  // ---------------------------------------------------------------------------
  // The tracked peak is compared with where the anchor, fraction included,
  // has been placed for this pair, so the first fraction never causes a step.
  logic signed [ 1:0] step;
  logic               err_small;
  logic signed [10:0] err_fine;

  assign err_small = (p1_err_r[SIDX_W-1:3] == '0) || (p1_err_r[SIDX_W-1:3] == '1);
  assign err_fine  = 11'(signed'(p1_err_r[3:0])) * 11'sd64 + 11'(signed'({1'b0, p1_frac_r})) -
                     11'(signed'({1'b0, anchor_frac_r}));

  always_comb begin
    step = 2'sd0;
    if (!err_small) begin
      step = p1_err_r[SIDX_W-1] ? -2'sd1 : 2'sd1;
    end else if (err_fine > 11'sd32) begin
      step = 2'sd1;
    end else if (err_fine < -11'sd32) begin
      step = -2'sd1;
    end
  end

  // ---------------------------------------------------------------------------
  // Pair roles
  // ---------------------------------------------------------------------------
  logic              act_pulse;
  logic              act_first;
  logic              act_stop;
  logic              act_last;
  logic              even;
  logic signed [1:0] act_step;
  mub_cir_op_e       fold_op;

  assign act_first = (state_r == ST_WAIT_EST) && p1_first_r;
  assign act_pulse = (state_r == ST_ACCUM) && p1_pulse_r;
  assign act_stop  = (state_r == ST_ACCUM) && ((p1_pulse_r && p1_neg_r) || p1_sfd_r);
  assign even      = !n_r[0];
  assign act_last  = (n_r == n_cir_r);
  assign act_step  = even ? step : 2'sd0;
  assign fold_op   = (folded_r == '0) ? OP_WRITE : OP_ADD;

  // ===========================================================================
  // Pair slots
  // ===========================================================================
  assign end_diff  = i_head_idx - cur_r.last;
  assign end_hit   = i_head_valid && cur_r.valid && !end_diff[SIDX_W-1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || o_abort) begin
      cur_r          <= '0;
      next_r         <= '0;
      cur_pending_r  <= 1'b0;
      next_pending_r <= 1'b0;
      pending_off_r  <= '0;
    end else begin

      // Shift to the following pair
      if (end_hit) begin
        cur_r  <= next_r;
        next_r <= '0;
      end

      // Second step of an assignment: last sample of the pair
      if (cur_pending_r) begin
        cur_r.last    <= cur_r.base + pending_off_r;
        cur_r.valid   <= 1'b1;
        cur_pending_r <= 1'b0;
      end
      if (next_pending_r) begin
        next_r.last    <= next_r.base + pending_off_r;
        next_r.valid   <= 1'b1;
        next_pending_r <= 1'b0;
      end

      // First pair goes straight to the current slot
      if (act_first && !p1_neg_r) begin
        cur_r         <= '0;
        cur_r.base    <= p1_base0_r;
        cur_r.a_group <= OP_WRITE;
        cur_r.a_main  <= OP_NONE;
        cur_r.b_group <= OP_ADD;
        cur_r.b_neg   <= p1_b_neg_r;
        cur_pending_r <= 1'b1;
        pending_off_r <= SIDX_W'(PAIR_LAST);
      end

      if (act_pulse && !act_stop) begin
        next_r         <= '0;
        next_r.base    <= base_nom_r + SIDX_W'(PAIR_SAMPLES) + SIDX_W'(act_step);
        next_r.b_neg   <= p1_b_neg_r;
        next_pending_r <= 1'b1;
        if (act_last) begin
          next_r.a_group <= OP_NONE;
          next_r.a_main  <= fold_op;
          next_r.b_group <= OP_NONE;
          pending_off_r  <= SIDX_W'(SEG_LAST);
        end else if (even) begin
          next_r.a_group <= OP_WRITE;
          next_r.a_main  <= OP_NONE;
          if (n_r != '0 && n_r != 7'd1) begin
            next_r.a_main <= fold_op;
          end
          next_r.b_group <= OP_ADD;
          pending_off_r  <= SIDX_W'(PAIR_LAST);
        end else begin
          next_r.a_group <= OP_ADD;
          next_r.a_main  <= OP_NONE;
          next_r.b_group <= OP_ADD;
          pending_off_r  <= SIDX_W'(PAIR_LAST);
        end
      end
    end
  end

  assign o_cur  = cur_r;
  assign o_next = next_r;

  // ===========================================================================
  // Estimate bookkeeping
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || abort) begin
      state_r        <= ST_IDLE;
      n_cir_r        <= 7'(NCIR_DEFAULT);
      n_r            <= '0;
      folded_r       <= '0;
      anchor_r       <= '0;
      anchor_frac_r  <= '0;
      base_nom_r     <= '0;
      offset_r       <= '0;
      group_offset_r <= '0;
      step_sum_r     <= '0;
      step_acc_r     <= '0;
      pairs_r        <= '0;
      short_r        <= 1'b0;
      empty_r        <= 1'b0;
      drain_r        <= '0;
    end else if (i_tl.frame_start) begin
      state_r        <= ST_WAIT_EST;
      n_r            <= '0;
      folded_r       <= '0;
      offset_r       <= '0;
      group_offset_r <= '0;
      step_sum_r     <= '0;
      step_acc_r     <= '0;
      pairs_r        <= '0;
      short_r        <= 1'b0;
      empty_r        <= 1'b0;
      n_cir_r        <= 7'(NCIR_MIN);
      if (i_cfg.n_cir > 7'(NCIR_MAX)) begin
        n_cir_r <= 7'(NCIR_MAX);
      end else if (i_cfg.n_cir >= 7'(NCIR_MIN)) begin
        n_cir_r <= {i_cfg.n_cir[6:1], 1'b0};
      end
    end else begin
      case (state_r)
        ST_WAIT_EST: begin
          if (act_first) begin
            anchor_r      <= p1_peak_r;
            anchor_frac_r <= p1_frac_r;
            base_nom_r    <= p1_base0_r;
            n_r           <= 7'd1;
            if (p1_neg_r) begin
              empty_r <= 1'b1;
              short_r <= 1'b1;
              state_r <= ST_DRAIN;
            end else begin
              state_r <= ST_ACCUM;
            end
          end else if (p1_sfd_r) begin
            empty_r <= 1'b1;
            state_r <= ST_DRAIN;
          end
        end

        ST_ACCUM: begin
          // With no group folded the estimate is empty, as the open
          // group alone does not cancel its cross terms
          if (act_stop) begin
            short_r <= 1'b1;
            state_r <= ST_DRAIN;
            if (folded_r == '0) begin
              empty_r <= 1'b1;
            end else begin
              pairs_r <= {folded_r, 1'b0};
            end
          end else if (act_pulse) begin
            n_r        <= n_r + 1'b1;
            base_nom_r <= base_nom_r + SIDX_W'(PAIR_SAMPLES) + SIDX_W'(act_step);
            if (even) begin
              offset_r <= offset_r + 8'(act_step);
            end
            if (even && (n_r != '0)) begin
              folded_r       <= folded_r + 1'b1;
              step_sum_r     <= group_offset_r;
              step_acc_r     <= step_acc_r + 12'(group_offset_r);
              group_offset_r <= offset_r + 8'(act_step);
            end
            if (act_last) begin
              pairs_r <= {folded_r + 1'b1, 1'b0};
              state_r <= ST_DRAIN;
            end
          end
        end

        ST_DRAIN: begin
          if (cur_r.valid || next_r.valid || cur_pending_r || next_pending_r) begin
            drain_r <= '0;
          end else if (drain_r == 4'(DRAIN_CLKS)) begin
            state_r <= ST_READ;
          end else begin
            drain_r <= drain_r + 1'b1;
          end
        end

        ST_READ: begin
          if (i_scan_done) begin
            state_r <= ST_DONE;
          end
        end

        default: ;
      endcase
    end
  end

  assign o_scan_start = (state_r == ST_DRAIN) && !cur_r.valid && !next_r.valid &&
                        !cur_pending_r && !next_pending_r && (drain_r == 4'(DRAIN_CLKS)) &&
                        !i_tl.frame_start;
  assign o_pairs = pairs_r;
  assign o_short = short_r;
  assign o_empty = empty_r;
  assign o_anchor = anchor_r;
  assign o_step_sum = step_sum_r;
  assign o_step_acc = step_acc_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  // A pair must be placed before its first sample leaves the delay
  pulse_in_time_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || o_abort) next_pending_r |-> !end_hit);

  first_in_time_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || o_abort)
    (cur_pending_r && i_head_valid) |-> signed'(cur_r.base - i_head_idx) > 0);

  next_in_time_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || o_abort)
    (next_pending_r && i_head_valid) |-> signed'(next_r.base - i_head_idx) > 0);

  // The following pair is known before the current one ends, unless it is the last
  no_gap_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || o_abort)
    (end_hit && (state_r == ST_ACCUM)) |-> next_r.valid);

  // Every pair of the estimate carries its signs
  signs_known_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || o_abort)
    (act_first || act_pulse) |-> p1_known_r);

  slot_free_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || o_abort)
    act_pulse && !act_stop |-> !next_r.valid && !next_pending_r);

endmodule
