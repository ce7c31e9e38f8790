// =============================================================================
// mub_rake_center.sv : mean path position over the channel estimate
// =============================================================================

module mub_rake_center
  import mub_pkg::*;
  import mub_rake_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_clear,
    input  logic                       i_frame_start,
    input  logic        [         6:0] i_n_cir,
    input  logic                       i_pair,
    input  logic                       i_est_start,
    input  logic                       i_negative,
    input  logic                       i_sfd,
    input  logic        [         5:0] i_peak_frac,
    input  logic signed [ DRIFT_W-1:0] i_drift,
    input  logic                       i_close,
    output logic                       o_busy,
    output logic signed [CENTER_W-1:0] o_center
);

  // ---------------------------------------------------------------------------
  // Pair schedule
  // ---------------------------------------------------------------------------
  // The taps are the sum of the estimate's pairs 0 to cnt - 1, pair n placed
  // with the bin offset S_n of the channel estimate. The step rule and the
  // choice of pairs (whole folded groups, or the open group when none was
  // folded) are repeated here from the tracked motion u_n, in 1/64 sample
  // since pair 0. The tracked position is still settling during the
  // estimate, so the taps' centre is taken back from the SFD pair z with the
  // drift rate D per pair:
  //
  //   centre = u_z - D (z - (cnt - 1) / 2) - 64 mean(S_n)
  //
  // The mean of S_n is divided out when the estimate ends, so only a
  // multiply and two subtractions follow the SFD.
  typedef enum logic [2:0] {
    CT_IDLE,
    CT_WAIT,
    CT_EST,
    CT_TRACK,
    CT_FINISH,
    CT_DONE
  } center_e;

  localparam int U_W = 14;
  localparam int N_W = 8;
  localparam int SSUM_W = 13;
  // The quotient is under 64 times the largest offset, so 15 bits hold it
  localparam int QUO_W = SSUM_W + 7;
  localparam int DEN_W = 8;
  localparam int D_W = 16;
  localparam int SPAN_W = 10;
  // D in 2^-24 sample per sample gives 2^-7 of 1/64 sample per pair, and
  // the span is held doubled
  localparam int D_SHIFT = 12;
  localparam int TERM_SHIFT = 8;

  center_e                   state_r;
  logic        [        6:0] n_last_r;
  logic        [    N_W-1:0] n_r;
  logic        [        5:0] frac_prev_r;
  logic        [        2:0] seq_r;
  logic                      even_r;
  logic                      sfd_r;
  logic signed [        5:0] delta_r;
  logic signed [    U_W-1:0] u_r;
  logic signed [    U_W-1:0] err_r;
  logic signed [        7:0] bin_step_r;
  logic signed [ SSUM_W-1:0] group_s_r;
  logic        [        1:0] group_count_r;
  logic signed [ SSUM_W-1:0] main_s_r;
  logic        [        6:0] main_count_r;
  logic signed [    D_W-1:0] rate_r;
  logic signed [ SPAN_W-1:0] span_r;
  logic signed [       31:0] product_r;
  logic signed [    U_W+1:0] partial_r;
  logic signed [    U_W+1:0] term_r;
  logic signed [    U_W+1:0] center_r;
  logic                      stop;
  logic                      first;
  logic signed [DRIFT_W-1:0] rate_wide;
  logic signed [    U_W-1:0] bin_offset;
  logic                      est_end;

  // Mean offset, 64 sum(S_n) / cnt rounded, by restoring division
  logic                      div_start;
  logic                      div_busy_r;
  logic        [        4:0] div_count_r;
  logic        [  QUO_W-1:0] num_r;
  logic        [  DEN_W-1:0] den_r;
  logic        [  DEN_W-1:0] rem_r;
  logic        [      U_W:0] quo_r;
  logic                      negative_r;
  logic        [    DEN_W:0] trial;
  logic signed [    U_W+1:0] mean_offset;
  logic signed [ SSUM_W-1:0] abs_s;

  assign stop        = (i_pair && i_negative) || i_sfd;
  assign first       = i_pair && i_est_start;
  assign rate_wide   = i_drift >>> D_SHIFT;
  assign bin_offset  = U_W'(bin_step_r) <<< 6;
  assign trial       = {rem_r, num_r[QUO_W-1]} - {1'b0, den_r};
  assign mean_offset = negative_r ? -(U_W + 2)'(quo_r) : (U_W + 2)'(quo_r);
  assign abs_s       = main_s_r[SSUM_W-1] ? -main_s_r : main_s_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      state_r       <= CT_IDLE;
      n_last_r      <= 7'(NCIR_DEFAULT);
      n_r           <= '0;
      frac_prev_r   <= '0;
      seq_r         <= '0;
      even_r        <= 1'b0;
      sfd_r         <= 1'b0;
      delta_r       <= '0;
      u_r           <= '0;
      err_r         <= '0;
      bin_step_r    <= '0;
      group_s_r     <= '0;
      group_count_r <= '0;
      main_s_r      <= '0;
      main_count_r  <= '0;
      rate_r        <= '0;
      span_r        <= '0;
      product_r     <= '0;
      partial_r     <= '0;
      term_r        <= '0;
      center_r      <= '0;
      div_start     <= 1'b0;
    end else if (i_frame_start) begin
      state_r       <= CT_WAIT;
      n_last_r      <= 7'(NCIR_MIN);
      group_count_r <= '0;
      main_count_r  <= '0;
      center_r      <= '0;
      div_start     <= 1'b0;
      sfd_r         <= 1'b0;
      if (i_n_cir > 7'(NCIR_MAX)) n_last_r <= 7'(NCIR_MAX);
      else if (i_n_cir >= 7'(NCIR_MIN)) n_last_r <= {i_n_cir[6:1], 1'b0};
    end else begin
      div_start <= 1'b0;
      unique case (state_r)
        CT_IDLE: ;

        // Pair 0 is the origin of u and n
        CT_WAIT: begin
          if (first && !stop) begin
            state_r       <= CT_EST;
            n_r           <= N_W'(1);
            frac_prev_r   <= i_peak_frac;
            u_r           <= '0;
            bin_step_r    <= '0;
            seq_r         <= '0;
            group_s_r     <= '0;
            group_count_r <= 2'd1;
            main_s_r      <= '0;
            main_count_r  <= '0;
          end else if (first || i_sfd) begin
            state_r <= CT_DONE;
          end
        end

        // Pairs of the estimate, then the pairs up to the SFD
        CT_EST, CT_TRACK: begin
          unique case (seq_r)
            3'd0: begin
              if (i_pair || i_sfd) begin
                delta_r     <= signed'(i_peak_frac - frac_prev_r);
                frac_prev_r <= i_peak_frac;
                even_r      <= !n_r[0];
                sfd_r       <= i_sfd;
                seq_r       <= 3'd1;
              end
              if (i_sfd) begin
                if (rate_wide > DRIFT_W'(2 ** (D_W - 1) - 1)) rate_r <= {1'b0, {(D_W - 1) {1'b1}}};
                else if (rate_wide < -DRIFT_W'(2 ** (D_W - 1)))
                  rate_r <= {1'b1, {(D_W - 1) {1'b0}}};
                else rate_r <= D_W'(rate_wide);
              end
              // The estimate ends at a stop, after pair N or, at the
              // latest, when the fingers arrive
              if (state_r == CT_EST && (stop || i_close)) begin
                state_r   <= CT_TRACK;
                div_start <= 1'b1;
                if (main_count_r == '0) begin
                  main_s_r     <= group_s_r;
                  main_count_r <= 7'(group_count_r);
                end
              end else if (state_r == CT_EST && i_pair && 7'(n_r) == n_last_r) begin
                state_r      <= CT_TRACK;
                div_start    <= 1'b1;
                main_s_r     <= main_s_r + group_s_r;
                main_count_r <= main_count_r + 7'(group_count_r);
              end
            end
            // Motion since pair 0
            3'd1: begin
              u_r   <= u_r + U_W'(delta_r);
              seq_r <= (state_r == CT_EST) ? 3'd2 : 3'd5;
            end
            // Bin step, at the first pair of a group only
            3'd2: begin
              err_r <= u_r - bin_offset;
              seq_r <= 3'd3;
            end
            3'd3: begin
              if (even_r && err_r > U_W'(32)) bin_step_r <= bin_step_r + 1'b1;
              else if (even_r && err_r < -U_W'(32)) bin_step_r <= bin_step_r - 1'b1;
              seq_r <= 3'd4;
            end
            // A group is folded once the next pair is known to be positive
            3'd4: begin
              if (even_r) begin
                main_s_r      <= main_s_r + group_s_r;
                main_count_r  <= main_count_r + 7'(group_count_r);
                group_s_r     <= SSUM_W'(bin_step_r);
                group_count_r <= 2'd1;
              end else begin
                group_s_r     <= group_s_r + SSUM_W'(bin_step_r);
                group_count_r <= group_count_r + 1'b1;
              end
              n_r   <= n_r + 1'b1;
              seq_r <= '0;
            end
            // After the estimate only u and n move, until the SFD pair
            default: begin
              seq_r <= '0;
              if (sfd_r) begin
                state_r <= CT_FINISH;
                span_r  <= SPAN_W'({n_r, 1'b0}) - SPAN_W'(main_count_r) + SPAN_W'(1);
              end else begin
                n_r <= n_r + 1'b1;
              end
            end
          endcase
        end

        // D (z - (cnt - 1) / 2), rounded, then the two subtractions
        CT_FINISH: begin
          seq_r <= seq_r + 1'b1;
          unique case (seq_r)
            3'd0: product_r <= rate_r * 16'(span_r);
            3'd1: term_r <= (U_W + 2)'((product_r + 32'sd128) >>> TERM_SHIFT);
            3'd2: partial_r <= (U_W + 2)'(u_r) - term_r;
            default: begin
              if (!div_busy_r && !div_start) begin
                center_r <= partial_r - mean_offset;
                seq_r    <= '0;
                state_r  <= CT_DONE;
              end else begin
                seq_r <= seq_r;
              end
            end
          endcase
        end

        CT_DONE: ;
        default: state_r <= CT_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear || i_frame_start) begin
      div_busy_r  <= 1'b0;
      div_count_r <= '0;
      num_r       <= '0;
      den_r       <= '0;
      rem_r       <= '0;
      quo_r       <= '0;
      negative_r  <= 1'b0;
    end else if (div_start) begin
      div_busy_r <= 1'b1;
      div_count_r <= '0;
      negative_r <= main_s_r[SSUM_W-1];
      num_r <= (QUO_W'(abs_s) <<< 7) + QUO_W'(main_count_r);
      den_r <= {main_count_r, 1'b0};
      rem_r <= '0;
      quo_r <= '0;
    end else if (div_busy_r) begin
      num_r <= num_r << 1;
      if (!trial[DEN_W]) begin
        rem_r <= trial[DEN_W-1:0];
        quo_r <= {quo_r[U_W-1:0], 1'b1};
      end else begin
        rem_r <= {rem_r[DEN_W-2:0], num_r[QUO_W-1]};
        quo_r <= {quo_r[U_W-1:0], 1'b0};
      end
      div_count_r <= div_count_r + 1'b1;
      if (div_count_r == 5'(QUO_W - 1)) div_busy_r <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Output
  // ---------------------------------------------------------------------------
  assign est_end = (state_r == CT_EST) && (seq_r == '0) &&
                   (stop || i_close || (i_pair && 7'(n_r) == n_last_r));
  assign o_busy = (state_r == CT_FINISH) ||
                  ((state_r == CT_EST || state_r == CT_TRACK) && seq_r != '0);

  always_comb begin
    if (center_r > (U_W + 2)'(2 ** (CENTER_W - 1) - 1)) o_center = {1'b0, {(CENTER_W - 1) {1'b1}}};
    else if (center_r < -(U_W + 2)'(2 ** (CENTER_W - 1)))
      o_center = {1'b1, {(CENTER_W - 1) {1'b0}}};
    else o_center = CENTER_W'(center_r);
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_small_motion :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (seq_r == 3'd1) |-> (delta_r > -6'sd24 && delta_r < 6'sd24));
  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) main_count_r <= 7'(NCIR_MAX));
  a_one_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear || i_frame_start)
    est_end |-> !div_busy_r);

endmodule
