// =============================================================================
// tb_sts_targets.sv : STS check and angle-of-arrival measurements
// =============================================================================

module tb_sts_targets;

  timeunit 1ns; timeprecision 1ps;

  import mub_tb_regs_pkg::*;
  import mub_tb_pkg::*;
  import mub_tb_rx_pkg::*;

  `include "mub_tb_bench.svh"

  localparam int          RX_DRAIN_CLOCKS = 30000;
  localparam int          FP_WINDOW       = 56;
  localparam logic [31:0] FP_CTRL_STS     = 32'(FP_WINDOW) << 8 | 32'h40;

  // ===========================================================================
  // Settings from plusargs
  // ===========================================================================
  string vec_dir;
  string vec_name;
  string profile;
  string csv_path;
  string point;
  int    frames;
  bit    attack;
  real   snr_db;
  int    aoa_port;
  int    aoa_log2n;
  real   cal_snr_db;

  // Offsets not given are drawn from the seed, up to 20 ppm either way.
  initial begin
    mub_tb_rng draw;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    draw = new(seed ^ 64'h5354_535F_5441_5247);
    if (!$value$plusargs("test=%s", test_name)) test_name = "";
    if (!$value$plusargs("vec_dir=%s", vec_dir)) vec_dir = ".";
    if (!$value$plusargs("vec=%s", vec_name)) vec_name = "";
    if (!$value$plusargs("profile=%s", profile)) profile = "single";
    if (!$value$plusargs("csv=%s", csv_path)) csv_path = "";
    if (!$value$plusargs("point=%s", point)) point = "point";
    if (!$value$plusargs("frames=%d", frames)) frames = 1;
    attack = $test$plusargs("attack");
    if (!$value$plusargs("snr_db=%f", snr_db)) snr_db = -15.0;
    if (!$value$plusargs("aoa_port=%d", aoa_port)) aoa_port = 0;
    if (!$value$plusargs("aoa_log2n=%d", aoa_log2n)) aoa_log2n = 3;
    if (!$value$plusargs("cal_snr_db=%f", cal_snr_db)) cal_snr_db = 20.0;
    if (!$value$plusargs("ppm_a=%f", ppm_a)) ppm_a = -20.0 + 40.0 * draw.uniform();
    if (!$value$plusargs("ppm_b=%f", ppm_b)) ppm_b = -20.0 + 40.0 * draw.uniform();
    clock_skew_ns = 2.0 * CLOCK_PERIOD_NS * draw.uniform();
    if (!$value$plusargs("carrier_ratio=%f", carrier_ratio)) carrier_ratio = 8.0;
    if (!$value$plusargs("max_cycles=%d", max_cycles))
      max_cycles = 100_000 * longint'(frames) + 200_000;
  end

  `include "mub_tb_targets.svh"

  // ===========================================================================
  // Source and time map
  // ===========================================================================
  // The signal from A to B comes from A's DAC or, for the attack, from the
  // vector file played in A's place.
  mub_tb_rx_source    source;
  mub_tb_rx_clock_map b_map;

  task automatic take_channel();
    source = new("A to B", dev_a);
    fork
      source.run_source();
    join_none
    @(posedge dev_a.clk);
    channel[1].source   = source;
    source.relay_on     = !attack;
    b_map               = new(dev_b);
  endtask

  // ===========================================================================
  // STS vector and sessions
  // ===========================================================================
  logic [127:0] key;
  logic [127:0] v;
  int           code;
  int           n_seg;
  int           advance;

  function automatic void read_session(mub_tb_tx_vec vec);
    longint keys[string];
    if (!read_frame_keys(vec.dir, keys)) return;
    if (!keys.exists("sts_seg") || !keys.exists("n_seg") || !keys.exists("key3")
        || !keys.exists("v3")) begin
      $display("TEST FAILED");
      $fatal(1, "%s holds no STS frame", vec.dir);
    end
    for (int i = 0; i < 4; i++) begin
      key[127 - 32 * i -: 32] = 32'(keys[$sformatf("key%0d", i)]);
      v[127 - 32 * i -: 32]   = 32'(keys[$sformatf("v%0d", i)]);
    end
    code    = int'(keys["sts_seg"]);
    n_seg   = int'(keys["n_seg"]);
    advance = keys.exists("advance") ? int'(keys["advance"]) : 0;
  endfunction

  // STS mode, the key and both counters on the frame's value, one commit
  task automatic load_session(int d, mub_tb_tx_vec vec);
    mac[d].shadow.n_rep          = vec.n_rep;
    mac[d].shadow.carrier_halves = int'(carrier_ratio * 2.0);
    mac[d].shadow.sts_mode       = 1'b1;
    mac[d].shadow.sts_seg        = code;
    mac[d].write_sts_key(key);
    mac[d].write_sts_tx_v(v);
    mac[d].write_sts_rx_v(v);
    mac[d].write_shadow();
    mac[d].commit();
  endtask

  // B is reset before every frame, so every frame starts from the same
  // receiver state.
  task automatic prepare_receiver(mub_tb_tx_vec vec);
    reset_device(1, 8);
    mac[1].shadow.rx_continuous = 1'b0;
    mac[1].shadow.antenna       = rng.range(0, 1);
    mac[1].shadow.ant_delay[0]  = 16'(rng.next());
    mac[1].shadow.ant_delay[1]  = 16'(rng.next());
    load_session(1, vec);
    apb[1].write(REG_FP_CTRL, FP_CTRL_STS);
  endtask

  // A sends every frame on the same counter, loaded again before the frame
  task automatic prepare_sender();
    mac[0].write_sts_tx_v(v);
    mac[0].commit();
  endtask

  // ===========================================================================
  // Measurement
  // ===========================================================================
  // One line per frame: the point, the frame, B's flags, STS_FAIL, STS_DIFF,
  // quality, and the errors of the RX timestamp and of the STS time
  // (timestamp plus STS_DIFF) against the true time, all in time units. The
  // true time is the arrival of the first path's SFD reference at B, less
  // the antenna delay of B's port. For the attack that path is the copy's.
  task automatic test_sts();
    mub_tb_tx_vec vec;
    int           fd;
    int           measured;
    vec = new({vec_dir, "/", vec_name});
    if (vec_name == "" || !vec.load()) begin
      $display("TEST FAILED");
      $fatal(1, "vector set '%s' unreadable", vec_name);
    end
    read_session(vec);
    fd = $fopen(csv_path, "w");
    if (fd == 0) begin
      $display("TEST FAILED");
      $fatal(1, "cannot write '%s'", csv_path);
    end

    load_session(0, vec);
    take_channel();
    note($sformatf("STS run %s: %0d frames, profile %s, %.1f dB per sample, N_seg %0d, %s, A %.3f ppm, B %.3f ppm",
                   point, frames, profile, snr_db, n_seg, attack ? "attack" : "honest", ppm_a,
                   ppm_b));

    measured = 0;
    for (int f = 0; f < frames; f++) begin
      mub_tb_dac_frame frame;
      mub_tb_rx_pkt    pkt;
      logic [39:0]     truth;
      longint          ts_error;
      longint          sts_error;
      int              clocks;
      real             power;

      // B's reset restarts its device time, so the time map is taken after it
      prepare_receiver(vec);
      b_map.capture();
      draw_channel();
      // the SNR is taken against the preamble of an honest frame, and against
      // the real frame's STS chips (the same power) behind the attack's copy
      power = section_power(vec, attack ? vec.sfd_offset + advance + 1024 : 0);
      channel[1].noise_on    = 1'b1;
      channel[1].noise_sigma = $sqrt(power / $pow(10.0, snr_db / 10.0) / 2.0);
      mac[1].rx_start();

      if (attack) begin
        source.pause(300);
        source.play(vec, 1.0);
        while (!source.idle()) @(posedge dev_a.clk);
      end else begin
        prepare_sender();
        mac[0].tx_start(0);
        mon[0].wait_frame(vec.samples / 3 + 3000, frame);
        void'(compare_dac("A", frame, vec));
        mac[0].check_tx_status(frame, vec.sfd_offset);
      end

      clocks = 0;
      while (rx_done_b.size() == 0 && clocks < RX_DRAIN_CLOCKS) begin
        wait_clock(1);
        clocks++;
      end
      if (rx_done_b.size() == 0) begin
        logic [31:0] status, counts, events;
        apb[1].read(REG_STATUS, status);
        apb[1].read(REG_RX_COUNTS, counts);
        apb[1].read(REG_IRQ_STATUS, events);
        fail($sformatf("frame %0d: no packet from B (state %0d, RX counts %h, IRQ_STATUS %h)",
                       f, status[2:0], counts, events));
        continue;
      end
      pkt       = rx_done_b.pop_front();
      truth     = b_map.time_at(arrival_ns(dev_a, source.starts[$] + vec.sfd_offset,
                                           first_delay_ns))
                  - 40'(mac[1].active.ant_delay[mac[1].active.antenna]);
      ts_error  = time_diff(pkt.timestamp(), truth);
      sts_error = time_diff(pkt.timestamp() + 40'(longint'(pkt.sts_diff())), truth);
      if (pkt.octets.size() != 0 || pkt.rate() != 0 || pkt.payload_len() != 0)
        fail($sformatf("frame %0d: not an STS packet", f));
      $fwrite(fd, "%s,%0d,%0d,%04h,%0d,%0d,%0d,%0d,%0d\n", point, seed, f, pkt.flags(),
              pkt.flags()[FLAG_STS_FAIL], pkt.sts_diff(), pkt.quality(), ts_error, sts_error);
      note($sformatf("frame %0d: first path %.3f ns, power %.2f, flags %h, STS_DIFF %0d, quality %0d, timestamp error %0d, STS error %0d",
                     f, first_delay_ns, power, pkt.flags(), pkt.sts_diff(), pkt.quality(),
                     ts_error, sts_error));
      measured++;
    end
    $fclose(fd);
    if (measured != frames) fail($sformatf("%0d of %0d frames measured", measured, frames));
  endtask

  // ===========================================================================
  // Angle of arrival
  // ===========================================================================
  localparam real AOA_SPACING = 0.5;
  localparam real AOA_MAX_DEG = 60.0;

  real aoa_offset_deg;

  // A fresh path for every frame at the given angle, with the run's RF
  // phases on the two ports and noise at the given SNR against the preamble
  function automatic void aoa_draw(mub_tb_tx_vec vec, real theta_deg, real snr);
    real power;
    draw_channel();
    channel[1].set_angle(theta_deg * PI / 180.0);
    power                  = section_power(vec, 0);
    channel[1].noise_on    = 1'b1;
    channel[1].noise_sigma = $sqrt(power / $pow(10.0, snr / 10.0) / 2.0);
  endfunction

  // One frame from A to B with both counters on the vector's value. B stays
  // out of reset so that the calibration holds, and takes each frame in
  // single mode.
  task automatic aoa_frame(mub_tb_tx_vec vec, string label, output mub_tb_rx_pkt pkt);
    mub_tb_dac_frame frame;
    int              clocks;
    pkt = null;
    mac[1].write_sts_rx_v(v);
    mac[1].commit();
    mac[1].rx_start();
    prepare_sender();
    mac[0].tx_start(0);
    mon[0].wait_frame(vec.samples / 3 + 3000, frame);
    void'(compare_dac("A", frame, vec));
    mac[0].check_tx_status(frame, vec.sfd_offset);
    clocks = 0;
    while (rx_done_b.size() == 0 && clocks < RX_DRAIN_CLOCKS) begin
      wait_clock(1);
      clocks++;
    end
    if (rx_done_b.size() == 0) begin
      logic [31:0] status, counts;
      apb[1].read(REG_STATUS, status);
      apb[1].read(REG_RX_COUNTS, counts);
      fail($sformatf("%s: no packet from B (state %0d, RX counts %h)", label, status[2:0],
                     counts));
      return;
    end
    pkt = rx_done_b.pop_front();
    if (pkt.octets.size() != 0 || pkt.mhr_len() != 0) fail($sformatf("%s: not an STS packet", label));
  endtask

  // One line per frame: point, seed, kind (cal or angle), frame, flags,
  // AOA_CLIP, PDOA, ANGLE, MAG0, MAG1, true angle and RF offset of port 1
  // over port 0 in degrees, and the AOA_CAL in force. The calibration run
  // adds a line of kind calres: frames sent, AOA_CAL_RES, MEAN, COHERENCE,
  // two zeros, zero, the RF offset and AOA_CAL after the run.
  task automatic aoa_write(int fd, string kind, int f, mub_tb_rx_pkt pkt, real theta_deg,
                           logic [15:0] cal);
    logic [31:0] rx_aoa, rx_info;
    apb[1].read(REG_RX_AOA, rx_aoa);
    apb[1].read(REG_RX_AOA_INFO, rx_info);
    if (rx_aoa[31:16] !== pkt.trailer[3][15:0])
      fail($sformatf("%s frame %0d: RX_AOA %h, trailer ANGLE %h", kind, f, rx_aoa,
                     pkt.trailer[3][15:0]));
    $fwrite(fd, "%s,%0d,%s,%0d,%04h,%0d,%0d,%0d,%0d,%0d,%.4f,%.4f,%0d\n", point, seed, kind, f,
            pkt.flags(), pkt.aoa_clip(), $signed(rx_aoa[15:0]), $signed(rx_aoa[31:16]),
            rx_info[15:0], rx_info[31:16], theta_deg, aoa_offset_deg, $signed(cal));
    note($sformatf("%s frame %0d at %.2f degrees: flags %h, PDOA %0d, ANGLE %0d (%.2f degrees), MAG0 %0d, MAG1 %0d",
                   kind, f, theta_deg, pkt.flags(), $signed(rx_aoa[15:0]),
                   $signed(rx_aoa[31:16]), real'($signed(rx_aoa[31:16])) * 360.0 / 65536.0,
                   rx_info[15:0], rx_info[31:16]));
  endtask

  // A calibration run with LOAD on broadside at cal_snr_db, then frames at
  // angles drawn uniformly within +-60 degrees at snr_db.
  task automatic test_aoa();
    mub_tb_tx_vec vec;
    mub_tb_rx_pkt pkt;
    logic [31:0]  status, result, cal;
    int           fd, measured, sent, limit;
    real          phase_0;
    vec = new({vec_dir, "/", vec_name});
    if (vec_name == "" || !vec.load()) begin
      $display("TEST FAILED");
      $fatal(1, "vector set '%s' unreadable", vec_name);
    end
    read_session(vec);
    fd = $fopen(csv_path, "w");
    if (fd == 0) begin
      $display("TEST FAILED");
      $fatal(1, "cannot write '%s'", csv_path);
    end
    aoa_packets = 1'b1;
    load_session(0, vec);
    take_channel();
    phase_0        = 360.0 * chan_rng.uniform();
    aoa_offset_deg = -180.0 + 360.0 * chan_rng.uniform();
    channel[1].set_ports(AOA_SPACING, carrier_ratio * 0.9984, phase_0 * PI / 180.0,
                         (phase_0 + aoa_offset_deg) * PI / 180.0);
    note($sformatf("AoA run %s: %0d frames at %.1f dB per sample, N_seg %0d, port %0d, RF offset %.2f degrees, A %.3f ppm, B %.3f ppm",
                   point, frames, snr_db, n_seg, aoa_port, aoa_offset_deg, ppm_a, ppm_b));

    // B in single mode on the run's port, AoA frames
    mac[1].shadow.rx_continuous = 1'b0;
    mac[1].shadow.antenna       = aoa_port;
    mac[1].shadow.ant_delay[0]  = 16'(rng.next());
    mac[1].shadow.ant_delay[1]  = 16'(rng.next());
    mac[1].shadow.aoa_mode      = 1'b1;
    load_session(1, vec);
    apb[1].write(REG_FP_CTRL, FP_CTRL_STS);

    // calibration on broadside, until the run completes
    apb[1].write(REG_AOA_CAL_CTRL, 32'(aoa_log2n) << AOA_CAL_LOG2N | 32'(1) << AOA_CAL_LOAD
                 | 32'(1) << AOA_CAL_START);
    sent  = 0;
    limit = 3 << aoa_log2n;
    do begin
      aoa_draw(vec, 0.0, cal_snr_db);
      aoa_frame(vec, $sformatf("calibration frame %0d", sent), pkt);
      if (pkt != null) aoa_write(fd, "cal", sent, pkt, 0.0, 16'h0);
      sent++;
      repeat (100) wait_clock(1);
      apb[1].read(REG_STATUS, status);
    end while (status[STATUS_AOA_BUSY] && sent < limit);
    apb[1].read(REG_AOA_CAL_RES, result);
    apb[1].read(REG_AOA_CAL, cal);
    if (status[STATUS_AOA_BUSY] || !result[AOA_RES_DONE] || cal[15:0] !== result[15:0])
      fail($sformatf("calibration run after %0d frames: STATUS %h, AOA_CAL_RES %h, AOA_CAL %h",
                     sent, status, result, cal));
    $fwrite(fd, "%s,%0d,calres,%0d,%08h,0,%0d,%0d,0,0,0.0000,%.4f,%0d\n", point, seed, sent,
            result, $signed(result[15:0]), result[23:16], aoa_offset_deg, $signed(cal[15:0]));
    note($sformatf("calibration run: %0d frames, MEAN %0d (%.2f degrees against %.2f), COHERENCE %0d",
                   sent, $signed(result[15:0]), real'($signed(result[15:0])) * 360.0 / 65536.0,
                   aoa_offset_deg, result[23:16]));

    // frames at random angles
    measured = 0;
    for (int f = 0; f < frames; f++) begin
      real theta;
      theta = -AOA_MAX_DEG + 2.0 * AOA_MAX_DEG * chan_rng.uniform();
      aoa_draw(vec, theta, snr_db);
      aoa_frame(vec, $sformatf("frame %0d", f), pkt);
      if (pkt == null) continue;
      aoa_write(fd, "angle", f, pkt, theta, cal[15:0]);
      measured++;
    end
    $fclose(fd);
    if (measured != frames) fail($sformatf("%0d of %0d frames measured", measured, frames));
  endtask

  // ===========================================================================
  // Main sequence
  // ===========================================================================
  initial begin
    sts_packets = 1'b1;
    start_bench();
    fork
      frame_end_watch();
      rx_checker();
      watchdog();
    join_none

    start_devices();

    case (test_name)
      "sts":   test_sts();
      "aoa":   test_aoa();
      default: fail($sformatf("unknown test '%s'", test_name));
    endcase

    repeat (200) @(posedge dev_a.clk);
    if (mac[0].expected.size() != 0)
      fail($sformatf("%0d TX commands without a status record", mac[0].expected.size()));
    finish_test();
  end

endmodule
