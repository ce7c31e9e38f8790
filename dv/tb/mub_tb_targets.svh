// =============================================================================
// mub_tb_targets.svh : channel, received power and checkers of the target benches
// =============================================================================

  // ===========================================================================
  // Environment
  // ===========================================================================
  // Only the path from A to B carries a signal. A listens to nothing.
  mub_tb_rng            chan_rng;
  real                  first_delay_ns;

  function automatic void build_env();
    build_agents();
    chan_rng = new_channel(1);
    front[0] = new("A", vifs[0], null);
    front[1] = new("B", vifs[1], channel[1]);
  endfunction

  // A fresh delay and fresh phases for every frame. The first path lies
  // uniformly in 20 to 30 ns, so its sub-sample part is uniform.
  function automatic void draw_channel();
    real three_tap_db[3];
    real three_tap_samples[3];
    three_tap_db      = '{0.0, -3.0, -6.0};
    three_tap_samples = '{0.0, 3.0, 8.0};
    first_delay_ns    = 20.0 + 10.0 * chan_rng.uniform();
    channel[1].clear_taps();
    case (profile)
      "first_path": begin
        channel[1].add_tap(first_delay_ns, 0.5, 2.0 * PI * chan_rng.uniform());
        channel[1].add_tap(first_delay_ns + 10.0, 1.0, 2.0 * PI * chan_rng.uniform());
        channel[1].normalise();
      end
      "three_tap": begin
        foreach (three_tap_db[i])
        channel[1].add_tap(first_delay_ns + three_tap_samples[i] * SAMPLE_PERIOD_NS, $pow(
                        10.0, three_tap_db[i] / 20.0), 2.0 * PI * chan_rng.uniform());
        channel[1].normalise();
      end
      "single": channel[1].add_tap(first_delay_ns, 1.0, 2.0 * PI * chan_rng.uniform());
      default: begin
        $display("TEST FAILED");
        $fatal(1, "unknown channel profile '%s'", profile);
      end
    endcase
    set_channel_offsets(1);
  endfunction

  // ===========================================================================
  // Signal power at the receiver
  // ===========================================================================
  // Mean noiseless power per sample at B's ADC input over one section of
  // the frame, from the vector's samples through the drawn taps and pulse.
  function automatic real section_power(mub_tb_tx_vec vec, int start);
    mub_tb_dac_mon fake;
    mub_tb_channel path;
    int skip, count, used;
    real sum, re, im, offset, ts;
    skip  = vec.dac_re.size() - vec.samples;
    count = vec.samples - start;
    if (count > 16000) count = 16000;
    fake = new("power", dev_a);
    for (int i = 0; i < count; i++) begin
      fake.ring_re[i] = real'(vec.dac_re[skip+start+i]);
      fake.ring_im[i] = real'(vec.dac_im[skip+start+i]);
    end
    fake.samples_seen = longint'(count);
    fake.last_active  = longint'(count) - 1;
    path              = new(fake, 0.0, dev_a.clk_period, chan_rng);
    path.tap_delay    = channel[1].tap_delay;
    path.tap_re       = channel[1].tap_re;
    path.tap_im       = channel[1].tap_im;
    ts                = dev_a.clk_period / 3.0;
    offset            = chan_rng.uniform();
    sum               = 0.0;
    used              = 0;
    for (int i = 16; i < count - 16; i++) begin
      path.sample_at(first_delay_ns + (real'(i) + offset) * ts, re, im);
      sum += re * re + im * im;
      used++;
    end
    return sum / real'(used);
  endfunction

  // ===========================================================================
  // Checkers
  // ===========================================================================
  mub_tb_rx_pkt rx_done_b[$];
  bit           sts_packets;
  bit           aoa_packets;

  // packet format of every packet from B, STS packets allowed with sts_packets
  task automatic rx_checker();
    mub_tb_rx_pkt pkt;
    forever begin
      wait_clock(1);
      while (sink[1].packets.size() > 0) begin
        pkt = sink[1].packets.pop_front();
        check_rx_format("B", pkt, sts_packets, aoa_packets);
        rx_done_b.push_back(pkt);
      end
    end
  endtask

  task automatic frame_end_watch();
    int seen;
    seen = 0;
    forever begin
      wait_clock(0);
      if (mon[0].frame_count != seen) begin
        seen = mon[0].frame_count;
        mac[0].frame_ended();
      end
    end
  endtask
