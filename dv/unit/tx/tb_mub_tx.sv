// =============================================================================
// tb_mub_tx.sv : unit testbench of the transmit path
// =============================================================================

module tb_mub_tx;
  import mub_pkg::*;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================
  localparam int CLK_HALF = 2;
  localparam int PKT_LIMIT = 1516;
  localparam int FIFO_BYTES = 2048;

  logic                                clk = 1'b0;
  logic                                rst_n = 1'b0;
  mub_cfg_s                            cfg;
  mub_sts_key_s                        sts = '0;
  mub_tx_cmd_s                         cmd;
  mub_tx_stat_s                        stat;
  logic                                tvalid;
  logic                                tready;
  logic         [     31:0]            tdata;
  logic         [      3:0]            tkeep;
  logic                                tlast;
  logic         [LANES-1:0]            dac_valid;
  logic         [LANES-1:0][DAC_W-1:0] dac_re;
  logic         [LANES-1:0][DAC_W-1:0] dac_im;

  always #(CLK_HALF) clk = ~clk;

  mub_tx u_dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_cfg      (cfg),
      .i_sts      (sts),
      .i_cmd      (cmd),
      .o_stat     (stat),
      .i_tx_tvalid(tvalid),
      .o_tx_tready(tready),
      .i_tx_tdata (tdata),
      .i_tx_tkeep (tkeep),
      .i_tx_tlast (tlast),
      .o_dac_valid(dac_valid),
      .o_dac_re   (dac_re),
      .o_dac_im   (dac_im)
  );

  // ===========================================================================
  // Checking and watchdog
  // ===========================================================================
  int unsigned errors = 0;
  longint      cyc = 0;
  longint      max_cycles = 3_000_000;

  always @(posedge clk) cyc <= cyc + 1;

  task automatic check(input bit ok, input string msg);
    if (!ok) begin
      errors++;
      $display("ERROR at cycle %0d: %s", cyc, msg);
      if (errors > 20) finish_test();
    end
  endtask

  task automatic finish_test();
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED (%0d errors)", errors);
      $fatal(1, "tb_mub_tx failed");
    end
  endtask

  // ===========================================================================
  // Reference preamble from the recursive construction
  // ===========================================================================
  localparam int GOLAY_N = 512;
  int golay_a [  GOLAY_N];
  int golay_b [  GOLAY_N];
  int sfd_sign[SFD_PAIRS] = '{-1, 1, -1, 1, 1, -1, -1, -1};

  function automatic void build_golay();
    int a[GOLAY_N];
    int b[GOLAY_N];
    int na[GOLAY_N];
    int nb[GOLAY_N];
    int delay[9] = '{1, 8, 2, 32, 4, 64, 16, 128, 256};
    int weight[9] = '{1, 1, -1, 1, -1, 1, 1, -1, 1};
    foreach (a[n]) begin
      a[n] = (n == 0);
      b[n] = (n == 0);
    end
    for (int t = 0; t < 9; t++) begin
      for (int n = 0; n < GOLAY_N; n++) begin
        int shifted;
        shifted = (n >= delay[t]) ? b[n-delay[t]] : 0;
        na[n]   = a[n] + weight[t] * shifted;
        nb[n]   = a[n] - weight[t] * shifted;
      end
      a = na;
      b = nb;
    end
    golay_a = a;
    golay_b = b;
  endfunction

  function automatic int preamble_chip(input int chip, input int nrep);
    int k;
    int pos;
    int value;
    k   = chip / 1024;
    pos = chip % 1024;
    if (pos < GOLAY_N) value = golay_a[pos];
    else value = golay_b[pos-GOLAY_N] * ((k % 2) ? -1 : 1);
    if (k >= nrep) value = value * sfd_sign[k-nrep];
    return value;
  endfunction

  // ===========================================================================
  // Frame geometry
  // ===========================================================================
  function automatic int ceil_div(input int a, input int b);
    return (a + b - 1) / b;
  endfunction

  function automatic int header_blocks(input int mhr);
    return 1 + ceil_div(8 * mhr + 16, 24);
  endfunction

  function automatic int payload_blocks(input int rate, input int len);
    int bits[6] = '{24, 48, 96, 192, 384, 576};
    return ceil_div(8 * len + 32, bits[rate]);
  endfunction

  function automatic int frame_samples(input int rate, input int mhr, input int len,
                                       input int nrep);
    return PAIR_SAMPLES * (nrep + SFD_PAIRS) +
        CCDM_SAMPLES * (header_blocks(mhr) + payload_blocks(rate, len));
  endfunction

  function automatic int sts_segments(input int code);
    return (code == 0) ? 1 : (code == 1) ? 2 : STS_SEG_MAX;
  endfunction

  function automatic int sts_frame_samples(input int nrep, input int code);
    return PAIR_SAMPLES * (nrep + SFD_PAIRS) + STS_SEG_SAMPLES * sts_segments(code);
  endfunction

  // ===========================================================================
  // Stream driver
  // ===========================================================================
  typedef struct {
    logic [31:0] data;
    logic [3:0]  keep;
    logic        last;
  } beat_t;

  beat_t beat_q[$];
  int    gap_pct = 0;
  bit    ready_seen = 1'b0;
  int    beats_taken = 0;
  bit    driver_on = 1'b1;

  initial begin
    tvalid = 1'b0;
    tdata  = '0;
    tkeep  = '0;
    tlast  = 1'b0;
    forever begin
      @(negedge clk);
      if (!driver_on) begin
        tvalid = 1'b0;
      end else if (tvalid && ready_seen) begin
        void'(beat_q.pop_front());
        beats_taken++;
      end
      if (!(tvalid && !ready_seen)) begin
        if (driver_on && beat_q.size() > 0 && $urandom_range(99) >= gap_pct) begin
          tvalid = 1'b1;
          tdata  = beat_q[0].data;
          tkeep  = beat_q[0].keep;
          tlast  = beat_q[0].last;
        end else begin
          tvalid = 1'b0;
          tdata  = '0;
          tkeep  = '0;
          tlast  = 1'b0;
        end
      end
      #1 ready_seen = tready && rst_n;
    end
  end

  task automatic queue_packet(input byte unsigned octets[$]);
    int n;
    n = octets.size();
    if (n == 0) begin
      beat_q.push_back('{data: '0, keep: 4'b0000, last: 1'b1});
      return;
    end
    for (int i = 0; i < n; i += 4) begin
      beat_t b;
      b.data = '0;
      b.keep = '0;
      for (int k = 0; k < 4 && i + k < n; k++) begin
        b.data[8*k+:8] = octets[i+k];
        b.keep[k]      = 1'b1;
      end
      b.last = (i + 4 >= n);
      beat_q.push_back(b);
    end
  endtask

  function automatic void random_octets(output byte unsigned octets[$], input int n);
    octets = {};
    for (int i = 0; i < n; i++) octets.push_back(8'($urandom));
  endfunction

  task automatic wait_stream_idle();
    while (beat_q.size() > 0 || tvalid) @(negedge clk);
  endtask

  // ===========================================================================
  // Monitor
  // ===========================================================================
  typedef struct {
    int re;
    int im;
  } sample_t;

  sample_t smp_q              [$];
  bit      in_frame = 1'b0;
  longint  first_cyc = -1;
  int      first_lane = -1;
  longint  done_cyc = -1;
  longint  aborted_cyc = -1;
  int      done_count = 0;
  int      aborted_count = 0;
  int      samples_seen = 0;
  int      prev_last_lane = 2;

  typedef struct {
    longint         cyc;
    mub_tx_result_e result;
    int             octets;
  } result_t;

  result_t result_q[$];

  function automatic int s6(input logic [5:0] x);
    return int'($signed(x));
  endfunction

  always @(negedge clk) begin
    if (rst_n) begin
      check(!$isunknown({dac_valid, dac_re, dac_im, tready, stat}), "unknown value on an output");
      if (stat.result_valid) begin
        result_q.push_back('{cyc: cyc, result: stat.result, octets: int'(stat.octets)});
      end
      if (dac_valid != '0) begin
        int lo;
        int hi;
        lo = -1;
        hi = -1;
        for (int k = 0; k < LANES; k++) begin
          if (dac_valid[k]) begin
            if (lo < 0) lo = k;
            hi = k;
          end
        end
        for (int k = lo; k <= hi; k++) begin
          check(dac_valid[k], $sformatf("lane gap in valid mask %b", dac_valid));
        end
        if (!in_frame) begin
          in_frame   = 1'b1;
          first_cyc  = cyc;
          first_lane = lo;
          smp_q      = {};
        end else begin
          check(lo == 0 && prev_last_lane == LANES - 1, $sformatf(
                "samples not continuous: previous end lane %0d, first lane %0d", prev_last_lane, lo
                ));
        end
        check(stat.busy, "sample while not busy");
        prev_last_lane = hi;
        samples_seen += hi - lo + 1;
        for (int k = lo; k <= hi; k++) begin
          sample_t s;
          s.re = s6(dac_re[k]);
          s.im = s6(dac_im[k]);
          check(s.re >= -DAC_LIMIT && s.re <= DAC_LIMIT && s.im >= -DAC_LIMIT && s.im <= DAC_LIMIT,
                "DAC value out of range");
          smp_q.push_back(s);
        end
      end else begin
        check(dac_re == '0 && dac_im == '0, "idle lanes not zero");
        if (in_frame && !stat.aborted) begin
          check(1'b0, "frame interrupted without done or abort");
          in_frame = 1'b0;
        end
      end
      for (int k = 0; k < LANES; k++) begin
        if (!dac_valid[k]) check(dac_re[k] == '0 && dac_im[k] == '0, "idle lane not zero");
      end
      if (stat.done) begin
        done_cyc = cyc;
        done_count++;
        check(in_frame, "done outside a frame");
        check(stat.busy, "done without busy");
        check(!stat.aborted, "done and aborted together");
        in_frame       = 1'b0;
        prev_last_lane = LANES - 1;
      end
      if (stat.aborted) begin
        aborted_cyc = cyc;
        aborted_count++;
        check(dac_valid == '0, "DAC active in the clock of the aborted pulse");
        in_frame       = 1'b0;
        prev_last_lane = LANES - 1;
      end
    end else begin
      check(!tready, "TREADY high in reset");
      check(dac_valid == '0 && dac_re == '0 && dac_im == '0, "DAC active in reset");
      in_frame       = 1'b0;
      prev_last_lane = LANES - 1;
    end
  end

  always @(negedge clk) begin
    if (cyc > max_cycles) begin
      errors++;
      $display("ERROR: cycle watchdog expired at %0d (%0d samples of the frame so far)", cyc,
               smp_q.size());
      finish_test();
    end
  end

  // ===========================================================================
  // Commands
  // ===========================================================================
  task automatic do_reset(input int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    cmd   = '0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic pulse_cmd(input bit start, input bit drop, input bit abort, input int lane,
                           output longint at);
    @(negedge clk);
    cmd       = '0;
    cmd.start = start;
    cmd.drop  = drop;
    cmd.abort = abort;
    cmd.lane  = 2'(lane);
    at        = cyc;
    @(negedge clk);
    cmd = '0;
  endtask

  // Result of a command issued in clock at, reported in clock at + 1
  task automatic expect_result(input longint at, input mub_tx_result_e result, input int octets,
                               input string what);
    result_t r;
    bit      found;
    found = 1'b0;
    while (cyc <= at + 1) @(negedge clk);
    foreach (result_q[i]) begin
      if (result_q[i].cyc == at + 1) begin
        r     = result_q[i];
        found = 1'b1;
      end
    end
    check(found, $sformatf("%s: no result in the clock after the command", what));
    if (found) begin
      check(r.result == result, $sformatf(
            "%s: result %s, expected %s", what, r.result.name(), result.name()));
      check(r.octets == octets, $sformatf("%s: octets %0d, expected %0d", what, r.octets, octets));
    end
    result_q = {};
  endtask

  task automatic set_cfg(input int rate, input int mhr, input int nrep);
    cfg         = '0;
    cfg.rate    = 3'(rate);
    cfg.mhr_len = 5'(mhr);
    cfg.n_rep   = 8'(nrep);
  endtask

  task automatic wait_pkt_ready();
    while (!stat.pkt_ready) @(negedge clk);
  endtask

  task automatic wait_frame_end();
    longint start_done;
    longint start_abort;
    start_done  = done_count;
    start_abort = aborted_count;
    while (done_count == start_done && aborted_count == start_abort) @(negedge clk);
  endtask

  // ===========================================================================
  // Frame checks
  // ===========================================================================
  int vec_re[$];
  int vec_im[$];

  task automatic check_preamble(input int nrep, input string what);
    int pre_samples;
    int mismatches;
    pre_samples = PAIR_SAMPLES * (nrep + SFD_PAIRS);
    mismatches  = 0;
    for (int n = 0; n < pre_samples && n < smp_q.size(); n++) begin
      int chip;
      chip = preamble_chip(n / 2, nrep);
      if (smp_q[n].re != PREAMBLE_AMP * chip || smp_q[n].im != 0) begin
        if (mismatches < 5) begin
          $display("  preamble sample %0d: (%0d, %0d), expected (%0d, 0)", n, smp_q[n].re,
                   smp_q[n].im, PREAMBLE_AMP * chip);
        end
        mismatches++;
      end
    end
    check(mismatches == 0, $sformatf("%s: %0d preamble samples differ", what, mismatches));
  endtask

  task automatic check_frame(input longint start_at, input int lane, input int rate, input int mhr,
                             input int len, input int nrep, input bit use_vec, input string what);
    int expected_s;
    int pre_samples;
    int mismatches;
    expected_s  = frame_samples(rate, mhr, len, nrep);
    pre_samples = PAIR_SAMPLES * (nrep + SFD_PAIRS);
    mismatches  = 0;

    check(first_cyc == start_at + TX_LATENCY, $sformatf(
          "%s: first sample in clock %0d, expected %0d", what, first_cyc - start_at, TX_LATENCY));
    check(first_lane == lane, $sformatf("%s: first lane %0d, expected %0d", what, first_lane, lane
          ));
    check(smp_q.size() == expected_s, $sformatf(
          "%s: %0d samples, expected %0d", what, smp_q.size(), expected_s));
    check(done_cyc == first_cyc + (lane + expected_s - 1) / LANES, $sformatf(
          "%s: done in clock %0d of the frame", what, done_cyc - first_cyc));

    check_preamble(nrep, what);

    // Pilot chips of every MCIDS block
    mismatches = 0;
    for (int n = pre_samples; n < smp_q.size(); n++) begin
      int d;
      int j;
      int m;
      int value;
      d = (n - pre_samples) / 2;
      j = (d / 16) % 16;
      m = d % 16;
      if (m % 4 == 0) begin
        value = ((m == 0 || m == 8) ? PILOT_AMP : -PILOT_AMP) * (($countones(j & m) % 2) ? -1 : 1);
        if (smp_q[n].re != value || smp_q[n].im != 0) mismatches++;
      end
      if (n % 2 == 1) begin
        if (smp_q[n].re != smp_q[n-1].re || smp_q[n].im != smp_q[n-1].im) mismatches++;
      end
    end
    check(mismatches == 0, $sformatf("%s: %0d pilot or chip-hold samples differ", what, mismatches
          ));

    // Model vectors
    if (use_vec) begin
      mismatches = 0;
      check(vec_re.size() == smp_q.size(), $sformatf(
            "%s: model has %0d samples, DUT %0d", what, vec_re.size(), smp_q.size()));
      for (int n = 0; n < smp_q.size() && n < vec_re.size(); n++) begin
        if (smp_q[n].re != vec_re[n] || smp_q[n].im != vec_im[n]) begin
          if (mismatches < 8) begin
            $display("  sample %0d: DUT (%0d, %0d), model (%0d, %0d)", n, smp_q[n].re, smp_q[n].im,
                     vec_re[n], vec_im[n]);
          end
          mismatches++;
        end
      end
      check(mismatches == 0, $sformatf("%s: %0d samples differ from the model", what, mismatches));
    end
  endtask

  // Send one frame whose packet is already queued
  task automatic run_frame(input int lane, input int rate, input int mhr, input int len,
                           input int nrep, input bit use_vec, input string what);
    longint at;
    wait_pkt_ready();
    set_cfg(rate, mhr, nrep);
    pulse_cmd(1'b1, 1'b0, 1'b0, lane, at);
    $display("%s: started in clock %0d", what, at);
    expect_result(at, TXR_OK, mhr + len, what);
    wait_frame_end();
    $display("%s: %0d samples from clock %0d, done in clock %0d", what, smp_q.size(), first_cyc,
             done_cyc);
    check(aborted_count == 0 || aborted_cyc < at, $sformatf("%s: aborted", what));
    repeat (2) @(negedge clk);
    check(!stat.busy, $sformatf("%s: busy after done", what));
    check_frame(at, lane, rate, mhr, len, nrep, use_vec, what);
  endtask

  // ===========================================================================
  // Vector files
  // ===========================================================================
  int vec_rate;
  int vec_mhr;
  int vec_len;
  int vec_nrep;
  int vec_samples;

  task automatic load_vectors(input string dir, output byte unsigned octets[$]);
    int           fd;
    int           code;
    string        line;
    logic  [31:0] data;
    logic  [ 3:0] keep;
    int           last;
    int           re;
    int           im;
    int           value;

    octets = {};
    fd = $fopen({dir, "/frame.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/frame.txt", dir);
    vec_samples = -1;
    while ($fgets(
        line, fd
    ) > 0) begin
      if ($sscanf(line, "rate=%d", value) == 1) vec_rate = value;
      else if ($sscanf(line, "mhr_len=%d", value) == 1) vec_mhr = value;
      else if ($sscanf(line, "payload_len=%d", value) == 1) vec_len = value;
      else if ($sscanf(line, "n_rep=%d", value) == 1) vec_nrep = value;
      else if ($sscanf(line, "samples=%d", value) == 1) vec_samples = value;
    end
    $fclose(fd);
    if (vec_samples < 0) $fatal(1, "frame.txt has no samples line");
    if (vec_samples == 0) vec_len = -1;

    fd = $fopen({dir, "/packet.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/packet.txt", dir);
    while (1) begin
      code = $fscanf(fd, "%h %h %d\n", data, keep, last);
      if (code != 3) break;
      for (int k = 0; k < 4; k++) begin
        if (keep[k]) octets.push_back(data[8*k+:8]);
      end
    end
    $fclose(fd);

    vec_re = {};
    vec_im = {};
    fd = $fopen({dir, "/dac.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/dac.txt", dir);
    while (1) begin
      code = $fscanf(fd, "%d %d\n", re, im);
      if (code != 2) break;
      vec_re.push_back(re);
      vec_im.push_back(im);
    end
    $fclose(fd);
    if (vec_re.size() != vec_samples) begin
      $fatal(1, "dac.txt has %0d samples, frame.txt says %0d", vec_re.size(), vec_samples);
    end
    if (vec_len >= 0 && octets.size() != vec_mhr + vec_len) begin
      $fatal(1, "packet.txt has %0d octets, frame.txt says %0d", octets.size(), vec_mhr + vec_len);
    end
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================
  int    arg_rate = 0;
  int    arg_mhr = 0;
  int    arg_len = 0;
  int    arg_nrep = 16;
  int    arg_lane = 0;
  string arg_vec = "";
  string arg_vec2 = "";
  string arg_before = "";
  string test_name = "frame";

  // ===========================================================================
  // STS frames
  // ===========================================================================
  typedef struct {
    int           nrep;
    int           seg;
    int           lane;
    logic [127:0] key;
    logic [127:0] v;
    logic [127:0] next_v;
    int           re[$];
    int           im[$];
  } sts_vec_t;

  sts_vec_t sts_vecs[$];

  // Register words in frame.txt, word 0 in bits 127:96
  task automatic load_sts_vectors(input string dir);
    sts_vec_t     vec;
    int           fd;
    int           code;
    string        line;
    int           value;
    int           re;
    int           im;
    int           samples;
    int           words;
    int           eq;
    string        name;
    logic  [31:0] word;

    fd = $fopen({dir, "/frame.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/frame.txt", dir);
    samples = -1;
    vec.seg = -1;
    words   = 0;
    while ($fgets(
        line, fd
    ) > 0) begin
      if ($sscanf(line, "n_rep=%d", value) == 1) vec.nrep = value;
      else if ($sscanf(line, "lane=%d", value) == 1) vec.lane = value;
      else if ($sscanf(line, "samples=%d", value) == 1) samples = value;
      else if ($sscanf(line, "sts_seg=%d", value) == 1) vec.seg = value;
      eq = -1;
      for (int i = line.len() - 1; i >= 0; i--) begin
        if (line[i] == "=") eq = i;
      end
      if (eq > 0 && $sscanf(line.substr(eq + 1, line.len() - 1), "0x%h", word) == 1) begin
        name = line.substr(0, eq - 1);
        for (int i = 0; i < 4; i++) begin
          if (name == $sformatf("key%0d", i)) begin
            vec.key[127-32*i-:32] = word;
            words++;
          end
          if (name == $sformatf("v%0d", i)) begin
            vec.v[127-32*i-:32] = word;
            words++;
          end
          if (name == $sformatf("next_v%0d", i)) begin
            vec.next_v[127-32*i-:32] = word;
            words++;
          end
        end
      end
    end
    $fclose(fd);
    if (vec.seg < 0 || words != 12) $fatal(1, "%s/frame.txt is not an STS frame", dir);

    vec.re = {};
    vec.im = {};
    fd = $fopen({dir, "/dac.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/dac.txt", dir);
    while (1) begin
      code = $fscanf(fd, "%d %d\n", re, im);
      if (code != 2) break;
      vec.re.push_back(re);
      vec.im.push_back(im);
    end
    $fclose(fd);
    if (vec.re.size() != samples || samples != sts_frame_samples(vec.nrep, vec.seg)) begin
      $fatal(1, "%s/dac.txt has %0d samples, frame.txt says %0d, the frame has %0d", dir,
             vec.re.size(), samples, sts_frame_samples(vec.nrep, vec.seg));
    end
    sts_vecs.push_back(vec);
  endtask

  task automatic set_sts_cfg(input int nrep, input int seg, input logic [127:0] key,
                             input logic [127:0] v, input bit ok);
    cfg          = '0;
    cfg.n_rep    = 8'(nrep);
    cfg.sts_mode = 1'b1;
    cfg.sts_seg  = 2'(seg);
    sts.ok       = ok;
    sts.key      = key;
    sts.v        = v;
  endtask

  // The host advances V in the clock after the start, and the bank may
  // change after that too, so every setting is replaced to show a late read
  task automatic disturb_settings();
    cfg         = {$urandom, $urandom, $urandom, $urandom};
    cfg.sts_seg = 2'($urandom_range(2));
    cfg.n_rep   = 8'($urandom_range(NREP_MIN, NREP_MAX));
    cfg.rate    = 3'($urandom_range(5));
    cfg.mhr_len = 5'($urandom_range(MHR_MAX));
    sts.key     = {4{$urandom}};
    sts.v       = {4{$urandom}};
  endtask

  // Gaps silent with valid high, chips of +-STS_AMP on the in-phase rail held
  // for two samples, and, given a vector, every sample as the model's
  task automatic check_sts_frame(input longint start_at, input int lane, input int nrep,
                                 input int seg, input int vec_idx, input string what);
    int expected_s;
    int pre_samples;
    int gap_errors;
    int chip_errors;
    int mismatches;
    expected_s  = sts_frame_samples(nrep, seg);
    pre_samples = PAIR_SAMPLES * (nrep + SFD_PAIRS);
    gap_errors  = 0;
    chip_errors = 0;
    $display("%s: %0d samples from clock %0d on lane %0d, done in clock %0d%s", what, smp_q.size(),
             first_cyc, first_lane, done_cyc, (vec_idx >= 0) ? ", against the model" : "");

    check(first_cyc == start_at + TX_LATENCY, $sformatf(
          "%s: first sample in clock %0d, expected %0d", what, first_cyc - start_at, TX_LATENCY));
    check(first_lane == lane, $sformatf("%s: first lane %0d, expected %0d", what, first_lane, lane
          ));
    check(smp_q.size() == expected_s, $sformatf(
          "%s: %0d samples, expected %0d", what, smp_q.size(), expected_s));
    check(done_cyc == first_cyc + (lane + expected_s - 1) / LANES, $sformatf(
          "%s: done in clock %0d of the frame", what, done_cyc - first_cyc));
    check_preamble(nrep, what);

    for (int n = pre_samples; n < smp_q.size(); n++) begin
      int offset;
      offset = (n - pre_samples) % STS_SEG_SAMPLES;
      if (offset < STS_GAP_SAMPLES) begin
        if (smp_q[n].re != 0 || smp_q[n].im != 0) gap_errors++;
      end else begin
        if ((smp_q[n].re != STS_AMP && smp_q[n].re != -STS_AMP) || smp_q[n].im != 0) begin
          chip_errors++;
        end
        if ((offset % 2 == 1) && (smp_q[n].re != smp_q[n-1].re)) chip_errors++;
      end
    end
    check(gap_errors == 0, $sformatf("%s: %0d gap samples not zero", what, gap_errors));
    check(chip_errors == 0, $sformatf("%s: %0d STS samples not a held chip of +-%0d", what,
                                      chip_errors, STS_AMP));

    if (vec_idx >= 0) begin
      mismatches = 0;
      check(sts_vecs[vec_idx].re.size() == smp_q.size(), $sformatf(
            "%s: model has %0d samples, DUT %0d", what, sts_vecs[vec_idx].re.size(), smp_q.size()
            ));
      for (int n = 0; n < smp_q.size() && n < sts_vecs[vec_idx].re.size(); n++) begin
        if (smp_q[n].re != sts_vecs[vec_idx].re[n] || smp_q[n].im != sts_vecs[vec_idx].im[n])
        begin
          if (mismatches < 8) begin
            $display("  sample %0d: DUT (%0d, %0d), model (%0d, %0d)", n, smp_q[n].re,
                     smp_q[n].im, sts_vecs[vec_idx].re[n], sts_vecs[vec_idx].im[n]);
          end
          mismatches++;
        end
      end
      check(mismatches == 0, $sformatf("%s: %0d samples differ from the model", what, mismatches
            ));
    end
  endtask

  // Start an STS frame: result in the next clock, settings disturbed after
  task automatic start_sts(input int lane, input int nrep, input int seg, input logic [127:0] key,
                           input logic [127:0] v, input bit ok, output longint at);
    set_sts_cfg(nrep, seg, key, v, ok);
    @(negedge clk);
    cmd       = '0;
    cmd.start = 1'b1;
    cmd.lane  = 2'(lane);
    at        = cyc;
    @(negedge clk);
    cmd = '0;
    disturb_settings();
  endtask

  task automatic run_sts_vec(input int vec_idx, input string what);
    longint at;
    start_sts(sts_vecs[vec_idx].lane, sts_vecs[vec_idx].nrep, sts_vecs[vec_idx].seg,
              sts_vecs[vec_idx].key, sts_vecs[vec_idx].v, 1'b1, at);
    expect_result(at, TXR_OK, 0, what);
    wait_frame_end();
    check(aborted_count == 0 || aborted_cyc < at, $sformatf("%s: aborted", what));
    check_sts_frame(at, sts_vecs[vec_idx].lane, sts_vecs[vec_idx].nrep, sts_vecs[vec_idx].seg,
                    vec_idx, what);
  endtask

  // Clock in which sample n of a frame started in clock at is on the DAC port
  function automatic longint sample_clock(input longint at, input int lane, input int n);
    return at + TX_LATENCY + (lane + n) / LANES;
  endfunction

  // Model STS frame, with activity ahead of it given by +before: an STS frame
  // aborted or reset inside its chips, a data or STS frame whose done clock
  // carries the start, or nothing. A data packet waits in the queue throughout
  // and is sent whole afterwards, started in the clock of the STS frame's done.
  task automatic test_sts();
    byte unsigned waiting  [$];
    byte unsigned other    [$];
    longint       at;
    longint       at2;
    int           last;
    int           cut;
    int           waiting_len;
    int           ahead_len;
    sts_vec_t     vec;
    max_cycles = 600_000;
    load_sts_vectors(arg_vec);
    if (arg_vec2 != "") load_sts_vectors(arg_vec2);
    last = sts_vecs.size() - 1;
    vec  = sts_vecs[last];

    waiting_len = $urandom_range(4, 60);
    ahead_len   = waiting_len;
    random_octets(waiting, waiting_len);
    queue_packet(waiting);
    wait_stream_idle();
    wait_pkt_ready();

    case (arg_before)
      "": ;
      "abort", "reset": begin
        // Cut anywhere from the first gap to the last chips
        start_sts(2, 16, 2, {4{$urandom}}, {4{$urandom}}, 1'b1, at);
        expect_result(at, TXR_OK, 0, "STS frame ahead of the checked one");
        cut = $urandom_range(PAIR_SAMPLES * (16 + SFD_PAIRS), sts_frame_samples(16, 2) - 4);
        $display("STS frame ahead cut at sample %0d", cut);
        while (cyc < sample_clock(at, 2, cut)) @(negedge clk);
        if (arg_before == "abort") begin
          pulse_cmd(1'b0, 1'b0, 1'b1, 0, at2);
          @(negedge clk);
          check(aborted_cyc == at2 + 1, "no aborted pulse for the STS frame ahead");
          check(stat.pkt_ready, "STS abort dropped the waiting packet");
        end else begin
          driver_on = 1'b0;
          do_reset(3);
          driver_on = 1'b1;
          queue_packet(waiting);
          wait_stream_idle();
          wait_pkt_ready();
        end
      end
      "frame": begin
        random_octets(other, 40);
        queue_packet(other);
        wait_stream_idle();
        // The older waiting packet goes in this frame, and the other one waits
        set_cfg(3, 4, 16);
        pulse_cmd(1'b1, 1'b0, 1'b0, 1, at);
        expect_result(at, TXR_OK, waiting_len, "data frame ahead of the STS frame");
        waiting     = other;
        waiting_len = 40;
        while (!stat.done) @(negedge clk);
      end
      "sts": begin
        if (last == 0) $fatal(1, "+before=sts needs +vec2 for the second frame");
        start_sts(sts_vecs[0].lane, sts_vecs[0].nrep, sts_vecs[0].seg, sts_vecs[0].key,
                  sts_vecs[0].v, 1'b1, at);
        expect_result(at, TXR_OK, 0, "first of two STS frames");
        while (!stat.done) @(negedge clk);
      end
      default: begin
        errors++;
        $display("ERROR: unknown +before=%s", arg_before);
      end
    endcase

    // The checked frame, started in the clock of done when a frame ran ahead
    set_sts_cfg(vec.nrep, vec.seg, vec.key, vec.v, 1'b1);
    cmd       = '0;
    cmd.start = 1'b1;
    cmd.lane  = 2'(vec.lane);
    at2       = cyc;
    @(negedge clk);
    cmd = '0;
    disturb_settings();
    if (arg_before == "frame") begin
      check_frame(at, 1, 3, 4, ahead_len - 4, 16, 1'b0, "data frame ahead");
    end else if (arg_before == "sts") begin
      check_sts_frame(at, sts_vecs[0].lane, sts_vecs[0].nrep, sts_vecs[0].seg, 0,
                      "first of two STS frames");
    end
    expect_result(at2, TXR_OK, 0, "checked STS frame");
    check(stat.pkt_ready, "STS start took the waiting packet");
    while (!stat.done) @(negedge clk);

    // The waiting packet goes out whole in the clock of done
    set_cfg(2, 0, 16);
    cmd       = '0;
    cmd.start = 1'b1;
    cmd.lane  = 2'd0;
    at        = cyc;
    @(negedge clk);
    cmd = '0;
    check_sts_frame(at2, vec.lane, vec.nrep, vec.seg, last, "checked STS frame");
    expect_result(at, TXR_OK, waiting_len, "waiting packet after the STS frame");
    wait_frame_end();
    check_frame(at, 0, 2, 0, waiting_len, 16, 1'b0, "waiting packet after the STS frame");
  endtask

  // Refused STS starts, STS starts with and without a buffered packet, drops
  // and writes during an STS frame
  task automatic test_sts_queue();
    byte unsigned first  [$];
    byte unsigned second [$];
    longint       at;
    longint       drop_at;
    int           seen;
    max_cycles = 400_000;
    gap_pct    = 20;

    // Refused with no packet and with a packet buffered: nothing sent or taken
    seen = samples_seen;
    start_sts(0, 16, 0, {4{$urandom}}, {4{$urandom}}, 1'b0, at);
    expect_result(at, TXR_BAD_LEN, 0, "refused STS start, empty queue");
    random_octets(first, 25);
    queue_packet(first);
    wait_stream_idle();
    wait_pkt_ready();
    start_sts(1, 16, 1, {4{$urandom}}, {4{$urandom}}, 1'b0, at);
    expect_result(at, TXR_BAD_LEN, 0, "refused STS start, packet buffered");
    repeat (TX_LATENCY + 10) @(negedge clk);
    check(samples_seen == seen, "samples sent for a refused STS start");
    check(!stat.busy, "busy after a refused STS start");
    check(stat.pkt_ready, "refused STS start took the buffered packet");

    // Accepted with a packet buffered, then a second packet written and the
    // first dropped during the frame, which frees its words at once
    start_sts(2, 17, 1, {4{$urandom}}, {4{$urandom}}, 1'b1, at);
    expect_result(at, TXR_OK, 0, "STS start, packet buffered");
    check(stat.busy, "no frame after an accepted STS start");
    random_octets(second, 16 + 1200);
    queue_packet(second);
    repeat (2000) @(negedge clk);
    pulse_cmd(1'b0, 1'b1, 1'b0, 0, drop_at);
    expect_result(drop_at, TXR_DROPPED, 25, "drop during an STS frame");
    wait_stream_idle();
    wait_pkt_ready();
    wait_frame_end();
    check(done_cyc > drop_at, "STS frame ended before the drop");
    check_sts_frame(at, 2, 17, 1, -1, "STS frame with a drop inside");

    // Accepted with nothing buffered: sent, never TXR_NO_PACKET
    pulse_cmd(1'b0, 1'b1, 1'b0, 0, drop_at);
    expect_result(drop_at, TXR_DROPPED, 16 + 1200, "drop of the packet written during STS");
    check(!stat.pkt_ready, "packets left after the drops");
    start_sts(0, 16, 0, {4{$urandom}}, {4{$urandom}}, 1'b1, at);
    expect_result(at, TXR_OK, 0, "STS start, empty queue");
    wait_frame_end();
    check_sts_frame(at, 0, 16, 0, -1, "STS frame from an empty queue");

    // The queue still serves a data frame
    random_octets(first, 9);
    queue_packet(first);
    run_frame(1, 4, 3, 6, 16, 1'b0, "data frame after STS frames");
  endtask

  // Aborts of STS frames in every part, then a model frame that must come out
  // exactly, so the generator holds nothing from the aborted frames
  task automatic test_sts_abort();
    byte unsigned waiting  [$];
    longint       at;
    longint       abort_at;
    int           seen;
    int           aborts;
    int           pre;
    int           points   [$];
    string        names    [$];
    max_cycles = 1_500_000;
    gap_pct    = 0;
    load_sts_vectors(arg_vec);

    random_octets(waiting, 33);
    queue_packet(waiting);
    wait_stream_idle();
    wait_pkt_ready();

    // Sample positions in a frame of N_rep 16 and four segments
    pre = PAIR_SAMPLES * (16 + SFD_PAIRS);
    points = '{-30, 5000, pre + 100, pre + STS_GAP_SAMPLES + 7, pre + STS_SEG_SAMPLES + 500,
               pre + 3 * STS_SEG_SAMPLES + 4000, sts_frame_samples(16, 2) - 6};
    names = '{"latency", "preamble", "first gap", "first chips", "second gap",
              "last segment", "last clocks"};
    aborts = 0;
    foreach (points[i]) begin
      int lane;
      lane = $urandom_range(2);
      seen = samples_seen;
      start_sts(lane, 16, 2, {4{$urandom}}, {4{$urandom}}, 1'b1, at);
      expect_result(at, TXR_OK, 0, {"STS frame aborted in the ", names[i]});
      if (points[i] < 0) begin
        while (cyc < at + 4) @(negedge clk);
      end else begin
        while (cyc < sample_clock(at, lane, points[i]) - 1) @(negedge clk);
      end
      pulse_cmd(1'b0, 1'b0, 1'b1, 0, abort_at);
      aborts++;
      @(negedge clk);
      check(aborted_cyc == abort_at + 1, {"no aborted pulse in the ", names[i]});
      check(aborted_count == aborts, {"aborted pulses miscounted in the ", names[i]});
      check(done_count == 0, {"done for a frame aborted in the ", names[i]});
      check(!stat.busy, {"busy after an abort in the ", names[i]});
      check(stat.pkt_ready, {"STS abort dropped the waiting packet in the ", names[i]});
      if (points[i] < 0) check(samples_seen == seen, "samples sent after an abort in the latency");
      repeat ($urandom_range(0, 40)) @(negedge clk);
    end

    // Abort in the clock of done: no effect
    start_sts(1, 16, 0, {4{$urandom}}, {4{$urandom}}, 1'b1, at);
    expect_result(at, TXR_OK, 0, "STS frame with an abort at done");
    while (!stat.done) @(negedge clk);
    cmd.abort = 1'b1;
    @(negedge clk);
    cmd = '0;
    check(aborted_count == aborts, "aborted pulse for an abort in the clock of done");
    check_sts_frame(at, 1, 16, 0, -1, "STS frame with an abort at done");

    run_sts_vec(0, "model STS frame after aborts");
    check(stat.pkt_ready, "waiting packet lost");
    run_frame(2, 1, 5, 28, 16, 1'b0, "waiting packet after STS aborts");
  endtask

  // One frame, from model vectors when given
  task automatic test_frame();
    byte unsigned octets  [$];
    bit           use_vec;
    use_vec = (arg_vec != "");
    if (use_vec) begin
      load_vectors(arg_vec, octets);
      arg_rate = vec_rate;
      arg_mhr  = vec_mhr;
      arg_len  = vec_len;
      arg_nrep = vec_nrep;
      if (vec_len < 0) begin
        test_bad_packet(octets);
        return;
      end
    end else begin
      random_octets(octets, arg_mhr + arg_len);
    end
    max_cycles = 2000 + frame_samples(arg_rate, arg_mhr, arg_len, arg_nrep) / 3 +
        (arg_mhr + arg_len) * 4;
    if (arg_before != "") begin
      max_cycles += 120_000;
      prior_activity(octets);
      if (arg_before == "frame") return;
    end
    queue_packet(octets);
    run_frame(arg_lane, arg_rate, arg_mhr, arg_len, arg_nrep, use_vec, $sformatf(
              "frame rate %0d mhr %0d len %0d nrep %0d lane %0d",
              arg_rate,
              arg_mhr,
              arg_len,
              arg_nrep,
              arg_lane
              ));
  endtask

  // Activity ahead of the checked frame: an aborted frame, a reset in a frame,
  // or a frame whose done clock carries the start of the checked one
  task automatic prior_activity(input byte unsigned octets[$]);
    byte unsigned other      [$];
    longint       at;
    longint       at2;
    int           cut;
    int           other_rate;
    other_rate = (arg_rate + 3) % 6;
    random_octets(other, 16 + 120);
    queue_packet(other);
    wait_pkt_ready();
    set_cfg(other_rate, 16, 16);
    pulse_cmd(1'b1, 1'b0, 1'b0, 2, at);
    expect_result(at, TXR_OK, 136, "frame ahead of the checked one");

    // Stop it somewhere in the header or payload, while blocks are built
    cut = $urandom_range(16_500, frame_samples(other_rate, 16, 120, 16) / LANES - 200);
    case (arg_before)
      "abort": begin
        repeat (cut) @(negedge clk);
        pulse_cmd(1'b0, 1'b0, 1'b1, 0, at2);
        @(negedge clk);
        check(aborted_cyc == at2 + 1, "no aborted pulse ahead of the checked frame");
      end
      "reset": begin
        repeat (cut) @(negedge clk);
        do_reset(3);
      end
      "frame": begin
        queue_packet(octets);
        @(negedge clk);
        while (!stat.done) @(negedge clk);
        set_cfg(arg_rate, arg_mhr, arg_nrep);
        cmd       = '0;
        cmd.start = 1'b1;
        cmd.lane  = 2'(arg_lane);
        at2       = cyc;
        @(negedge clk);
        cmd = '0;
        check_frame(at, 2, other_rate, 16, 120, 16, 1'b0, "frame ahead of the checked one");
        expect_result(at2, TXR_OK, arg_mhr + arg_len, "start in the clock of done");
        wait_frame_end();
        check_frame(at2, arg_lane, arg_rate, arg_mhr, arg_len, arg_nrep, 1'b1,
                    "frame started in the clock of done");
      end
      default: begin
        errors++;
        $display("ERROR: unknown +before=%s", arg_before);
      end
    endcase
  endtask

  // Model packet that fits no frame: refused at start, nothing on the DAC
  task automatic test_bad_packet(input byte unsigned octets[$]);
    longint at;
    int     kept;
    max_cycles = 20_000;
    kept = (octets.size() > PKT_LIMIT) ? PKT_LIMIT : octets.size();
    queue_packet(octets);
    wait_pkt_ready();
    set_cfg(arg_rate, arg_mhr, arg_nrep);
    pulse_cmd(1'b1, 1'b0, 1'b0, arg_lane, at);
    expect_result(at, TXR_BAD_LEN, kept, $sformatf("bad packet of %0d octets", octets.size()));
    repeat (TX_LATENCY + 10) @(negedge clk);
    check(first_cyc < 0, "DAC samples for a refused packet");
    check(!stat.busy && !stat.pkt_ready, "refused packet left state behind");
  endtask

  // Length entries, oversize cut, refusals and drop
  task automatic test_lengths();
    byte unsigned octets [$];
    longint       at;
    int           stalls;
    max_cycles = 400_000;
    gap_pct    = 20;

    // No packet buffered
    set_cfg(2, 4, 16);
    pulse_cmd(1'b1, 1'b0, 1'b0, 0, at);
    expect_result(at, TXR_NO_PACKET, 0, "start on empty FIFO");
    pulse_cmd(1'b0, 1'b1, 1'b0, 0, at);
    expect_result(at, TXR_NO_PACKET, 0, "drop on empty FIFO");
    check(!stat.busy, "busy after refused start");

    // Cut on write: TREADY stays high through the discarded tail
    random_octets(octets, 2100);
    queue_packet(octets);
    random_octets(octets, 3);
    queue_packet(octets);
    stalls = 0;
    while (beat_q.size() > 0 || tvalid) begin
      @(negedge clk);
      #1;
      if (tvalid && !tready) stalls++;
    end
    check(stalls == 0, "TREADY fell while a cut packet was written");
    repeat (2) @(negedge clk);

    set_cfg(2, 4, 16);
    pulse_cmd(1'b1, 1'b0, 1'b0, 0, at);
    expect_result(at, TXR_BAD_LEN, PKT_LIMIT, "oversize packet");
    pulse_cmd(1'b1, 1'b0, 1'b0, 0, at);
    expect_result(at, TXR_BAD_LEN, 3, "packet shorter than the MAC header");

    random_octets(octets, 4 + 1501);
    queue_packet(octets);
    wait_stream_idle();
    repeat (2) @(negedge clk);
    pulse_cmd(1'b1, 1'b0, 1'b0, 0, at);
    expect_result(at, TXR_BAD_LEN, 1505, "payload over 1,500 octets");

    random_octets(octets, 20);
    queue_packet(octets);
    random_octets(octets, 4 + 1500);
    queue_packet(octets);
    wait_stream_idle();
    repeat (2) @(negedge clk);

    // A commit between write and start changes the verdict
    set_cfg(2, 16, 16);
    pulse_cmd(1'b1, 1'b0, 1'b0, 0, at);
    expect_result(at, TXR_OK, 20, "packet checked against the latched header length");
    check(stat.busy, "no frame after a good start");
    wait_frame_end();
    check_frame(at, 0, 2, 16, 4, 16, 1'b0, "frame after refusals");

    pulse_cmd(1'b0, 1'b1, 1'b0, 0, at);
    expect_result(at, TXR_DROPPED, 1504, "drop");
    check(!stat.pkt_ready, "packet left after drop");
    check(!stat.busy, "busy after drop");
  endtask

  // FIFO fill: TREADY falls only when 2 KiB are held, and frames drain it
  task automatic test_fifo_full();
    byte unsigned octets [$];
    longint       at;
    int           held;
    int           stalls;
    max_cycles = 600_000;
    gap_pct    = 0;

    // Six packets of 400 octets exceed 2,048; the sixth blocks mid-packet
    for (int p = 0; p < 6; p++) begin
      random_octets(octets, 400);
      queue_packet(octets);
    end
    stalls = 0;
    held   = 0;
    while (beat_q.size() > 0) begin
      @(negedge clk);
      #1;
      if (tvalid && !tready) begin
        stalls++;
        held = beats_taken * 4;
        check(held >= FIFO_BYTES, $sformatf("TREADY low with %0d octets held", held));
      end
      if (stalls > 50) break;
    end
    check(stalls > 0, "TREADY never fell with more than 2 KiB offered");

    // Start one frame: its words come free only when it ends
    set_cfg(5, 0, 16);
    pulse_cmd(1'b1, 1'b0, 1'b0, 1, at);
    expect_result(at, TXR_OK, 400, "first packet of full FIFO");
    wait_frame_end();
    check_frame(at, 1, 5, 0, 400, 16, 1'b0, "frame from full FIFO");
    wait_stream_idle();
    for (int p = 0; p < 5; p++) begin
      pulse_cmd(1'b0, 1'b1, 1'b0, 0, at);
      expect_result(at, TXR_DROPPED, 400, "drop queued packet");
    end
    check(!stat.pkt_ready, "packets left after drops");

    // A cut packet that fills the FIFO exactly at its cut point: the tail is
    // discarded with TREADY high although no word is free
    random_octets(octets, FIFO_BYTES - PKT_LIMIT);
    queue_packet(octets);
    random_octets(octets, 2100);
    queue_packet(octets);
    stalls = 0;
    while (beat_q.size() > 0 || tvalid) begin
      @(negedge clk);
      #1;
      if (tvalid && !tready) stalls++;
    end
    check(stalls == 0, $sformatf("TREADY fell %0d times while a cut tail was discarded", stalls));
    repeat (2) @(negedge clk);
    pulse_cmd(1'b0, 1'b1, 1'b0, 0, at);
    expect_result(at, TXR_DROPPED, FIFO_BYTES - PKT_LIMIT, "drop of the filling packet");
    pulse_cmd(1'b0, 1'b1, 1'b0, 0, at);
    expect_result(at, TXR_DROPPED, PKT_LIMIT, "drop of the cut packet");
  endtask

  // Many short packets: no stall below 2 KiB, entries kept in order under
  // back-to-back drops while packets are still being written
  task automatic test_queue();
    int           base;
    int           issued;
    byte unsigned octets [$];
    int           sizes  [$];
    int           stalls;
    int           next;
    result_t      r;
    longint       at;
    max_cycles = 100_000;
    gap_pct    = 0;

    for (int p = 0; p < 200; p++) begin
      sizes.push_back($urandom_range(15));
      random_octets(octets, sizes[p]);
      queue_packet(octets);
    end
    stalls = 0;
    while (beat_q.size() > 0 && beats_taken < 250) begin
      @(negedge clk);
      #1;
      if (tvalid && !tready) stalls++;
    end
    check(stalls == 0, $sformatf("TREADY fell %0d times with short packets", stalls));

    // One drop per clock while the writer goes on
    repeat (20) @(negedge clk);
    result_q = {};
    for (int k = 0; k < 100; k++) begin
      cmd      = '0;
      cmd.drop = 1'b1;
      @(negedge clk);
    end
    cmd = '0;
    wait_stream_idle();
    repeat (4) @(negedge clk);

    // Drain the rest one at a time
    while (stat.pkt_ready) begin
      pulse_cmd(1'b0, 1'b1, 1'b0, 0, at);
      @(negedge clk);
    end
    next = 0;
    foreach (result_q[i]) begin
      r = result_q[i];
      check(r.result == TXR_DROPPED, $sformatf("drop %0d: result %s", i, r.result.name()));
      if (next < sizes.size()) begin
        check(r.octets == sizes[next], $sformatf(
              "drop %0d: %0d octets, expected %0d", i, r.octets, sizes[next]));
      end
      next++;
    end
    check(next == sizes.size(), $sformatf("%0d packets dropped, %0d written", next, sizes.size()));

    // One-beat packets pushed and dropped in the same clocks at a depth of a
    // few entries, so entries pass the look-ahead, its bypass and the RAM
    sizes    = {};
    result_q = {};
    gap_pct  = 30;
    base     = beats_taken;
    issued   = 0;
    for (int p = 0; p < 400; p++) begin
      sizes.push_back($urandom_range(4));
      random_octets(octets, sizes[p]);
      queue_packet(octets);
    end
    while (issued < 400) begin
      @(negedge clk);
      #1;
      cmd = '0;
      if (beats_taken - base - issued > $urandom_range(3)) begin
        cmd.drop = 1'b1;
        issued++;
      end
    end
    @(negedge clk);
    cmd = '0;
    repeat (4) @(negedge clk);
    check(result_q.size() == 400, $sformatf("%0d results for 400 drops", result_q.size()));
    foreach (result_q[i]) begin
      if (i < sizes.size()) begin
        check(result_q[i].result == TXR_DROPPED && result_q[i].octets == sizes[i], $sformatf(
              "mixed drop %0d: %s with %0d octets, expected %0d",
              i,
              result_q[i].result.name(),
              result_q[i].octets,
              sizes[i]
              ));
      end
    end
    check(!stat.pkt_ready, "packets left after mixed drops");

    // 512 empty packets fill the length queue: the next packet waits until one
    // entry is dropped
    gap_pct = 0;
    base    = beats_taken;
    for (int p = 0; p < 513; p++) begin
      octets = {};
      queue_packet(octets);
    end
    while (beats_taken - base < 512) @(negedge clk);
    repeat (20) @(negedge clk);
    check(beats_taken - base == 512, $sformatf(
          "%0d empty packets taken, queue holds 512", beats_taken - base));
    check(tvalid && !tready, "TREADY high with a full length queue");
    result_q = {};
    pulse_cmd(1'b0, 1'b1, 1'b0, 0, at);
    wait_stream_idle();
    check(beats_taken - base == 513, "packet not taken after a drop freed the length queue");
    for (int p = 0; p < 512; p++) begin
      cmd      = '0;
      cmd.drop = 1'b1;
      @(negedge clk);
    end
    cmd = '0;
    repeat (4) @(negedge clk);
    check(result_q.size() == 513, $sformatf("%0d results for 513 drops", result_q.size()));
    foreach (result_q[i]) begin
      check(result_q[i].result == TXR_DROPPED && result_q[i].octets == 0, $sformatf(
            "empty packet drop %0d: %s", i, result_q[i].result.name()));
    end
    check(!stat.pkt_ready, "packets left after the empty packets");

    // The queue still works for a frame afterwards
    random_octets(octets, 11);
    queue_packet(octets);
    run_frame(2, 3, 3, 8, 16, 1'b0, "frame after queue test");
  endtask

  // Abort mid-frame and mid-write, then the next packets still go out whole
  task automatic test_abort();
    byte unsigned octets   [$];
    byte unsigned second   [$];
    longint       at;
    longint       abort_at;
    longint       drop_at;
    int           seen;
    max_cycles = 800_000;
    gap_pct    = 30;

    // Abort in the preamble
    random_octets(octets, 10);
    queue_packet(octets);
    wait_pkt_ready();
    set_cfg(3, 2, 16);
    pulse_cmd(1'b1, 1'b0, 1'b0, 2, at);
    expect_result(at, TXR_OK, 10, "start before preamble abort");
    repeat (500) @(negedge clk);
    pulse_cmd(1'b0, 1'b0, 1'b1, 0, abort_at);
    @(negedge clk);
    check(aborted_cyc == abort_at + 1, "aborted pulse not in the clock after abort");
    check(!stat.busy, "busy after abort");
    check(!stat.pkt_ready, "aborted packet still buffered");

    // Abort in the payload while the next packet is being written
    random_octets(octets, 16 + 300);
    queue_packet(octets);
    wait_pkt_ready();
    set_cfg(1, 16, 16);
    pulse_cmd(1'b1, 1'b0, 1'b0, 0, at);
    expect_result(at, TXR_OK, 316, "start before payload abort");
    while (cyc < at + TX_LATENCY + (PAIR_SAMPLES * 24 + CCDM_SAMPLES * 9) / 3) @(negedge clk);
    random_octets(second, 16 + 700);
    queue_packet(second);
    repeat (40) @(negedge clk);
    check(beat_q.size() > 0, "second packet finished before the abort");
    pulse_cmd(1'b0, 1'b0, 1'b1, 0, abort_at);
    @(negedge clk);
    check(aborted_cyc == abort_at + 1, "aborted pulse not in the clock after abort");
    check(dac_valid == '0, "DAC still active after abort");
    check(done_count == 0, "done pulse on an aborted frame");

    // The packet written across the abort is kept and sent whole
    run_frame(1, 4, 16, 700, 16, 1'b0, "frame after abort mid-write");
    check(!stat.pkt_ready, "packets left after the last frame");

    // Abort while idle changes nothing
    pulse_cmd(1'b0, 1'b0, 1'b1, 0, abort_at);
    repeat (2) @(negedge clk);
    check(aborted_count == 2, "aborted pulse without a frame");

    // Abort before the first sample reaches the port
    random_octets(octets, 10);
    queue_packet(octets);
    wait_pkt_ready();
    set_cfg(5, 0, 16);
    seen = samples_seen;
    pulse_cmd(1'b1, 1'b0, 1'b0, 0, at);
    repeat (3) @(negedge clk);
    pulse_cmd(1'b0, 1'b0, 1'b1, 0, abort_at);
    repeat (TX_LATENCY + 10) @(negedge clk);
    check(aborted_cyc == abort_at + 1, "no aborted pulse for an abort inside the latency");
    check(samples_seen == seen, "samples sent after an abort inside the latency");

    // Drop of a queued packet during a frame, and an abort in the clock of done
    random_octets(octets, 7);
    queue_packet(octets);
    random_octets(octets, 30);
    queue_packet(octets);
    random_octets(octets, 5);
    queue_packet(octets);
    wait_stream_idle();
    set_cfg(2, 3, 16);
    pulse_cmd(1'b1, 1'b0, 1'b0, 1, at);
    expect_result(at, TXR_OK, 7, "frame with a drop inside");
    repeat (1000) @(negedge clk);
    pulse_cmd(1'b0, 1'b1, 1'b0, 0, drop_at);
    expect_result(drop_at, TXR_DROPPED, 30, "drop during a frame");
    while (!stat.done) @(negedge clk);
    cmd.abort = 1'b1;
    @(negedge clk);
    cmd = '0;
    check(aborted_count == 3, "aborted pulse for an abort in the clock of done");
    check_frame(at, 1, 2, 3, 4, 16, 1'b0, "frame with a drop inside");
    run_frame(0, 1, 3, 2, 16, 1'b0, "frame after drop and late abort");
  endtask

  // Reset mid-frame and a beat in the first clock after reset
  task automatic test_reset();
    byte unsigned octets[$];
    longint       at;
    max_cycles = 400_000;
    gap_pct    = 0;

    random_octets(octets, 50);
    queue_packet(octets);
    wait_pkt_ready();
    set_cfg(5, 8, 16);
    pulse_cmd(1'b1, 1'b0, 1'b0, 0, at);
    expect_result(at, TXR_OK, 50, "start before reset");
    repeat (3000) @(negedge clk);

    // A packet is being written when reset hits
    random_octets(octets, 200);
    queue_packet(octets);
    repeat (10) @(negedge clk);
    driver_on = 1'b0;
    do_reset(5);
    beat_q = {};
    check(!tready, "TREADY high in the clock in which reset rises");
    check(!stat.busy && !stat.pkt_ready, "state left after reset");

    // First clock after reset: the beat is offered at once and must be taken
    random_octets(octets, 4);
    queue_packet(octets);
    driver_on = 1'b1;
    @(negedge clk);
    #1;
    check(tvalid && tready, "beat in the first clock after reset not accepted");
    wait_stream_idle();
    set_cfg(2, 0, 16);
    pulse_cmd(1'b1, 1'b0, 1'b0, 2, at);
    expect_result(at, TXR_OK, 4, "start after reset");
    wait_frame_end();
    check_frame(at, 2, 2, 0, 4, 16, 1'b0, "frame after reset");
  endtask

  // Back-to-back frames: the next start in the clock of done
  task automatic test_back_to_back();
    byte unsigned octets[$];
    longint       at;
    longint       at2;
    max_cycles = 400_000;
    gap_pct    = 10;

    random_octets(octets, 6);
    queue_packet(octets);
    random_octets(octets, 9);
    queue_packet(octets);
    wait_stream_idle();
    set_cfg(3, 2, 16);
    pulse_cmd(1'b1, 1'b0, 1'b0, 1, at);
    expect_result(at, TXR_OK, 6, "first of two frames");

    // Issue the second start in the clock in which done is high
    @(negedge clk);
    while (!stat.done) @(negedge clk);
    set_cfg(2, 1, 16);
    cmd.start = 1'b1;
    cmd.lane  = 2'd0;
    at2       = cyc;
    @(negedge clk);
    cmd = '0;
    check_frame(at, 1, 3, 2, 4, 16, 1'b0, "first of two frames");
    expect_result(at2, TXR_OK, 9, "second of two frames");
    wait_frame_end();
    check_frame(at2, 0, 2, 1, 8, 16, 1'b0, "second of two frames");
  endtask

  // Random commands against a queue model kept here: packets of random
  // length (some unfit), starts with random settings, drops and aborts
  typedef struct {
    int size;
    int last_beat;
  } pkt_t;

  pkt_t pkt_model[$];
  int beats_queued = 0;

  task automatic queue_random_packet();
    byte unsigned octets[$];
    int           n;
    int           pick;
    pick = $urandom_range(99);
    if (pick < 5) n = $urandom_range(1517, 2100);
    else if (pick < 10) n = $urandom_range(1400, 1516);
    else n = $urandom_range(0, 60);
    random_octets(octets, n);
    queue_packet(octets);
    beats_queued += (n == 0) ? 1 : (n + 3) / 4;
    pkt_model.push_back('{size: n, last_beat: beats_queued});
  endtask

  function automatic bit head_written();
    return pkt_model.size() > 0 && beats_taken >= pkt_model[0].last_beat;
  endfunction

  task automatic test_random();
    longint         at;
    longint         abort_at;
    int             ops;
    int             rate;
    int             mhr;
    int             nrep;
    int             lane;
    int             kept;
    int             frames;
    int             aborts;
    bit             drop;
    bit             sts_op;
    int             seg;
    int             sts_pct;
    int             sts_frames;
    int             done_before;
    mub_tx_result_e expected;
    max_cycles = 100_000;
    gap_pct    = 25;
    frames     = 0;
    aborts     = 0;
    sts_pct    = 0;
    sts_frames = 0;
    seg        = 0;
    void'($value$plusargs("ops=%d", ops));
    void'($value$plusargs("sts_pct=%d", sts_pct));
    if (ops == 0) ops = 40;

    for (int op = 0; op < ops; op++) begin
      // Keep a few packets in flight, and never more than the FIFO holds
      while (pkt_model.size() < 4) queue_random_packet();
      max_cycles = cyc + 100_000;
      repeat ($urandom_range(1, 300)) @(negedge clk);

      rate = $urandom_range(5);
      mhr  = $urandom_range(16);
      nrep = 16 + $urandom_range(4);
      lane = $urandom_range(2);
      drop = ($urandom_range(9) == 0);
      set_cfg(rate, mhr, nrep);

      // STS starts, some refused, among the data commands when asked for
      sts_op = 1'b0;
      if (sts_pct > 0 && !drop) begin
        sts_op = ($urandom_range(99) < sts_pct);
        if (sts_op) begin
          seg = $urandom_range(2);
          set_sts_cfg(nrep, seg, {4{$urandom}}, {4{$urandom}}, $urandom_range(9) != 0);
        end
      end

      // Decide after the driver has counted this edge's beat, then issue
      @(negedge clk);
      #1;
      if (!head_written()) begin
        expected = TXR_NO_PACKET;
        kept     = 0;
      end else begin
        kept = (pkt_model[0].size > PKT_LIMIT) ? PKT_LIMIT : pkt_model[0].size;
        if (pkt_model[0].size > PKT_LIMIT || kept < mhr || kept - mhr > PAYLOAD_MAX) begin
          expected = TXR_BAD_LEN;
        end else begin
          expected = TXR_OK;
        end
      end
      if (sts_op) begin
        expected = sts.ok ? TXR_OK : TXR_BAD_LEN;
        kept     = 0;
      end

      cmd       = '0;
      cmd.start = !drop;
      cmd.drop  = drop;
      cmd.lane  = 2'(lane);
      at        = cyc;
      @(negedge clk);
      cmd = '0;
      if (sts_op) disturb_settings();
      if (drop) begin
        expected = (expected == TXR_NO_PACKET) ? TXR_NO_PACKET : TXR_DROPPED;
        expect_result(at, expected, kept, $sformatf("random drop %0d", op));
        if (expected == TXR_DROPPED) void'(pkt_model.pop_front());
        continue;
      end
      if (sts_op) begin
        $display("random %0d: STS start in clock %0d, nrep %0d STS_SEG %0d lane %0d, %s", op, at,
                 nrep, seg, lane, expected.name());
      end else begin
        $display(
            "random %0d: start in clock %0d, rate %0d mhr %0d nrep %0d lane %0d, %0d octets, %s",
            op, at, rate, mhr, nrep, lane, kept, expected.name());
      end
      expect_result(at, expected, kept, $sformatf("random start %0d", op));
      if (expected == TXR_NO_PACKET) continue;
      if (!sts_op) void'(pkt_model.pop_front());
      if (expected != TXR_OK) continue;
      if (sts_op) begin
        max_cycles = cyc + 50_000 + sts_frame_samples(nrep, seg) / LANES;
      end else begin
        max_cycles = cyc + 50_000 + frame_samples(rate, mhr, kept - mhr, nrep) / LANES;
      end
      done_before = done_count;

      if ($urandom_range(3) == 0) begin
        repeat ($urandom_range(1, 25_000)) @(negedge clk);
        if (stat.busy && !stat.done) begin
          pulse_cmd(1'b0, 1'b0, 1'b1, 0, abort_at);
          @(negedge clk);
          check(aborted_cyc == abort_at + 1, $sformatf("random abort %0d: no pulse", op));
          aborts++;
          continue;
        end
      end
      // The frame may have ended while an abort was being considered
      while (done_count == done_before) @(negedge clk);
      if (sts_op) begin
        check_sts_frame(at, lane, nrep, seg, -1, $sformatf("random STS frame %0d", op));
        sts_frames++;
      end else begin
        check_frame(at, lane, rate, mhr, kept - mhr, nrep, 1'b0, $sformatf("random frame %0d", op));
      end
      frames++;
    end
    $display("random: %0d operations, %0d whole frames (%0d STS), %0d aborts", ops, frames,
             sts_frames, aborts);
    check(frames > 0, "no frame completed in the random run");
    check(sts_pct == 0 || sts_frames > 0, "no STS frame completed in the random run");
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================
  initial begin
    int seed;
    cmd = '0;
    set_cfg(0, 0, 16);
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("rate=%d", arg_rate));
    void'($value$plusargs("mhr=%d", arg_mhr));
    void'($value$plusargs("len=%d", arg_len));
    void'($value$plusargs("nrep=%d", arg_nrep));
    void'($value$plusargs("lane=%d", arg_lane));
    void'($value$plusargs("vec=%s", arg_vec));
    void'($value$plusargs("vec2=%s", arg_vec2));
    void'($value$plusargs("before=%s", arg_before));
    void'($value$plusargs("gap=%d", gap_pct));
    build_golay();

    do_reset(4);
    case (test_name)
      "frame":        test_frame();
      "lengths":      test_lengths();
      "fifo_full":    test_fifo_full();
      "abort":        test_abort();
      "queue":        test_queue();
      "random":       test_random();
      "reset":        test_reset();
      "back_to_back": test_back_to_back();
      "sts":          test_sts();
      "sts_queue":    test_sts_queue();
      "sts_abort":    test_sts_abort();
      default: begin
        errors++;
        $display("ERROR: unknown test %s", test_name);
      end
    endcase
    repeat (20) @(negedge clk);
    finish_test();
  end

endmodule
