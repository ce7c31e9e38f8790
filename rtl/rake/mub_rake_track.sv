// =============================================================================
// mub_rake_track.sv : pilot phase, amplitude and drift tracking, symbol output
// =============================================================================

module mub_rake_track
  import mub_pkg::*;
  import mub_rake_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_run,
    input  logic                        i_ready,
    input  comb_block_t                 i_block,
    input  logic        [ ENERGY_W-1:0] i_energy,
    input  logic        [  RECIP_W-1:0] i_recip,
    input  logic signed [   RATE_W-1:0] i_base_rate,
    input  logic                        i_ref_load,
    input  logic signed [ OFFSET_W-1:0] i_ref_offset,
    input  logic signed [    ACC_W-1:0] i_ref_phase,
    output logic                        o_take,
    output logic signed [          1:0] o_slip,
    output logic        [SLIP_ID_W-1:0] o_slip_block,
    output delta_t      [SLIP_BLOCKS-1:0] o_delta,
    output mub_sym_s                    o_sym,
    output logic                        o_block_done
);

  // ---------------------------------------------------------------------------
  // Block sequencer
  // ---------------------------------------------------------------------------
  typedef enum logic [3:0] {
    ST_IDLE,
    ST_PAIRS,
    ST_PILOT,
    ST_VECTOR,
    ST_ERROR,
    ST_LOOP,
    ST_UPDATE,
    ST_ROTATE,
    ST_EMIT
  } state_e;

  localparam int EMIT_IW = $clog2(CCDM_OUTPUTS);

  state_e                     state_r;
  logic                       vector_wait_r;
  logic                       rotate_wait_r;
  logic                       rotate_done_r;
  logic                       amp_done;
  logic        [ EMIT_IW-1:0] emit_r;
  logic                       cordic_start;
  logic                       cordic_rotate;
  logic                       cordic_done;
  logic signed [CORDIC_W-1:0] cordic_x;
  logic signed [CORDIC_W-1:0] cordic_y;
  logic        [ ANGLE_W-1:0] cordic_angle;
  logic signed [CORDIC_W-1:0] cordic_x_in;
  logic signed [CORDIC_W-1:0] cordic_y_in;
  logic        [ ANGLE_W-1:0] cordic_angle_in;
  logic                       emit_last;

  assign o_take    = (state_r == ST_IDLE) && i_ready;
  assign emit_last = (emit_r == EMIT_IW'(CCDM_OUTPUTS - 1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run) begin
      state_r       <= ST_IDLE;
      vector_wait_r <= 1'b0;
      rotate_wait_r <= 1'b0;
      rotate_done_r <= 1'b0;
      emit_r        <= '0;
    end else begin
      unique case (state_r)
        ST_IDLE:   if (i_ready) state_r <= ST_PAIRS;
        ST_PAIRS:  state_r <= ST_PILOT;
        ST_PILOT:  state_r <= ST_VECTOR;
        ST_VECTOR: begin
          vector_wait_r <= 1'b1;
          if (vector_wait_r && cordic_done) begin
            vector_wait_r <= 1'b0;
            state_r       <= ST_ERROR;
          end
        end
        ST_ERROR:  state_r <= ST_LOOP;
        ST_LOOP:   state_r <= ST_UPDATE;
        ST_UPDATE: state_r <= ST_ROTATE;
        // The first block of a frame may still be solving its amplitude
        ST_ROTATE: begin
          rotate_wait_r <= 1'b1;
          if (cordic_done) rotate_done_r <= 1'b1;
          if ((rotate_done_r || (rotate_wait_r && cordic_done)) && amp_done) begin
            rotate_wait_r <= 1'b0;
            rotate_done_r <= 1'b0;
            emit_r        <= '0;
            state_r       <= ST_EMIT;
          end
        end
        ST_EMIT: begin
          emit_r <= emit_r + 1'b1;
          if (emit_last) state_r <= ST_IDLE;
        end
        default:   state_r <= ST_IDLE;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Block register and pilot sum
  // ---------------------------------------------------------------------------
  // Pilots are +1, -1, +1, -1 at positions 0, 4, 8 and 12. Pilot 0 is left
  // out of the sum, because its Hadamard column is the only one with a
  // nonzero sum and so takes every DC offset left on the samples.
  comb_block_t                block_r;
  logic signed [    COMB_W:0] pair_re_r  [2];
  logic signed [    COMB_W:0] pair_im_r  [2];
  logic signed [CORDIC_W-1:0] pilot_re_r;
  logic signed [CORDIC_W-1:0] pilot_im_r;

  always_ff @(posedge i_clk) begin
    if (o_take) block_r <= i_block;
    pair_re_r[0] <= -(COMB_W + 1)'(block_r[4].re);
    pair_im_r[0] <= -(COMB_W + 1)'(block_r[4].im);
    pair_re_r[1] <= (COMB_W + 1)'(block_r[8].re) - (COMB_W + 1)'(block_r[12].re);
    pair_im_r[1] <= (COMB_W + 1)'(block_r[8].im) - (COMB_W + 1)'(block_r[12].im);
    pilot_re_r   <= CORDIC_W'(pair_re_r[0]) + CORDIC_W'(pair_re_r[1]);
    pilot_im_r   <= CORDIC_W'(pair_im_r[0]) + CORDIC_W'(pair_im_r[1]);
  end

  // ---------------------------------------------------------------------------
  // CORDIC
  // ---------------------------------------------------------------------------
  logic [ANGLE_W-1:0] theta_hat_r;

  assign cordic_start    = ((state_r == ST_VECTOR) || (state_r == ST_ROTATE)) &&
                           !vector_wait_r && !rotate_wait_r;
  assign cordic_rotate = (state_r == ST_ROTATE);
  assign cordic_x_in = cordic_rotate ? CORDIC_W'(CORDIC_X0) : pilot_re_r;
  assign cordic_y_in = cordic_rotate ? '0 : pilot_im_r;
  assign cordic_angle_in = -theta_hat_r;

  mub_rake_cordic u_cordic (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_start (cordic_start),
      .i_rotate(cordic_rotate),
      .i_x     (cordic_x_in),
      .i_y     (cordic_y_in),
      .i_angle (cordic_angle_in),
      .o_done  (cordic_done),
      .o_x     (cordic_x),
      .o_y     (cordic_y),
      .o_angle (cordic_angle)
  );

  // ---------------------------------------------------------------------------
  // Phase loop and amplitude
  // ---------------------------------------------------------------------------
  // Second order: the block is turned back by theta + e/4, the frequency
  // state gains e/32 and the next block is predicted one frequency step on.
  // The first block of a frame takes its phase from its own pilots, and the
  // next 16 blocks use gains of 1/2 and 1/8 to pull in the frequency.
  localparam int MAG_IN_W = SYM_W + 1;
  localparam int AMP_W = SYM_W + AMP_FRAC;
  localparam int COUNT_W = $clog2(ACQ_BLOCKS + 1);

  logic                               have_phase_r;
  logic        [         COUNT_W-1:0] acq_count_r;
  logic                               acquiring;
  logic        [         ANGLE_W-1:0] theta_r;
  logic signed [           FRQ_W-1:0] freq_r;
  logic signed [         ANGLE_W-1:0] error_r;
  logic        [        MAG_IN_W-1:0] mag_in;
  logic        [MAG_IN_W+RECIP_W-1:0] amp_prod_r;
  logic        [           AMP_W-1:0] amp_inst;
  logic        [           AMP_W-1:0] amp_inst_r;
  logic        [           AMP_W-1:0] amp_r;
  logic signed [     FRQ_W+RECIP_W:0] corr_prod_r;

  assign acquiring = (acq_count_r != COUNT_W'(ACQ_BLOCKS));
  assign mag_in    = ((cordic_x >>> OUT_SHIFT) > CORDIC_W'(2 ** MAG_IN_W - 1)) ?
                     '1 : MAG_IN_W'(cordic_x >>> OUT_SHIFT);
  assign amp_inst = AMP_W'(amp_prod_r >> (PILOT_INV_FRAC - AMP_FRAC));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run) begin
      have_phase_r <= 1'b0;
      acq_count_r  <= '0;
      theta_r      <= '0;
      theta_hat_r  <= '0;
      freq_r       <= '0;
      error_r      <= '0;
      amp_prod_r   <= '0;
      amp_inst_r   <= '0;
      corr_prod_r  <= '0;
    end else begin
      unique case (state_r)
        ST_ERROR: begin
          error_r    <= have_phase_r ? signed'(cordic_angle - theta_r) : '0;
          amp_prod_r <= mag_in * RECIP_W'(PILOT_INV);
          if (!have_phase_r) theta_r <= cordic_angle;
        end
        ST_LOOP: begin
          if (acquiring) begin
            theta_hat_r <= theta_r + ANGLE_W'(error_r >>> KP_SHIFT_ACQ);
            freq_r      <= freq_r + (FRQ_W'(error_r) <<< KI_LSHIFT_ACQ);
          end else begin
            theta_hat_r <= theta_r + ANGLE_W'(error_r >>> KP_SHIFT);
            freq_r      <= freq_r + (FRQ_W'(error_r) <<< KI_LSHIFT);
          end
          amp_inst_r <= amp_inst;
        end
        ST_UPDATE: begin
          have_phase_r <= 1'b1;
          if (acquiring) acq_count_r <= acq_count_r + 1'b1;
          theta_r <= theta_hat_r + ANGLE_W'(freq_r >>> FRQ_FRAC);
          corr_prod_r <= freq_r * signed'({1'b0, i_recip});
        end
        default: ;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Amplitude
  // ---------------------------------------------------------------------------
  // The combined gain moves with the weights as the path moves between
  // slips, in proportion to the square root of the weights' energy E for a
  // band-limited pulse. The amplitude is therefore a ratio, smoothed over
  // blocks, times that root relative to the frame's first block, so the
  // part of the gain change that the weights make is followed with no
  // smoothing lag. The first block's
  // ratio is solved by twelve halving steps instead of a divide, and its
  // amplitude is the pilot magnitude itself.
  localparam int ROOT_W = ENERGY_W / 2;
  localparam int ROOT_IW = $clog2(ROOT_W);
  localparam int REM_W = ROOT_W + 3;
  localparam int SCALE_FRAC = 14;
  localparam int SCALE_W = SCALE_FRAC + 3;
  localparam int RATIO_FRAC = 4;
  localparam int RATIO_W = AMP_W + RATIO_FRAC + 2;
  localparam int PRED_W = RATIO_W + SCALE_W + 1;
  localparam int MISS_W = PRED_W - SCALE_FRAC;
  localparam int SOLVE_STEPS = 12;
  localparam logic signed [MISS_W-1:0] RATIO_MAX = MISS_W'(2 ** (RATIO_W - 1) - 1);

  typedef enum logic [2:0] {
    AMP_IDLE,
    AMP_ROOT,
    AMP_GAIN,
    AMP_WAIT,
    AMP_MULT,
    AMP_SUM,
    AMP_STEP,
    AMP_OUT
  } amp_e;

  amp_e                               amp_state_r;
  logic                               amp_first_r;
  logic                               amp_slow_r;
  logic                               amp_unit_r;
  logic                               pilot_ready_r;
  logic        [                 3:0] solve_left_r;
  logic        [        ENERGY_W-1:0] root_in_r;
  logic        [           REM_W-3:0] root_rem_r;
  logic        [          ROOT_W-1:0] root_r;
  logic        [         ROOT_IW-1:0] root_step_r;
  logic        [         ROOT_IW-1:0] root_lead_r;
  logic        [         SCALE_W-1:0] gain_r;
  logic signed [         RATIO_W-1:0] ratio_r;
  logic signed [          PRED_W-1:0] pred_r;
  logic signed [          PRED_W-1:0] part_lo_r;
  logic signed [          PRED_W-1:0] part_hi_r;
  logic        [           REM_W-1:0] root_shifted;
  logic        [           REM_W-1:0] root_trial;
  logic        [         ROOT_IW-1:0] lead;
  logic        [ ROOT_W+SCALE_FRAC:0] scaled;
  logic signed [          MISS_W-1:0] miss;
  logic signed [          MISS_W-1:0] ratio_step;
  logic signed [          MISS_W-1:0] ratio_next;
  logic signed [          MISS_W-1:0] amp_next;

  assign amp_done     = (amp_state_r == AMP_IDLE);
  assign root_shifted = {root_rem_r, root_in_r[ENERGY_W-1-:2]};
  assign root_trial   = REM_W'({root_r, 2'b01});

  always_comb begin
    lead = '0;
    for (int b = 0; b < ROOT_W; b++) if (root_r[b]) lead = ROOT_IW'(b);
  end

  assign scaled = (ROOT_W + SCALE_FRAC + 1)'({root_r, {SCALE_FRAC{1'b0}}} >>
                                            (amp_first_r ? lead : root_lead_r));

  // Ratio update: halving steps on the first block, then about a quarter of
  // the miss, scaled by the first block's gain
  assign miss       = MISS_W'({amp_inst_r, {RATIO_FRAC{1'b0}}}) - MISS_W'(pred_r >>> SCALE_FRAC);
  assign ratio_step = amp_first_r ? (miss >>> 1) :
                      amp_slow_r  ? (miss >>> (AMP_SHIFT + 1)) + (miss >>> (AMP_SHIFT + 2)) :
                                    (miss >>> AMP_SHIFT);
  assign ratio_next = MISS_W'(ratio_r) + ratio_step;
  assign amp_next   = MISS_W'(pred_r >>> (SCALE_FRAC + RATIO_FRAC));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run) begin
      amp_state_r   <= AMP_IDLE;
      amp_first_r   <= 1'b0;
      amp_slow_r    <= 1'b0;
      amp_unit_r    <= 1'b0;
      pilot_ready_r <= 1'b0;
      solve_left_r  <= '0;
      root_in_r     <= '0;
      root_rem_r    <= '0;
      root_r        <= '0;
      root_step_r   <= '0;
      root_lead_r   <= '0;
      gain_r        <= '0;
      ratio_r       <= '0;
      pred_r        <= '0;
      part_lo_r     <= '0;
      part_hi_r     <= '0;
      amp_r         <= '0;
    end else begin
      if (state_r == ST_LOOP) pilot_ready_r <= 1'b1;

      unique case (amp_state_r)
        AMP_IDLE: begin
          if (o_take) begin
            amp_first_r <= !have_phase_r;
            root_in_r   <= i_energy;
            root_rem_r  <= '0;
            root_r      <= '0;
            root_step_r <= ROOT_IW'(ROOT_W - 1);
            amp_state_r <= AMP_ROOT;
          end
        end

        // Restoring square root, one bit a clock
        AMP_ROOT: begin
          root_in_r <= root_in_r << 2;
          if (root_shifted >= root_trial) begin
            root_rem_r <= (REM_W - 2)'(root_shifted - root_trial);
            root_r     <= {root_r[ROOT_W-2:0], 1'b1};
          end else begin
            root_rem_r <= (REM_W - 2)'(root_shifted);
            root_r     <= {root_r[ROOT_W-2:0], 1'b0};
          end
          root_step_r <= root_step_r - 1'b1;
          if (root_step_r == '0) amp_state_r <= AMP_GAIN;
        end

        // Gain against the first block's root, from 1 to 2 on that block.
        // A first block with no weight energy leaves the gain at one.
        AMP_GAIN: begin
          if (amp_first_r) begin
            root_lead_r <= lead;
            amp_unit_r  <= (root_r == '0);
            amp_slow_r  <= scaled[SCALE_FRAC-1];
          end
          if ((amp_first_r && root_r == '0) || (!amp_first_r && amp_unit_r))
            gain_r <= SCALE_W'(2 ** SCALE_FRAC);
          else if (scaled[ROOT_W+SCALE_FRAC:SCALE_W] != '0) gain_r <= '1;
          else gain_r <= SCALE_W'(scaled);
          amp_state_r <= AMP_WAIT;
        end

        AMP_WAIT: begin
          if (pilot_ready_r && state_r != ST_LOOP) begin
            pilot_ready_r <= 1'b0;
            solve_left_r  <= amp_first_r ? 4'(SOLVE_STEPS) : 4'd1;
            if (amp_first_r) ratio_r <= RATIO_W'({amp_inst_r, {RATIO_FRAC{1'b0}}});
            amp_state_r <= AMP_MULT;
          end
        end

        // k g in two halves of g, to keep the multiply within a clock
        AMP_MULT: begin
          part_lo_r   <= PRED_W'(ratio_r * signed'({1'b0, gain_r[SCALE_W/2-1:0]}));
          part_hi_r   <= PRED_W'(ratio_r * signed'({1'b0, gain_r[SCALE_W-1:SCALE_W/2]}));
          amp_state_r <= AMP_SUM;
        end

        AMP_SUM: begin
          pred_r      <= part_lo_r + (part_hi_r <<< (SCALE_W / 2));
          amp_state_r <= (solve_left_r == '0) ? AMP_OUT : AMP_STEP;
        end

        AMP_STEP: begin
          if (ratio_next < 0) ratio_r <= '0;
          else if (ratio_next > RATIO_MAX) ratio_r <= RATIO_W'(RATIO_MAX);
          else ratio_r <= RATIO_W'(ratio_next);
          solve_left_r <= solve_left_r - 1'b1;
          amp_state_r  <= AMP_MULT;
        end

        AMP_OUT: begin
          if (amp_first_r) amp_r <= amp_inst_r;
          else if (amp_next < 0) amp_r <= '0;
          else if (amp_next > MISS_W'(2 ** AMP_W - 1)) amp_r <= '1;
          else amp_r <= AMP_W'(amp_next);
          amp_state_r <= AMP_IDLE;
        end

        default: amp_state_r <= AMP_IDLE;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Sampling drift
  // ---------------------------------------------------------------------------
  // The accumulator holds the path's offset from the fingers' grid, in
  // 2^-30 sample, as it will be 768 samples after the tracked path's
  // current sample, so at the start of block k it gives the offset at the
  // middle of block k + 1. A slip is decided there for block k + 1, and every
  // finger applies it at the start of its own copy of that block, so a slip
  // never splits a block. A skip (upward) follows paths that move later. The
  // loop frequency in cycles per block over the carrier ratio is the
  // residual drift, with the opposite sign.
  localparam logic signed [ACC_W-1:0] ACC_HALF = ACC_W'(2 ** (DACC_W - 1));
  localparam logic signed [ACC_W-1:0] ACC_ONE = ACC_W'(2 ** DACC_W);
  localparam logic signed [BLOCK_LEFT_W-1:0] BLOCK_RELOAD = BLOCK_LEFT_W'(BLOCK_SAMPLES - LANES);

  logic signed [    OFFSET_W-1:0] ref_wait_r;
  logic                           ref_armed_r;
  logic                           ref_started_r;
  logic signed [      RATE_W-1:0] rate_r;
  logic signed [      RATE_W+1:0] step_r;
  logic                           step_zero_r;
  logic signed [       ACC_W-1:0] drift_r;
  logic signed [       ACC_W-1:0] drift_sum;
  logic signed [BLOCK_LEFT_W-1:0] ref_left_r;
  logic        [   SLIP_ID_W-1:0] ref_block_r;
  logic                           boundary;
  logic        [   SLIP_ID_W-1:0] ref_block_now;
  logic                           slip_up;
  logic                           slip_down;
  logic                           apply;
  logic signed [       ACC_W-1:0] drift_next;
  delta_t                         delta_next;

  // Offset at the middle of a block, rounded to 2^-8 sample and held within
  // one sample
  function automatic delta_t to_delta(input logic signed [ACC_W-1:0] acc);
    logic signed [ACC_W-1:0] rounded;
    rounded = (acc + ACC_W'(2 ** (DACC_W - DELTA_FRAC - 1))) >>> (DACC_W - DELTA_FRAC);
    if (rounded > ACC_W'(2 ** DELTA_FRAC)) return DELTA_W'(2 ** DELTA_FRAC);
    if (rounded < -ACC_W'(2 ** DELTA_FRAC)) return -DELTA_W'(2 ** DELTA_FRAC);
    return DELTA_W'(rounded);
  endfunction

  assign drift_sum     = drift_r + ACC_W'(step_r);
  assign boundary      = ref_started_r && (ref_left_r < BLOCK_LEFT_W'(LANES));
  assign ref_block_now = boundary ? ref_block_r + 1'b1 : ref_block_r;

  // The decision takes the accumulator of the clock before, a register, and
  // is held while the rate points back inside. A slip against the rate would
  // leave the accumulator near the opposite half sample and moving toward
  // it, so the reverse slip would follow within a block or two.
  assign slip_up       = (drift_r >= ACC_HALF) && !step_r[RATE_W+1];
  assign slip_down     = (drift_r < -ACC_HALF) && (step_r[RATE_W+1] || step_zero_r);
  assign apply         = boundary && (slip_up || slip_down);
  assign drift_next    = !apply ? drift_sum : slip_up ? drift_sum - ACC_ONE : drift_sum + ACC_ONE;
  assign delta_next    = to_delta(drift_next);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run) begin
      ref_wait_r      <= '0;
      ref_armed_r     <= 1'b0;
      ref_started_r   <= 1'b0;
      rate_r          <= '0;
      step_r          <= '0;
      step_zero_r     <= 1'b0;
      drift_r         <= '0;
      ref_left_r      <= '0;
      ref_block_r     <= '0;
      o_slip          <= '0;
      o_slip_block    <= '0;
      o_delta         <= '0;
    end else begin
      rate_r <= i_base_rate - RATE_W'(corr_prod_r >>> RECIP_SHIFT);
      step_r <= (RATE_W + 2)'(rate_r) + ((RATE_W + 2)'(rate_r) <<< 1);
      step_zero_r <= (rate_r == '0);
      o_slip <= '0;

      // Start at the tracked path's first header chip, which opens block 0
      if (i_ref_load) begin
        ref_wait_r  <= i_ref_offset;
        ref_armed_r <= 1'b1;
        drift_r     <= i_ref_phase;
        o_delta[0]  <= to_delta(i_ref_phase - (ACC_W'(i_base_rate) <<< 9));
        o_delta[1]  <= to_delta(i_ref_phase);
      end else if (ref_armed_r && !ref_started_r) begin
        ref_wait_r <= ref_wait_r - OFFSET_W'(LANES);
        if (ref_wait_r < OFFSET_W'(LANES)) begin
          ref_started_r <= 1'b1;
          ref_left_r <= BLOCK_LEFT_W'(ref_wait_r) + BLOCK_RELOAD;
        end
      end

      // Blocks of the tracked path. The start of a slipped block moves with
      // the slip, so the reload before it takes the slip in. At the start of
      // block k the accumulator gives the offset at the middle of block k + 1.
      if (ref_started_r) begin
        if (boundary) begin
          ref_block_r <= ref_block_now;
          ref_left_r  <= ref_left_r + BLOCK_RELOAD +
                         (!apply ? '0 : slip_up ? BLOCK_LEFT_W'(1) : -BLOCK_LEFT_W'(1));
          o_delta[ref_block_now+1'b1] <= delta_next;
        end else begin
          ref_left_r <= ref_left_r - BLOCK_LEFT_W'(LANES);
        end

        drift_r <= drift_next;
        if (apply) begin
          o_slip       <= slip_up ? 2'sd1 : -2'sd1;
          o_slip_block <= ref_block_now + 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Phase correction of the data symbols
  // ---------------------------------------------------------------------------
  localparam int ROT_PROD_W = ROT_IN_W + TRIG_W;

  logic signed [    TRIG_W-1:0] cos_r;
  logic signed [    TRIG_W-1:0] sin_r;
  logic                         e1_valid_r;
  logic                         e1_first_r;
  logic                         e1_last_r;
  logic signed [  ROT_IN_W-1:0] e1_re_r;
  logic signed [  ROT_IN_W-1:0] e1_im_r;
  logic                         e2_valid_r;
  logic                         e2_first_r;
  logic                         e2_last_r;
  logic signed [ROT_PROD_W-1:0] p_ac_r;
  logic signed [ROT_PROD_W-1:0] p_bs_r;
  logic signed [ROT_PROD_W-1:0] p_bc_r;
  logic signed [ROT_PROD_W-1:0] p_as_r;
  comb_t                        data;
  logic signed [  ROT_PROD_W:0] rot_re;
  logic signed [  ROT_PROD_W:0] rot_im;
  logic signed [  ROT_PROD_W:0] rot_re_r;
  logic signed [  ROT_PROD_W:0] rot_im_r;
  logic                         e3_valid_r;
  logic                         e3_first_r;
  logic                         e3_last_r;

  function automatic logic signed [ROT_IN_W-1:0] pre_scale(input logic signed [COMB_W-1:0] x);
    logic signed [COMB_W:0] rounded;
    rounded = ((COMB_W + 1)'(x) + (COMB_W + 1)'(2 ** (OUT_SHIFT - 1))) >>> OUT_SHIFT;
    if (rounded > (COMB_W + 1)'(2 ** (ROT_IN_W - 1) - 1)) return {1'b0, {(ROT_IN_W - 1) {1'b1}}};
    if (rounded < -(COMB_W + 1)'(2 ** (ROT_IN_W - 1))) return {1'b1, {(ROT_IN_W - 1) {1'b0}}};
    return ROT_IN_W'(rounded);
  endfunction

  function automatic logic signed [SYM_W-1:0] post_scale(input logic signed [ROT_PROD_W:0] x);
    logic signed [ROT_PROD_W:0] shifted;
    shifted = (x + (ROT_PROD_W + 1)'(2 ** (TRIG_FRAC - 1))) >>> TRIG_FRAC;
    if (shifted > (ROT_PROD_W + 1)'(2 ** (SYM_W - 1) - 1)) return {1'b0, {(SYM_W - 1) {1'b1}}};
    if (shifted < -(ROT_PROD_W + 1)'(2 ** (SYM_W - 1))) return {1'b1, {(SYM_W - 1) {1'b0}}};
    return SYM_W'(shifted);
  endfunction

  always_comb begin
    data = block_r[0];
    for (int n = 0; n < CCDM_OUTPUTS; n++) begin
      if (emit_r == EMIT_IW'(n)) data = block_r[DATA_POS[n]];
    end
  end

  logic unused_cordic;

  assign unused_cordic = ^cordic_y[CORDIC_W-1:TRIG_W];

  assign rot_re = (ROT_PROD_W + 1)'(p_ac_r) - (ROT_PROD_W + 1)'(p_bs_r);
  assign rot_im = (ROT_PROD_W + 1)'(p_bc_r) + (ROT_PROD_W + 1)'(p_as_r);

  always_ff @(posedge i_clk) begin
    rot_re_r <= rot_re;
    rot_im_r <= rot_im;
  end

  always_ff @(posedge i_clk) begin
    if (state_r == ST_ROTATE && cordic_done) begin
      cos_r <= TRIG_W'(cordic_x);
      sin_r <= TRIG_W'(cordic_y);
    end
    e1_re_r <= pre_scale(data.re);
    e1_im_r <= pre_scale(data.im);
    p_ac_r  <= e1_re_r * cos_r;
    p_bs_r  <= e1_im_r * sin_r;
    p_bc_r  <= e1_im_r * cos_r;
    p_as_r  <= e1_re_r * sin_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run) begin
      e1_valid_r   <= 1'b0;
      e1_first_r   <= 1'b0;
      e1_last_r    <= 1'b0;
      e2_valid_r   <= 1'b0;
      e2_first_r   <= 1'b0;
      e2_last_r    <= 1'b0;
      e3_valid_r   <= 1'b0;
      e3_first_r   <= 1'b0;
      e3_last_r    <= 1'b0;
      o_sym        <= '0;
      o_block_done <= 1'b0;
    end else begin
      e1_valid_r   <= (state_r == ST_EMIT);
      e1_first_r   <= (state_r == ST_EMIT) && (emit_r == '0);
      e1_last_r    <= (state_r == ST_EMIT) && emit_last;
      e2_valid_r   <= e1_valid_r;
      e2_first_r   <= e1_first_r;
      e2_last_r    <= e1_last_r;
      e3_valid_r   <= e2_valid_r;
      e3_first_r   <= e2_first_r;
      e3_last_r    <= e2_last_r;
      o_sym.valid  <= e3_valid_r;
      o_sym.first  <= e3_first_r;
      o_sym.re     <= e3_valid_r ? post_scale(rot_re_r) : '0;
      o_sym.im     <= e3_valid_r ? post_scale(rot_im_r) : '0;
      o_sym.amp    <= e3_valid_r ? SYM_W'(amp_r >> AMP_FRAC) : '0;
      o_block_done <= e3_last_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // At most one slip a block, and a block lasts at least 170 clocks
  a_slip_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_run)
    (o_slip != '0) |=> (o_slip == '0) [* 169]);
  a_slip_inside :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_run)
    apply |-> (drift_next >= -ACC_HALF) && (drift_next < ACC_HALF));
  a_offset_within_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_run)
    ref_started_r |-> (drift_r > -ACC_ONE) && (drift_r < ACC_ONE));
  // Both blocks around a slip are within one block's motion and two steps of
  // half a sample, which bounds the edge weights and so the gain step
  logic [DELTA_W-1:0] slip_margin;
  logic [DELTA_W-1:0] before_abs;
  logic [DELTA_W-1:0] after_abs;

  assign slip_margin = DELTA_W'((rate_r < 0 ? -rate_r : rate_r) >>> (DACC_W - DELTA_FRAC - 9)) +
                       DELTA_W'(2);
  assign before_abs  = o_delta[ref_block_now][DELTA_W-1] ? -o_delta[ref_block_now] :
                       o_delta[ref_block_now];
  assign after_abs   = delta_next[DELTA_W-1] ? -delta_next : delta_next;

  a_slip_at_half :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_run)
    apply |-> (before_abs + slip_margin >= DELTA_W'(2 ** (DELTA_FRAC - 1))) &&
              (after_abs + slip_margin >= DELTA_W'(2 ** (DELTA_FRAC - 1))) &&
              (before_abs <= DELTA_W'(2 ** (DELTA_FRAC - 1)) + slip_margin) &&
              (after_abs <= DELTA_W'(2 ** (DELTA_FRAC - 1)) + slip_margin));
  a_cordic_result_used :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_run)
    cordic_done |-> (state_r == ST_VECTOR || state_r == ST_ROTATE));
  a_twelve_per_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_run)
    o_sym.first |-> o_sym.valid [* CCDM_OUTPUTS] ##1 !o_sym.valid);

endmodule
