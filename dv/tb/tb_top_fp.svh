// =============================================================================
// tb_top_fp.svh : first-path timestamps of low-level noise-free paths
// =============================================================================

  // ===========================================================================
  // Timestamps of a noise-free path under 8 ADC steps
  // ===========================================================================
  // A's frames reach B over one path with no noise, B's AGC off and
  // GAIN_MANUAL at unity gain, so that the tap amplitude is the path's level
  // in units of the DAC's 10 steps. With +path_level, +path_fraction and
  // +path_phase the first +path_frames frames (one unless set) place the
  // path exactly: its level, its delay past B's ADC sample grid in samples
  // and its carrier phase at the ADC. The other frames draw a level from +levels (two amplitudes), a delay
  // of 20 to 30 ns and a phase. Each frame's fraction and phase are printed
  // so that it can be rebuilt in dv/scripts/fp_quantized_cases.py.
  //
  // Every frame must be delivered whole with the RX timestamp of the path
  // within half a sample, as in top_rx_ts_clean. A single path is its own
  // peak, so FP_OFFSET is B[r] of the first-path search, at most one sample,
  // and the same half sample is allowed over it.
  localparam int  LOW_TS_LIMIT   = 32;
  localparam int  LOW_UNITY_WORD = 30;
  localparam real LOW_DAC_STEPS  = 10.0;

  task automatic test_rx_ts_low_level();
    string        names[$];
    string        level_text[$];
    mub_tb_tx_vec vecs[$];
    string        level_list;
    real          level_low;
    real          level_high;
    real          fixed_level;
    real          fixed_fraction;
    real          fixed_phase;
    bit           fixed;
    int           fixed_frames;
    int           frames;
    real          sample_ns;
    real          grid_ns;
    longint       worst;
    logic [31:0]  agc_word;
    vec_names(names);
    foreach (names[i]) vecs.push_back(load_vec(names[i]));
    if (!$value$plusargs("frames=%d", frames)) frames = vecs.size();
    if (!$value$plusargs("levels=%s", level_list)) level_list = "0.4,0.8";
    split_list(level_list, level_text);
    if (level_text.size() != 2) fail($sformatf("low-level test: +levels=%s is not two levels",
                                               level_list));
    level_low  = level_text.size() > 0 ? level_text[0].atoreal() : 0.4;
    level_high = level_text.size() > 1 ? level_text[1].atoreal() : level_low;
    fixed = $value$plusargs("path_level=%f", fixed_level);
    if (fixed && (!$value$plusargs("path_fraction=%f", fixed_fraction)
                  || !$value$plusargs("path_phase=%f", fixed_phase)))
      fail("low-level test: +path_level needs +path_fraction and +path_phase");
    if (!$value$plusargs("path_frames=%d", fixed_frames)) fixed_frames = 1;
    if (channel[1].noise_on) fail("low-level test: the channel to B carries noise");
    if (channel[1].cfo_ghz != 0.0 || dev_a.clk_period != dev_b.clk_period)
      fail("low-level test: the path's fraction and phase need the devices on one frequency");

    // B's ADC samples lie on this grid, which the channel's source samples
    // reach grid_ns after their own start
    sample_ns = dev_b.clk_period / 3.0;
    grid_ns   = dev_b.clk_t0 - channel[1].src_t0;

    rx_take_channel();
    rx_source.relay_on = 1'b1;
    mac[1].shadow.rx_continuous = 1'b1;
    mac[1].shadow.n_cir         = 8;
    configure(1, 3, 0, 16);
    apb[1].read_expect(REG_FP_CTRL, FP_CTRL_RESET);
    agc_word = 32'(LOW_UNITY_WORD) << 24 | 32'h0020_8000;
    apb[1].write(REG_AGC_CTRL, agc_word);
    apb[1].read_expect(REG_AGC_CTRL, agc_word);
    mac[1].rx_start();
    worst = 0;

    for (int f = 0; f < frames; f++) begin
      mub_tb_tx_vec vec;
      mub_tb_rx_pkt pkt;
      string        label;
      real          level;
      real          delay_ns;
      real          phase;
      real          fraction;
      real          adc_phase;
      int           first_log;
      longint       start;
      logic [39:0]  expected;
      longint       error;
      logic [31:0]  ts_lo;
      logic [31:0]  ts_hi;
      vec   = vecs[f % vecs.size()];
      label = $sformatf("frame %0d (%s)", f + 1, names[f % vecs.size()]);

      // a new path while the channel is quiet
      if (fixed && f < fixed_frames) begin
        int whole;
        level    = fixed_level;
        whole    = int'($ceil((20.0 - grid_ns) / sample_ns - fixed_fraction));
        delay_ns = grid_ns + (real'(whole) + fixed_fraction) * sample_ns;
        phase    = fixed_phase - channel[1].phase0;
      end else begin
        level    = level_low + (level_high - level_low) * rng.uniform();
        delay_ns = 20.0 + 10.0 * rng.uniform();
        phase    = 2.0 * PI * rng.uniform();
      end
      channel[1].clear_taps();
      channel[1].add_tap(delay_ns, level, phase);
      fraction  = (delay_ns - grid_ns) / sample_ns;
      fraction -= $floor(fraction);
      adc_phase = phase + channel[1].phase0;
      adc_phase -= 2.0 * PI * $floor(adc_phase / (2.0 * PI));
      note($sformatf({"%s: path at %.4f ns, %.6f sample past the ADC grid, phase %.6f rad ",
                      "at the ADC, level %.6f (%.3f ADC steps)"}, label, delay_ns, fraction,
                     adc_phase, level, level * LOW_DAC_STEPS));

      first_log = rx_source.starts.size();
      send_and_check(0, vec);
      if (rx_source.starts.size() <= first_log) begin
        fail($sformatf("%s: the frame was not relayed", label));
        continue;
      end
      start = rx_source.starts[first_log];
      wait_rx_packet(20000, pkt);
      if (pkt == null) begin
        fail($sformatf("%s: no packet from B", label));
        continue;
      end
      if (dev_b.gain !== 6'(LOW_UNITY_WORD)) fail($sformatf("%s: gain word %0d", label,
                                                            dev_b.gain));
      rx_check_whole(label, pkt, vec, mac[1].generation, 16'h0);

      // timestamp against the path's SFD reference
      expected = rx_map.time_at(arrival_ns(dev_a, start + vec.sfd_offset, delay_ns));
      error    = time_diff(pkt.timestamp(), expected);
      if (error > worst || -error > worst) worst = error < 0 ? -error : error;
      note($sformatf("%s: FP_OFFSET %0d, timestamp error %0d units", label, pkt.fp_offset(),
                     error));
      if (error > LOW_TS_LIMIT || error < -LOW_TS_LIMIT)
        fail($sformatf("%s: RX timestamp %h, %0d units from the path's SFD reference at %h",
                       label, pkt.timestamp(), error, expected));
      if (pkt.fp_offset() > 64 + LOW_TS_LIMIT)
        fail($sformatf("%s: FP_OFFSET %0d, a single path gives 0 to %0d", label,
                       pkt.fp_offset(), 64 + LOW_TS_LIMIT));

      // RX_TS registers hold the packet's timestamp and offset
      apb[1].read(REG_RX_TS_LO, ts_lo);
      apb[1].read(REG_RX_TS_HI, ts_hi);
      if ({ts_hi[7:0], ts_lo} !== pkt.timestamp() || int'(ts_hi[31:16]) != pkt.fp_offset()
          || ts_hi[8] !== 1'b0)
        fail($sformatf("%s: RX_TS_HI %h, RX_TS_LO %h for the packet's %h and FP_OFFSET %0d",
                       label, ts_hi, ts_lo, pkt.timestamp(), pkt.fp_offset()));
      cover_hit("rx_ts_low_level_frame");
    end
    note($sformatf("low-level timestamps: %0d frames, largest error %0d units", frames, worst));
  endtask
