// =============================================================================
// tb_top_aoa.svh : top-level tests of angle-of-arrival frames
// =============================================================================

  // ===========================================================================
  // Geometry and error budget
  // ===========================================================================
  // The channel's ports are half a wavelength apart, which AOA_CFG's reset
  // value of 2.0 matches. A test may write another SPACING to B.
  localparam real         AOA_SPACING       = 0.5;
  localparam real         AOA_UNITS         = 65536.0;
  localparam real         AOA_K_SIGMA       = 5.0;
  // 1.8 kHz of residual carrier offset over the 5,120 samples between the
  // two segments of an N_seg 2 frame, in 2^-16 cycle
  localparam real         AOA_CFO_PDOA      = 605.0;
  localparam real         AOA_RAW_SLACK     = 16.0;
  localparam real         AOA_ANGLE_SLACK   = 24.0;
  localparam real         AOA_MAG_EST       = 1.068;
  // loss of a path away from the lag, 1.2 dB at a quarter sample and 2.5 dB
  // at a half (AoA unit description, section 3), taken as 5 dB per sample
  localparam real         AOA_MAG_DB_PER_SAMPLE = 5.0;
  localparam int          AOA_SWITCH_LEAD   = 512;
  localparam int          AOA_FE_SAMPLES    = 21;
  localparam int          AOA_SFD_SLACK     = 3;

  typedef struct {
    real theta_deg;
    bit  invalid;
    bit  aoa_frame;
    int  cal_phase;
    real cal_slack;
    int  n_seg;
    int  port;
  } aoa_expect_t;

  typedef struct {
    longint index;
    logic   value;
  } aoa_change_t;

  aoa_change_t aoa_changes[$];
  logic        aoa_sel_last;
  logic [15:0] aoa_spacing_word = AOA_CFG_RESET[15:0];
  real         aoa_chip_power;
  real         aoa_pair_gain;

  // ===========================================================================
  // Port watch
  // ===========================================================================
  // Every change of B's o_ant_sel with the index of the first clock that
  // shows it. A process woken by an edge reads the port and the device time
  // of the clock that this edge ends.
  task automatic aoa_switch_watch();
    aoa_sel_last = dev_b.ant_sel;
    forever begin
      @(posedge dev_b.clk);
      if (dev_b.ant_sel !== aoa_sel_last) begin
        aoa_changes.push_back('{index: longint'(dev_b.dev_time[39:6]), value: dev_b.ant_sel});
        aoa_sel_last = dev_b.ant_sel;
      end
    end
  endtask

  // ===========================================================================
  // Channel and expectations
  // ===========================================================================
  // Mean DAC power of the first segment's chips, and the smallest mean level
  // of the two samples of a chip's pair sum over every sub-sample delay
  function automatic void aoa_measure_vector(mub_tb_tx_vec vec);
    int  skip, first;
    real sum, best, level, lowest;
    skip  = vec.dac_re.size() - vec.samples;
    first = skip + vec.sfd_offset + 1024;
    sum   = 0.0;
    for (int i = 0; i < 4096; i++)
      sum += real'(vec.dac_re[first+i] ** 2 + vec.dac_im[first+i] ** 2);
    aoa_chip_power = sum / 4096.0;
    lowest         = 2.0;
    for (int f = 0; f < 64; f++) begin
      best = 0.0;
      for (int k = -4; k <= 6; k++) begin
        real tau;
        tau   = real'(k) + real'(f) / 64.0;
        level = 0.5 * (channel[1].pulse_at(tau) + channel[1].pulse_at(tau - 1.0)
                       + channel[1].pulse_at(tau + 1.0) + channel[1].pulse_at(tau));
        if (level > best) best = level;
      end
      if (best < lowest) lowest = best;
    end
    aoa_pair_gain = lowest;
  endfunction

  // Both ports carry the path with their own RF phase, port 1 offset_deg
  // ahead of port 0.
  function automatic void aoa_channel(real offset_deg);
    real phase_0;
    phase_0 = 2.0 * PI * rng.uniform();
    channel[1].set_ports(AOA_SPACING, carrier_ratio * 0.9984, phase_0,
                         phase_0 + offset_deg * PI / 180.0);
    note($sformatf("AoA channel: ports %.3f wavelengths apart, port 1 %.2f degrees ahead of port 0",
                   AOA_SPACING, offset_deg));
  endfunction

  function automatic real aoa_wrap(real units);
    return units - AOA_UNITS * $floor((units + 32768.0) / AOA_UNITS);
  endfunction

  // port 1 less port 0 of the channel at the angle, in 2^-16 cycle
  function automatic real aoa_raw_units(real theta_deg);
    return aoa_wrap(AOA_UNITS * AOA_SPACING * $sin(theta_deg * PI / 180.0)
                    + AOA_UNITS * (channel[1].port_phase[1] - channel[1].port_phase[0])
                    / (2.0 * PI));
  endfunction

  // Phase deviation of one port's lag value over the given chips, in
  // radians. The channel's noise and the converter's rounding (about
  // 1/1,400 of the signal power per rail at the AGC's level) add.
  function automatic real aoa_phase_sigma(real chips);
    real sigma2, snr;
    sigma2 = aoa_chip_power / 1400.0;
    if (channel[1].noise_on) sigma2 += channel[1].noise_sigma ** 2;
    snr = chips * aoa_pair_gain ** 2 * aoa_chip_power / sigma2;
    return 1.0 / $sqrt(2.0 * snr);
  endfunction

  // Largest shift in samples between the path's place on the two ports'
  // segments: port 1's lead of up to 1/16 sample, and the drift of the
  // clocks over the distance between the segments' centres, or over the
  // half-spread of the frame's own segments with four
  function automatic real aoa_port_shift(int n_seg);
    real drift;
    drift = (ppm_a > ppm_b ? ppm_a - ppm_b : ppm_b - ppm_a) * 1.0e-6;
    return 1.0 / 16.0 + drift * 5120.0 * (n_seg == 2 ? 1.0 : 1.5);
  endfunction

  // Largest PDoA error of one frame, in 2^-16 cycle
  function automatic real aoa_budget(int n_seg);
    real sigma;
    sigma = $sqrt(2.0) * aoa_phase_sigma(2048.0 * real'(n_seg / 2)) * AOA_UNITS / (2.0 * PI);
    return AOA_K_SIGMA * sigma + (n_seg == 2 ? AOA_CFO_PDOA : 0.0) + AOA_RAW_SLACK;
  endfunction

  // the unit limits the sine to +-32,767 / 32,768
  function automatic real aoa_limit(real sine);
    if (sine > 32767.0 / 32768.0) return 32767.0 / 32768.0;
    if (sine < -32767.0 / 32768.0) return -32767.0 / 32768.0;
    return sine;
  endfunction

  function automatic real aoa_units_to_deg(real units);
    return units * 360.0 / AOA_UNITS;
  endfunction

  // ANGLE from a PDOA by the rules of the interface specification, 5.12.2,
  // in floating point, and whether the sine is limited
  function automatic real aoa_angle_of(int pdoa, output bit clip);
    longint product, s15;
    product = longint'(pdoa) * longint'(aoa_spacing_word);
    s15     = (product + 16384) >>> 15;
    clip    = s15 > 32767 || s15 < -32767;
    if (s15 > 32767) s15 = 32767;
    if (s15 < -32767) s15 = -32767;
    return $asin(real'(s15) / 32768.0) * AOA_UNITS / (2.0 * PI);
  endfunction

  function automatic aoa_expect_t aoa_expect(real theta_deg, int port, int n_seg,
                                             int cal_phase = 0, real cal_slack = 0.0);
    aoa_expect_t outcome;
    outcome.theta_deg = theta_deg;
    outcome.port      = port;
    outcome.n_seg     = n_seg;
    outcome.aoa_frame = 1'b1;
    outcome.invalid   = n_seg == 1;
    outcome.cal_phase = cal_phase;
    outcome.cal_slack = cal_slack;
    return outcome;
  endfunction

  // ===========================================================================
  // Checks
  // ===========================================================================
  // AoA fields of one STS packet, RX_AOA and RX_AOA_INFO
  task automatic aoa_check_result(string label, mub_tb_rx_pkt pkt, aoa_expect_t outcome);
    logic [31:0] rx_aoa, rx_info;
    int          pdoa, angle, mag_0, mag_1;
    real         expected, error, budget, sine, spread, low, high, from_pdoa, ratio, bound;
    bit          invalid, clip;
    apb[1].read(REG_RX_AOA, rx_aoa);
    apb[1].read(REG_RX_AOA_INFO, rx_info);
    pdoa    = int'($signed(rx_aoa[RX_AOA_PDOA+:16]));
    angle   = int'($signed(rx_aoa[RX_AOA_ANGLE+:16]));
    mag_0   = int'(rx_info[RX_AOA_MAG0+:16]);
    mag_1   = int'(rx_info[RX_AOA_MAG1+:16]);
    invalid = pkt.flags()[FLAG_AOA_INVALID];
    note($sformatf("%s: AoA %s, PDOA %0d, ANGLE %0d (%.2f degrees, true %.2f), CLIP %0b, MAG0 %0d, MAG1 %0d",
                   label, invalid ? "invalid" : "valid", pdoa, angle,
                   aoa_units_to_deg(real'(angle)), outcome.theta_deg, pkt.aoa_clip(), mag_0,
                   mag_1));
    if (angle != pkt.angle())
      fail($sformatf("%s: RX_AOA.ANGLE %0d, trailer ANGLE %0d", label, angle, pkt.angle()));

    if (!outcome.aoa_frame) begin
      if (rx_aoa !== 32'h0 || rx_info !== 32'h0 || invalid || pkt.aoa_clip() || pkt.angle() != 0)
        fail($sformatf("%s: AoA fields in a frame that is not an AoA frame: RX_AOA %h, RX_AOA_INFO %h, flags %h",
                       label, rx_aoa, rx_info, pkt.flags()));
      else cover_hit("aoa_fields_zero");
      return;
    end
    if (outcome.invalid) begin
      if (!invalid) fail($sformatf("%s: AOA_INVALID clear, expected set", label));
      if (rx_aoa !== 32'h0 || rx_info !== 32'h0 || pkt.aoa_clip())
        fail($sformatf("%s: invalid result with RX_AOA %h, RX_AOA_INFO %h, AOA_CLIP %0b", label,
                       rx_aoa, rx_info, pkt.aoa_clip()));
      if (invalid) cover_hit("aoa_invalid");
      return;
    end
    if (invalid) begin
      fail($sformatf("%s: AOA_INVALID on a frame that should give an angle", label));
      return;
    end

    // PDOA against the channel's phases less the calibration
    budget   = aoa_budget(outcome.n_seg) + outcome.cal_slack;
    expected = aoa_wrap(aoa_raw_units(outcome.theta_deg) - real'(outcome.cal_phase));
    error    = aoa_wrap(real'(pdoa) - expected);
    note($sformatf("%s: PDOA %0d against %.1f, error %.1f (%.2f degrees), budget %.1f", label,
                   pdoa, expected, error, aoa_units_to_deg(error), budget));
    if (error > budget || error < -budget)
      fail($sformatf("%s: PDOA %0d, expected %.1f within %.1f", label, pdoa, expected, budget));

    // ANGLE within the sines that the budget allows around the expected
    // PDOA, which is the geometry's when AOA_CAL holds the ports' RF offset
    sine   = expected / AOA_UNITS * real'(aoa_spacing_word) / 16384.0;
    spread = budget / AOA_UNITS * real'(aoa_spacing_word) / 16384.0;
    low    = aoa_limit(sine - spread);
    high   = aoa_limit(sine + spread);
    low    = $asin(low) * AOA_UNITS / (2.0 * PI) - AOA_ANGLE_SLACK;
    high   = $asin(high) * AOA_UNITS / (2.0 * PI) + AOA_ANGLE_SLACK;
    if (real'(angle) < low || real'(angle) > high)
      fail($sformatf("%s: ANGLE %0d (%.2f degrees), expected %.1f to %.1f for a PDOA of %.1f",
                     label, angle, aoa_units_to_deg(real'(angle)), low, high, expected));

    // ANGLE and AOA_CLIP follow from PDOA and SPACING
    from_pdoa = aoa_angle_of(pdoa, clip);
    if (real'(angle) - from_pdoa > AOA_ANGLE_SLACK || from_pdoa - real'(angle) > AOA_ANGLE_SLACK)
      fail($sformatf("%s: ANGLE %0d, PDOA %0d gives %.1f", label, angle, pdoa, from_pdoa));
    if (clip != pkt.aoa_clip())
      fail($sformatf("%s: AOA_CLIP %0b, PDOA %0d gives %0b", label, pkt.aoa_clip(), pdoa, clip));
    else if (clip) cover_hit("aoa_clip");

    // The two ports carry the path at one level. Port 1's lead and the
    // sampling drift between the two ports' segments move the path off the
    // lag by different amounts.
    bound = AOA_MAG_EST * $pow(10.0, AOA_MAG_DB_PER_SAMPLE * aoa_port_shift(outcome.n_seg) / 20.0)
            * (1.0 + AOA_K_SIGMA * aoa_phase_sigma(2048.0 * real'(outcome.n_seg / 2)));
    if (mag_0 == 0 || mag_1 == 0) begin
      fail($sformatf("%s: MAG0 %0d, MAG1 %0d on a valid frame", label, mag_0, mag_1));
    end else begin
      ratio = real'(mag_1) / real'(mag_0);
      if (ratio > bound || ratio < 1.0 / bound)
        fail($sformatf("%s: MAG1 / MAG0 = %.3f, expected within %.3f of 1", label, ratio,
                       bound));
    end
    cover_hit($sformatf("aoa_valid_seg_%0d_port_%0d", outcome.n_seg, outcome.port));
    if (outcome.theta_deg <= -59.0) cover_hit("aoa_angle_minus_60");
    if (outcome.theta_deg >= 59.0) cover_hit("aoa_angle_plus_60");
  endtask

  // o_ant_sel over one frame: the other port from x_s - 512 of the first
  // segment on it, back at the next segment on the frame's port (interface
  // specification, 5.12.1). sfd_index is the true arrival of the SFD
  // reference at B's ADC, in samples. The tracked sfd_idx may lie a few
  // samples from it, and the lane of x_s - 512 moves the change by up to two
  // samples. After an abort o_ant_sel must be back on the frame's port from
  // the clock of abort_index. Changes after the frame's last sample belong
  // to what follows it, such as a commit applied at the frame's end.
  function automatic void aoa_check_switch(string label, real sfd_index, aoa_expect_t outcome,
                                           longint abort_index = -1);
    int   segments[2];
    int   timed;
    int   expected;
    logic values[2];
    real  frame_end;
    frame_end = sfd_index + 1024.0 + 5120.0 * real'(outcome.n_seg - 1) + 4096.0;
    while (aoa_changes.size() > 0 && real'(aoa_changes[$].index) > frame_end)
      void'(aoa_changes.pop_back());
    timed = outcome.aoa_frame && outcome.n_seg > 1 ? 2 : 0;
    if (outcome.n_seg == 2) segments = '{0, 1};
    else segments = '{1, 3};
    values = '{1'(1 - outcome.port), 1'(outcome.port)};
    if (abort_index >= 0) timed = 1;
    expected = abort_index >= 0 ? 2 : timed;

    foreach (aoa_changes[i])
      note($sformatf("%s: o_ant_sel %b from sample %0d", label, aoa_changes[i].value,
                     aoa_changes[i].index));
    if (aoa_changes.size() != expected) begin
      fail($sformatf("%s: o_ant_sel changed %0d times in the frame, expected %0d", label,
                     aoa_changes.size(), expected));
      return;
    end
    for (int i = 0; i < timed; i++) begin
      real nominal, offset;
      nominal = sfd_index + 1024.0 + 5120.0 * real'(segments[i]) - real'(AOA_SWITCH_LEAD)
                + real'(AOA_FE_SAMPLES) + 3.0;
      offset  = real'(aoa_changes[i].index) - nominal;
      note($sformatf("%s: change %0d is %.1f samples from x_%0d - 488 of the true SFD reference",
                     label, i, offset, segments[i]));
      if (aoa_changes[i].value !== values[i])
        fail($sformatf("%s: o_ant_sel change %0d to %b, expected %b", label, i,
                       aoa_changes[i].value, values[i]));
      if (offset < -2.0 - real'(AOA_SFD_SLACK) || offset > real'(AOA_SFD_SLACK))
        fail($sformatf("%s: o_ant_sel change %0d %.1f samples from the clock after x_%0d - 512 reaches the front end's output",
                       label, i, offset, segments[i]));
    end
    if (abort_index >= 0) begin
      if (aoa_changes[1].value !== 1'(outcome.port) || aoa_changes[1].index != abort_index)
        fail($sformatf("%s: o_ant_sel %b from sample %0d after the abort, expected %b from %0d",
                       label, aoa_changes[1].value, aoa_changes[1].index, outcome.port,
                       abort_index));
      else cover_hit("aoa_switch_abort");
    end else if (timed == 2) begin
      cover_hit($sformatf("aoa_switch_seg_%0d", outcome.n_seg));
    end else begin
      cover_hit("aoa_switch_none");
    end
  endfunction

  // wait until B's o_ant_sel leaves the given port
  task automatic aoa_wait_port_change(string label, int port, int limit);
    int clocks;
    clocks = 0;
    while (dev_b.ant_sel === 1'(port) && clocks < limit) begin
      @(posedge dev_b.clk);
      clocks++;
    end
    if (dev_b.ant_sel === 1'(port))
      fail($sformatf("%s: o_ant_sel stayed on port %0d for %0d clocks", label, port, limit));
  endtask

  // arrival of the SFD reference at B's ADC, in samples of B's device time
  function automatic real aoa_sfd_index(longint start, int sfd_offset);
    logic [39:0] arrival;
    arrival = rx_map.time_at(arrival_ns(dev_a, start + sfd_offset, rx_first_path_ns()));
    return real'(longint'(arrival)) / 64.0;
  endfunction

  // ===========================================================================
  // Sessions and frames
  // ===========================================================================
  // B listens for AoA frames of the vector's session on the given port
  task automatic aoa_listen(sts_info_t info, int n_rep, int port, bit rearm = 0);
    mac[1].shadow.aoa_mode = 1'b1;
    sts_listen(info.key, info.v, info.code, n_rep, port, rearm);
  endtask

  task automatic aoa_start();
    fork
      aoa_switch_watch();
    join_none
    @(posedge dev_b.clk);
  endtask

  // One STS frame from A to B at the angle, and B's packet against the
  // expected outcome
  task automatic aoa_exchange(string label, mub_tb_tx_vec vec, sts_info_t info, bit expect_pass,
                              aoa_expect_t outcome, bit found = 1);
    mub_tb_dac_frame frame;
    mub_tb_rx_pkt    pkt;
    logic [31:0]     ctr;
    logic [39:0]     truth;
    ctr = mac[1].sts_active.rx_v[31:0];
    channel[1].set_angle(outcome.theta_deg * PI / 180.0);
    aoa_changes.delete();
    aoa_frame_check = outcome.aoa_frame;
    sts_send(vec, info, frame);
    sts_wait_packet(label, 20000, pkt);
    if (pkt == null) return;
    truth = sts_true_time(rx_source.starts[$], vec.sfd_offset);
    sts_check_packet(label, pkt, expect_pass, truth, ctr, info.n_seg, found);
    aoa_check_result(label, pkt, outcome);
    aoa_check_switch(label, aoa_sfd_index(rx_source.starts[$], vec.sfd_offset), outcome);
    mac[0].check_sts_state(label);
  endtask

  // every AoA register at its reset value
  task automatic aoa_check_reset_values(int d);
    logic [31:0] status;
    apb[d].read_expect(REG_RX_AOA, 32'h0);
    apb[d].read_expect(REG_RX_AOA_INFO, 32'h0);
    apb[d].read_expect(REG_AOA_CFG, AOA_CFG_RESET);
    apb[d].read_expect(REG_AOA_CAL, 32'h0);
    apb[d].read_expect(REG_AOA_CAL_CTRL, 32'h0);
    apb[d].read_expect(REG_AOA_CAL_RES, 32'h0);
    apb[d].read(REG_STATUS, status);
    if (status[STATUS_AOA_BUSY]) fail($sformatf("%s: STATUS %h after reset", name_of(d), status));
    apb[d].read(REG_RX_STS, status);
    if (status[RX_STS_AOA_INV] || status[RX_STS_AOA_CLIP])
      fail($sformatf("%s: RX_STS %h after reset", name_of(d), status));
  endtask

  // A read of AOA_CFG whose setup phase falls in the clock in which B's
  // reset rises completes in the first clock after it with the reset value.
  task automatic aoa_access_after_reset(int clocks);
    dev_b.rst_n <= 1'b0;
    repeat (clocks) @(posedge dev_b.clk);
    mac[1].reset_model();
    dev_b.rst_n   <= 1'b1;
    dev_b.psel    <= 1'b1;
    dev_b.penable <= 1'b0;
    dev_b.pwrite  <= 1'b0;
    dev_b.paddr   <= REG_AOA_CFG;
    dev_b.pwdata  <= 32'(rng.next());
    dev_b.pstrb   <= 4'h0;
    @(posedge dev_b.clk);
    if (dev_b.pready !== 1'b0) fail("B: PREADY high in the clock in which reset rises");
    if (dev_b.ant_sel !== 1'b0) fail("B: o_ant_sel not on port 0 of the reset bank");
    dev_b.penable <= 1'b1;
    @(posedge dev_b.clk);
    if (dev_b.pready !== 1'b1) fail("B: AOA_CFG read not accepted in the first clock after reset");
    else if (dev_b.prdata !== AOA_CFG_RESET || dev_b.pslverr !== 1'b0)
      fail($sformatf("B: AOA_CFG %h (PSLVERR %b) in the first clock after reset", dev_b.prdata,
                     dev_b.pslverr));
    else cover_hit("aoa_access_after_reset");
    dev_b.psel    <= 1'b0;
    dev_b.penable <= 1'b0;
    @(posedge dev_b.clk);
  endtask

  // the calibration run's outcome at completion
  task automatic aoa_wait_calibration(string label, int limit, output logic [31:0] result);
    int clocks;
    clocks = 0;
    while (dev_b.irq !== 1'b1 && clocks < limit) begin
      @(posedge dev_b.clk);
      clocks++;
    end
    if (dev_b.irq !== 1'b1) fail($sformatf("%s: no AOA_CAL_DONE interrupt", label));
    apb[1].read(REG_AOA_CAL_RES, result);
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================
  // AoA frames at the angles of +aoa_angles on the frame's port +aoa_port,
  // each against the channel's geometry. With +aoa_offset_deg the ports
  // differ in RF phase, and software writes that phase to AOA_CAL. With
  // +aoa_spacing (hexadecimal) software writes another SPACING.
  task automatic test_aoa_angles();
    string angle_list;
    string angles[$];
    int    port;
    real   offset_deg;
    int    cal_phase;
    sts_load_vecs();
    if (!$value$plusargs("aoa_angles=%s", angle_list)) angle_list = "-60,-30,0,30,60";
    if (!$value$plusargs("aoa_port=%d", port)) port = 0;
    if (!$value$plusargs("aoa_offset_deg=%f", offset_deg)) offset_deg = 0.0;
    if (!$value$plusargs("aoa_spacing=%h", aoa_spacing_word))
      aoa_spacing_word = AOA_CFG_RESET[15:0];
    split_list(angle_list, angles);
    if (angles.size() != sts_vecs.size()) begin
      fail($sformatf("angle test needs one STS frame per angle (%0d angles, %0d frames)",
                     angles.size(), sts_vecs.size()));
      return;
    end
    aoa_channel(offset_deg);
    aoa_measure_vector(sts_vecs[0]);
    aoa_listen(sts_infos[0], sts_vecs[0].n_rep, port);
    sts_sender(sts_infos[0], sts_vecs[0].n_rep);
    cal_phase = int'($floor(offset_deg / 360.0 * AOA_UNITS + 0.5));
    if (cal_phase != 0) apb[1].write(REG_AOA_CAL, 32'(cal_phase) & 32'hFFFF);
    if (aoa_spacing_word != AOA_CFG_RESET[15:0]) apb[1].write(REG_AOA_CFG, 32'(aoa_spacing_word));
    apb[1].read_expect(REG_AOA_CFG, 32'(aoa_spacing_word));
    foreach (sts_vecs[i]) begin
      real theta;
      void'($sscanf(angles[i], "%f", theta));
      aoa_exchange($sformatf("AoA frame %0d at %.1f degrees", i, theta), sts_vecs[i],
                   sts_infos[i], 1'b1, aoa_expect(theta, port, sts_infos[i].n_seg, cal_phase,
                                                  0.5));
    end
  endtask

  // A calibration run with LOAD on broadside over frames of ports that
  // differ in RF phase. A frame that fails its STS check inside the run
  // does not count. The frames that follow measure the angle with the
  // calibrated phase, and a second run without LOAD leaves AOA_CAL alone.
  // Vectors: 2^n + 5 consecutive frames, then one of another counter.
  task automatic test_aoa_calibration();
    mub_tb_tx_vec foreign;
    sts_info_t    foreign_info;
    logic [31:0]  status, result, cal, irq_status;
    int           log2n, frames, next, mean, port;
    real          offset_deg, budget, error, least;
    real          measured[3];
    sts_load_vecs();
    if (!$value$plusargs("aoa_log2n=%d", log2n)) log2n = 3;
    if (!$value$plusargs("aoa_port=%d", port)) port = 0;
    frames = 1 << log2n;
    if (sts_vecs.size() != frames + 6 || sts_infos[frames+5].v === sts_infos[frames+4].next_v) begin
      fail("calibration test needs 2^n + 5 consecutive frames and one of another counter");
      return;
    end
    foreign      = sts_vecs[frames+5];
    foreign_info = sts_infos[frames+5];
    offset_deg   = -180.0 + 360.0 * rng.uniform();
    aoa_channel(offset_deg);
    aoa_measure_vector(sts_vecs[0]);
    aoa_listen(sts_infos[0], sts_vecs[0].n_rep, port);
    sts_sender(sts_infos[0], sts_vecs[0].n_rep);
    apb[1].write(REG_IRQ_ENABLE, 32'(1) << IRQ_AOA_CAL_DONE);
    apb[1].write(REG_IRQ_STATUS, 32'h0000_07FF);

    // run with LOAD over 2^n frames on broadside
    apb[1].write(REG_AOA_CAL_CTRL, 32'(log2n) << AOA_CAL_LOG2N | 32'(1) << AOA_CAL_LOAD
                 | 32'(1) << AOA_CAL_START);
    apb[1].read(REG_STATUS, status);
    apb[1].read(REG_AOA_CAL_RES, result);
    apb[1].read_expect(REG_AOA_CAL_CTRL, 32'(log2n) << AOA_CAL_LOG2N | 32'(1) << AOA_CAL_LOAD);
    if (!status[STATUS_AOA_BUSY] || result[AOA_RES_DONE])
      fail($sformatf("STATUS %h, AOA_CAL_RES %h after START", status, result));
    next = 0;
    for (int f = 0; f < frames; f++) begin
      aoa_exchange($sformatf("calibration frame %0d", f), sts_vecs[next], sts_infos[next], 1'b1,
                   aoa_expect(0.0, port, sts_infos[next].n_seg));
      next++;

      // a frame of another counter fails and is not counted
      if (f == 0) begin
        aoa_expect_t outcome;
        mac[0].write_sts_tx_v(foreign_info.v);
        mac[0].commit();
        outcome         = aoa_expect(0.0, port, foreign_info.n_seg);
        outcome.invalid = 1'b1;
        aoa_exchange("frame of another counter inside the run", foreign, foreign_info, 1'b0,
                     outcome, 1'b0);
        mac[0].write_sts_tx_v(sts_infos[next].v);
        mac[0].commit();
      end
      if (f + 1 < frames) begin
        apb[1].read(REG_STATUS, status);
        if (!status[STATUS_AOA_BUSY] || dev_b.irq === 1'b1)
          fail($sformatf("calibration frame %0d of %0d: STATUS %h, o_irq %b", f, frames, status,
                         dev_b.irq));
      end
    end
    aoa_wait_calibration("calibration with LOAD", 200, result);
    apb[1].read(REG_STATUS, status);
    apb[1].read(REG_AOA_CAL, cal);
    apb[1].read(REG_IRQ_STATUS, irq_status);
    mean   = int'($signed(result[AOA_RES_MEAN+:16]));
    budget = aoa_budget(sts_infos[0].n_seg);
    error  = aoa_wrap(real'(mean) - aoa_raw_units(0.0));
    least  = $floor(256.0 * $cos(2.0 * PI * budget / AOA_UNITS)) - 2.0;
    note($sformatf("calibration with LOAD: AOA_CAL_RES %h, MEAN %0d against %.1f (%.2f degrees off), COHERENCE %0d, at least %.0f",
                   result, mean, aoa_raw_units(0.0), aoa_units_to_deg(error),
                   result[AOA_RES_COH+:8], least));
    if (!result[AOA_RES_DONE] || result[30:24] != 0)
      fail($sformatf("AOA_CAL_RES %h at completion", result));
    if (error > budget || error < -budget)
      fail($sformatf("calibration MEAN %0d, expected %.1f within %.1f", mean,
                     aoa_raw_units(0.0), budget));
    if (real'(result[AOA_RES_COH+:8]) < least)
      fail($sformatf("calibration COHERENCE %0d, every phase within %.1f gives at least %.0f",
                     result[AOA_RES_COH+:8], budget, least));
    if (cal !== {16'h0, result[15:0]})
      fail($sformatf("AOA_CAL %h after a run with LOAD, MEAN %h", cal, result[15:0]));
    if (status[STATUS_AOA_BUSY] || !irq_status[IRQ_AOA_CAL_DONE])
      fail($sformatf("STATUS %h, IRQ_STATUS %h after the run", status, irq_status));
    else cover_hit("aoa_cal_load");
    apb[1].write(REG_IRQ_STATUS, 32'(1) << IRQ_AOA_CAL_DONE);

    // angles measured with the calibrated phase
    measured = '{-45.0, 20.0, 60.0};
    foreach (measured[i]) begin
      aoa_exchange($sformatf("calibrated frame at %.1f degrees", measured[i]), sts_vecs[next],
                   sts_infos[next], 1'b1, aoa_expect(measured[i], port, sts_infos[next].n_seg,
                                                     mean, budget));
      next++;
    end

    // a run without LOAD
    apb[1].write(REG_AOA_CAL_CTRL, 32'(1) << AOA_CAL_LOG2N | 32'(1) << AOA_CAL_START);
    for (int f = 0; f < 2; f++) begin
      aoa_exchange($sformatf("run without LOAD, frame %0d", f), sts_vecs[next], sts_infos[next],
                   1'b1, aoa_expect(0.0, port, sts_infos[next].n_seg, mean, budget));
      next++;
    end
    aoa_wait_calibration("calibration without LOAD", 200, result);
    apb[1].read(REG_AOA_CAL, cal);
    error = aoa_wrap(real'(int'($signed(result[AOA_RES_MEAN+:16]))) - aoa_raw_units(0.0));
    if (!result[AOA_RES_DONE] || error > budget || error < -budget)
      fail($sformatf("AOA_CAL_RES %h after a run of two frames, expected MEAN %.1f within %.1f",
                     result, aoa_raw_units(0.0), budget));
    if (cal !== (32'(mean) & 32'hFFFF))
      fail($sformatf("AOA_CAL %h after a run without LOAD, loaded %h before", cal,
                     16'(mean)));
    else cover_hit("aoa_cal_no_load");
  endtask

  // One segment gives no angle: AOA_INVALID with the STS check passed and no
  // port change. Vectors: consecutive frames of one segment.
  task automatic test_aoa_nseg1();
    sts_load_vecs();
    aoa_channel(30.0);
    aoa_measure_vector(sts_vecs[0]);
    aoa_listen(sts_infos[0], sts_vecs[0].n_rep, 0);
    sts_sender(sts_infos[0], sts_vecs[0].n_rep);
    foreach (sts_vecs[i])
      aoa_exchange($sformatf("frame %0d of one segment", i), sts_vecs[i], sts_infos[i], 1'b1,
                   aoa_expect(20.0, 0, 1));
  endtask

  // A wrong key fails the STS check and gives AOA_INVALID while the ports
  // still follow the pattern, then the right key gives an angle. Vectors:
  // two consecutive frames.
  task automatic test_aoa_mismatch();
    aoa_expect_t outcome;
    sts_load_vecs();
    if (sts_vecs.size() < 2) begin
      fail("AoA mismatch test needs two consecutive frames");
      return;
    end
    aoa_channel(0.0);
    aoa_measure_vector(sts_vecs[0]);
    aoa_listen('{key: ~sts_infos[0].key, v: sts_infos[0].v, next_v: sts_infos[0].next_v,
                 code: sts_infos[0].code, n_seg: sts_infos[0].n_seg, advance: 0},
               sts_vecs[0].n_rep, 0);
    sts_sender(sts_infos[0], sts_vecs[0].n_rep);
    outcome         = aoa_expect(-35.0, 0, sts_infos[0].n_seg);
    outcome.invalid = 1'b1;
    aoa_exchange("AoA frame under a wrong key", sts_vecs[0], sts_infos[0], 1'b0, outcome, 1'b0);
    cover_hit("aoa_mismatch");

    mac[1].write_sts_key(sts_infos[0].key);
    mac[1].write_sts_tx_v(128'(rng.next()));
    mac[1].write_sts_rx_v(sts_infos[1].v);
    mac[1].commit();
    aoa_exchange("AoA frame under the right key", sts_vecs[1], sts_infos[1], 1'b1,
                 aoa_expect(-35.0, 0, sts_infos[1].n_seg));
  endtask

  // B aborts while on the other port: o_ant_sel is back on the frame's port
  // from the clock after the abort's access clock, and the packet carries
  // ABORTED, STS_FAIL and AOA_INVALID with zero fields. The next frame gives
  // an angle. Vectors: two consecutive frames of four segments.
  task automatic test_aoa_abort();
    mub_tb_dac_frame frame;
    mub_tb_rx_pkt    pkt;
    aoa_expect_t     outcome;
    logic [31:0]     ctr;
    logic [39:0]     truth;
    longint          abort_index;
    int              port;
    sts_load_vecs();
    if (sts_vecs.size() < 2 || sts_infos[0].n_seg != 4) begin
      fail("AoA abort test needs two consecutive frames of four segments");
      return;
    end
    if (!$value$plusargs("aoa_port=%d", port)) port = 1;
    aoa_channel(40.0);
    aoa_measure_vector(sts_vecs[0]);
    aoa_listen(sts_infos[0], sts_vecs[0].n_rep, port, 1'b1);
    sts_sender(sts_infos[0], sts_vecs[0].n_rep);

    ctr = mac[1].sts_active.rx_v[31:0];
    channel[1].set_angle(25.0 * PI / 180.0);
    aoa_changes.delete();
    aoa_frame_check = 1'b1;
    mac[0].tx_start(0);
    mac[0].advance_sts_tx(sts_infos[0].n_seg);
    aoa_wait_port_change("AoA frame to abort", port, frame_clocks(sts_vecs[0]));
    repeat (rng.range(10, 3000)) @(posedge dev_b.clk);
    if (dev_b.ant_sel !== 1'(1 - port)) fail("B left the other port before the abort");
    mac[1].abort();
    abort_index = longint'(apb[1].access_time[39:6]) + 3;
    sts_wait_packet("AoA frame aborted on the other port", 5000, pkt);
    mon[0].wait_frame(frame_clocks(sts_vecs[0]), frame);
    void'(compare_dac("A", frame, sts_vecs[0]));
    mac[0].check_tx_status(frame, sts_vecs[0].sfd_offset);
    if (pkt != null) begin
      outcome         = aoa_expect(25.0, port, 4);
      outcome.invalid = 1'b1;
      if (pkt.flags() != (16'(1) << FLAG_ABORTED | 16'(1) << FLAG_STS_FAIL
                          | 16'(1) << FLAG_AOA_INVALID))
        fail($sformatf("AoA frame aborted on the other port: flags %h", pkt.flags()));
      truth = sts_true_time(rx_source.starts[$], sts_vecs[0].sfd_offset);
      sts_check_packet("AoA frame aborted on the other port", pkt, 1'b0, truth, ctr, 4, 1'b0);
      aoa_check_result("AoA frame aborted on the other port", pkt, outcome);
      aoa_check_switch("AoA frame aborted on the other port",
                       aoa_sfd_index(rx_source.starts[$], sts_vecs[0].sfd_offset), outcome,
                       abort_index);
      cover_hit("aoa_abort_rx");
    end
    rx_wait_listen("after the AoA abort");
    mac[1].write_sts_rx_v(sts_infos[1].v);
    mac[1].commit();
    aoa_exchange("AoA frame after the abort", sts_vecs[1], sts_infos[1], 1'b1,
                 aoa_expect(-50.0, port, 4));
  endtask

  // B is reset while on the other port. It leaves no packet, o_ant_sel goes
  // to port 0 of the reset bank, an access in the first clock after reset
  // completes, every AoA register returns to its reset value and a finished
  // calibration result is cleared. The session loaded again gives an angle.
  // Vectors: three consecutive frames of four segments.
  task automatic test_aoa_reset();
    mub_tb_dac_frame frame;
    mub_tb_rx_pkt    pkt;
    logic [31:0]     result;
    sts_load_vecs();
    if (sts_vecs.size() < 3 || sts_infos[0].n_seg != 4) begin
      fail("AoA reset test needs three consecutive frames of four segments");
      return;
    end
    aoa_channel(-70.0);
    aoa_measure_vector(sts_vecs[0]);
    aoa_listen(sts_infos[0], sts_vecs[0].n_rep, 1);
    sts_sender(sts_infos[0], sts_vecs[0].n_rep);

    // a finished run of one frame and live values that reset must clear
    apb[1].write(REG_IRQ_ENABLE, 32'(1) << IRQ_AOA_CAL_DONE);
    apb[1].write(REG_AOA_CAL_CTRL, 32'(1) << AOA_CAL_START);
    aoa_exchange("AoA frame before the reset", sts_vecs[0], sts_infos[0], 1'b1,
                 aoa_expect(10.0, 1, 4));
    aoa_wait_calibration("run of one frame", 200, result);
    if (!result[AOA_RES_DONE]) fail($sformatf("AOA_CAL_RES %h after a run of one frame", result));
    apb[1].write(REG_AOA_CAL, 32'h0000_1234);
    apb[1].write(REG_AOA_CFG, 32'h0000_9000);

    // reset while on port 0, the other port
    mac[0].tx_start(0);
    mac[0].advance_sts_tx(sts_infos[1].n_seg);
    aoa_wait_port_change("AoA frame to reset", 1, frame_clocks(sts_vecs[1]));
    repeat (rng.range(10, 3000)) @(posedge dev_b.clk);
    if (dev_b.ant_sel !== 1'b0) fail("B left the other port before its reset");
    else cover_hit("aoa_reset_on_other_port");
    aoa_access_after_reset(rng.range(2, 20));
    rx_map.capture();
    aoa_check_reset_values(1);
    apb[1].read_expect(REG_FRAME_CFG, FRAME_CFG_RESET);
    apb[1].read_expect(REG_ACT_FRAME_CFG, FRAME_CFG_RESET);
    mon[0].wait_frame(frame_clocks(sts_vecs[1]), frame);
    void'(compare_dac("A", frame, sts_vecs[1]));
    mac[0].check_tx_status(frame, sts_vecs[1].sfd_offset);
    wait_rx_packet(5000, pkt);
    if (pkt != null) fail("B delivered a packet for an AoA frame cut by its reset");
    if (dev_b.ant_sel !== 1'b0) fail("B: o_ant_sel not on port 0 after its reset");

    aoa_listen(sts_infos[2], sts_vecs[2].n_rep, 1);
    aoa_exchange("AoA frame after the reset", sts_vecs[2], sts_infos[2], 1'b1,
                 aoa_expect(-15.0, 1, 4));
  endtask

  // Commits requested during AoA frames wait for their end: the first moves
  // B to port 1, the second clears AOA_MODE, so the third frame is an STS
  // frame without AoA fields. AOA_CAL written during the first frame's
  // preamble applies to that frame. Vectors: three consecutive frames.
  task automatic test_aoa_commit();
    mub_tb_rx_pkt    pkt;
    mub_tb_dac_frame frame;
    logic [31:0]     status;
    logic [31:0]     ctr;
    logic [39:0]     truth;
    aoa_expect_t     outcome;
    real             theta[3];
    int              ports[3];
    int              cal_phase;
    sts_load_vecs();
    if (sts_vecs.size() < 3) begin
      fail("AoA commit test needs three consecutive frames");
      return;
    end
    aoa_channel(0.0);
    aoa_measure_vector(sts_vecs[0]);
    aoa_listen(sts_infos[0], sts_vecs[0].n_rep, 0);
    sts_sender(sts_infos[0], sts_vecs[0].n_rep);
    theta     = '{-20.0, 45.0, 5.0};
    ports     = '{0, 1, 1};
    cal_phase = rng.range(-3000, 3000);

    for (int f = 0; f < 3; f++) begin
      string label;
      label  = $sformatf("frame %0d of the commit test", f);
      ctr    = mac[1].sts_active.rx_v[31:0];
      outcome = aoa_expect(theta[f], ports[f], sts_infos[f].n_seg, cal_phase);
      outcome.aoa_frame = f < 2;
      channel[1].set_angle(theta[f] * PI / 180.0);
      aoa_changes.delete();
      aoa_frame_check = outcome.aoa_frame;
      if (mac[0].sts_active.tx_v !== sts_infos[f].v) fail("commit test: A's TX_V out of step");
      mac[0].tx_start(0);
      mac[0].advance_sts_tx(sts_infos[f].n_seg);

      // in the preamble: a live write and a commit that must wait
      do apb[1].read(REG_STATUS, status); while (status[2:0] != STATE_RX_FRAME);
      if (f == 0) apb[1].write(REG_AOA_CAL, 32'(cal_phase) & 32'hFFFF);
      if (f < 2) begin
        mac[1].tx_busy = 1'b1;
        if (f == 0) mac[1].shadow.antenna = 1;
        else mac[1].shadow.aoa_mode = 1'b0;
        mac[1].write_shadow();
        mac[1].commit(1'b0);
        apb[1].read(REG_STATUS, status);
        if (!status[STATUS_PENDING]) fail($sformatf("%s: commit applied inside the frame", label));
        else cover_hit("aoa_commit_in_frame");
      end

      mon[0].wait_frame(frame_clocks(sts_vecs[f]), frame);
      void'(compare_dac("A", frame, sts_vecs[f]));
      mac[0].check_tx_status(frame, sts_vecs[f].sfd_offset);
      sts_wait_packet(label, 20000, pkt);
      if (pkt == null) return;
      truth = sts_true_time(rx_source.starts[$], sts_vecs[f].sfd_offset);

      // the bank model still holds the frame's bank, with the commit pending
      sts_check_packet(label, pkt, 1'b1, truth, ctr, sts_infos[f].n_seg);
      aoa_check_result(label, pkt, outcome);
      aoa_check_switch(label, aoa_sfd_index(rx_source.starts[$], sts_vecs[f].sfd_offset), outcome);
      if (f < 2) begin
        mac[1].tx_busy = 1'b0;
        mac[1].apply_pending();
        mac[1].wait_commit_applied();
      end
    end
  endtask

  // AOA_MODE without STS_MODE changes nothing: a data frame from A to B is
  // whole with no port change, RX_AOA stays zero, and A's STS frame sent
  // with AOA_MODE set matches the model. Vectors: a data frame and an STS
  // frame.
  task automatic test_aoa_no_sts();
    mub_tb_rx_pkt pkt;
    sts_load_vecs();
    if (sts_vecs.size() != 1 || data_vecs.size() != 1) begin
      fail("AOA_MODE test needs a data frame and an STS frame");
      return;
    end
    rx_take_channel();
    rx_source.relay_on = 1'b1;
    aoa_channel(75.0);
    channel[1].set_angle(40.0 * PI / 180.0);
    mac[1].shadow.aoa_mode = 1'b1;
    rx_listen(16);
    mac[0].shadow.aoa_mode = 1'b1;
    aoa_changes.delete();
    send_and_check(0, data_vecs[0]);
    rx_wait_packets(1, 20000);
    if (rx_done_b.size() == 0) begin
      fail("data frame under AOA_MODE: no packet from B");
    end else begin
      pkt = rx_done_b.pop_front();
      rx_check_whole("data frame under AOA_MODE", pkt, data_vecs[0], mac[1].generation, 16'h0);
      if (aoa_changes.size() != 0)
        fail($sformatf("data frame under AOA_MODE: o_ant_sel changed %0d times",
                       aoa_changes.size()));
      apb[1].read_expect(REG_RX_AOA, 32'h0);
      apb[1].read_expect(REG_RX_AOA_INFO, 32'h0);
      cover_hit("aoa_mode_without_sts");
    end

    // an STS frame from A with AOA_MODE set is the model's frame
    mac[0].write_sts_key(sts_infos[0].key);
    mac[0].write_sts_tx_v(sts_infos[0].v);
    mac[0].write_sts_rx_v(128'(rng.next()));
    mac[0].shadow.sts_mode = 1'b1;
    mac[0].shadow.sts_seg  = sts_infos[0].code;
    configure(0, mac[0].shadow.rate, 0, sts_vecs[0].n_rep);
    mac[1].command(CMD_RX_STOP);
    begin
      mub_tb_dac_frame frame;
      sts_send(sts_vecs[0], sts_infos[0], frame);
      if (frame != null && frame.re.size() == sts_vecs[0].samples) cover_hit("aoa_mode_tx_sts");
    end
  endtask

  // A dead antenna on the other port leaves the STS check passing on the
  // frame's port, but the other port's lag fails its threshold, so the frame
  // gives AOA_INVALID and a calibration run does not count it. With the
  // antenna back the next frame gives an angle and completes the run.
  // Vectors: two consecutive frames of four segments.
  task automatic test_aoa_other_port();
    logic [31:0]  status;
    logic [31:0]  result;
    aoa_expect_t  outcome;
    sts_load_vecs();
    if (sts_vecs.size() < 2 || sts_infos[0].n_seg != 4) begin
      fail("other-port test needs two consecutive frames of four segments");
      return;
    end
    aoa_channel(0.0);
    aoa_measure_vector(sts_vecs[0]);
    aoa_listen(sts_infos[0], sts_vecs[0].n_rep, 0);
    sts_sender(sts_infos[0], sts_vecs[0].n_rep);
    apb[1].write(REG_IRQ_ENABLE, 32'(1) << IRQ_AOA_CAL_DONE);
    apb[1].write(REG_AOA_CAL_CTRL, 32'(1) << AOA_CAL_START);

    channel[1].port_gain[1] = 0.0;
    outcome         = aoa_expect(30.0, 0, 4);
    outcome.invalid = 1'b1;
    aoa_exchange("AoA frame with port 1 dead", sts_vecs[0], sts_infos[0], 1'b1, outcome);
    apb[1].read(REG_STATUS, status);
    if (!status[STATUS_AOA_BUSY] || dev_b.irq === 1'b1)
      fail($sformatf("a run of one frame ended on a frame without the other port: STATUS %h",
                     status));
    else cover_hit("aoa_other_port_dead");

    channel[1].port_gain[1] = 1.0;
    aoa_exchange("AoA frame with port 1 back", sts_vecs[1], sts_infos[1], 1'b1,
                 aoa_expect(30.0, 0, 4));
    aoa_wait_calibration("run of one frame after a dead port", 200, result);
    if (!result[AOA_RES_DONE]) fail($sformatf("AOA_CAL_RES %h after a run of one frame", result));
  endtask

  // A TX start accepted on B while it receives an AoA frame on the other
  // port aborts the receive frame and puts o_ant_sel on the bank's port from
  // the clock after the access clock, so B's frame is sent on it. Vectors:
  // two consecutive frames of four segments.
  task automatic test_aoa_tx_start();
    mub_tb_dac_frame frame;
    mub_tb_dac_frame frame_b;
    mub_tb_rx_pkt    pkt;
    aoa_expect_t     outcome;
    logic [31:0]     ctr;
    logic [39:0]     truth;
    longint          start_index;
    sts_load_vecs();
    if (sts_vecs.size() < 2 || sts_infos[0].n_seg != 4) begin
      fail("TX start test needs two consecutive frames of four segments");
      return;
    end
    aoa_channel(20.0);
    aoa_measure_vector(sts_vecs[0]);
    aoa_listen(sts_infos[0], sts_vecs[0].n_rep, 1);
    sts_sender(sts_infos[0], sts_vecs[0].n_rep);

    ctr = mac[1].sts_active.rx_v[31:0];
    channel[1].set_angle(-40.0 * PI / 180.0);
    aoa_changes.delete();
    aoa_frame_check = 1'b1;
    mac[0].tx_start(0);
    mac[0].advance_sts_tx(sts_infos[0].n_seg);
    aoa_wait_port_change("AoA frame before B's TX start", 1, frame_clocks(sts_vecs[0]));
    repeat (rng.range(10, 3000)) @(posedge dev_b.clk);
    if (dev_b.ant_sel !== 1'b0) fail("B left the other port before its TX start");
    mac[1].tx_start(0);
    mac[1].advance_sts_tx(sts_infos[0].n_seg);
    start_index = longint'(apb[1].access_time[39:6]) + 3;

    sts_wait_packet("AoA frame cut by B's TX start", 5000, pkt);
    mon[1].wait_frame(frame_clocks(sts_vecs[0]) + 1000, frame_b);
    if (frame_b == null) fail("B sent no frame after its TX start");
    else if (frame_b.ant_sel !== 1'b1)
      fail($sformatf("B's frame sent on port %b, the bank's port is 1", frame_b.ant_sel));
    else cover_hit("aoa_tx_start_port");
    mac[1].check_tx_status(frame_b, sts_vecs[0].sfd_offset);
    mon[0].wait_frame(frame_clocks(sts_vecs[0]), frame);
    void'(compare_dac("A", frame, sts_vecs[0]));
    mac[0].check_tx_status(frame, sts_vecs[0].sfd_offset);
    if (pkt != null) begin
      outcome         = aoa_expect(-40.0, 1, 4);
      outcome.invalid = 1'b1;
      if (pkt.flags() != (16'(1) << FLAG_ABORTED | 16'(1) << FLAG_STS_FAIL
                          | 16'(1) << FLAG_AOA_INVALID))
        fail($sformatf("AoA frame cut by B's TX start: flags %h", pkt.flags()));
      truth = sts_true_time(rx_source.starts[$], sts_vecs[0].sfd_offset);
      sts_check_packet("AoA frame cut by B's TX start", pkt, 1'b0, truth, ctr, 4, 1'b0);
      aoa_check_result("AoA frame cut by B's TX start", pkt, outcome);
      aoa_check_switch("AoA frame cut by B's TX start",
                       aoa_sfd_index(rx_source.starts[$], sts_vecs[0].sfd_offset), outcome,
                       start_index);
    end

    // B listens again and takes the next frame
    mac[1].rx_start();
    rx_wait_listen("after B's TX frame");
    mac[1].write_sts_rx_v(sts_infos[1].v);
    mac[1].commit();
    aoa_exchange("AoA frame after B's TX frame", sts_vecs[1], sts_infos[1], 1'b1,
                 aoa_expect(35.0, 1, 4));
  endtask

  // Reset values, field masks, read-only registers, AOA_CAL_CTRL reading
  // START as zero, a START with its byte strobe low, a START during a run,
  // AOA_MODE through the banks and reset ending a run, on both devices.
  task automatic test_aoa_regs();
    logic [31:0] data;
    logic [31:0] status;
    bit          error_seen;
    for (int d = 0; d < DEVICES; d++) begin
      aoa_check_reset_values(d);

      // field masks and read-only registers
      apb[d].write(REG_AOA_CFG, 32'hFFFF_1234);
      apb[d].read_expect(REG_AOA_CFG, 32'h0000_1234);
      apb[d].write(REG_AOA_CAL, 32'h5A5A_F00D);
      apb[d].read_expect(REG_AOA_CAL, 32'h0000_F00D);
      apb[d].write(REG_RX_AOA, 32'h1111_1111, 1'b1);
      apb[d].write(REG_RX_AOA_INFO, 32'h2222_2222, 1'b1);
      apb[d].write(REG_AOA_CAL_RES, 32'h3333_3333, 1'b1);
      apb[d].read_expect(REG_RX_AOA, 32'h0);
      apb[d].read_expect(REG_RX_AOA_INFO, 32'h0);
      apb[d].read_expect(REG_AOA_CAL_RES, 32'h0);
      apb[d].write(REG_IRQ_ENABLE, 32'(1) << IRQ_AOA_CAL_DONE);
      apb[d].read_expect(REG_IRQ_ENABLE, 32'(1) << IRQ_AOA_CAL_DONE);
      apb[d].write(REG_IRQ_ENABLE, 32'h0);

      // START with the strobe of byte 0 low starts nothing
      apb[d].access(1'b1, REG_AOA_CAL_CTRL, 32'hFFFF_FFFF, 4'b1110, data, error_seen);
      if (error_seen) fail($sformatf("%s: PSLVERR on a strobed AOA_CAL_CTRL write", name_of(d)));
      apb[d].read(REG_STATUS, status);
      if (status[STATUS_AOA_BUSY])
        fail($sformatf("%s: a run started with the strobe of byte 0 low", name_of(d)));
      apb[d].read_expect(REG_AOA_CAL_CTRL, 32'h0);

      // START reads zero, LOAD and LOG2N read back, BUSY from a + 2
      apb[d].write(REG_AOA_CAL_CTRL, 32'hFFFF_FFFF);
      apb[d].read_expect(REG_AOA_CAL_CTRL, 32'h0000_00F2);
      apb[d].read(REG_STATUS, status);
      if (!status[STATUS_AOA_BUSY]) fail($sformatf("%s: STATUS %h after START", name_of(d), status));

      // a write with START clear changes no run, a START restarts one
      apb[d].write(REG_AOA_CAL_CTRL, 32'h0000_0010);
      apb[d].read_expect(REG_AOA_CAL_CTRL, 32'h0000_0010);
      apb[d].read(REG_STATUS, status);
      if (!status[STATUS_AOA_BUSY])
        fail($sformatf("%s: a write with START clear ended the run", name_of(d)));
      apb[d].write(REG_AOA_CAL_CTRL, 32'h0000_0001);
      apb[d].read(REG_STATUS, status);
      apb[d].read(REG_AOA_CAL_RES, data);
      if (!status[STATUS_AOA_BUSY] || data[AOA_RES_DONE])
        fail($sformatf("%s: STATUS %h, AOA_CAL_RES %h after a second START", name_of(d), status,
                       data));
      else cover_hit("aoa_regs_cal_start");

      // AOA_MODE in the shadow and active banks
      mac[d].shadow.aoa_mode = 1'b1;
      mac[d].write_shadow();
      apb[d].read_expect(REG_FRAME_CFG, frame_cfg_word(mac[d].shadow));
      mac[d].commit();
      if (frame_cfg_word(mac[d].active) & 32'(1) << FRAME_AOA_MODE) cover_hit("aoa_mode_bank");

      // reset ends the run and clears every AoA register
      if (d == 1) aoa_access_after_reset(rng.range(2, 20));
      else reset_device(d, rng.range(2, 20));
      aoa_check_reset_values(d);
      apb[d].read_expect(REG_FRAME_CFG, FRAME_CFG_RESET);
      apb[d].read_expect(REG_ACT_FRAME_CFG, FRAME_CFG_RESET);
    end
  endtask
