// =============================================================================
// mub_cir_scan.sv : estimate readout, peak, noise, window and fingers
// =============================================================================

module mub_cir_scan
  import mub_pkg::*;
  import mub_cir_pkg::*;
(
    input  logic                                   i_clk,
    input  logic                                   i_rst_n,
    input  logic                                   i_abort,
    input  logic                                   i_start,
    input  logic         [       6:0]              i_pairs,
    input  logic                                   i_short,
    input  logic                                   i_empty,
    input  logic         [SIDX_W-1:0]              i_anchor,
    input  logic signed  [       7:0]              i_step_sum,
    input  logic signed  [      11:0]              i_step_acc,
    output logic         [ BANKS-1:0]              o_rd_en,
    output logic         [ BANKS-1:0][BANK_AW-1:0] o_rd_addr,
    input  cplx24_t      [ BANKS-1:0]              i_rd_data,
    output mub_est_s                               o_est,
    output mub_win_s                               o_win,
    output mub_fingers_s                           o_fingers,
    output logic                                   o_done
);

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_SCAN,
    ST_SCAN_WAIT,
    ST_MERGE,
    ST_EST,
    ST_WIN,
    ST_WIN_WAIT,
    ST_FING,
    ST_FING_WAIT,
    ST_DONE
  } state_e;

  typedef enum logic [1:0] {
    KIND_SCAN,
    KIND_WIN,
    KIND_FING
  } kind_e;

  typedef struct packed {
    logic               valid;
    kind_e              kind;
    logic [BANK_AW-1:0] addr;
    logic [1:0]         rot;
    logic               first;
    logic [3:0]         finger;
    logic               used;
    logic [BIN_W-1:0]   bin;
  } tag_s;

  typedef struct packed {
    logic             valid;
    logic [BIN_W-1:0] bin;
    logic [MAG_W-1:0] mag;
    logic [MAG_W-1:0] after;
  } peak_s;

  logic                           prev_valid_r;
  logic  [BANK_AW-1:0]            prev_addr_r;
  logic  [  BANKS-1:0][MAG_W-1:0] prev_mag_r;
  logic  [  MAG_W-1:0]            bin0_mag_r;
  peak_s [  BANKS-1:0]            peak_cand_r;
  peak_s [        1:0]            peak_half_r;
  peak_s                          peak_one_r;
  peak_s                          best_r;

  localparam int MAG_LAT = 5;
  localparam int TAG_STAGES = 2 + MAG_LAT;
  localparam int WAIT_CLKS = 20;
  localparam int NOISE_ADDR = NOISE_BINS / BANKS;
  localparam int NOISE_W = MAG_W + 7;

  state_e                                 state_r;
  logic         [         7:0]            count_r;
  logic         [         6:0]            pairs_r;
  logic                                   short_r;
  logic                                   empty_r;
  logic         [  SIDX_W-1:0]            anchor_r;
  logic signed  [         7:0]            step_sum_r;
  logic signed  [        11:0]            step_acc_r;
  logic         [   BIN_W-1:0]            win_bin_r;
  logic         [         1:0]            merge_src_r;

  tag_s                                   issue_tag;
  tag_s         [TAG_STAGES:1]            tag_r;
  cplx24_t      [   BANKS-1:0]            rd_r;
  logic         [   BANKS-1:0][MAG_W-1:0] mag;

  mub_cir_tap_s [   BANKS-1:0]            head;
  logic         [   BANKS-1:0]            sort_insert;
  mub_cir_tap_s [   BANKS-1:0]            sort_tap;
  logic         [   BANKS-1:0]            sort_pop;
  logic                                   sort_clear;

  // ===========================================================================
  // Sequencer
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      state_r     <= ST_IDLE;
      count_r     <= '0;
      merge_src_r <= '0;
    end else begin
      case (state_r)
        ST_IDLE: begin
          count_r <= '0;
          if (i_start) begin
            state_r <= (i_pairs == '0) ? ST_EST : ST_SCAN;
          end
        end

        ST_SCAN: begin
          count_r <= count_r + 1'b1;
          if (count_r == 8'(BANK_DEPTH - 1)) begin
            count_r <= '0;
            state_r <= ST_SCAN_WAIT;
          end
        end

        ST_SCAN_WAIT: begin
          count_r <= count_r + 1'b1;
          if (count_r == 8'(WAIT_CLKS)) begin
            count_r     <= '0;
            merge_src_r <= 2'd1;
            state_r     <= ST_MERGE;
          end
        end

        ST_MERGE: begin
          count_r <= count_r + 1'b1;
          if (count_r[3:0] == 4'(FINGERS - 1)) begin
            merge_src_r <= merge_src_r + 1'b1;
            if (merge_src_r == 2'(BANKS - 1)) begin
              count_r <= '0;
              state_r <= ST_EST;
            end
          end
        end

        ST_EST: begin
          count_r <= '0;
          state_r <= (pairs_r == '0) ? ST_DONE : ST_WIN;
        end

        ST_WIN: begin
          count_r <= count_r + 1'b1;
          if (count_r == 8'(WIN_BEATS - 1)) begin
            count_r <= '0;
            state_r <= ST_WIN_WAIT;
          end
        end

        ST_WIN_WAIT: begin
          count_r <= count_r + 1'b1;
          if (count_r == 8'(TAG_STAGES)) begin
            count_r <= '0;
            state_r <= ST_FING;
          end
        end

        ST_FING: begin
          count_r <= count_r + 1'b1;
          if (count_r == 8'(FINGERS - 1)) begin
            count_r <= '0;
            state_r <= ST_FING_WAIT;
          end
        end

        ST_FING_WAIT: begin
          count_r <= count_r + 1'b1;
          if (count_r == 8'(TAG_STAGES)) begin
            count_r <= '0;
            state_r <= ST_DONE;
          end
        end

        ST_DONE: begin
          state_r <= ST_IDLE;
        end

        default: state_r <= ST_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pairs_r    <= '0;
      short_r    <= 1'b0;
      empty_r    <= 1'b0;
      anchor_r   <= '0;
      step_sum_r <= '0;
      step_acc_r <= '0;
    end else if (i_start) begin
      pairs_r    <= i_pairs;
      short_r    <= i_short;
      empty_r    <= i_empty;
      anchor_r   <= i_anchor;
      step_sum_r <= i_step_sum;
      step_acc_r <= i_step_acc;
    end
  end

  assign o_done = (state_r == ST_DONE);

  // ===========================================================================
  // Bank reads
  // ===========================================================================
  logic [LANES-1:0][BIN_W-1:0] win_bin;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      win_bin[lane] = win_bin_r + BIN_W'(lane);
    end
  end

  always_comb begin
    o_rd_en    = '0;
    o_rd_addr  = '0;
    issue_tag  = '0;
    sort_pop   = '0;
    case (state_r)
      ST_SCAN: begin
        o_rd_en = '1;
        for (int bank = 0; bank < BANKS; bank++) begin
          o_rd_addr[bank] = count_r;
        end
        issue_tag.valid = 1'b1;
        issue_tag.kind  = KIND_SCAN;
        issue_tag.addr  = count_r;
      end

      ST_WIN: begin
        for (int lane = 0; lane < LANES; lane++) begin
          o_rd_en[win_bin[lane][1:0]]   = 1'b1;
          o_rd_addr[win_bin[lane][1:0]] = win_bin[lane][BIN_W-1:2];
        end
        issue_tag.valid = 1'b1;
        issue_tag.kind  = KIND_WIN;
        issue_tag.rot   = win_bin_r[1:0];
        issue_tag.first = (count_r == '0);
      end

      ST_FING: begin
        o_rd_en[head[0].bin[1:0]]   = 1'b1;
        o_rd_addr[head[0].bin[1:0]] = head[0].bin[BIN_W-1:2];
        issue_tag.valid             = 1'b1;
        issue_tag.kind              = KIND_FING;
        issue_tag.finger            = count_r[3:0];
        issue_tag.used              = head[0].valid;
        issue_tag.bin               = head[0].bin;
        sort_pop[0]                 = 1'b1;
      end

      ST_MERGE: begin
        sort_pop[merge_src_r] = 1'b1;
      end

      default: ;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (state_r == ST_EST) begin
      win_bin_r <= best_r.bin - BIN_W'(FP_WIN_BINS);
    end else if (state_r == ST_WIN) begin
      win_bin_r <= win_bin_r + BIN_W'(LANES);
    end
  end

  // ---------------------------------------------------------------------------
  // Read data, one stage, then the magnitudes
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      tag_r <= '0;
    end else begin
      tag_r[1] <= issue_tag;
      for (int stage = 2; stage <= TAG_STAGES; stage++) begin
        tag_r[stage] <= tag_r[stage-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    rd_r <= i_rd_data;
  end

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_mag
    mub_cir_mag u_mag (
        .i_clk  (i_clk),
        .i_value(rd_r[bank]),
        .o_mag  (mag[bank])
    );
  end

  // Each consumer uses only the tag fields of its own kind
  // verilator lint_off UNUSEDSIGNAL
  tag_s mag_tag;
  tag_s finger_tag;
  // verilator lint_on UNUSEDSIGNAL
  logic scan_out;
  assign mag_tag  = tag_r[TAG_STAGES];
  assign scan_out = mag_tag.valid && (mag_tag.kind == KIND_SCAN);

  // ===========================================================================
  // Noise floor
  // ===========================================================================
  logic [    MAG_W:0] noise_pair_r [2];
  logic               noise_v1_r;
  logic [  MAG_W+1:0] noise_quad_r;
  logic               noise_v2_r;
  logic [NOISE_W-1:0] noise_acc_r;

  always_ff @(posedge i_clk) begin
    noise_pair_r[0] <= (MAG_W + 1)'(mag[0]) + (MAG_W + 1)'(mag[1]);
    noise_pair_r[1] <= (MAG_W + 1)'(mag[2]) + (MAG_W + 1)'(mag[3]);
    noise_quad_r    <= (MAG_W + 2)'(noise_pair_r[0]) + (MAG_W + 2)'(noise_pair_r[1]);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      noise_v1_r  <= 1'b0;
      noise_v2_r  <= 1'b0;
      noise_acc_r <= '0;
    end else begin
      noise_v1_r <= scan_out && (mag_tag.addr < 8'(NOISE_ADDR));
      noise_v2_r <= noise_v1_r;
      if (noise_v2_r) begin
        noise_acc_r <= noise_acc_r + NOISE_W'(noise_quad_r);
      end
    end
  end

  // ===========================================================================
  // Spread of the noise bins
  // ===========================================================================
  // A beat carries bins 4a to 4a + 3, so bank 0 is paired with bank 3 of the
  // beat before, taken from prev_mag_r. Bin 0 has no pair.
  logic [  BANKS-1:0][MAG_W-1:0] step_r;
  logic                          spread_v1_r;
  logic [    MAG_W:0]            spread_pair_r [2];
  logic                          spread_v2_r;
  logic [  MAG_W+1:0]            spread_quad_r;
  logic                          spread_v3_r;
  logic [NOISE_W-1:0]            spread_acc_r;

  function automatic logic [MAG_W-1:0] distance(input logic [MAG_W-1:0] left,
                                                input logic [MAG_W-1:0] right);
    return (left >= right) ? left - right : right - left;
  endfunction

  always_ff @(posedge i_clk) begin
    step_r[0] <= (mag_tag.addr == '0) ? '0 : distance(mag[0], prev_mag_r[BANKS-1]);
    for (int bank = 1; bank < BANKS; bank++) begin
      step_r[bank] <= distance(mag[bank], mag[bank-1]);
    end
    spread_pair_r[0] <= (MAG_W + 1)'(step_r[0]) + (MAG_W + 1)'(step_r[1]);
    spread_pair_r[1] <= (MAG_W + 1)'(step_r[2]) + (MAG_W + 1)'(step_r[3]);
    spread_quad_r    <= (MAG_W + 2)'(spread_pair_r[0]) + (MAG_W + 2)'(spread_pair_r[1]);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      spread_v1_r  <= 1'b0;
      spread_v2_r  <= 1'b0;
      spread_v3_r  <= 1'b0;
      spread_acc_r <= '0;
    end else begin
      spread_v1_r <= scan_out && (mag_tag.addr < 8'(NOISE_ADDR));
      spread_v2_r <= spread_v1_r;
      spread_v3_r <= spread_v2_r;
      if (spread_v3_r) begin
        spread_acc_r <= spread_acc_r + NOISE_W'(spread_quad_r);
      end
    end
  end

  // ===========================================================================
  // Peak with the magnitude of the bin after it
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      prev_valid_r <= 1'b0;
      peak_cand_r  <= '0;
      peak_half_r  <= '0;
      peak_one_r   <= '0;
      best_r       <= '0;
    end else begin
      prev_valid_r <= scan_out;

      for (int bank = 0; bank < BANKS; bank++) begin
        peak_cand_r[bank].valid <= prev_valid_r;
        peak_cand_r[bank].bin   <= {prev_addr_r, 2'(bank)};
        peak_cand_r[bank].mag   <= prev_mag_r[bank];
        if (bank < BANKS - 1) begin
          peak_cand_r[bank].after <= prev_mag_r[(bank+1)%BANKS];
        end else if (prev_addr_r == 8'(BANK_DEPTH - 1)) begin
          peak_cand_r[bank].after <= bin0_mag_r;
        end else begin
          peak_cand_r[bank].after <= mag[0];
        end
      end

      for (int half = 0; half < 2; half++) begin
        if (peak_cand_r[2*half].mag >= peak_cand_r[2*half+1].mag) begin
          peak_half_r[half] <= peak_cand_r[2*half];
        end else begin
          peak_half_r[half] <= peak_cand_r[2*half+1];
        end
      end

      if (peak_half_r[0].mag >= peak_half_r[1].mag) begin
        peak_one_r <= peak_half_r[0];
      end else begin
        peak_one_r <= peak_half_r[1];
      end

      if (peak_one_r.valid && (!best_r.valid || (peak_one_r.mag > best_r.mag))) begin
        best_r <= peak_one_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    prev_addr_r <= mag_tag.addr;
    prev_mag_r  <= mag;
    if (scan_out && (mag_tag.addr == '0)) begin
      bin0_mag_r <= mag[0];
    end
  end


  // ===========================================================================
  // Top-16 taps: one sorter per bank, merged into the first
  // ===========================================================================
  assign sort_clear = i_start;

  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      sort_insert[bank] = scan_out;
      sort_tap[bank].valid = 1'b1;
      sort_tap[bank].mag = mag[bank];
      sort_tap[bank].bin = {mag_tag.addr, 2'(bank)};
    end
    if (state_r == ST_MERGE) begin
      sort_insert[0] = head[merge_src_r].valid;
      sort_tap[0]    = head[merge_src_r];
    end
  end

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_sort
    mub_cir_sort u_sort (
        .i_clk   (i_clk),
        .i_rst_n (i_rst_n),
        .i_clear (sort_clear),
        .i_insert(sort_insert[bank]),
        .i_tap   (sort_tap[bank]),
        .i_pop   (sort_pop[bank]),
        .o_head  (head[bank])
    );
  end

  // ===========================================================================
  // Estimate summary
  // ===========================================================================
  logic signed [5:0] shift_r;
  logic        [4:0] msb;

  always_comb begin
    msb = '0;
    for (int bit_index = 0; bit_index < MAG_W; bit_index++) begin
      if (best_r.mag[bit_index]) begin
        msb = 5'(bit_index);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      o_est   <= '0;
      shift_r <= '0;
    end else begin
      o_est.valid <= (state_r == ST_EST);
      if (state_r == ST_EST) begin
        o_est.peak_bin  <= best_r.bin;
        o_est.peak_mag  <= best_r.mag;
        o_est.after_mag <= best_r.after;
        o_est.noise     <= MAG_W'(noise_acc_r >> 7);
        o_est.spread    <= MAG_W'(spread_acc_r >> 7);
        o_est.anchor    <= anchor_r;
        o_est.step_sum  <= step_sum_r;
        o_est.step_acc  <= step_acc_r;
        o_est.pairs     <= pairs_r;
        o_est.short_est <= short_r;
        o_est.empty     <= empty_r;
        shift_r         <= 6'(msb) - 6'(TAP_NORM_MSB);
      end
    end
  end

  // ===========================================================================
  // Window stream
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      o_win <= '0;
    end else begin
      o_win.valid <= mag_tag.valid && (mag_tag.kind == KIND_WIN);
      o_win.first <= mag_tag.valid && (mag_tag.kind == KIND_WIN) && mag_tag.first;
      for (int lane = 0; lane < LANES; lane++) begin
        o_win.mag[lane] <= mag[2'(mag_tag.rot+2'(lane))];
      end
    end
  end

  // ===========================================================================
  // Finger weights
  // ===========================================================================
  cplx24_t finger_raw;
  assign finger_tag = tag_r[2];
  assign finger_raw = rd_r[finger_tag.bin[1:0]];

  function automatic logic signed [TAP_W-1:0] scale(input logic signed [CIR_W-1:0] value,
                                                    input logic signed [5:0] shift);
    logic signed [CIR_W+TAP_NORM_MSB-1:0] wide;
    wide = (CIR_W + TAP_NORM_MSB)'(value);
    if (shift >= 0) begin
      wide = wide >>> shift;
    end else begin
      wide = wide <<< (-shift);
    end
    return TAP_W'(wide);
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort || i_start) begin
      o_fingers <= '0;
    end else begin
      o_fingers.valid <= (state_r == ST_DONE);
      if (finger_tag.valid && (finger_tag.kind == KIND_FING)) begin
        o_fingers.used[finger_tag.finger]     <= finger_tag.used;
        o_fingers.f[finger_tag.finger].bin    <= finger_tag.bin;
        o_fingers.f[finger_tag.finger].tap.re <= scale(finger_raw.re, shift_r);
        o_fingers.f[finger_tag.finger].tap.im <= scale(finger_raw.im, shift_r);
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
  start_idle_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
    i_start |-> (state_r == ST_IDLE));

  win_beats_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort) o_win.first |-> o_win.valid);

  est_once_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort) o_est.valid |=> !o_est.valid);

  // Each step is at most the sum of its two magnitudes
  spread_bound_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
    o_est.valid |-> ({1'b0, o_est.spread} <= {o_est.noise, 1'b1}));

endmodule
