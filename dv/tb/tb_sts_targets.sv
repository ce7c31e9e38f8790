// =============================================================================
// tb_sts_targets.sv : STS check measurements over many frames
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
      default: fail($sformatf("unknown test '%s'", test_name));
    endcase

    repeat (200) @(posedge dev_a.clk);
    if (mac[0].expected.size() != 0)
      fail($sformatf("%0d TX commands without a status record", mac[0].expected.size()));
    finish_test();
  end

endmodule
