// =============================================================================
// tb_cir.sv : channel estimate unit testbench
// =============================================================================

module tb_cir;

  import mub_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================
  int pulse_lag = 60;
  localparam int WATCHDOG = 400_000;
  localparam int MAX_PAIRS = 96;
  localparam int READ_LATENCY = 4;

  // Golay seed of the air interface specification, section 2.1
  localparam int SEED_DELAY[9] = '{1, 8, 2, 32, 4, 64, 16, 128, 256};
  localparam int SEED_WEIGHT[9] = '{1, 1, -1, 1, -1, 1, 1, -1, 1};

  logic         clk = 1'b0;
  logic         rst_n = 1'b0;
  mub_cfg_s     cfg;
  mub_rx_cmd_s  rx_cmd;
  mub_corr_s    corr;
  mub_tl_s      tl;
  mub_est_s     est;
  mub_win_s     win;
  mub_fingers_s fingers;
  mub_cir_req_s cir_req;
  mub_cir_rsp_s cir_rsp;

  always #1.5024 clk = ~clk;

  mub_cir dut (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_cfg    (cfg),
      .i_rx_cmd (rx_cmd),
      .i_corr   (corr),
      .i_tl     (tl),
      .i_cir_req(cir_req),
      .o_est    (est),
      .o_win    (win),
      .o_fingers(fingers),
      .o_cir_rsp(cir_rsp)
  );

  // ===========================================================================
  // Scenario state
  // ===========================================================================
  int           errors = 0;
  int           checks = 0;
  longint       cycle = 0;

  int           golay_a           [      512];
  int           golay_b           [      512];

  // Correlations over the frame span, indexed from span_start
  longint       span_start;
  int           span_len;
  int           ca_re             [       ];
  int           ca_im             [       ];
  int           cb_re             [       ];
  int           cb_im             [       ];

  // Frame description
  int           n_pairs;
  int           est_pair;
  int           n_cir;
  longint       peak_idx          [MAX_PAIRS];
  int           peak_frac         [MAX_PAIRS];
  bit           pair_neg          [MAX_PAIRS];
  int           alt               [MAX_PAIRS];

  // Expected results
  longint       exp_bin_re        [     1024];
  longint       exp_bin_im        [     1024];
  int           exp_pairs;
  bit           exp_short;
  bit           exp_empty;
  longint       exp_anchor;
  int           exp_step_sum;
  int           exp_step_acc;
  longint       exp_place         [MAX_PAIRS];
  int           exp_peak_bin;

  // Observed results
  mub_est_s     got_est;
  int           got_est_count;
  longint       got_win           [      129];
  int           got_win_beats;
  mub_fingers_s got_fingers;
  int           got_fingers_count;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(input string what);
    errors++;
    $error("%s", what);
  endtask

  task automatic check_eq(input string what, input longint got, input longint want);
    checks++;
    if (got != want) begin
      fail($sformatf("%s: got %0d, expected %0d", what, got, want));
    end
  endtask

  // ===========================================================================
  // Golay pair by the recursion
  // ===========================================================================
  task automatic build_golay();
    int a_prev[512];
    int b_prev[512];
    foreach (golay_a[n]) begin
      golay_a[n] = 0;
      golay_b[n] = 0;
    end
    golay_a[0] = 1;
    golay_b[0] = 1;
    for (int stage = 0; stage < 9; stage++) begin
      a_prev = golay_a;
      b_prev = golay_b;
      for (int n = 0; n < 512; n++) begin
        int shifted;
        shifted    = (n >= SEED_DELAY[stage]) ? b_prev[n-SEED_DELAY[stage]] : 0;
        golay_a[n] = a_prev[n] + SEED_WEIGHT[stage] * shifted;
        golay_b[n] = a_prev[n] - SEED_WEIGHT[stage] * shifted;
      end
    end
  endtask

  // ===========================================================================
  // Stimulus construction
  // ===========================================================================
  // Paths are given as delay from the first path in samples and a complex
  // amplitude. Pair k starts its a segment at sample first_a + 2048 k (1 + drift).
  typedef struct {
    real delay;
    int  amp_re;
    int  amp_im;
  } path_t;

  function automatic int wrap17(input longint value);
    if (value > 65535 || value < -65536) begin
      $fatal(1, "stimulus value %0d exceeds the correlation width", value);
    end
    return int'(value);
  endfunction

  // Golay mode: correlate the received chip stream directly (integer delays)
  task automatic make_golay(input longint first_a, input path_t paths[$], input int noise);
    int     chip_len;
    int     chips    [];
    longint rx_re    [];
    longint rx_im    [];
    chip_len = n_pairs * 1024;
    chips    = new[chip_len];
    for (int k = 0; k < n_pairs; k++) begin
      int sign;
      sign = pair_neg[k] ? -1 : 1;
      for (int c = 0; c < 512; c++) begin
        chips[1024*k+c]     = sign * golay_a[c];
        chips[1024*k+512+c] = sign * alt[k] * golay_b[c];
      end
    end
    rx_re = new[span_len];
    rx_im = new[span_len];
    for (int m = 0; m < span_len; m++) begin
      rx_re[m] = $urandom_range(2 * noise) - noise;
      rx_im[m] = $urandom_range(2 * noise) - noise;
      foreach (paths[p]) begin
        longint rel;
        rel = span_start + m - first_a - longint'(paths[p].delay);
        if (rel >= 0 && rel < 2 * chip_len) begin
          rx_re[m] += paths[p].amp_re * chips[rel/2];
          rx_im[m] += paths[p].amp_im * chips[rel/2];
        end
      end
    end
    for (int n = 0; n < span_len; n++) begin
      longint sum_are, sum_aim, sum_bre, sum_bim;
      sum_are = 0;
      sum_aim = 0;
      sum_bre = 0;
      sum_bim = 0;
      for (int c = 0; c < 512; c++) begin
        int m;
        m = n - 2 * (511 - c);
        if (m >= 0) begin
          sum_are += golay_a[c] * rx_re[m];
          sum_aim += golay_a[c] * rx_im[m];
          sum_bre += golay_b[c] * rx_re[m];
          sum_bim += golay_b[c] * rx_im[m];
        end
      end
      ca_re[n] = wrap17(sum_are);
      ca_im[n] = wrap17(sum_aim);
      cb_re[n] = wrap17(sum_bre);
      cb_im[n] = wrap17(sum_bim);
    end
  endtask

  // Synthetic mode: random correlations with two-sample plateaus on each path
  task automatic make_synthetic(input real first_peak, input real drift, input path_t paths[$],
                                input int noise);
    for (int n = 0; n < span_len; n++) begin
      ca_re[n] = $urandom_range(2 * noise) - noise;
      ca_im[n] = $urandom_range(2 * noise) - noise;
      cb_re[n] = $urandom_range(2 * noise) - noise;
      cb_im[n] = $urandom_range(2 * noise) - noise;
    end
    for (int k = 0; k < n_pairs; k++) begin
      int sign;
      sign = pair_neg[k] ? -1 : 1;
      foreach (paths[p]) begin
        real    t_a;
        longint pos_a;
        longint pos_b;
        // The b plateau moves with its a plateau, because drift across one
        // segment is a small fraction of a sample.
        t_a   = first_peak + paths[p].delay + 2048.0 * k * (1.0 + drift);
        pos_a = longint'($floor(t_a)) - span_start;
        pos_b = pos_a + 1024;
        for (int step = 0; step < 2; step++) begin
          ca_re[pos_a+step] = wrap17(ca_re[pos_a+step] + sign * paths[p].amp_re);
          ca_im[pos_a+step] = wrap17(ca_im[pos_a+step] + sign * paths[p].amp_im);
          cb_re[pos_b+step] = wrap17(cb_re[pos_b+step] + sign * alt[k] * paths[p].amp_re);
          cb_im[pos_b+step] = wrap17(cb_im[pos_b+step] + sign * alt[k] * paths[p].amp_im);
        end
      end
    end
  endtask

  // Tracked peaks follow the first path
  task automatic make_timeline(input real first_peak, input real drift);
    for (int k = 0; k < n_pairs; k++) begin
      real t;
      t            = first_peak + 2048.0 * k * (1.0 + drift);
      peak_idx[k]  = longint'($floor(t));
      peak_frac[k] = int'($floor((t - $floor(t)) * 64.0));
    end
  endtask

  // ===========================================================================
  // Reference model of the accumulation
  // ===========================================================================
  function automatic int mag_of(input longint re, input longint im);
    longint hi, lo, est_value;
    re = (re < 0) ? -re : re;
    im = (im < 0) ? -im : im;
    hi = (re >= im) ? re : im;
    lo = (re >= im) ? im : re;
    est_value = hi - (hi >> 3) + (lo >> 1);
    return int'((est_value > hi) ? est_value : hi);
  endfunction

  function automatic longint ca_at(input longint idx, input bit im);
    longint pos;
    pos = idx - span_start;
    if (pos < 0 || pos >= span_len) begin
      $fatal(1, "model reads outside the stimulus span");
    end
    return im ? ca_im[pos] : ca_re[pos];
  endfunction

  function automatic longint cb_at(input longint idx, input bit im);
    longint pos;
    pos = idx - span_start;
    if (pos < 0 || pos >= span_len) begin
      $fatal(1, "model reads outside the stimulus span");
    end
    return im ? cb_im[pos] : cb_re[pos];
  endfunction

  task automatic run_model();
    int     stop_at;
    int     folded;
    int     offset;
    int     group_offset[64];
    longint place;
    stop_at = n_cir + 1;
    for (int n = 0; n <= n_cir; n++) begin
      if (pair_neg[est_pair+n]) begin
        stop_at = n;
        break;
      end
    end

    // Placement: bin 256 of pair n sits on exp_place[n]
    exp_anchor   = peak_idx[est_pair];
    exp_place[0] = exp_anchor;
    offset       = 0;
    for (int n = 1; n <= n_cir; n++) begin
      int step;
      step = 0;
      if (n % 2 == 0) begin
        longint err;
        err = (peak_idx[est_pair+n] - (exp_place[n-1] + 2048)) * 64 + peak_frac[est_pair+n] -
              peak_frac[est_pair];
        if (err > 32) step = 1;
        if (err < -32) step = -1;
      end
      exp_place[n] = exp_place[n-1] + 2048 + step;
    end
    for (int g = 0; 2 * g < n_cir; g++) begin
      group_offset[g] = int'(exp_place[2*g] - exp_anchor - 4096 * g);
    end

    folded = 0;
    for (int g = 0; 2 * g + 2 <= n_cir; g++) begin
      if (2 * g + 2 < stop_at) folded++;
    end

    exp_short    = (stop_at <= n_cir);
    exp_empty    = (folded == 0);
    exp_step_sum = 0;
    exp_step_acc = 0;
    for (int g = 0; g < folded; g++) begin
      exp_step_sum = group_offset[g];
      exp_step_acc += group_offset[g];
    end

    foreach (exp_bin_re[b]) begin
      exp_bin_re[b] = 0;
      exp_bin_im[b] = 0;
    end
    // Only whole folded groups form the estimate
    exp_pairs = 2 * folded;
    for (int n = 0; n < exp_pairs; n++) begin
      place = exp_place[n];
      for (int b = 0; b < 1024; b++) begin
        exp_bin_re[b] += ca_at(place - 256 + b, 0) + alt[est_pair+n] * cb_at(place + 768 + b, 0);
        exp_bin_im[b] += ca_at(place - 256 + b, 1) + alt[est_pair+n] * cb_at(place + 768 + b, 1);
      end
    end
  endtask

  // ===========================================================================
  // Driver and monitor
  // ===========================================================================
  task automatic clear_inputs();
    corr   = '0;
    tl     = '0;
    rx_cmd = '0;
  endtask

  task automatic drive_frame(input int abort_at_pair = -1, input bit timeline_abort = 1'b0,
                             input int sfd_at_pair = -1);
    int     next_pair;
    longint idx;
    next_pair = 0;
    @(negedge clk);
    tl.frame_start = 1'b1;
    @(negedge clk);
    tl.frame_start = 1'b0;
    for (int clock = 0; 3 * clock + 2 < span_len; clock++) begin
      idx        = span_start + 3 * clock;
      corr.valid = 1'b1;
      corr.idx   = SIDX_W'(idx);
      for (int lane = 0; lane < LANES; lane++) begin
        corr.ca[lane].re = CORR_W'(ca_re[3*clock+lane]);
        corr.ca[lane].im = CORR_W'(ca_im[3*clock+lane]);
        corr.cb[lane].re = CORR_W'(cb_re[3*clock+lane]);
        corr.cb[lane].im = CORR_W'(cb_im[3*clock+lane]);
      end
      tl.pair       = 1'b0;
      tl.est_start  = 1'b0;
      tl.sign_valid = 1'b0;
      tl.sign_neg   = 1'b0;
      tl.b_neg      = 1'b0;
      rx_cmd.abort  = 1'b0;
      tl.abort      = 1'b0;
      tl.sfd        = 1'b0;
      if (next_pair < n_pairs && idx + 2 >= peak_idx[next_pair] + pulse_lag) begin
        tl.pair       = 1'b1;
        tl.pair_num   = 8'(next_pair);
        tl.peak_idx   = SIDX_W'(peak_idx[next_pair]);
        tl.peak_frac  = 6'(peak_frac[next_pair]);
        tl.sign_valid = 1'b1;
        tl.sign_neg   = pair_neg[next_pair];
        tl.b_neg      = (alt[next_pair] < 0);
        tl.est_start  = (next_pair == est_pair);
        if (next_pair == abort_at_pair) begin
          rx_cmd.abort = !timeline_abort;
          tl.abort     = timeline_abort;
        end
        if (next_pair == sfd_at_pair) begin
          tl.sfd     = 1'b1;
          tl.sfd_idx = SIDX_W'(peak_idx[next_pair] + 1026);
        end
        next_pair++;
      end
      @(negedge clk);
    end
    clear_inputs();
  endtask

  always @(posedge clk) begin
    if (est.valid) begin
      got_est <= est;
      got_est_count <= got_est_count + 1;
    end
    if (win.valid) begin
      if (win.first) begin
        got_win_beats = 0;
      end
      for (int lane = 0; lane < LANES; lane++) begin
        if (3 * got_win_beats + lane < 129) begin
          got_win[3*got_win_beats+lane] = win.mag[lane];
        end
      end
      got_win_beats = got_win_beats + 1;
    end
    if (fingers.valid) begin
      got_fingers <= fingers;
      got_fingers_count <= got_fingers_count + 1;
    end
  end

  task automatic wait_results();
    int waited;
    waited = 0;
    while (got_fingers_count == 0) begin
      @(posedge clk);
      waited++;
      if (waited > 20000) begin
        fail("no estimate within 20000 clocks of the stream end");
        return;
      end
    end
    repeat (4) @(posedge clk);
  endtask

  // ===========================================================================
  // Result checks
  // ===========================================================================
  task automatic check_results(input string name);
    int     mags      [1024];
    int     peak_bin;
    int     peak_mag;
    longint noise_sum;
    longint spread_sum;
    int     order     [   $];
    int     msb;
    int     shift;

    peak_bin  = 0;
    peak_mag  = -1;
    noise_sum = 0;
    spread_sum = 0;
    for (int b = 0; b < 1024; b++) begin
      mags[b] = mag_of(exp_bin_re[b], exp_bin_im[b]);
      if (mags[b] > peak_mag) begin
        peak_mag = mags[b];
        peak_bin = b;
      end
      if (b < 128) noise_sum += mags[b];
      if (b >= 1 && b < 128) begin
        spread_sum += (mags[b] >= mags[b-1]) ? mags[b] - mags[b-1] : mags[b-1] - mags[b];
      end
    end
    exp_peak_bin = peak_bin;

    check_eq({name, " est count"}, got_est_count, 1);
    check_eq({name, " fingers count"}, got_fingers_count, 1);
    check_eq({name, " pairs"}, got_est.pairs, exp_pairs);
    check_eq({name, " short_est"}, got_est.short_est, exp_short);
    check_eq({name, " empty"}, got_est.empty, exp_empty);
    if (exp_pairs == 0) begin
      check_eq({name, " fingers used"}, got_fingers.used, 0);
      check_eq({name, " window beats"}, got_win_beats, 0);
      return;
    end
    check_eq({name, " anchor"}, got_est.anchor, exp_anchor);
    check_eq({name, " step_sum"}, got_est.step_sum, exp_step_sum);
    check_eq({name, " step_acc"}, got_est.step_acc, exp_step_acc);
    check_eq({name, " peak_bin"}, got_est.peak_bin, peak_bin);
    check_eq({name, " peak_mag"}, got_est.peak_mag, peak_mag);
    check_eq({name, " after_mag"}, got_est.after_mag, mags[(peak_bin+1)%1024]);
    check_eq({name, " noise"}, got_est.noise, noise_sum >> 7);
    check_eq({name, " spread"}, got_est.spread, spread_sum >> 7);

    check_eq({name, " window beats"}, got_win_beats, 43);
    for (int slot = 0; slot < 129; slot++) begin
      check_eq($sformatf("%s window slot %0d", name, slot), got_win[slot],
               mags[(peak_bin-128+slot+1024)%1024]);
    end

    // Top 16 by magnitude, earlier bin first on a tie
    for (int b = 0; b < 1024; b++) order.push_back(b);
    order.sort() with (longint'(mags[item]) * 2048 + (1023 - item));
    order.reverse();
    msb = 0;
    for (int bit_index = 0; bit_index < 25; bit_index++) begin
      if ((peak_mag >> bit_index) & 1) msb = bit_index;
    end
    shift = msb - 14;
    check_eq({name, " fingers used"}, got_fingers.used, 16'hffff);
    for (int f = 0; f < 16; f++) begin
      longint want_re, want_im;
      want_re = (shift >= 0) ? (exp_bin_re[order[f]] >>> shift) : (exp_bin_re[order[f]] <<< -shift);
      want_im = (shift >= 0) ? (exp_bin_im[order[f]] >>> shift) : (exp_bin_im[order[f]] <<< -shift);
      check_eq($sformatf("%s finger %0d bin", name, f), got_fingers.f[f].bin, order[f]);
      check_eq($sformatf("%s finger %0d re", name, f), longint'(got_fingers.f[f].tap.re),
               longint'(shortint'(want_re)));
      check_eq($sformatf("%s finger %0d im", name, f), longint'(got_fingers.f[f].tap.im),
               longint'(shortint'(want_im)));
    end
  endtask

  // ===========================================================================
  // Bin readout
  // ===========================================================================
  // Every request is logged with the bin it must return, or with no
  // response when it was sent while the estimate was not readable.
  typedef struct {
    longint cycle;
    int     bin;
    longint re;
    longint im;
  } read_t;

  read_t  reads_sent      [$];
  longint readable_seen_at = -1;

  task automatic send_read(input int bin, input int delay = 0);
    repeat (delay) @(negedge clk);
    @(negedge clk);
    cir_req.valid = 1'b1;
    cir_req.bin   = 10'(bin);
    reads_sent.push_back('{cycle: cycle, bin: bin, re: exp_bin_re[bin], im: exp_bin_im[bin]});
    @(negedge clk);
    cir_req = '0;
  endtask

  // The checker of the responses runs on its own, in request order
  always @(posedge clk) begin
    if (rst_n && cir_rsp.valid) begin
      read_t expected;
      if (reads_sent.size() == 0) begin
        fail($sformatf("read response at cycle %0d with no read outstanding", cycle));
      end else begin
        expected = reads_sent.pop_front();
        check_eq($sformatf("bin %0d re", expected.bin), longint'(cir_rsp.value.re), expected.re);
        check_eq($sformatf("bin %0d im", expected.bin), longint'(cir_rsp.value.im), expected.im);
        check_eq($sformatf("bin %0d latency", expected.bin), cycle - expected.cycle,
                 READ_LATENCY);
      end
    end
    if (rst_n && fingers.valid && cir_rsp.readable) begin
      readable_seen_at = cycle;
    end
  end

  task automatic drain_reads(input string name);
    repeat (12) @(posedge clk);
    check_eq({name, " reads left unanswered"}, reads_sent.size(), 0);
    reads_sent.delete();
  endtask

  // A refused read must leave no response at all
  task automatic check_refused(input string name);
    int pending;
    pending = reads_sent.size();
    send_read(int'($urandom_range(0, 1023)));
    repeat (12) @(posedge clk);
    check_eq({name, " refused read answered"}, reads_sent.size(), pending + 1);
    void'(reads_sent.pop_back());
  endtask

  // Every bin, from a random start, with gaps of zero to two clocks
  task automatic check_readout(input string name);
    int start;
    check_eq({name, " readable"}, cir_rsp.readable, exp_pairs != 0);
    if (exp_pairs == 0) begin
      check_refused({name, " empty estimate"});
      return;
    end
    check_eq({name, " readable with fingers"}, readable_seen_at >= 0, 1);
    check_eq({name, " info peak_bin"}, cir_rsp.peak_bin, exp_peak_bin);
    check_eq({name, " info pairs"}, cir_rsp.pairs, exp_pairs);
    start = $urandom_range(0, 1023);
    for (int k = 0; k < 1024; k++) begin
      send_read((start + k) % 1024, (k % 7 == 3) ? int'($urandom_range(0, 2)) : 0);
    end
    drain_reads(name);
    readable_seen_at = -1;
  endtask

  // ===========================================================================
  // Frames
  // ===========================================================================
  longint stream_idx = 5000;

  task automatic setup_frame(input int pairs, input int estimate_pair, input int estimate_len);
    n_pairs    = pairs;
    est_pair   = estimate_pair;
    n_cir      = estimate_len;
    span_start = stream_idx;
    span_len   = 2048 * (pairs + 2);
    span_len   = span_len - (span_len % 3);
    ca_re      = new[span_len];
    ca_im      = new[span_len];
    cb_re      = new[span_len];
    cb_im      = new[span_len];
    for (int k = 0; k < MAX_PAIRS; k++) begin
      pair_neg[k] = 1'b0;
      alt[k]      = (k % 2 == 0) ? 1 : -1;
    end
    cfg               = '0;
    cfg.n_cir         = 7'(estimate_len);
    got_est_count     = 0;
    got_fingers_count = 0;
    got_win_beats     = 0;
  endtask

  task automatic finish_frame();
    stream_idx = span_start + span_len + 3000;
  endtask

  task automatic run_frame(input string name);
    run_model();
    drive_frame();
    wait_results();
    check_results(name);
    check_readout(name);
    finish_frame();
  endtask

  // Single path on real Golay correlations: only the two plateau bins are non-zero
  task automatic test_single_path();
    path_t paths[$];
    paths.push_back('{delay: 0.0, amp_re: 90, amp_im: -40});
    setup_frame(14, 3, 8);
    // Alternation phase of the first received pair is odd here
    for (int k = 0; k < MAX_PAIRS; k++) alt[k] = (k % 2 == 0) ? -1 : 1;
    make_golay(span_start + 2500, paths, 0);
    make_timeline(real'(span_start + 2500 + 1022), 0.0);
    run_frame("single_path");
    for (int b = 0; b < 1024; b++) begin
      if (b != 256 && b != 257) begin
        check_eq($sformatf("sidelobe bin %0d re", b), exp_bin_re[b], 0);
        check_eq($sformatf("sidelobe bin %0d im", b), exp_bin_im[b], 0);
      end
    end
    check_eq("single path peak", exp_bin_re[256], 8 * 1024 * 90);
    check_eq("single path peak bin", got_est.peak_bin, 256);
  endtask

  // Noise-free plateaus in the noise bins, at bins 0 and 1, at bins 4 and 5,
  // whose rising step spans two reads, and at bins 126 and 127, then random
  // correlations
  task automatic test_spread();
    path_t paths[$];
    paths.push_back('{delay: 0.0, amp_re: 60, amp_im: 30});
    paths.push_back('{delay: -256.0, amp_re: 20, amp_im: -10});
    paths.push_back('{delay: -252.0, amp_re: -15, amp_im: 25});
    paths.push_back('{delay: -130.0, amp_re: 10, amp_im: 20});
    setup_frame(14, 3, 8);
    for (int k = 0; k < MAX_PAIRS; k++) alt[k] = (k % 2 == 0) ? -1 : 1;
    make_golay(span_start + 2500, paths, 0);
    make_timeline(real'(span_start + 2500 + 1022), 0.0);
    run_frame("spread noise-free");
    foreach (paths[p]) begin
      if (p == 0) continue;
      for (int step = 0; step < 2; step++) begin
        check_eq($sformatf("spread plateau bin %0d set", 256 + int'(paths[p].delay) + step),
                 exp_bin_re[256+int'(paths[p].delay)+step] != 0, 1);
      end
    end
    $display("spread noise-free: noise %0d, spread %0d", got_est.noise, got_est.spread);
    check_eq("spread noise-free non-zero", got_est.spread != 0, 1);

    test_groups(8, 3000);
    $display("spread noisy: noise %0d, spread %0d", got_est.noise, got_est.spread);
    check_eq("spread noisy non-zero", got_est.spread != 0, 1);
  endtask

  // Random correlations, exact sums of whole groups
  task automatic test_groups(input int estimate_len, input int noise);
    path_t paths[$];
    paths.push_back('{delay: 0.0, amp_re: 30000, amp_im: 12000});
    paths.push_back('{delay: 7.0, amp_re: -9000, amp_im: 6000});
    paths.push_back('{delay: -10.0, amp_re: 8000, amp_im: -4000});
    setup_frame(estimate_len + 6, 2, estimate_len);
    make_synthetic(real'(span_start + 3000), 0.0, paths, noise);
    make_timeline(real'(span_start + 3000), 0.0);
    run_frame($sformatf("groups_ncir%0d", estimate_len));
  endtask

  // A negative pair at each position from the first estimate pair to the fold pair
  task automatic test_early_sfd(input int estimate_len);
    path_t paths[$];
    paths.push_back('{delay: 0.0, amp_re: 25000, amp_im: -15000});
    paths.push_back('{delay: -9.0, amp_re: 9000, amp_im: 3000});
    for (int position = 0; position <= estimate_len; position++) begin
      setup_frame(estimate_len + 6, 2, estimate_len);
      for (int k = est_pair + position; k < n_pairs; k++) pair_neg[k] = 1'b1;
      make_synthetic(real'(span_start + 3000), 0.0, paths, 3000);
      make_timeline(real'(span_start + 3000), 0.0);
      run_frame($sformatf("early_sfd_at%0d", position));
    end
  endtask

  // One path on real Golay correlations with the SFD pattern starting at each
  // position of the estimate. Every estimate delivered must hold whole folded
  // groups, so all bins but the plateau are exactly zero. An open group alone
  // keeps the cross terms of its segment edges and leaves the estimate empty.
  task automatic test_early_sfd_golay(input int estimate_len, input int first_pair);
    path_t paths[$];
    paths.push_back('{delay: 0.0, amp_re: 70, amp_im: 55});
    for (int position = 0; position <= estimate_len + 1; position++) begin
      string  name;
      int     sfd_first;
      longint worst;
      name      = $sformatf("early_sfd_golay_ncir%0d_at%0d", estimate_len, position);
      sfd_first = first_pair + position;
      setup_frame(sfd_first + SFD_PAIRS + 1, first_pair, estimate_len);
      for (int j = 0; j < SFD_PAIRS; j++) pair_neg[sfd_first+j] = SFD_NEG[j];
      make_golay(span_start + 2500, paths, 0);
      make_timeline(real'(span_start + 2500 + 1022), 0.0);
      run_model();
      drive_frame(-1, 1'b0, sfd_first + SFD_PAIRS - 1);
      wait_results();
      check_results(name);
      check_eq({name, " short"}, got_est.short_est, position <= estimate_len);
      worst = 0;
      for (int b = 0; b < 1024; b++) begin
        if (b != 256 && b != 257) begin
          longint size;
          size = (exp_bin_re[b] < 0) ? -exp_bin_re[b] : exp_bin_re[b];
          if (size > worst) worst = size;
          size = (exp_bin_im[b] < 0) ? -exp_bin_im[b] : exp_bin_im[b];
          if (size > worst) worst = size;
        end
      end
      $display("%s: %0d pairs, largest bin off the plateau %0d", name, exp_pairs, worst);
      check_eq({name, " largest bin off the plateau"}, worst, 0);
      check_eq({name, " plateau"}, exp_bin_re[256], longint'(exp_pairs) * 1024 * 70);
      check_eq({name, " empty"}, got_est.empty, position <= 2);
      check_readout(name);
      finish_frame();
    end
  endtask

  // Drift large enough to step the bin offset in both directions
  task automatic test_step(input real drift, input bit golay);
    path_t paths [$];
    real   first;
    setup_frame(22, 2, 16);
    first = real'(span_start + 2500 + 1022) + 0.3;
    if (golay) begin
      paths.push_back('{delay: 0.0, amp_re: 100, amp_im: 0});
      make_golay(span_start + 2500, paths, 0);
    end else begin
      paths.push_back('{delay: 0.0, amp_re: 30000, amp_im: 12000});
      make_synthetic(first, drift, paths, 2000);
    end
    make_timeline(first, drift);
    run_frame($sformatf("step_%0dppm", int'(drift * 1.0e6)));
  endtask

  // Out-of-range N_cir settings and a weak estimate whose weights are scaled up
  task automatic test_settings();
    int    setting [3] = '{100, 1, 7};
    int    used [3] = '{64, 2, 6};
    path_t paths [$];
    paths.push_back('{delay: 0.0, amp_re: 9000, amp_im: -7000});
    for (int index = 0; index < 3; index++) begin
      setup_frame(used[index] + 6, 2, used[index]);
      cfg.n_cir = 7'(setting[index]);
      make_synthetic(real'(span_start + 3000), 0.0, paths, 400);
      make_timeline(real'(span_start + 3000), 0.0);
      run_frame($sformatf("n_cir setting %0d", setting[index]));
    end
    paths.delete();
    paths.push_back('{delay: 0.0, amp_re: 300, amp_im: 200});
    setup_frame(8, 2, 2);
    make_synthetic(real'(span_start + 3000), 0.0, paths, 20);
    make_timeline(real'(span_start + 3000), 0.0);
    run_frame("weak estimate");
  endtask

  // An abort in the estimate leaves no output, and the next frame is whole
  task automatic test_abort(input bit timeline_abort);
    path_t paths[$];
    paths.push_back('{delay: 0.0, amp_re: 30000, amp_im: 12000});
    setup_frame(14, 2, 8);
    make_synthetic(real'(span_start + 3000), 0.0, paths, 3000);
    make_timeline(real'(span_start + 3000), 0.0);
    drive_frame(est_pair + 5, timeline_abort);
    repeat (3000) @(posedge clk);
    check_eq("aborted frame est count", got_est_count, 0);
    check_eq("aborted frame fingers count", got_fingers_count, 0);
    check_eq("aborted frame readable", cir_rsp.readable, 0);
    finish_frame();
    test_groups(8, 3000);
  endtask

  // An SFD before the estimate starts gives an empty summary and no window
  task automatic test_sfd_first();
    path_t paths[$];
    paths.push_back('{delay: 0.0, amp_re: 30000, amp_im: 12000});
    setup_frame(8, 99, 8);
    make_synthetic(real'(span_start + 3000), 0.0, paths, 3000);
    make_timeline(real'(span_start + 3000), 0.0);
    exp_pairs = 0;
    exp_short = 1'b0;
    exp_empty = 1'b1;
    drive_frame(-1, 1'b0, 4);
    wait_results();
    check_results("sfd_first");
    check_readout("sfd_first");
    finish_frame();
    test_groups(2, 3000);
  endtask

  // Reads refused out of an estimate, and frames that start behind a read
  task automatic test_readout();
    path_t  paths[$];
    int     bin;
    int     lead_clocks [4] = '{3, 2, 1, 0};
    read_t  in_flight;

    check_eq("readable after reset", cir_rsp.readable, 0);
    check_refused("after reset");
    test_groups(8, 3000);

    paths.push_back('{delay: 0.0, amp_re: 20000, amp_im: -11000});
    paths.push_back('{delay: 4.0, amp_re: -7000, amp_im: 5000});
    foreach (lead_clocks[index]) begin
      bin = (index == 0) ? exp_peak_bin : int'($urandom_range(0, 1023));
      in_flight = '{cycle: 0, bin: bin, re: exp_bin_re[bin], im: exp_bin_im[bin]};

      // The next frame's model replaces the expected bins, so the read keeps its own
      setup_frame(14, 2, 8);
      make_synthetic(real'(span_start + 3000), 0.0, paths, 3000);
      make_timeline(real'(span_start + 3000), 0.0);
      run_model();
      fork
        begin
          send_read(bin);
          reads_sent[$].re = in_flight.re;
          reads_sent[$].im = in_flight.im;
        end
        begin
          repeat (lead_clocks[index]) @(negedge clk);
          drive_frame();
        end
        begin
          // Still readable in the clock of the frame start, cleared in the next
          repeat (lead_clocks[index]) @(posedge clk);
          #0.1;
          check_eq($sformatf("readable in the frame start clock, lead %0d", lead_clocks[index]),
                   cir_rsp.readable, 1);
          @(posedge clk);
          #0.1;
          check_eq($sformatf("readable after frame start, lead %0d", lead_clocks[index]),
                   cir_rsp.readable, 0);
          repeat (12) @(posedge clk);
          check_eq($sformatf("read ahead of frame start answered, lead %0d", lead_clocks[index]),
                   reads_sent.size(), 0);
          repeat (2000) @(posedge clk);
          check_refused($sformatf("inside frame, lead %0d", lead_clocks[index]));
        end
      join
      wait_results();
      check_results($sformatf("frame behind a read, lead %0d", lead_clocks[index]));
      check_readout($sformatf("frame behind a read, lead %0d", lead_clocks[index]));
      finish_frame();
    end

    // A read in the clock after the frame start is refused
    setup_frame(14, 2, 8);
    make_synthetic(real'(span_start + 3000), 0.0, paths, 3000);
    make_timeline(real'(span_start + 3000), 0.0);
    run_model();
    fork
      drive_frame();
      begin
        send_read(0, 1);
        repeat (12) @(posedge clk);
        check_eq("read after frame start answered", reads_sent.size(), 1);
        reads_sent.delete();
      end
    join
    wait_results();
    check_results("frame after a refused read");
    check_readout("frame after a refused read");
    finish_frame();
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================
  initial begin
    string test;
    int    seed;
    if (!$value$plusargs("test=%s", test)) test = "single_path";
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    void'($value$plusargs("lag=%d", pulse_lag));
    clear_inputs();
    cfg     = '0;
    cir_req = '0;
    build_golay();
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (200) @(negedge clk);

    case (test)
      "single_path": test_single_path();
      "groups": begin
        test_groups(2, 3000);
        test_groups(8, 3000);
        test_groups(64, 500);
      end
      "early_sfd": begin
        test_early_sfd(6);
        test_early_sfd(2);
      end
      "early_sfd_golay": begin
        test_early_sfd_golay(6, 2);
        test_early_sfd_golay(4, 3);
      end
      "settings": test_settings();
      "spread": test_spread();
      "abort": begin
        test_abort(1'b0);
        test_abort(1'b1);
        test_sfd_first();
      end
      "readout": test_readout();
      "step": begin
        test_step(150.0e-6, 1'b0);
        test_step(-150.0e-6, 1'b0);
      end
      default: fail({"unknown test ", test});
    endcase

    if (errors == 0 && checks > 0) begin
      $display("%0d checks", checks);
      $display("TEST PASSED");
    end else begin
      $display("%0d errors in %0d checks", errors, checks);
      $display("TEST FAILED");
    end
    $finish;
  end

  initial begin
    wait (cycle > WATCHDOG);
    $error("watchdog: %0d cycles", WATCHDOG);
    $display("TEST FAILED");
    $finish;
  end

endmodule
