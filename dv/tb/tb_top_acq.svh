// =============================================================================
// tb_top_acq.svh : acquisition clock of frames placed after reset
// =============================================================================

  // ===========================================================================
  // Confirmation on pair 1 at fixed offsets after reset
  // ===========================================================================
  // For each +acq_offsets entry N, device B is reset, configured and given
  // RX_START in clock 300 of its own count, clock 0 being the clock in which
  // i_rst_n rises. The frame's first sample reaches B's ADC port in clock N,
  // +acq_frac of a sample after lane 0, over one path at unit amplitude and
  // zero phase, so the chips reach the ADC at +-10 steps. B's amplifier has
  // unity gain at GAIN_MANUAL 32 in this test, and the noise is set by
  // +snr_db.
  //
  // Each frame must be confirmed on pair 1 (interface specification 5.5)
  // and delivered whole. The specification names the pair but not the
  // clock within it, so ACQ_CONFIRM_CLOCKS is the latency of the frames at
  // neighbouring offsets, which was the same for every frame confirmed on
  // pair 1 in sweeps of N. The pair itself is also found from the frame's
  // timing (rx_acq_pair). The clock of RX_ACQ is the clock before o_irq
  // rises, with RX_ACQ the only enabled cause.
  //
  // The noise generator of the channel is seeded again from the test's seed
  // in the last clock of reset, and the register accesses have no idle
  // clocks, so the samples at B depend only on the seed and the offset and
  // not on the order of the list.
  localparam int ACQ_RX_START       = 300;
  localparam int ACQ_CONFIRM_CLOCKS = 1408;

  task automatic test_rx_acq_confirm();
    string        names[$];
    string        offset_list;
    string        offset_items[$];
    int           offsets[$];
    real          frac;
    int           late;
    mub_tb_tx_vec vec;
    vec_names(names);
    vec = load_vec(names[0]);
    if (!$value$plusargs("acq_offsets=%s", offset_list)) offset_list = "";
    split_list(offset_list, offset_items);
    foreach (offset_items[i]) offsets.push_back(int'(parse_number(offset_items[i])));
    if (offsets.size() == 0) fail("acquisition test needs +acq_offsets");
    if (!$value$plusargs("acq_frac=%f", frac)) frac = 0.81;
    if (!channel[1].noise_on) fail("acquisition test: the channel to B carries no noise");
    note($sformatf("acquisition: %0d frames, %.2f sample past the grid, noise %.3f steps RMS a rail",
                   offsets.size(), frac, channel[1].noise_sigma));

    rx_take_channel();
    apb[1].idle_max    = 0;
    channel[1].phase0  = 0.0;
    channel[1].cfo_ghz = 0.0;
    late               = 0;

    // unity gain at GAIN_MANUAL 32
    front[1].gain_db_at_zero = -32.0 * front[1].gain_db_step;

    foreach (offsets[f]) begin
      string           label;
      longint unsigned clock_0;
      real             arrive_ns;
      real             sample_ns;
      real             delay_ns;
      longint          start;
      longint          next_index;
      int              acq_clock;
      int              expected;
      int              pair;
      longint          residual;
      logic [31:0]     events;
      mub_tb_rx_pkt    pkt;
      label = $sformatf("offset %0d", offsets[f]);
      if (offsets[f] < 720) begin
        fail($sformatf("%s: ahead of the search's opening in clock 720", label));
        continue;
      end

      // B reset with fresh noise and amplifier state
      while (!rx_source.idle()) @(posedge dev_a.clk);
      set_reset(1, 1'b0);
      repeat (8) @(posedge dev_b.clk);
      @(negedge dev_b.clk);
      channel[1].rng      = new(seed);
      front[1].gain_known = 1'b0;
      @(posedge dev_b.clk);
      set_reset(1, 1'b1);
      clock_0 = dev_b.cycle;
      mac[1].reset_model();
      rx_done_b.delete();

      // path and frame start for the chosen arrival
      sample_ns = dev_a.clk_period / 3.0;
      arrive_ns = dev_b.edge_time(clock_0 + longint'(offsets[f])) + frac * dev_b.clk_period / 3.0;
      start     = longint'($floor((arrive_ns - dev_a.clk_t0 - 20.0) / sample_ns));
      delay_ns  = arrive_ns - dev_a.clk_t0 - real'(start) * sample_ns;
      channel[1].clear_taps();
      channel[1].add_tap(delay_ns, 1.0, 0.0);
      next_index = rx_source.samples_seen + rx_source.play_re.size();
      if (start <= next_index + 30) begin
        fail($sformatf("%s: frame start %0d already passed", label, start));
        continue;
      end
      rx_source.pause(int'(start - next_index));
      rx_source.play(vec, 1.0);
      rx_map.capture();

      // settings, then RX_START in clock 300
      mac[1].shadow.rate           = vec.rate;
      mac[1].shadow.mhr_len        = vec.mhr_len;
      mac[1].shadow.n_rep          = vec.n_rep;
      mac[1].shadow.n_cir          = 8;
      mac[1].shadow.carrier_halves = 13;
      mac[1].shadow.rx_continuous  = 1'b0;
      mac[1].shadow.listen_timeout = '0;
      mac[1].write_shadow();
      mac[1].commit();
      apb[1].write(REG_AGC_CTRL, 32'h2020_8000);
      apb[1].write(REG_IRQ_ENABLE, 32'(1) << IRQ_RX_ACQ);
      if (dev_b.cycle >= clock_0 + ACQ_RX_START - 1) begin
        fail($sformatf("%s: settings took until clock %0d", label, dev_b.cycle - clock_0));
        continue;
      end
      while (dev_b.cycle < clock_0 + ACQ_RX_START - 1) @(posedge dev_b.clk);
      mac[1].rx_start();
      if (apb[1].access_time != 40'(192 * ACQ_RX_START))
        fail($sformatf("%s: RX_START in clock %0d", label, apb[1].access_time / 192));

      // first clock of o_irq
      while (dev_b.irq !== 1'b1 && dev_b.dev_time < 40'(192 * (offsets[f] + 4000)))
        @(posedge dev_b.clk);
      if (dev_b.irq !== 1'b1) begin
        fail($sformatf("%s: no RX_ACQ by clock %0d", label, offsets[f] + 4000));
        rx_source.play_re.delete();
        rx_source.play_im.delete();
        rx_source.play_level.delete();
        rx_source.play_first.delete();
        continue;
      end
      acq_clock = int'(dev_b.dev_time / 192) - 1;
      apb[1].read(REG_IRQ_STATUS, events);
      apb[1].write(REG_IRQ_STATUS, events);
      if (!events[IRQ_RX_ACQ]) fail($sformatf("%s: IRQ_STATUS %h", label, events));

      // confirmation on pair 1
      expected = offsets[f] + ACQ_CONFIRM_CLOCKS;
      pair     = rx_acq_pair(40'(192 * longint'(acq_clock)), start, residual);
      note($sformatf("%s: path at %.4f ns, RX_ACQ in clock %0d (%0d after the first sample), pair %0d",
                     label, delay_ns, acq_clock, acq_clock - offsets[f], pair));
      if (acq_clock != expected || pair != 1) begin
        fail($sformatf("%s: RX_ACQ in clock %0d, expected clock %0d (confirmed on pair %0d, expected 1)",
                       label, acq_clock, expected, pair));
        late++;
      end else cover_hit("rx_acq_confirm_pair_1");

      // the whole frame
      wait_rx_packet(40000, pkt);
      if (pkt == null) fail($sformatf("%s: no packet from B", label));
      else rx_check_whole(label, pkt, vec, mac[1].generation, 16'h0);
      rx_wait_state(label, STATE_IDLE);
      if (rx_done_b.size() != 0) begin
        fail($sformatf("%s: %0d further packets from B", label, rx_done_b.size()));
        rx_done_b.delete();
      end
    end
    note($sformatf("acquisition: %0d of %0d frames off the expected clock", late,
                   offsets.size()));
  endtask
