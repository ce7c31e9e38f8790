// =============================================================================
// tb_fp.sv : first-path and timestamp unit testbench
// =============================================================================

module tb_fp;

  import mub_pkg::*;
  import mub_fp_bias_pkg::*;

  localparam int WATCHDOG = 200_000;
  localparam int SURVEY_CLOCKS = 400;
  localparam real QUANT_TOL = 8.0;
  localparam int GATE_LOW = 256;
  localparam int GATE_K = 3584;
  localparam int FLOOR_STEP = 1152;
  localparam int FLOOR_MID = 512;
  localparam int PAIRS = 8;
  localparam real WEAK_TOL = 8.0;
  localparam real DEEP_TOL = 16.0;
  localparam real LOW_TOL = 16.0;
  localparam real AHEAD = 9.984;
  localparam real PI = 3.14159265358979;

  // The timestamp refers to the start of the held DAC sample, half a sample
  // ahead of the plateau point that the synthetic paths are placed by
  localparam int HALF_SAMPLE = 32;

  logic        clk = 1'b0;
  logic        rst_n = 1'b0;
  mub_cfg_s    cfg;
  mub_live_s   live;
  mub_rx_cmd_s rx_cmd;
  mub_tl_s     tl;
  mub_est_s    est;
  mub_win_s    win;
  mub_ts_s     ts;

  always #1.5024 clk = ~clk;

  mub_fp dut (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_cfg   (cfg),
      .i_live  (live),
      .i_rx_cmd(rx_cmd),
      .i_tl    (tl),
      .i_est   (est),
      .i_win   (win),
      .o_ts    (ts)
  );

  int     errors = 0;
  int     checks = 0;
  longint cycle = 0;
  longint watchdog = WATCHDOG;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(input string what);
    errors++;
    $error("%s", what);
  endtask

  task automatic check_eq(input string what, input longint got, input longint want);
    checks++;
    if (got != want) fail($sformatf("%s: got %0d, expected %0d", what, got, want));
  endtask

  task automatic check_near(input string what, input real got, input real want, input real tol);
    checks++;
    if (got > want + tol || got < want - tol) begin
      fail($sformatf("%s: got %0.2f, expected %0.2f within %0.2f", what, got, want, tol));
    end
  endtask

  // ===========================================================================
  // Estimate shapes
  // ===========================================================================
  // A path at tau gives the held-chip pulse(x) below at x = b - tau
  typedef struct {
    real tau;
    real amp;
    real phase;
  } path_t;

  // Abramowitz and Stegun 7.1.26, error below 1.5e-7
  function automatic real erf(input real x);
    real t, y, sign;
    sign = x < 0.0 ? -1.0 : 1.0;
    x = x < 0.0 ? -x : x;
    t = 1.0 / (1.0 + 0.3275911 * x);
    y    = 1.0 - (((((1.061405429 * t - 1.453152027) * t) + 1.421413741) * t
                   - 0.284496736) * t + 0.254829592) * t * $exp(-x * x);
    return sign * y;
  endfunction

  // Chip held for two samples through a 250 MHz Gaussian low-pass, with the
  // plateau point x = 0 half a sample after the start of the hold
  function automatic real pulse(input real x);
    real sigma;
    sigma = $sqrt($ln(2.0)) / (2.0 * PI * 0.25) * 0.9984;
    return 0.5 * (erf((x + 0.5) / (sigma * $sqrt(2.0))) - erf((x - 1.5) / (sigma * $sqrt(2.0))));
  endfunction

  real    bin_re [1024];
  real    bin_im [1024];
  longint mags [1024];

  task automatic make_bins(input path_t paths[$], input real noise);
    for (int b = 0; b < 1024; b++) begin
      real nr, ni;
      // Noise of fixed magnitude and random phase keeps the floor exact
      nr = $cos(2.0 * PI * ($urandom_range(9999) / 10000.0));
      ni = $sin(2.0 * PI * ($urandom_range(9999) / 10000.0));
      bin_re[b] = noise * nr;
      bin_im[b] = noise * ni;
      foreach (paths[p]) begin
        real h;
        h = pulse(b - paths[p].tau);
        bin_re[b] += paths[p].amp * h * $cos(paths[p].phase);
        bin_im[b] += paths[p].amp * h * $sin(paths[p].phase);
      end
      mags[b] = longint'($sqrt(bin_re[b] * bin_re[b] + bin_im[b] * bin_im[b]));
    end
  endtask

  // ===========================================================================
  // Timestamp formula of the unit description
  // ===========================================================================
  typedef struct {
    longint anchor;
    longint sfd_idx;
    longint drift;
    int     pairs;
    int     step_acc;
    int     step_sum;
    int     ant_delay;
  } frame_t;

  function automatic longint floor_div(input longint num, input longint den);
    longint q;
    q = num / den;
    if ((num % den != 0) && ((num < 0) != (den < 0))) q--;
    return q;
  endfunction

  function automatic longint formula(input frame_t f, input int peak_bin, input int fp_offset);
    longint last, base, groups, recip, step_term, span, drift_term, value;
    last       = ((f.sfd_idx - f.anchor - 2) & ((64'd1 << 34) - 1)) >> 11;
    last       = last & 2047;
    base       = f.anchor + 2048 * last + 770 + peak_bin;
    groups     = f.pairs / 2;
    recip      = (65536 + groups / 2) / groups;
    step_term  = floor_div(f.step_acc * recip + 512, 1024);
    span       = 2048 * last - 1024 * (f.pairs - 1) + 1025;
    drift_term = floor_div(f.drift * span + (64'd1 << 29), 64'd1 << 30);
    value      = 64 * base - fp_offset + step_term + drift_term +
        spread_term(f, step_term, fp_offset) - f.ant_delay - HALF_SAMPLE;
    return value & ((64'd1 << 40) - 1);
  endfunction

  // Correction of a path spread over the estimate, C of section 3
  function automatic longint spread_term(input frame_t f, input longint step_term,
                                         input int fp_offset);
    longint magnitude, width, step_mag;
    int     share;
    if (f.drift == 0 || f.step_sum < -1 || f.step_sum > 1) return 0;
    magnitude = (f.drift < 0) ? -f.drift : f.drift;
    width     = (magnitude * f.pairs + (64'd1 << 21)) >> 22;
    if (width >= SPREAD_WIDTHS) return 0;
    step_mag = (step_term < 0) ? -step_term : step_term;
    share    = (step_term == 0 || ((step_term < 0) == (f.drift < 0))) ? ((step_mag + 8) >> 4) % 4 : 0;
    return longint'(SPREAD_TABLE[f.drift < 0][width][share][(fp_offset % 64) / 2]);
  endfunction

  // ===========================================================================
  // Driving one frame
  // ===========================================================================
  mub_ts_s got;
  int      got_count;

  always @(posedge clk) begin
    if (ts.valid) begin
      got       <= ts;
      got_count <= got_count + 1;
    end
  end

  task automatic drive(input frame_t f, input int peak_bin, input bit empty, input bit sfd_first,
                       input bit ant_sel);
    got_count      = 0;
    cfg.ant_sel    = ant_sel;
    cfg.ant_delay0 = 16'(ant_sel ? 0 : f.ant_delay);
    cfg.ant_delay1 = 16'(ant_sel ? f.ant_delay : 0);
    @(negedge clk);
    tl.frame_start = 1'b1;
    @(negedge clk);
    tl.frame_start = 1'b0;
    cfg.ant_delay0 = 16'hdead;
    cfg.ant_delay1 = 16'hbeef;
    repeat (10) @(negedge clk);
    if (sfd_first) begin
      tl.sfd     = 1'b1;
      tl.sfd_idx = SIDX_W'(f.sfd_idx);
      tl.drift   = DRIFT_W'(f.drift);
      @(negedge clk);
      tl.sfd = 1'b0;
    end
    est.valid     = 1'b1;
    est.peak_bin  = 10'(peak_bin);
    est.peak_mag  = MAG_W'(mags[peak_bin]);
    est.after_mag = MAG_W'(mags[(peak_bin+1)%1024]);
    est.anchor    = SIDX_W'(f.anchor);
    est.step_acc  = 12'(f.step_acc);
    est.step_sum  = 8'(f.step_sum);
    est.pairs     = 7'(f.pairs);
    est.empty     = empty;
    est.noise     = MAG_W'(noise_floor());
    est.spread    = MAG_W'((case_spread >= 0) ? case_spread : spread_of_bins());
    @(negedge clk);
    est.valid = 1'b0;
    repeat (3) @(negedge clk);
    if (f.pairs != 0) begin
      for (int beat = 0; beat < 43; beat++) begin
        win.valid = 1'b1;
        win.first = (beat == 0);
        for (int lane = 0; lane < LANES; lane++) begin
          win.mag[lane] = MAG_W'(mags[(peak_bin-128+3*beat+lane+1024)%1024]);
        end
        @(negedge clk);
      end
      win = '0;
    end
    repeat (20) @(negedge clk);
    if (!sfd_first) begin
      tl.sfd     = 1'b1;
      tl.sfd_idx = SIDX_W'(f.sfd_idx);
      tl.drift   = DRIFT_W'(f.drift);
      @(negedge clk);
      tl.sfd = 1'b0;
    end
    repeat (60) @(negedge clk);
    check_eq("ts count", got_count, 1);
  endtask

  function automatic longint noise_floor();
    longint sum;
    sum = 0;
    for (int b = 0; b < 128; b++) sum += mags[b];
    return sum >> 7;
  endfunction

  // Spread of the estimate summary, or the one of a case file when set
  longint case_spread = -1;

  function automatic longint spread_of_bins();
    longint sum;
    sum = 0;
    for (int b = 1; b < 128; b++) begin
      sum += (mags[b] >= mags[b-1]) ? mags[b] - mags[b-1] : mags[b-1] - mags[b];
    end
    return sum >> 7;
  endfunction

  function automatic longint wrap_diff(input longint got_value, input real want);
    longint diff;
    diff = (got_value - longint'(want)) & ((64'd1 << 40) - 1);
    if (diff >= (64'd1 << 39)) diff -= (64'd1 << 40);
    return diff;
  endfunction

  function automatic int find_peak();
    int best;
    best = 0;
    for (int b = 0; b < 1024; b++) begin
      if (mags[b] > mags[best]) best = b;
    end
    return best;
  endfunction

  // One frame with a known first path; checks offset, formula and truth
  task automatic run_case(input string name, input path_t paths[$], input real noise,
                          input real first_tau, input real tol, input bit want_valid,
                          input bit sfd_first = 1'b0, input bit ant_sel = 1'b0);
    make_bins(paths, noise);
    time_case(name, first_tau, tol, want_valid, sfd_first, ant_sel);
  endtask

  real last_error;

  // Drives the bins in mags and checks the timestamp of the path at first_tau
  task automatic time_case(input string name, input real first_tau, input real tol,
                           input bit want_valid, input bit sfd_first, input bit ant_sel);
    frame_t f;
    int     peak_bin;
    real    offset_true;
    real    ts_true;
    peak_bin    = find_peak();
    f.anchor    = 64'd17179860000 + $urandom_range(5000);
    f.pairs     = PAIRS;
    f.step_acc  = 0;
    f.step_sum  = 0;
    f.drift     = 0;
    f.ant_delay = 300 + $urandom_range(200);
    f.sfd_idx   = f.anchor + 2048 * 30 + 1026 + $urandom_range(16) - 8;
    drive(f, peak_bin, 1'b0, sfd_first, ant_sel);
    check_eq({name, " invalid"}, got.invalid, !want_valid);
    if (!want_valid) return;
    offset_true = 64.0 * (peak_bin - first_tau);
    ts_true = 64.0 * (f.anchor - 256 + first_tau + 2048 * 30 + 1026) - f.ant_delay - HALF_SAMPLE;
    check_near({name, " fp_offset"}, real'(got.fp_offset), offset_true, tol);
    check_eq({name, " formula"}, got.ts, formula(f, peak_bin, got.fp_offset));
    last_error = real'(wrap_diff(got.ts, ts_true));
    check_near({name, " ts error"}, last_error, 0.0, tol + 1.0);
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================
  task automatic test_single();
    for (int step = 0; step < 16; step++) begin
      path_t paths[$];
      real   tau;
      tau = 256.0 + step / 16.0 - 0.5;
      paths.push_back('{tau: tau, amp: 400000.0, phase: 0.7 * step});
      run_case($sformatf("single %0d", step), paths, 300.0, tau, 1.5, 1'b1, step % 2,
               step % 3 == 0);
    end
    for (int step = 0; step < 8; step++) begin
      path_t paths[$];
      real   tau;
      tau = 256.0 + step / 8.0;
      paths.push_back('{tau: tau, amp: 400000.0, phase: 1.3 * step});
      run_case($sformatf("single noisy %0d", step), paths, 2000.0, tau, 3.0, 1'b1);
    end
  endtask

  // First path 6 dB below and 10 samples ahead, noise-only bins between
  task automatic test_multipath();
    for (int step = 0; step < 12; step++) begin
      path_t paths[$];
      real   tau;
      tau = 246.0 + step / 12.0;
      paths.push_back('{tau: tau, amp: 200000.0, phase: 0.4 * step});
      paths.push_back('{tau: tau + 10.0, amp: 400000.0, phase: 2.0 + 0.9 * step});
      paths.push_back('{tau: tau + 17.0, amp: 150000.0, phase: 1.0});
      run_case($sformatf("multipath %0d", step), paths, 4000.0, tau, 8.0, 1'b1);
    end

    // No noise, so the threshold is the floor from the peak
    for (int step = 0; step < 16; step++) begin
      path_t paths[$];
      real   tau;
      tau = 246.0 + step / 16.0;
      paths.push_back('{tau: tau, amp: 200000.0, phase: 0.4 * step});
      paths.push_back('{tau: tau + 10.0 + 0.5 * (step % 2), amp: 400000.0, phase: 2.0 + 0.9 * step});
      run_case($sformatf("multipath clean %0d", step), paths, 0.0, tau, 8.0, 1'b1);
    end
  endtask

  // Graded floor of the unit description, section 2.1
  function automatic longint floor_of(input longint spread_value, input longint pairs);
    if (spread_value * spread_value > GATE_K * pairs) return 0;
    if (spread_value * spread_value > GATE_LOW * pairs) return FLOOR_MID * pairs;
    return FLOOR_STEP * pairs;
  endfunction

  function automatic longint floor_term();
    return floor_of((case_spread >= 0) ? case_spread : spread_of_bins(), PAIRS);
  endfunction

  // Threshold of the unit description, section 2, in whole magnitudes
  function automatic longint pair_threshold(input int peak_bin);
    longint thr;
    thr = (longint'(live.fp_factor) * noise_floor()) >> 4;
    if (floor_term() > thr) thr = floor_term();
    return 2 * thr + (thr >> 2);
  endfunction

  // Lowest bin of the window whose pair with the next one is over the pair
  // threshold, or the peak bin when there is none
  function automatic int first_pair_bin(input int peak_bin);
    longint pthr;
    pthr = pair_threshold(peak_bin);
    for (int b = peak_bin - int'(live.fp_window); b < peak_bin; b++) begin
      if (mags[b] + mags[b+1] > pthr) return b;
    end
    return peak_bin;
  endfunction

  function automatic longint largest_pair(input int low, input int high);
    longint best;
    best = 0;
    for (int b = low; b <= high; b++) begin
      if (mags[b] + mags[b+1] > best) best = mags[b] + mags[b+1];
    end
    return best;
  endfunction

  // No noise, so the floor from the peak sets the threshold. First paths
  // from 22 to 40 dB below the strongest put the pair on either side of it,
  // and the expected path follows from the model above.
  task automatic test_floor();
    int found_first;
    int skipped;
    found_first = 0;
    skipped     = 0;
    for (int step = 0; step < 24; step++) begin
      path_t paths[$];
      real   tau;
      real   below_db;
      int    peak_bin;
      bit    want_first;
      tau      = 246.0 + step / 24.0 + 0.37 * (step % 3);
      below_db = 22.0 + 6.0 * (step % 4);
      paths.push_back('{tau: tau, amp: 400000.0 * 10.0 ** (-below_db / 20.0), phase: 0.4 * step});
      paths.push_back('{tau: tau + 10.0 + 0.25 * (step % 5), amp: 400000.0,
                      phase: 2.0 + 0.9 * step});
      make_bins(paths, 0.0);
      peak_bin   = find_peak();
      want_first = first_pair_bin(peak_bin) < tau + 3.0;
      if (want_first) found_first++;
      else skipped++;
      time_case($sformatf("floor %0d, %0.0f dB below, %s", step, below_db,
                          want_first ? "first path" : "skipped"),
                want_first ? tau : paths[1].tau, 8.0, 1'b1, step % 2, 1'b0);
      $display("floor %0d: %0.0f dB below, largest first-path pair %0d, pthr %0d, fp_offset %0d",
               step, below_db, largest_pair(int'(tau) - 2, int'(tau) + 2),
               pair_threshold(peak_bin), got.fp_offset);
    end
    check_eq("floor cases on the first path", found_first >= 8, 1);
    check_eq("floor cases skipping it", skipped >= 4, 1);
  endtask

  // First path 6 dB below and 10 samples ahead, centred between two bins so
  // that each of them stays under the threshold while their sum is over it
  task automatic test_split();
    live.fp_factor = 8'hff;
    for (int step = 0; step < 6; step++) begin
      path_t paths[$];
      real   tau;
      tau = 246.49 + 0.01 * (step % 3);
      paths.push_back('{tau: tau, amp: 28700.0, phase: 0.9 * step});
      paths.push_back('{tau: tau + 10.0, amp: 57400.0, phase: 2.0 + 1.1 * step});
      run_case($sformatf("split %0d", step), paths, 1000.0, tau, 8.0, 1'b1);
    end
    live.fp_factor = 8'h60;
  endtask

  // Window and factor take effect from the next search, with no commit
  task automatic test_retune();
    path_t paths[$];
    real   tau;
    tau = 246.3;
    // The held-chip plateau peaks near 0.93 of the amplitude, which must stay
    // over 15.9 times the noise floor in the third case
    paths.push_back('{tau: tau, amp: 240000.0, phase: 0.3});
    paths.push_back('{tau: tau + 10.0, amp: 480000.0, phase: 2.1});

    live.fp_factor = 8'h60;
    live.fp_window = 7'd5;
    run_case("window 5 skips the first path", paths, 4000.0, tau + 10.0, 8.0, 1'b1);
    live.fp_window = 7'd20;
    run_case("window 20 finds it", paths, 4000.0, tau, 8.0, 1'b1);
    live.fp_window = 7'd127;
    live.fp_factor = 8'hff;
    run_case("factor 15.9 skips it", paths, 25000.0, tau + 10.0, 8.0, 1'b1);
    live.fp_factor = 8'h40;
    run_case("factor 4 finds it", paths, 25000.0, tau, 8.0, 1'b1);
    live.fp_factor = 8'h60;
    live.fp_window = 7'd32;
  endtask

  task automatic test_invalid();
    path_t  paths[$];
    frame_t f;
    paths.push_back('{tau: 256.2, amp: 400000.0, phase: 0.0});

    // Peak under the threshold: no first path
    live.fp_factor = 8'hff;
    run_case("peak under threshold", paths, 200000.0, 256.2, 2.0, 1'b0);
    live.fp_factor = 8'h60;

    // Empty main bank
    make_bins(paths, 0.0);
    f.anchor    = 1000000;
    f.pairs     = 2;
    f.step_acc  = 0;
    f.step_sum  = 0;
    f.drift     = 0;
    f.ant_delay = 0;
    f.sfd_idx   = f.anchor + 2048 * 20 + 1026;
    drive(f, find_peak(), 1'b1, 1'b0, 1'b0);
    check_eq("empty invalid", got.invalid, 1);

    // Nothing accumulated: no window follows the summary
    f.pairs = 0;
    drive(f, 0, 1'b1, 1'b0, 1'b0);
    check_eq("no pairs invalid", got.invalid, 1);
  endtask

  // Formula arithmetic with drift, mean step and wrap of device time
  task automatic test_formula();
    int spread_trials = 0;
    for (int trial = 0; trial < 40; trial++) begin
      path_t  paths    [$];
      frame_t f;
      int     peak_bin;
      paths.push_back('{tau: 200.0 + $urandom_range(100) + $urandom_range(63) / 64.0,
                      amp: 300000.0, phase: 0.0});
      make_bins(paths, 1000.0);
      peak_bin = find_peak();
      f.anchor = (trial % 4 == 0) ? (64'd1 << 34) - 2048 * 10 - $urandom_range(3000) :
          $urandom_range(32'h7fff_ffff);
      // Odd trials keep the spread within the correction table
      if (trial % 2 == 1) begin
        f.pairs    = 2 * (1 + $urandom_range(7));
        f.step_sum = $urandom_range(2) - 1;
        f.step_acc = $urandom_range(f.pairs) - f.pairs / 2;
      end else begin
        f.pairs    = 2 * (1 + $urandom_range(31));
        f.step_sum = $urandom_range(6) - 3;
        f.step_acc = $urandom_range(600) - 300;
      end
      f.drift = $urandom_range(32'h3f_ffff) - 32'h1f_ffff;
      f.ant_delay = $urandom_range(65535);
      f.sfd_idx = (f.anchor + 2048 * (f.pairs + 8 + $urandom_range(60)) + 1026 +
                   $urandom_range(20) - 10) & ((64'd1 << 34) - 1);
      drive(f, peak_bin, 1'b0, trial % 2, trial % 3 == 1);
      check_eq($sformatf("formula trial %0d valid", trial), got.invalid, 0);
      check_eq($sformatf("formula trial %0d", trial), got.ts, formula(f, peak_bin, got.fp_offset));
      if (spread_term(f, floor_div(f.step_acc * ((65536 + f.pairs / 4) / (f.pairs / 2)) + 512, 1024),
                      got.fp_offset) != 0)
        spread_trials++;
    end
    // the spread correction must take part
    check_eq("formula trials with a spread correction", spread_trials >= 5, 1);
  endtask

  // Estimates of paths through the ADC, written by
  // dv/scripts/fp_quantized_cases.py. The bins outside the window hold the
  // noise floor of the frame, so that the floor of bins 0 to 127 is exact.
  function automatic int split_line(input string line, output longint value[$]);
    int at;
    value.delete();
    at = 0;
    while (at < line.len()) begin
      int     first;
      longint number;
      while (at < line.len() && (line[at] == " " || line[at] == "\n")) at++;
      if (at >= line.len()) break;
      first = at;
      while (at < line.len() && line[at] != " " && line[at] != "\n") at++;
      if ($sscanf(line.substr(first, at - 1), "%d", number) != 1) return -1;
      value.push_back(number);
    end
    return value.size();
  endfunction

  // Frames of a case file, each checked on the path at tau within tol. With
  // a lead, tau is a first path that far ahead of the strongest, which is
  // expected instead when the rule passes none of the first path's pairs.
  // With gate_open set, every frame must drop the floor.
  int found_first;
  int mid_frames;
  int mid_first;

  task automatic time_case_file(input string label, input real tol, input real lead = 0.0,
                                input bit gate_open = 1'b0);
    string  path;
    string  line;
    int     fd;
    int     frames;
    longint value[$];
    if (!$value$plusargs("case=%s", path)) begin
      fail("no +case file");
      return;
    end
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail({"cannot open ", path});
      return;
    end
    frames      = 0;
    found_first = 0;
    mid_frames  = 0;
    mid_first   = 0;
    while ($fgets(line, fd)) begin
      int  peak_bin;
      real tau;
      real want_tau;
      if (line.len() < 2 || line[0] == "#") continue;
      if (split_line(line, value) != FP_WIN_BINS + 6) begin
        fail($sformatf("unparsed line: %s", line));
        continue;
      end
      tau         = real'(value[0]) / 1.0e6;
      peak_bin    = int'(value[1]);
      case_spread = value[3];
      for (int b = 0; b < 1024; b++) mags[b] = value[2];
      for (int slot = 0; slot < FP_WIN_BINS + 2; slot++) begin
        mags[peak_bin-FP_WIN_BINS+slot] = value[4+slot];
      end
      check_eq($sformatf("%s %0d peak", label, frames), find_peak(), peak_bin);
      check_eq($sformatf("%s %0d noise", label, frames), noise_floor(), value[2]);
      if (gate_open) check_eq($sformatf("%s %0d floor", label, frames), floor_term(), 0);
      want_tau = tau;
      if (lead > 0.0 && first_pair_bin(peak_bin) >= tau + 3.0) want_tau = tau + lead;
      if (want_tau == tau) found_first++;
      if (floor_term() == FLOOR_MID * PAIRS) begin
        mid_frames++;
        if (want_tau == tau) mid_first++;
      end
      time_case($sformatf("%s %0d", label, frames), want_tau, tol, 1'b1, frames % 2,
                frames % 3 == 0);
      $display("%s %0d: path at %0.3f, noise %0d, spread %0d, floor %0d, fp_offset %0d against %0.1f, ts error %0.1f/64 sample",
               label, frames, want_tau, value[2], value[3], floor_term(), got.fp_offset,
               64.0 * (peak_bin - want_tau), last_error);
      frames++;
    end
    $fclose(fd);
    case_spread = -1;
    check_eq({label, " frames"}, frames > 0, 1);
  endtask

  task automatic test_quantized();
    time_case_file("quantized", QUANT_TOL);
  endtask

  // Case file timed with the register defaults of FP_CTRL
  task automatic time_case_file_reset(input string label, input real tol);
    live.fp_factor = 8'h40;
    live.fp_window = 7'd64;
    time_case_file(label, tol);
    live.fp_factor = 8'h60;
    live.fp_window = 7'd32;
  endtask

  // Two paths with noise, written by the weak command of the same script
  task automatic test_weak_first();
    time_case_file_reset("weak first", WEAK_TOL);
  endtask

  // Deeper first paths of the same command. Noise at the ADC must open the
  // gate in every frame, so that the noise term alone decides.
  task automatic test_deep_first();
    live.fp_factor = 8'h40;
    live.fp_window = 7'd64;
    time_case_file("deep first", DEEP_TOL, AHEAD, 1'b1);
    live.fp_factor = 8'h60;
    live.fp_window = 7'd32;
    check_eq("deep first frames on the first path, at least half", found_first >= 24, 1);
  endtask

  // First paths 34 dB under at 30 dB per sample, most with a spread between
  // the two limits. The middle floor must pass their pairs where the full
  // floor of a shut gate hid them.
  task automatic test_mid_floor();
    live.fp_factor = 8'h40;
    live.fp_window = 7'd64;
    time_case_file("mid floor", DEEP_TOL, AHEAD);
    live.fp_factor = 8'h60;
    live.fp_window = 7'd32;
    $display("mid floor: %0d frames under the middle floor, %0d of them on the first path",
             mid_frames, mid_first);
    check_eq("mid floor frames under the middle floor, at least half", mid_frames >= 24, 1);
    check_eq("mid floor frames on the first path", mid_first, mid_frames);
  endtask

  // Gate and floors at their limits, on bins without noise. The spread is
  // driven directly, at the largest value of each compare that keeps it
  // false and the next. A small pair at bin 200 passes only an open gate,
  // and the pair at bin 220 lies at or one over the pair threshold of the
  // floor that the model gives. spread^2 meets GATE_LOW * pairs exactly at 4,
  // 16, 36 and 64 pairs and GATE_K * pairs at 14 and 56. At 18 and 42 the
  // next square lies within pairs of GATE_K * pairs, and at 18 and 62 within
  // pairs of GATE_LOW * pairs, so a limit one too high is caught. 63 pairs,
  // which no estimate gives, is taken because 127^2 = GATE_LOW * 63 + 1.
  task automatic test_gate();
    int     pair_list   [13] = '{2, 4, 8, 14, 16, 18, 30, 36, 42, 56, 62, 63, 64};
    longint spread_list [$];
    int     floor_seen  [3] = '{0, 0, 0};
    live.fp_window = 7'd64;
    foreach (pair_list[index]) begin
      int     pairs;
      longint low_root;
      longint gate_root;
      pairs     = pair_list[index];
      low_root  = 0;
      gate_root = 0;
      while ((low_root + 1) * (low_root + 1) <= GATE_LOW * pairs) low_root++;
      while ((gate_root + 1) * (gate_root + 1) <= GATE_K * pairs) gate_root++;
      spread_list = '{0, low_root, low_root + 1, gate_root, gate_root + 1, 1023, 1024,
                      64'd1 << 24};
      foreach (spread_list[which]) begin
        for (int over = 0; over < 2; over++) begin
          frame_t f;
          longint thr;
          int     want_bin;
          real    found;
          string  name;
          thr = floor_of(spread_list[which], pairs);
          for (int b = 0; b < 1024; b++) mags[b] = 0;
          mags[200] = 100 * pairs;
          mags[201] = 100 * pairs;
          mags[220] = thr + (thr >> 3);
          mags[221] = thr + (thr >> 3) + over;
          mags[255] = 20000 * pairs;
          mags[256] = 40000 * pairs;
          mags[257] = 20000 * pairs;
          want_bin    = (thr == 0) ? 200 : (over ? 220 : 256);
          case_spread = spread_list[which];
          f.anchor    = 64'd17179860000;
          f.pairs     = pairs;
          f.step_acc  = 0;
          f.step_sum  = 0;
          f.drift     = 0;
          f.ant_delay = 0;
          f.sfd_idx   = f.anchor + 2048 * 70 + 1026;
          drive(f, 256, 1'b0, 1'b0, 1'b0);
          found = 256.0 - real'(got.fp_offset) / 64.0;
          name  = $sformatf("gate pairs %0d spread %0d pair %0d", pairs, spread_list[which],
                            mags[220] + mags[221]);
          $display("%s: floor %0d per pair, want bin %0d, found %0.2f", name, thr / pairs,
                   want_bin, found);
          check_eq({name, " invalid"}, got.invalid, 0);
          check_near({name, " bin"}, found, real'(want_bin), 1.0);
          floor_seen[(thr == 0) ? 0 : ((thr == FLOOR_MID * pairs) ? 1 : 2)]++;
        end
      end
    end
    case_spread    = -1;
    live.fp_window = 7'd32;
    check_eq("gate cases with the gate open", floor_seen[0] > 0, 1);
    check_eq("gate cases under the middle floor", floor_seen[1] > 0, 1);
    check_eq("gate cases under the full floor", floor_seen[2] > 0, 1);
  endtask

  // ===========================================================================
  // Survey of the first-path rule
  // ===========================================================================
  // Complex Gaussian bin noise, which the fixed-magnitude noise above leaves
  // out. Only the bins up to 400 are formed: the noise floor reads bins 0 to
  // 127 and the paths lie near bin 256.
  function automatic real gauss();
    real u1, u2;
    u1 = real'($urandom_range(1, 1000000)) / 1000001.0;
    u2 = real'($urandom_range(0, 1000000)) / 1000001.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(2.0 * PI * u2);
  endfunction

  task automatic make_bins_gauss(input path_t paths[$], input real sigma);
    for (int b = 0; b < 1024; b++) begin
      mags[b] = 0;
      if (b >= 400) continue;
      bin_re[b] = sigma * gauss();
      bin_im[b] = sigma * gauss();
      foreach (paths[p]) begin
        real h;
        if (b < paths[p].tau - 6.0 || b > paths[p].tau + 6.0) continue;
        h = pulse(b - paths[p].tau);
        bin_re[b] += paths[p].amp * h * $cos(paths[p].phase);
        bin_im[b] += paths[p].amp * h * $sin(paths[p].phase);
      end
      mags[b] = longint'($sqrt(bin_re[b] * bin_re[b] + bin_im[b] * bin_im[b]));
    end
  endtask

  // Frames of one profile at one bin SNR (path amplitude over the complex
  // noise RMS, for the whole received power) with the register defaults.
  // Counts frames timed on the first path, on a later path, ahead of the
  // first path and without a first path.
  task automatic survey(input string profile, input int frames, input real snr);
    int on_first, late, early, invalid;
    real sigma;
    sigma    = 2000.0;
    on_first = 0;
    late     = 0;
    early    = 0;
    invalid  = 0;
    for (int frame = 0; frame < frames; frame++) begin
      path_t  paths    [$];
      frame_t f;
      int     peak_bin;
      real    tau;
      real    found;
      tau = 256.0 + real'($urandom_range(999)) / 1000.0;
      if (profile == "multipath") begin
        paths.push_back('{tau: tau, amp: snr * sigma * $sqrt(2.0) * 0.5 / $sqrt(1.25),
                        phase: 2.0 * PI * real'($urandom_range(999)) / 1000.0});
        paths.push_back('{tau: tau + 9.984, amp: snr * sigma * $sqrt(2.0) / $sqrt(1.25),
                        phase: 2.0 * PI * real'($urandom_range(999)) / 1000.0});
      end else begin
        paths.push_back('{tau: tau, amp: snr * sigma * $sqrt(2.0),
                        phase: 2.0 * PI * real'($urandom_range(999)) / 1000.0});
      end
      make_bins_gauss(paths, sigma);
      peak_bin    = find_peak();
      f.anchor    = 64'd17179860000;
      f.pairs     = 8;
      f.step_acc  = 0;
    f.step_sum  = 0;
      f.drift     = 0;
      f.ant_delay = 0;
      f.sfd_idx   = f.anchor + 2048 * 30 + 1026;
      drive(f, peak_bin, 1'b0, 1'b0, 1'b0);
      if (got.invalid) begin
        invalid++;
        continue;
      end
      found = real'(peak_bin) - real'(got.fp_offset) / 64.0;
      if (found > tau + 3.0) late++;
      else if (found < tau - 2.0) early++;
      else on_first++;
    end
    $display(
        "survey %s snr %0.1f factor %0.4f window %0d: %0d frames, %0d on the first path, %0d late, %0d early, %0d invalid",
        profile, snr, real'(live.fp_factor) / 16.0, live.fp_window, frames, on_first, late, early,
        invalid);
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================
  initial begin
    string test;
    int    seed;
    if (!$value$plusargs("test=%s", test)) test = "single";
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    cfg            = '0;
    live           = '0;
    rx_cmd         = '0;
    tl             = '0;
    est            = '0;
    win            = '0;
    live.fp_factor = 8'h60;
    live.fp_window = 7'd32;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (5) @(negedge clk);

    case (test)
      "single":     test_single();
      "multipath":  test_multipath();
      "floor":      test_floor();
      "retune":     test_retune();
      "split":      test_split();
      "invalid":    test_invalid();
      "formula":    test_formula();
      "quantized":  test_quantized();
      "weak_first": test_weak_first();
      "deep_first": test_deep_first();
      "gate":       test_gate();
      "mid_floor":  test_mid_floor();
      "low_level":  time_case_file_reset("low level", LOW_TOL);
      "survey": begin
        int frames;
        int snr_tenths;
        int factor;
        if (!$value$plusargs("frames=%d", frames)) frames = 500;
        if (!$value$plusargs("snr_tenths=%d", snr_tenths)) snr_tenths = 190;
        if (!$value$plusargs("factor=%d", factor)) factor = 64;
        live.fp_factor = 8'(factor);
        live.fp_window = 7'd64;
        watchdog       = WATCHDOG + 2 * SURVEY_CLOCKS * longint'(frames);
        survey("multipath", frames, real'(snr_tenths) / 10.0);
        survey("single", frames, real'(snr_tenths) / 10.0);
      end
      default:      fail({"unknown test ", test});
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
    wait (cycle > watchdog);
    $error("watchdog: %0d cycles", watchdog);
    $display("TEST FAILED");
    $finish;
  end

endmodule
