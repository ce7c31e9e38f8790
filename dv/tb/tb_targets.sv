// =============================================================================
// tb_targets.sv : timestamp and bit-error-rate target runs
// =============================================================================

module tb_targets;

  timeunit 1ns; timeprecision 1ps;

  import mub_tb_regs_pkg::*;
  import mub_tb_pkg::*;

  `include "mub_tb_bench.svh"

  localparam real TIME_UNIT_PS = 15.65;
  localparam real UNITS_PER_CLOCK = 192.0;
  localparam real UNITS_PER_SAMPLE = 64.0;
  localparam real TIME_MOD_REAL = 1099511627776.0;
  localparam int BLOCK_SAMPLES = 4096;
  localparam int RX_DRAIN_CLOCKS = 20000;

  // ===========================================================================
  // Settings from plusargs
  // ===========================================================================
  string           vec_dir;
  string           vec_name;
  string           profile;
  string           csv_path;
  string           centre_csv_path;
  string           ber_csv_path;
  string           record_dir;
  string           root_dir;
  int              frames;
  int              vectors;
  bit              noiseless;
  real             snr_db;
  real             ebn0_db;
  real             rms_limit_ps;
  real             p95_limit_ps;
  real             ber_limit;
  real             float_margin_db;

  // Offsets not given are drawn from the seed, up to 20 ppm either way.
  initial begin
    mub_tb_rng draw;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    draw = new(seed ^ 64'h5445_5354_5441_5247);
    if (!$value$plusargs("test=%s", test_name)) test_name = "";
    if (!$value$plusargs("vec_dir=%s", vec_dir)) vec_dir = ".";
    if (!$value$plusargs("vec=%s", vec_name)) vec_name = "";
    if (!$value$plusargs("profile=%s", profile)) profile = "single";
    if (!$value$plusargs("csv=%s", csv_path)) csv_path = "";
    if (!$value$plusargs("centre_csv=%s", centre_csv_path)) centre_csv_path = "";
    if (!$value$plusargs("ber_csv=%s", ber_csv_path)) ber_csv_path = "";
    if (!$value$plusargs("adc_dump=%s", record_dir)) record_dir = "";
    if (!$value$plusargs("root=%s", root_dir)) root_dir = ".";
    if (!$value$plusargs("frames=%d", frames)) frames = 1;
    if (!$value$plusargs("vectors=%d", vectors)) vectors = 1;
    noiseless = $test$plusargs("noiseless");
    if (!$value$plusargs("ppm_a=%f", ppm_a)) ppm_a = -20.0 + 40.0 * draw.uniform();
    if (!$value$plusargs("ppm_b=%f", ppm_b)) ppm_b = -20.0 + 40.0 * draw.uniform();
    clock_skew_ns = 2.0 * CLOCK_PERIOD_NS * draw.uniform();
    if (!$value$plusargs("carrier_ratio=%f", carrier_ratio)) carrier_ratio = 8.0;
    if (!$value$plusargs("snr_db=%f", snr_db)) snr_db = -15.0;
    if (!$value$plusargs("ebn0_db=%f", ebn0_db)) ebn0_db = 10.0;
    if (!$value$plusargs("rms_limit_ps=%f", rms_limit_ps)) rms_limit_ps = -1.0;
    if (!$value$plusargs("p95_limit_ps=%f", p95_limit_ps)) p95_limit_ps = -1.0;
    if (!$value$plusargs("ber_limit=%f", ber_limit)) ber_limit = -1.0;
    if (!$value$plusargs("float_check=%f", float_margin_db)) float_margin_db = -1.0;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 0;
  end

  `include "mub_tb_targets.svh"

  // ===========================================================================
  // Common steps
  // ===========================================================================
  function automatic int bits_per_block(int rate);
    case (rate)
      0:       return 24;
      1:       return 48;
      2:       return 96;
      3:       return 192;
      4:       return 384;
      default: return 576;
    endcase
  endfunction

  function automatic int header_blocks(int mhr_len);
    return 1 + (8 * mhr_len + 16 + 23) / 24;
  endfunction

  function automatic string mapping_name(int rate);
    case (rate)
      3:       return "qpsk";
      4:       return "16qam";
      5:       return "64qam";
      default: return "bpsk";
    endcase
  endfunction

  function automatic int popcount8(byte unsigned value);
    int count;
    count = 0;
    for (int b = 0; b < 8; b++) count += value[b];
    return count;
  endfunction

  // ===========================================================================
  // Device time of B
  // ===========================================================================
  // A process woken by edge n reads the device time of the clock that
  // started at edge n - 1. B's time is linear in real time between loads and
  // resets, so one edge and its time fix it.
  longint b_ref_edge;
  longint b_ref_time;

  task automatic mark_b_time();
    logic [31:0] time_lo;
    wait_clock(1);
    b_ref_edge = longint'(dev_b.cycle) - 1;
    b_ref_time = longint'(dev_b.dev_time);
    apb[1].read(REG_TIME_LO, time_lo);
    if (time_lo !== apb[1].access_time[31:0])
      fail($sformatf("B: TIME_LO %h, testbench time %h", time_lo, apb[1].access_time[31:0]));
  endtask

  function automatic real b_time_at(real t);
    return real'(b_ref_time) +
        UNITS_PER_CLOCK * (t - dev_b.edge_time(b_ref_edge)) / dev_b.clk_period;
  endfunction

  // real instant at which sample n of a DAC frame of A starts to be held
  function automatic real a_sample_instant(mub_tb_dac_frame frame, int n);
    longint index;
    index = 3 * (longint'(frame.start_cycle) - 1) + longint'(frame.first_lane) + longint'(n);
    return dev_a.clk_t0 + real'(index) * dev_a.clk_period / 3.0;
  endfunction

  // ===========================================================================
  // One frame from A to B
  // ===========================================================================
  // B is reset before every frame, so every frame of a run starts from the
  // same receiver state.
  task automatic prepare_receiver(mub_tb_tx_vec vec);
    reset_device(1, 8);
    mac[1].shadow.rate           = vec.rate;
    mac[1].shadow.mhr_len        = vec.mhr_len;
    mac[1].shadow.n_rep          = vec.n_rep;
    mac[1].shadow.rx_continuous  = 1'b0;
    mac[1].shadow.antenna        = rng.range(0, 1);
    mac[1].shadow.ant_delay[0]   = 16'(rng.next());
    mac[1].shadow.ant_delay[1]   = 16'(rng.next());
    mac[1].shadow.carrier_halves = int'(carrier_ratio * 2.0);
    mac[1].write_shadow();
    mac[1].commit();
  endtask

  // B's amplifier gain as A's DAC frame ends, before B's AGC is released
  real frame_gain_db;
  real frame_gain_change;

  // Send the vector's packet from A with B listening. Returns B's packet,
  // or null, and A's DAC frame.
  task automatic send_frame(int index, mub_tb_tx_vec vec, output mub_tb_dac_frame frame,
                            output mub_tb_rx_pkt pkt);
    int wait_clocks;
    pkt = null;
    src[0].send_vec(vec);
    mark_b_time();
    mac[1].rx_start();
    mac[0].tx_start(vec.mhr_len + vec.payload_len);
    mon[0].wait_frame(vec.samples / 3 + 3000, frame);
    frame_gain_db     = front[1].gain_db_now($realtime);
    frame_gain_change = b_time_at(front[1].change_time);
    if (!compare_dac("A", frame, vec)) return;
    mac[0].check_tx_status(frame, vec.sfd_offset);

    wait_clocks = 0;
    while (rx_done_b.size() == 0 && wait_clocks < RX_DRAIN_CLOCKS) begin
      wait_clock(1);
      wait_clocks++;
    end
    if (rx_done_b.size() == 0) begin
      logic [31:0] status, counts;
      apb[1].read(REG_STATUS, status);
      apb[1].read(REG_RX_COUNTS, counts);
      fail($sformatf(
           "frame %0d: no packet from B (state %0d, RX counts %h)", index, status[2:0], counts));
      return;
    end
    pkt = rx_done_b.pop_front();
    if (pkt.generation() != mac[1].generation)
      fail($sformatf(
           "frame %0d: trailer generation %0d, receiver bank %0d",
           index,
           pkt.generation(),
           mac[1].generation
           ));
    if (pkt.antenna() != mac[1].active.antenna)
      fail($sformatf(
           "frame %0d: trailer antenna %0d, bank %0d", index, pkt.antenna(), mac[1].active.antenna
           ));
    if (pkt.flags() [FLAG_ABORTED]) fail($sformatf("frame %0d: ABORTED flag", index));
    if (pkt.flags() [FLAG_SHORT_EST]) fail($sformatf("frame %0d: SHORT_EST flag", index));
  endtask

  // ===========================================================================
  // Timestamp test
  // ===========================================================================
  // The true time is the instant at which the SFD reference sample starts
  // at A's DAC port, plus the first path's delay, in B's device time, less
  // the antenna delay of B's port. The second file adds half a sample, the
  // centre of the held DAC sample, for comparison. The per-sample SNR is
  // taken against the noiseless received power of the preamble, which the
  // analog pulse leaves about 1.5 dB below the DAC's power of 100.
  task automatic test_timestamp();
    mub_tb_tx_vec vec;
    int           fd;
    int           centre_fd;
    real          errors_ps [$];
    real sum, sum_sq, sorted[$];
    int rank;

    vec = load_vec(vec_name);
    fd = open_csv(csv_path);
    centre_fd = open_csv(centre_csv_path);
    configure_a(vec);
    note($sformatf(
         "timestamp run: %0d frames, profile %s, %.1f dB per sample, A %.3f ppm, B %.3f ppm",
         frames,
         profile,
         snr_db,
         ppm_a,
         ppm_b
         ));

    for (int f = 0; f < frames; f++) begin
      mub_tb_dac_frame frame;
      mub_tb_rx_pkt    pkt;
      logic [31:0] ts_lo, ts_hi;
      logic [39:0] reported;
      real truth, error_units, power;
      int port;

      prepare_receiver(vec);
      draw_channel();
      power               = section_power(vec, 0);
      channel[1].noise_on    = 1'b1;
      channel[1].noise_sigma = $sqrt(power / $pow(10.0, snr_db / 10.0) / 2.0);
      send_frame(f, vec, frame, pkt);
      if (pkt == null) continue;

      port = mac[1].active.antenna;
      reported = pkt.timestamp();
      truth = b_time_at(a_sample_instant(frame, vec.sfd_offset) + first_delay_ns) -
          real'(mac[1].active.ant_delay[port]);
      if (truth < 0.0) truth += TIME_MOD_REAL;

      // register copy of the last timestamp
      apb[1].read(REG_RX_TS_LO, ts_lo);
      apb[1].read(REG_RX_TS_HI, ts_hi);
      if ({ts_hi[7:0], ts_lo} !== reported || ts_hi[8] !== pkt.flags()[FLAG_TS_INVALID]
          || ts_hi[31:16] !== pkt.trailer[3][31:16])
        fail(
            $sformatf(
            "frame %0d: RX_TS %h %h, trailer %h %h", f, ts_hi, ts_lo, pkt.trailer[1], pkt.trailer[0]
            ));

      if (pkt.flags() [FLAG_TS_INVALID]) begin
        fail($sformatf("frame %0d: TS_INVALID flag, no timestamp", f));
        continue;
      end
      // the estimate stands whatever the payload's CRC-32 gave
      if (profile == "single" && (pkt.flags() & 16'h0070) == 0)
        check_estimate(apb[1], channel[1], $sformatf("frame %0d", f), mac[1].active.n_cir);
      error_units = real'(time_diff(reported, 40'(longint'($floor(truth))))) -
          (truth - $floor(truth));
      errors_ps.push_back(error_units * TIME_UNIT_PS);
      note($sformatf(
           "frame %0d: first path %.4f ns, preamble power %.2f, port %0d, flags %h, true %.2f, reported %0d, error %.1f ps",
           f,
           first_delay_ns,
           power,
           port,
           pkt.flags(),
           truth,
           reported,
           error_units * TIME_UNIT_PS
           ));
      if (fd != 0) $fwrite(fd, "%.4f,%0d\n", truth, reported);
      if (centre_fd != 0)
        $fwrite(centre_fd, "%.4f,%0d\n", truth + UNITS_PER_SAMPLE / 2.0, reported);
    end
    if (fd != 0) $fclose(fd);
    if (centre_fd != 0) $fclose(centre_fd);

    if (errors_ps.size() == 0) begin
      fail("no timestamp measured");
      return;
    end
    sum    = 0.0;
    sum_sq = 0.0;
    foreach (errors_ps[i]) begin
      sum += errors_ps[i];
      sum_sq += errors_ps[i] * errors_ps[i];
      sorted.push_back(errors_ps[i] < 0.0 ? -errors_ps[i] : errors_ps[i]);
    end
    sorted.sort();
    rank = (95 * sorted.size() + 99) / 100;
    note($sformatf(
         "timestamps: %0d frames, mean %.1f ps, rms %.1f ps, p95 %.1f ps",
         errors_ps.size(),
         sum / errors_ps.size(),
         $sqrt(
             sum_sq / errors_ps.size()
         ),
         sorted[rank-1]
         ));
    if (rms_limit_ps > 0.0 && $sqrt(sum_sq / errors_ps.size()) > rms_limit_ps)
      fail($sformatf(
           "timestamp RMS %.1f ps over %.1f ps", $sqrt(sum_sq / errors_ps.size()), rms_limit_ps));
    if (p95_limit_ps > 0.0 && sorted[rank-1] > p95_limit_ps)
      fail($sformatf("timestamp p95 %.1f ps over %.1f ps", sorted[rank-1], p95_limit_ps));
  endtask

  // ===========================================================================
  // Bit-error-rate test
  // ===========================================================================
  // Every frame's ADC samples at B go to frame_<n>.adc in the record
  // folder (by default the folder of the BER CSV), with one line per frame
  // in frames.csv, so that the float receiver can run on the same samples.
  // With +vectors=N the frames take the vector sets <vec>_0 to <vec>_N-1 in
  // turn, each with its own payload file.
  task automatic test_ber();
    mub_tb_tx_vec vecs[$];
    mub_tb_tx_vec vec;
    byte unsigned payloads[$][$];
    byte unsigned payload[$];
    longint bits, errors;
    int header_failures;
    int fd;
    int record_fd;

    if (vectors < 1) begin
      $display("TEST FAILED");
      $fatal(1, "+vectors=%0d, at least 1 needed", vectors);
    end
    for (int k = 0; k < vectors; k++) begin
      vec = load_vec(vectors == 1 ? vec_name : $sformatf("%s_%0d", vec_name, k));
      if (k > 0 && (vec.rate != vecs[0].rate || vec.mhr_len != vecs[0].mhr_len
                    || vec.n_rep != vecs[0].n_rep)) begin
        $display("TEST FAILED");
        $fatal(1, "vector set %0d differs from set 0 in rate, MAC header or N_rep", k);
      end
      vec.payload(payload);
      vecs.push_back(vec);
      payloads.push_back(payload);
    end
    vec = vecs[0];
    configure_a(vec);
    if (record_dir == "" && ber_csv_path != "") record_dir = folder_of(ber_csv_path);
    record_fd       = open_records(payloads);
    bits            = 0;
    errors          = 0;
    header_failures = 0;
    note($sformatf(
         "BER run: %0d frames, %s, %s, %0d payload octets, A %.1f ppm, B %.1f ppm, %0d vector sets",
         frames,
         mapping_name(
             vec.rate
         ),
         noiseless ? "no noise" : $sformatf("Eb/N0 %.2f dB", ebn0_db),
         vec.payload_len,
         ppm_a,
         ppm_b,
         vectors
         ));

    for (int f = 0; f < frames; f++) begin
      mub_tb_dac_frame frame;
      mub_tb_rx_pkt    pkt;
      real power, noise_var;
      int frame_errors;
      int set;

      set     = f % vectors;
      vec     = vecs[set];
      payload = payloads[set];
      prepare_receiver(vec);
      draw_channel();
      power = section_power(vec, vec.sfd_offset + BLOCK_SAMPLES * header_blocks(vec.mhr_len));
      noise_var = noiseless ? 0.0 : power * real'(BLOCK_SAMPLES) /
          real'(bits_per_block(vec.rate)) / $pow(10.0, ebn0_db / 10.0);
      channel[1].noise_on = !noiseless;
      channel[1].noise_sigma = $sqrt(noise_var / 2.0);
      if (record_fd != 0) front[1].dump_to($sformatf("%s/frame_%0d.adc", record_dir, f));
      send_frame(f, vec, frame, pkt);
      if (record_fd != 0) begin
        $fclose(front[1].dump_fd);
        front[1].dump_fd = 0;
      end

      // undelivered payload bits count as errors
      frame_errors = 0;
      if (pkt == null || pkt.flags() [FLAG_HCS_ERR] || pkt.flags() [FLAG_HDR_INVALID]) begin
        frame_errors = 8 * payload.size();
        header_failures++;
        if (pkt != null) fail($sformatf("frame %0d: header lost, flags %h", f, pkt.flags()));
      end else begin
        for (int k = 0; k < payload.size(); k++) begin
          if (vec.mhr_len + k < pkt.octets.size())
            frame_errors += popcount8(pkt.octets[vec.mhr_len+k] ^ payload[k]);
          else frame_errors += 8;
        end
      end
      bits += 8 * payload.size();
      errors += longint'(frame_errors);
      if (record_fd != 0 && frame_errors > 0 && pkt != null) write_delivered(f, pkt);
      if (record_fd != 0)
        $fwrite(
            record_fd,
            "%0d,%s,%0d,%0d,%.2f,%0d,%0d,%0d,%0d,%0d,%.6f,%.6f,%.4f,%.1f,%.4f,frame_%0d.adc,%s,%.3f,%.3f,%.1f,%0d\n",
            f,
            mapping_name(
                vec.rate
            ),
            vec.rate,
            vec.n_rep,
            noiseless ? 999.0 : ebn0_db,
            payload.size(),
            8 * payload.size(),
            frame_errors,
            pkt == null || pkt.flags() [FLAG_HCS_ERR] || pkt.flags() [FLAG_HDR_INVALID],
            pkt == null ? 65535 : int'(pkt.flags()),
            noise_var,
            power,
            frame_gain_db,
            frame_gain_change,
            first_delay_ns,
            f,
            payload_file(set),
            ppm_a,
            ppm_b,
            carrier_ratio,
            vec.model_decode
        );
      note($sformatf(
           "frame %0d: vector set %0d, payload power %.2f, noise variance %.2f, flags %h, %0d bit errors",
           f,
           set,
           power,
           noise_var,
           pkt == null ? 16'hFFFF : pkt.flags(),
           frame_errors
           ));
    end

    note($sformatf(
         "BER %s at %s: %0d errors in %0d bits (%.3e), %0d header failures",
         mapping_name(
             vec.rate
         ),
         noiseless ? "no noise" : $sformatf("%.2f dB", ebn0_db),
         errors,
         bits,
         real'(errors) / real'(bits),
         header_failures
         ));
    fd = open_csv(ber_csv_path);
    if (fd != 0) begin
      $fwrite(fd, "%s,%.2f,%0d,%0d,%0d,%0d\n", mapping_name(vec.rate),
              noiseless ? 999.0 : ebn0_db, bits, errors, frames, header_failures);
      $fclose(fd);
    end
    if (ber_limit > 0.0 && real'(errors) / real'(bits) > ber_limit)
      fail($sformatf("BER %.3e over %.1e", real'(errors) / real'(bits), ber_limit));
    if (record_fd != 0) $fclose(record_fd);
    if (float_margin_db >= 0.0) float_check();
  endtask

  // The octets that B delivered for a frame with errors, for frame-by-frame
  // comparison with the float receiver
  task automatic write_delivered(int f, mub_tb_rx_pkt pkt);
    int fd;
    fd = open_csv($sformatf("%s/delivered_%0d.hex", record_dir, f));
    foreach (pkt.octets[k]) $fwrite(fd, "%02x\n", pkt.octets[k]);
    $fclose(fd);
  endtask

  function automatic string payload_file(int set);
    return vectors == 1 ? "payload.hex" : $sformatf("payload_%0d.hex", set);
  endfunction

  function automatic string folder_of(string path);
    for (int i = path.len() - 1; i > 0; i--) if (path[i] == "/") return path.substr(0, i - 1);
    return ".";
  endfunction

  // An Eb/N0 of 999 in frames.csv marks a run without noise.
  function automatic int open_records(const ref byte unsigned payloads[$][$]);
    int fd;
    if (record_dir == "") return 0;
    foreach (payloads[set]) begin
      fd = open_csv({record_dir, "/", payload_file(set)});
      for (int k = 0; k < payloads[set].size(); k++) $fwrite(fd, "%02x\n", payloads[set][k]);
      $fclose(fd);
    end
    fd = open_csv({record_dir, "/frames.csv"});
    $fwrite(fd, "frame,mapping,rate,n_rep,ebn0_db,octets,bits,rtl_errors,rtl_lost,flags,noise_var,",
            "power,gain_db,gain_change_time,first_delay_ns,adc_file,payload_file,ppm_a,ppm_b,",
            "carrier_ratio,model_decode\n");
    return fd;
  endfunction

  // The float receiver runs on the recorded frames with the noise raised by
  // the margin, and the script's exit status decides.
  task automatic float_check();
    string command;
    int    status;
    if (record_dir == "") begin
      fail("float check without recorded frames (+adc_dump= or +ber_csv=)");
      return;
    end
    command = $sformatf(
        "python3 %s/dv/scripts/ber_float.py --records %s --margin %.2f --check > %s/float_check.log 2>&1",
        root_dir,
        record_dir,
        float_margin_db,
        record_dir
    );
    note(command);
    status = $system(command);
    void'($system($sformatf("cat %s/float_check.log", record_dir)));
    if (status != 0) fail($sformatf("float receiver check failed (status %0d)", status));
  endtask

  // ===========================================================================
  // Helpers of both tests
  // ===========================================================================
  function automatic mub_tb_tx_vec load_vec(string name);
    mub_tb_tx_vec vec;
    if (name == "") begin
      $display("TEST FAILED");
      $fatal(1, "no vector set given (+vec=)");
    end
    vec = new({vec_dir, "/", name});
    if (!vec.load()) begin
      $display("TEST FAILED");
      $fatal(1, "vector set %s unreadable", name);
    end
    if (max_cycles == 0)
      max_cycles = longint'(frames) * (longint'(vec.samples) / 3 + 40000) + 100000;
    return vec;
  endfunction

  function automatic int open_csv(string path);
    int fd;
    if (path == "") return 0;
    fd = $fopen(path, "w");
    if (fd == 0) begin
      $display("TEST FAILED");
      $fatal(1, "cannot write %s", path);
    end
    return fd;
  endfunction

  task automatic configure_a(mub_tb_tx_vec vec);
    mac[0].shadow.rate           = vec.rate;
    mac[0].shadow.mhr_len        = vec.mhr_len;
    mac[0].shadow.n_rep          = vec.n_rep;
    mac[0].shadow.carrier_halves = int'(carrier_ratio * 2.0);
    mac[0].write_shadow();
    mac[0].commit();
  endtask

  // ===========================================================================
  // Main sequence
  // ===========================================================================
  initial begin
    start_bench();
    fork
      frame_end_watch();
      rx_checker();
      if (max_cycles > 0) watchdog();
    join_none

    start_devices();

    case (test_name)
      "timestamp": test_timestamp();
      "ber":       test_ber();
      default:     fail($sformatf("unknown test '%s'", test_name));
    endcase

    repeat (200) @(posedge dev_a.clk);
    report_estimates();
    if (mac[0].expected.size() != 0)
      fail($sformatf("%0d TX commands without a status record", mac[0].expected.size()));
    finish_test();
  end

endmodule
