// =============================================================================
// tb_integ.sv : two-device receive-path integration bench
// =============================================================================

module tb_integ;

  import mub_pkg::*;
  import mub_reg_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================
  localparam real CLK_NS       = 3.0048;
  localparam real SAMPLE_HZ    = 998.4e6;
  localparam real PI           = 3.14159265358979;
  localparam int  HIST         = 16384;
  localparam int  TX           = 0;
  localparam int  RX           = 1;
  localparam int  DEVICES      = 2;
  int             n_rep        = 16;
  localparam int  N_CIR        = 8;
  localparam int  TS_LIMIT     = 32;
  localparam int  FLAG_CRC_ERR = 2;
  localparam real PREAMBLE_PWR = 100.0;

  // Frame list, one entry per frame: rate, MAC header octets, payload octets
  string       frames_arg;
  int          frame_rate    [$];
  int          frame_mhr     [$];
  int          frame_len     [$];

  int          seed;
  int          delay_int;
  real         delay_frac;
  real         snr_db;
  real         clock_ppm;
  int          max_cycles;
  int          arm_after;
  int          carrier2;
  real         det_threshold;
  int          expect_flags;
  int          max_bit_errors;
  bit          verbose;
  bit          check_ts;

  // ===========================================================================
  // Clock, reset and device ports
  // ===========================================================================
  logic                        clk;
  logic                        rst_n;
  longint                      cycle;

  logic                        psel         [DEVICES];
  logic                        penable      [DEVICES];
  logic                        pwrite       [DEVICES];
  logic [11:0]                 paddr        [DEVICES];
  logic [31:0]                 pwdata       [DEVICES];
  logic [31:0]                 prdata       [DEVICES];
  logic                        pready       [DEVICES];
  logic                        pslverr      [DEVICES];
  logic                        irq          [DEVICES];

  logic                        tx_tvalid    [DEVICES];
  logic                        tx_tready    [DEVICES];
  logic [31:0]                 tx_tdata     [DEVICES];
  logic [3:0]                  tx_tkeep     [DEVICES];
  logic                        tx_tlast     [DEVICES];

  logic                        rx_tvalid    [DEVICES];
  logic                        rx_tready    [DEVICES];
  logic [31:0]                 rx_tdata     [DEVICES];
  logic [3:0]                  rx_tkeep     [DEVICES];
  logic                        rx_tlast     [DEVICES];
  logic                        rx_tuser     [DEVICES];

  logic [LANES-1:0][ADC_W-1:0] adc_re       [DEVICES];
  logic [LANES-1:0][ADC_W-1:0] adc_im       [DEVICES];
  logic [LANES-1:0]            dac_valid    [DEVICES];
  logic [LANES-1:0][DAC_W-1:0] dac_re       [DEVICES];
  logic [LANES-1:0][DAC_W-1:0] dac_im       [DEVICES];
  logic [GAIN_W-1:0]           gain         [DEVICES];
  logic                        ant_sel      [DEVICES];
  logic                        rf_tx_en     [DEVICES];
  logic                        rf_rx_en     [DEVICES];

  initial clk = 1'b0;
  always #(CLK_NS / 2.0) clk = ~clk;

  always @(posedge clk) begin
    if (!rst_n) cycle <= 0;
    else cycle <= cycle + 1;
  end

  // ===========================================================================
  // Devices
  // ===========================================================================
  mub_top u_dut_tx (
    .i_clk       (clk),
    .i_rst_n     (rst_n),
    .i_psel      (psel[TX]),
    .i_penable   (penable[TX]),
    .i_pwrite    (pwrite[TX]),
    .i_paddr     (paddr[TX]),
    .i_pwdata    (pwdata[TX]),
    .i_pstrb     (4'hF),
    .i_pprot     (3'b000),
    .o_prdata    (prdata[TX]),
    .o_pready    (pready[TX]),
    .o_pslverr   (pslverr[TX]),
    .o_irq       (irq[TX]),
    .i_tx_tvalid (tx_tvalid[TX]),
    .o_tx_tready (tx_tready[TX]),
    .i_tx_tdata  (tx_tdata[TX]),
    .i_tx_tkeep  (tx_tkeep[TX]),
    .i_tx_tlast  (tx_tlast[TX]),
    .o_rx_tvalid (rx_tvalid[TX]),
    .i_rx_tready (rx_tready[TX]),
    .o_rx_tdata  (rx_tdata[TX]),
    .o_rx_tkeep  (rx_tkeep[TX]),
    .o_rx_tlast  (rx_tlast[TX]),
    .o_rx_tuser  (rx_tuser[TX]),
    .i_adc_re    (adc_re[TX]),
    .i_adc_im    (adc_im[TX]),
    .o_dac_valid (dac_valid[TX]),
    .o_dac_re    (dac_re[TX]),
    .o_dac_im    (dac_im[TX]),
    .o_gain      (gain[TX]),
    .o_ant_sel   (ant_sel[TX]),
    .o_rf_tx_en  (rf_tx_en[TX]),
    .o_rf_rx_en  (rf_rx_en[TX])
  );

  mub_top u_dut_rx (
    .i_clk       (clk),
    .i_rst_n     (rst_n),
    .i_psel      (psel[RX]),
    .i_penable   (penable[RX]),
    .i_pwrite    (pwrite[RX]),
    .i_paddr     (paddr[RX]),
    .i_pwdata    (pwdata[RX]),
    .i_pstrb     (4'hF),
    .i_pprot     (3'b000),
    .o_prdata    (prdata[RX]),
    .o_pready    (pready[RX]),
    .o_pslverr   (pslverr[RX]),
    .o_irq       (irq[RX]),
    .i_tx_tvalid (tx_tvalid[RX]),
    .o_tx_tready (tx_tready[RX]),
    .i_tx_tdata  (tx_tdata[RX]),
    .i_tx_tkeep  (tx_tkeep[RX]),
    .i_tx_tlast  (tx_tlast[RX]),
    .o_rx_tvalid (rx_tvalid[RX]),
    .i_rx_tready (rx_tready[RX]),
    .o_rx_tdata  (rx_tdata[RX]),
    .o_rx_tkeep  (rx_tkeep[RX]),
    .o_rx_tlast  (rx_tlast[RX]),
    .o_rx_tuser  (rx_tuser[RX]),
    .i_adc_re    (adc_re[RX]),
    .i_adc_im    (adc_im[RX]),
    .o_dac_valid (dac_valid[RX]),
    .o_dac_re    (dac_re[RX]),
    .o_dac_im    (dac_im[RX]),
    .o_gain      (gain[RX]),
    .o_ant_sel   (ant_sel[RX]),
    .o_rf_tx_en  (rf_tx_en[RX]),
    .o_rf_rx_en  (rf_rx_en[RX])
  );

  // ===========================================================================
  // Checks and watchdog
  // ===========================================================================
  int errors;

  function automatic void fail(string text);
    errors++;
    $error("%0d: %s", cycle, text);
  endfunction

  task automatic finish();
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  endtask

  initial begin
    wait (rst_n === 1'b1);
    wait (cycle >= longint'(max_cycles));
    fail($sformatf("watchdog: %0d cycles", max_cycles));
    finish();
  end

  // ===========================================================================
  // Random numbers
  // ===========================================================================
  function automatic real uniform();
    return (real'($urandom) + 0.5) / 4294967296.0;
  endfunction

  function automatic real gauss();
    return $sqrt(-2.0 * $ln(uniform())) * $cos(2.0 * PI * uniform());
  endfunction

  // ===========================================================================
  // Channel
  // ===========================================================================
  // DAC samples of the transmitter by sample index, then delay, sampling
  // offset, carrier offset, noise and the 6-bit ADC of the receiver.
  real    hist_re [HIST];
  real    hist_im [HIST];
  longint tx_samples;
  real    noise_sigma;
  real    carrier_hz;
  longint dac_first;

  function automatic int adc_round(real value);
    int level;
    level = int'($floor(value + 0.5));
    if (level > 31) level = 31;
    if (level < -32) level = -32;
    return level;
  endfunction

  // Position of receiver sample m on the transmitter's sample axis
  function automatic real tx_position(longint m);
    return real'(m) - real'(m) * clock_ppm * 1.0e-6 - real'(delay_int) - delay_frac;
  endfunction

  always @(negedge clk) begin
    longint m;
    longint i0;
    real    pos;
    real    frac;
    real    re;
    real    im;
    real    phase;
    real    rot_re;
    real    rot_im;
    if (!rst_n) begin
      tx_samples = 0;
      adc_re[RX] <= '0;
      adc_im[RX] <= '0;
    end else begin
      // this clock's DAC samples, then the ADC samples sampled at its end
      for (int k = 0; k < LANES; k++) begin
        m = 3 * cycle + k;
        hist_re[int'(m % HIST)] = dac_valid[TX][k] ? real'(signed'(dac_re[TX][k])) : 0.0;
        hist_im[int'(m % HIST)] = dac_valid[TX][k] ? real'(signed'(dac_im[TX][k])) : 0.0;
        if (dac_valid[TX][k] && dac_first < 0) dac_first = m;
      end
      tx_samples = 3 * cycle + LANES;

      for (int k = 0; k < LANES; k++) begin
        m    = 3 * cycle + k;
        pos  = tx_position(m);
        i0   = longint'($floor(pos));
        frac = pos - real'(i0);
        if (i0 < 0 || i0 + 1 >= tx_samples) begin
          re = 0.0;
          im = 0.0;
          if (i0 >= 0) fail("channel reads a sample not yet sent");
        end else begin
          re = (1.0 - frac) * hist_re[int'(i0 % HIST)] + frac * hist_re[int'((i0 + 1) % HIST)];
          im = (1.0 - frac) * hist_im[int'(i0 % HIST)] + frac * hist_im[int'((i0 + 1) % HIST)];
        end

        phase  = 2.0 * PI * carrier_hz * real'(m) / SAMPLE_HZ;
        rot_re = re * $cos(phase) - im * $sin(phase);
        rot_im = re * $sin(phase) + im * $cos(phase);
        if (noise_sigma > 0.0) begin
          rot_re += noise_sigma * gauss();
          rot_im += noise_sigma * gauss();
        end
        adc_re[RX][k] <= ADC_W'(adc_round(rot_re));
        adc_im[RX][k] <= ADC_W'(adc_round(rot_im));
      end
    end
  end

  assign adc_re[TX] = '0;
  assign adc_im[TX] = '0;

  // ===========================================================================
  // APB
  // ===========================================================================
  task automatic apb_access(int dev, bit write, logic [11:0] addr, logic [31:0] wdata,
                            output logic [31:0] rdata);
    int waits;
    psel[dev]    <= 1'b1;
    penable[dev] <= 1'b0;
    pwrite[dev]  <= write;
    paddr[dev]   <= addr;
    pwdata[dev]  <= wdata;
    @(posedge clk);
    penable[dev] <= 1'b1;
    waits = 0;
    do begin
      @(posedge clk);
      waits++;
    end while (pready[dev] !== 1'b1 && waits < 16);
    if (pready[dev] !== 1'b1) fail($sformatf("device %0d: no PREADY at 0x%03h", dev, addr));
    if (pslverr[dev] === 1'b1) fail($sformatf("device %0d: PSLVERR at 0x%03h", dev, addr));
    rdata        = prdata[dev];
    psel[dev]    <= 1'b0;
    penable[dev] <= 1'b0;
    pwrite[dev]  <= 1'b0;
  endtask

  task automatic apb_write(int dev, logic [11:0] addr, logic [31:0] wdata);
    logic [31:0] unused;
    apb_access(dev, 1'b1, addr, wdata, unused);
  endtask

  task automatic apb_read(int dev, logic [11:0] addr, output logic [31:0] rdata);
    apb_access(dev, 1'b0, addr, '0, rdata);
  endtask

  task automatic wait_state(int dev, int state, int limit);
    logic [31:0] status;
    for (int i = 0; i < limit; i++) begin
      apb_read(dev, REG_STATUS, status);
      if (int'(status[2:0]) == state) return;
      repeat (16) @(posedge clk);
    end
    fail($sformatf("device %0d: state %0d not reached", dev, state));
  endtask

  // ===========================================================================
  // Configuration
  // ===========================================================================
  task automatic configure(int dev, int rate, int mhr);
    logic [31:0] frame_cfg;
    logic [31:0] status;
    logic [31:0] status_next;
    frame_cfg = {1'b0, 7'(N_CIR), 8'(n_rep), 7'd0, 5'(mhr), 1'b0, 3'(rate)};
    apb_read(dev, REG_STATUS, status);
    apb_write(dev, REG_FRAME_CFG, frame_cfg);
    apb_write(dev, REG_RF_CFG, 32'(carrier2) << 8);
    apb_write(dev, REG_AGC_CTRL, {2'b00, 6'd32, 2'b00, 6'd32, 8'h80, 7'd0, 1'b0});
    apb_write(dev, REG_DET_THRESHOLD, 32'(int'(det_threshold * 256.0)));
    apb_write(dev, REG_CMD, 32'd1 << CMD_COMMIT_BIT);
    repeat (4) @(posedge clk);
    apb_read(dev, REG_STATUS, status_next);
    if (status_next[15:8] == status[15:8] || status_next[4])
      fail($sformatf("device %0d: commit not applied (status %08h)", dev, status_next));
  endtask

  // ===========================================================================
  // Transmit stream
  // ===========================================================================
  task automatic send_packet(int dev, byte unsigned octets[$]);
    int beats;
    beats = (octets.size() + 3) / 4;
    if (beats == 0) beats = 1;
    for (int b = 0; b < beats; b++) begin
      tx_tvalid[dev] <= 1'b1;
      tx_tlast[dev]  <= (b == beats - 1);
      for (int j = 0; j < 4; j++) begin
        if (4 * b + j < octets.size()) begin
          tx_tdata[dev][8*j+:8] <= octets[4*b+j];
          tx_tkeep[dev][j]      <= 1'b1;
        end else begin
          tx_tdata[dev][8*j+:8] <= 8'h00;
          tx_tkeep[dev][j]      <= 1'b0;
        end
      end
      do @(posedge clk); while (tx_tready[dev] !== 1'b1);
    end
    tx_tvalid[dev] <= 1'b0;
    tx_tlast[dev]  <= 1'b0;
  endtask

  // ===========================================================================
  // Receive stream
  // ===========================================================================
  typedef struct {
    byte unsigned data[$];
    logic [31:0]  trailer[4];
    bit           tuser;
    bit           keep_error;
  } rx_packet_t;

  rx_packet_t    rx_queue[$];
  logic [31:0]   rx_words[$];
  logic [3:0]    rx_keeps[$];

  always @(posedge clk) begin
    rx_packet_t packet;
    if (rst_n && rx_tvalid[RX] === 1'b1 && rx_tready[RX] === 1'b1) begin
      rx_words.push_back(rx_tdata[RX]);
      rx_keeps.push_back(rx_tkeep[RX]);
      if (rx_tlast[RX]) begin
        packet.data.delete();
        packet.tuser      = rx_tuser[RX];
        packet.keep_error = 1'b0;
        if (rx_words.size() < 4) begin
          packet.keep_error = 1'b1;
        end else begin
          for (int w = 0; w < 4; w++) begin
            packet.trailer[w] = rx_words[rx_words.size()-4+w];
            if (rx_keeps[rx_keeps.size()-4+w] != 4'hF) packet.keep_error = 1'b1;
          end
          for (int w = 0; w < rx_words.size() - 4; w++)
            for (int j = 0; j < 4; j++)
              if (rx_keeps[w][j]) packet.data.push_back(rx_words[w][8*j+:8]);
        end
        rx_words.delete();
        rx_keeps.delete();
        rx_queue.push_back(packet);
      end
    end
  end

  assign rx_tready[TX] = 1'b1;
  assign rx_tready[RX] = 1'b1;

  // ===========================================================================
  // CRC-32
  // ===========================================================================
  function automatic logic [31:0] crc32(byte unsigned octets[$], int first, int count);
    logic [31:0] crc;
    crc = 32'hFFFF_FFFF;
    for (int i = first; i < first + count; i++) begin
      crc ^= 32'(octets[i]);
      for (int b = 0; b < 8; b++) crc = crc[0] ? ((crc >> 1) ^ 32'hEDB8_8320) : (crc >> 1);
    end
    return ~crc;
  endfunction

  // ===========================================================================
  // Probes between the receiver's units
  // ===========================================================================
  int     sym_count;
  int     sym_first_count;
  real    data_power;
  longint data_count;
  longint frame_samples;

  // Reference symbols despread from the transmitter's DAC after the SFD
  // reference, and the mean DAC power there, which sets Eb/N0
  real    chip_re [256];
  real    chip_im [256];
  real    ref_re  [$];
  real    ref_im  [$];
  real    sym_signal;
  real    sym_error;
  int     sym_checked;
  real    block_signal;
  real    block_error;

  always @(posedge clk) begin
    if (!rst_n) begin
      data_power    = 0.0;
      data_count    = 0;
      frame_samples = 0;
    end else begin
      for (int k = 0; k < LANES; k++) begin
        if (dac_valid[TX][k]) begin
          if (frame_samples >= 2048 * (n_rep + 8)) begin
            longint chip;
            chip = (data_count / 2) % 256;
            data_power += real'(signed'(dac_re[TX][k])) ** 2 + real'(signed'(dac_im[TX][k])) ** 2;
            if (data_count % 2 == 1) begin
              chip_re[chip] = real'(signed'(dac_re[TX][k]));
              chip_im[chip] = real'(signed'(dac_im[TX][k]));
              if (chip == 255) begin
                for (int m = 0; m < MCIDS_SYMBOLS; m++) begin
                  real sum_re;
                  real sum_im;
                  if (m % 4 == 0) continue;
                  sum_re = 0.0;
                  sum_im = 0.0;
                  for (int j = 0; j < 16; j++) begin
                    real sign;
                    sign = ($countones(j & m) % 2 == 1) ? -1.0 : 1.0;
                    sum_re += sign * chip_re[16*j+m];
                    sum_im += sign * chip_im[16*j+m];
                  end
                  ref_re.push_back(sum_re / 16.0);
                  ref_im.push_back(sum_im / 16.0);
                end
              end
            end
            data_count++;
          end
          frame_samples++;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      sym_count       <= 0;
      sym_first_count <= 0;
    end else begin
      if (u_dut_rx.tl.frame_start)
        $display("%0d: rx tl.frame_start peak_idx %0d freq %0d", cycle, u_dut_rx.tl.peak_idx,
                 u_dut_rx.tl.freq);
      if (u_dut_rx.tl.pair && verbose)
        $display("%0d: rx tl.pair %0d peak_idx %0d frac %0d sign_valid %0b neg %0b b_neg %0b est %0b drift %0d",
                 cycle, u_dut_rx.tl.pair_num, u_dut_rx.tl.peak_idx, u_dut_rx.tl.peak_frac,
                 u_dut_rx.tl.sign_valid, u_dut_rx.tl.sign_neg, u_dut_rx.tl.b_neg,
                 u_dut_rx.tl.est_start, u_dut_rx.tl.drift);
      if (u_dut_rx.tl.sfd)
        $display("%0d: rx tl.sfd sfd_idx %0d drift %0d freq %0d", cycle, u_dut_rx.tl.sfd_idx,
                 u_dut_rx.tl.drift, u_dut_rx.tl.freq);
      if (u_dut_rx.tl.abort) $display("%0d: rx tl.abort", cycle);
      if (verbose && u_dut_rx.fectl.nco_load)
        $display("%0d: rx fectl.nco_load %0d (acq state %0d)", cycle, $signed(u_dut_rx.fectl.nco_freq),
                 u_dut_rx.u_acq.u_ctrl.state_r);
      if (verbose && u_dut_rx.u_acq.u_ctrl.state_r != $past(u_dut_rx.u_acq.u_ctrl.state_r))
        $display("%0d: rx acq state %0d -> %0d cand_idx %0d cand_m %0d", cycle,
                 $past(u_dut_rx.u_acq.u_ctrl.state_r), u_dut_rx.u_acq.u_ctrl.state_r,
                 u_dut_rx.u_acq.u_ctrl.cand_idx_r, u_dut_rx.u_acq.u_ctrl.cand_m_r);
      if (u_dut_rx.u_acq.u_ctrl.restart && u_dut_rx.u_acq.u_ctrl.state_r != 0)
        $display("%0d: rx acq restart state %0d frame_end %0b fq_reject %0b trk_done %0b found %0b miss %0d pair %0d limit %0d",
                 cycle, u_dut_rx.u_acq.u_ctrl.state_r, u_dut_rx.u_acq.u_ctrl.frame_end,
                 u_dut_rx.u_acq.u_ctrl.i_fq_reject, u_dut_rx.u_acq.u_ctrl.i_trk_done,
                 u_dut_rx.u_acq.u_ctrl.i_trk_found, u_dut_rx.u_acq.u_ctrl.miss_r,
                 u_dut_rx.u_acq.u_ctrl.pair_num_r, u_dut_rx.u_acq.u_ctrl.pair_limit_r);
      if (u_dut_rx.tl.release_fe) $display("%0d: rx tl.release_fe", cycle);
      if (u_dut_rx.acq_evt.sfd_timeout) $display("%0d: rx acq_evt.sfd_timeout", cycle);
      if (u_dut_rx.est.valid)
        $display("%0d: rx est peak_bin %0d peak_mag %0d noise %0d anchor %0d pairs %0d short %0b empty %0b step_sum %0d",
                 cycle, u_dut_rx.est.peak_bin, u_dut_rx.est.peak_mag, u_dut_rx.est.noise,
                 u_dut_rx.est.anchor, u_dut_rx.est.pairs, u_dut_rx.est.short_est,
                 u_dut_rx.est.empty, u_dut_rx.est.step_sum);
      if (u_dut_rx.fingers.valid) begin
        $display("%0d: rx fingers used %04h", cycle, u_dut_rx.fingers.used);
        if (verbose)
          for (int f = 0; f < FINGERS; f++)
            if (u_dut_rx.fingers.used[f])
              $display("      finger %0d bin %0d tap %0d %0d", f, u_dut_rx.fingers.f[f].bin,
                       u_dut_rx.fingers.f[f].tap.re, u_dut_rx.fingers.f[f].tap.im);
      end
      if (u_dut_rx.ts.valid)
        $display("%0d: rx ts %0d invalid %0b fp_offset %0d", cycle, u_dut_rx.ts.ts,
                 u_dut_rx.ts.invalid, u_dut_rx.ts.fp_offset);
      if (u_dut_rx.sym.valid) begin
        if (ref_re.size() > 0 && u_dut_rx.sym.amp != 0) begin
          real scale;
          real got_re;
          real got_im;
          scale  = real'(PILOT_AMP) / real'(u_dut_rx.sym.amp);
          got_re = scale * real'(u_dut_rx.sym.re);
          got_im = scale * real'(u_dut_rx.sym.im);
          sym_signal += ref_re[0] ** 2 + ref_im[0] ** 2;
          sym_error  += (got_re - ref_re[0]) ** 2 + (got_im - ref_im[0]) ** 2;
          sym_checked++;
          block_signal += ref_re[0] ** 2 + ref_im[0] ** 2;
          block_error  += (got_re - ref_re[0]) ** 2 + (got_im - ref_im[0]) ** 2;
          if (verbose && sym_checked % 96 == 0) begin
            $display("%0d: rx CCDM block %0d, rake symbol SNR %0.1f dB", cycle, sym_checked / 96 - 1,
                     10.0 * $log10(block_signal / (block_error > 0.0 ? block_error : 1.0e-9)));
            block_signal = 0.0;
            block_error  = 0.0;
          end
          void'(ref_re.pop_front());
          void'(ref_im.pop_front());
        end
        sym_count <= sym_count + 1;
        if (u_dut_rx.sym.first) sym_first_count <= sym_first_count + 1;
        if (verbose && sym_count < 24)
          $display("%0d: rx sym %0d first %0b %0d %0d amp %0d", cycle, sym_count,
                   u_dut_rx.sym.first, u_dut_rx.sym.re, u_dut_rx.sym.im, u_dut_rx.sym.amp);
      end
      if (u_dut_rx.rxhdr.valid || u_dut_rx.rxhdr.stop)
        $display("%0d: rx rxhdr valid %0b end_idx %0d stop %0b (symbols so far %0d)", cycle,
                 u_dut_rx.rxhdr.valid, u_dut_rx.rxhdr.end_idx, u_dut_rx.rxhdr.stop, sym_count);
      if (|{u_dut_rx.rx_evt.hdr_valid, u_dut_rx.rx_evt.hdr_err, u_dut_rx.rx_evt.frame_done,
            u_dut_rx.rx_evt.dropped, u_dut_rx.rx_evt.cut})
        $display("%0d: rx rx_evt hdr_valid %0b hdr_err %0b frame_done %0b dropped %0b cut %0b gen %0d",
                 cycle, u_dut_rx.rx_evt.hdr_valid, u_dut_rx.rx_evt.hdr_err,
                 u_dut_rx.rx_evt.frame_done, u_dut_rx.rx_evt.dropped, u_dut_rx.rx_evt.cut,
                 u_dut_rx.rx_evt.gen);
      if (u_dut_tx.tx_stat.done) begin
        $display("%0d: tx done, power after the SFD %0.1f per sample", cycle,
                 data_power / real'(data_count > 0 ? data_count : 1));
        data_power    = 0.0;
        data_count    = 0;
        frame_samples = 0;
      end
    end
  end

  // ===========================================================================
  // One frame
  // ===========================================================================
  function automatic int frame_clocks(int rate, int mhr, int len);
    int n_h;
    int n_p;
    n_h = 1 + (8 * mhr + 16 + 23) / 24;
    n_p = (8 * len + 32 + RATE_BITS[rate] - 1) / RATE_BITS[rate];
    return (2048 * (n_rep + 8) + 4096 * (n_h + n_p)) / 3;
  endfunction

  task automatic run_frame(int number, int rate, int mhr, int len);
    byte unsigned   packet[$];
    rx_packet_t     got;
    logic [31:0]    info;
    logic [31:0]    time_lo;
    logic [31:0]    time_hi;
    logic [39:0]    dac_time;
    logic [39:0]    expected_ts;
    logic [39:0]    got_ts;
    logic [31:0]    rx_status;
    longint         sfd_sample;
    real            arrival;
    int             ts_error;
    int             limit;
    int             flags;
    int             bit_errors;
    bit             flagged_errors;
    real            sym_snr;
    int             tx_gen;
    int             rx_gen;

    $display("frame %0d: rate %0d, MAC header %0d, payload %0d octets", number, rate, mhr, len);
    ref_re.delete();
    ref_im.delete();
    sym_signal  = 0.0;
    sym_error   = 0.0;
    sym_checked = 0;
    block_signal = 0.0;
    block_error  = 0.0;
    configure(TX, rate, mhr);
    configure(RX, rate, mhr);
    apb_read(TX, REG_STATUS, info);
    tx_gen = int'(info[15:8]);
    apb_read(RX, REG_STATUS, info);
    rx_gen = int'(info[15:8]);
    dac_first = -1;

    for (int i = 0; i < mhr + len; i++) packet.push_back(8'($urandom));
    send_packet(TX, packet);
    repeat (4) @(posedge clk);

    if (arm_after < 0) begin
      apb_write(RX, REG_CMD, 32'd1 << CMD_RX_START_BIT);
      repeat (-arm_after) @(posedge clk);
      apb_write(TX, REG_CMD, 32'd1 << CMD_TX_START_BIT);
    end else begin
      apb_write(TX, REG_CMD, 32'd1 << CMD_TX_START_BIT);
      repeat (arm_after) @(posedge clk);
      apb_write(RX, REG_CMD, 32'd1 << CMD_RX_START_BIT);
    end

    // frame on air, then the back end
    limit = frame_clocks(rate, mhr, len) + 8000;
    fork
      begin
        wait (rx_queue.size() > 0);
      end
      begin
        repeat (limit) @(posedge clk);
      end
    join_any
    disable fork;

    // transmit status, once the frame has left
    for (int i = 0; i < limit / 16; i++) begin
      apb_read(TX, REG_STATUS, info);
      if (info[19:16] != 4'd0) break;
      repeat (16) @(posedge clk);
    end
    apb_read(TX, REG_TXS_INFO, info);
    apb_read(TX, REG_TXS_TIME_LO, time_lo);
    apb_read(TX, REG_TXS_TIME_HI, time_hi);
    apb_write(TX, REG_TXS_POP, 32'd1);
    dac_time = {time_hi[7:0], time_lo};
    if (!info[0] || info[3:1] != 3'd0)
      fail($sformatf("frame %0d: TX status %08h, expected a SENT record", number, info));
    if (int'(info[15:8]) != tx_gen)
      fail($sformatf("frame %0d: TX status generation %0d, bank %0d", number, info[15:8], tx_gen));

    // the SFD reference left the DAC at the reported time
    if (dac_first < 0 || longint'(dac_time[39:6]) != dac_first + 2048 * longint'(n_rep + 8))
      fail($sformatf("frame %0d: TX status time %010h, SFD reference sent as sample %0d", number,
                     dac_time, dac_first + 2048 * longint'(n_rep + 8)));

    if (rx_queue.size() == 0) begin
      fail($sformatf("frame %0d: no RX packet within %0d clocks", number, limit));
      apb_write(RX, REG_CMD, 32'd1 << CMD_ABORT_BIT);
      repeat (400) @(posedge clk);
      return;
    end
    got = rx_queue.pop_front();

    // payload, length and checks
    flags = int'(got.trailer[2][15:0]);
    bit_errors = 0;
    if (got.data.size() == packet.size())
      for (int i = 0; i < packet.size(); i++) bit_errors += $countones(got.data[i] ^ packet[i]);
    flagged_errors = max_bit_errors > 0 && bit_errors > 0 && bit_errors <= max_bit_errors &&
                     flags == (expect_flags | FLAG_CRC_ERR);
    if (got.keep_error) fail($sformatf("frame %0d: trailer beats malformed", number));
    if (flagged_errors) begin
      $display("frame %0d: %0d payload bit errors, flagged CRC_ERR as required", number,
               bit_errors);
      if (crc32(got.data, mhr, len) == crc32(packet, mhr, len))
        fail($sformatf("frame %0d: CRC_ERR set on a payload whose CRC-32 holds", number));
      if (!got.tuser) fail($sformatf("frame %0d: CRC_ERR without TUSER", number));
    end else begin
      if (flags != expect_flags)
        fail($sformatf("frame %0d: trailer flags %04h, expected %04h", number, flags,
                       expect_flags));
      if (got.tuser != (expect_flags != 0))
        fail($sformatf("frame %0d: TUSER %0b", number, got.tuser));
    end
    if (int'(got.trailer[1][15:8]) != rx_gen)
      fail($sformatf("frame %0d: trailer generation %0d, bank %0d", number, got.trailer[1][15:8],
                     rx_gen));
    if (int'(got.trailer[1][18:16]) != rate)
      fail($sformatf("frame %0d: trailer rate %0d", number, got.trailer[1][18:16]));
    if (int'(got.trailer[2][28:24]) != mhr)
      fail($sformatf("frame %0d: trailer MAC header length %0d", number, got.trailer[2][28:24]));
    if (int'(got.trailer[3][13:0]) != len)
      fail($sformatf("frame %0d: trailer payload length %0d", number, got.trailer[3][13:0]));
    if (got.data.size() != packet.size()) begin
      fail($sformatf("frame %0d: %0d octets received, %0d sent", number, got.data.size(),
                     packet.size()));
    end else if (!flagged_errors) begin
      for (int i = 0; i < packet.size(); i++)
        if (got.data[i] != packet[i]) begin
          fail($sformatf("frame %0d: octet %0d is %02h, sent %02h, %0d bit errors in the packet",
                         number, i, got.data[i], packet[i], bit_errors));
          break;
        end
      if (crc32(got.data, mhr, len) != crc32(packet, mhr, len))
        fail($sformatf("frame %0d: payload CRC-32 %08h, sent %08h", number,
                       crc32(got.data, mhr, len), crc32(packet, mhr, len)));
    end

    // Symbols from the rake against the transmitted ones. Despreading 16
    // chips of two samples gains 15 dB over the sample SNR. Where noise
    // rather than the converters dominates, a frame 3 dB short of that
    // fails. A frame on the single stand-in finger uses one sample per chip.
    sym_snr = 10.0 * $log10(sym_signal / (sym_error > 0.0 ? sym_error : 1.0e-9));
    $display("frame %0d: %0d rake symbols, SNR %0.1f dB against the transmitted symbols", number,
             sym_checked, sym_snr);
    if (sym_checked == 0) fail($sformatf("frame %0d: no rake symbol compared", number));
    else if (snr_db <= 10.0 && !expect_flags[5] && sym_snr < snr_db + 12.0)
      fail($sformatf("frame %0d: rake symbol SNR %0.1f dB, below %0.1f dB", number, sym_snr,
                     snr_db + 12.0));
    if (sym_count != 12 * sym_first_count)
      fail($sformatf("frame %0d: %0d symbols with %0d block markers", number, sym_count,
                     sym_first_count));

    // Timestamp against the SFD reference's arrival on the receiver's axis.
    // The channel interpolates between sample instants, which equals a held
    // DAC waveform averaged over each ADC sample period. An ADC sample then
    // stands for the middle of its period, half a sample (32 units) after
    // the instant that the interface specification gives it.
    sfd_sample  = longint'(dac_time[39:6]);
    arrival     = (real'(sfd_sample) + real'(delay_int) + delay_frac) / (1.0 - clock_ppm * 1.0e-6);
    expected_ts = 40'(longint'($floor(arrival * 64.0 + 0.5)) - 64'(TIME_PER_SMP / 2));
    got_ts      = {got.trailer[1][7:0], got.trailer[0]};
    ts_error    = int'(signed'(got_ts - expected_ts));
    $display("frame %0d: ts %0d expected %0d error %0d units, fp_offset %0d, quality %0d",
             number, got_ts, expected_ts, ts_error, got.trailer[3][31:16], got.trailer[2][23:16]);
    if (check_ts && !expect_flags[6] && (ts_error > TS_LIMIT || ts_error < -TS_LIMIT))
      fail($sformatf("frame %0d: timestamp off by %0d units", number, ts_error));

    if (flags == 0) check_estimate(number);

    // receiver back to idle before the next frame
    wait_state(RX, 0, 400);
    apb_read(RX, REG_STATUS, rx_status);
    if (rx_status[2:0] != 3'd0) fail($sformatf("frame %0d: receiver not idle", number));
  endtask

  // ===========================================================================
  // Channel estimate
  // ===========================================================================
  // On a single path every bin more than CIR_LOBE from the peak stays within
  // the quantization and noise bound. Frame 0 is read whole, later frames
  // around the peak and at every sixteenth bin.
  localparam logic [11:0] CIR_CTRL_ADDR = 12'h0D0;
  localparam logic [11:0] CIR_RE_ADDR   = 12'h0D4;
  localparam logic [11:0] CIR_IM_ADDR   = 12'h0D8;
  localparam logic [11:0] CIR_INFO_ADDR = 12'h0DC;
  localparam int          CIR_BINS      = 1024;
  localparam int          CIR_LOBE      = 5;
  localparam int          CIR_SPAN      = 24;
  localparam real         CIR_K         = 6.0;
  localparam real         FE_STEPS      = 4.0;

  int cir_re   [CIR_BINS];
  int cir_im   [CIR_BINS];
  bit cir_have [CIR_BINS];

  task automatic cir_read(int first, int count);
    logic [31:0] data_re;
    logic [31:0] data_im;
    apb_write(RX, CIR_CTRL_ADDR, 32'(first % CIR_BINS));
    for (int i = 0; i < count; i++) begin
      int bin;
      bin = (first + i) % CIR_BINS;
      apb_read(RX, CIR_RE_ADDR, data_re);
      apb_read(RX, CIR_IM_ADDR, data_im);
      cir_re[bin]   = int'($signed(data_re));
      cir_im[bin]   = int'($signed(data_im));
      cir_have[bin] = 1'b1;
    end
  endtask

  function automatic int cir_distance(int a, int b);
    int d;
    d = ((a - b) % CIR_BINS + CIR_BINS) % CIR_BINS;
    return d < CIR_BINS - d ? d : CIR_BINS - d;
  endfunction

  function automatic real cir_level(int bin);
    int re_abs;
    int im_abs;
    re_abs = cir_re[bin] < 0 ? -cir_re[bin] : cir_re[bin];
    im_abs = cir_im[bin] < 0 ? -cir_im[bin] : cir_im[bin];
    return real'(re_abs > im_abs ? re_abs : im_abs);
  endfunction

  task automatic check_estimate(int number);
    logic [31:0] info;
    int          peak_bin;
    int          pairs;
    int          over;
    int          worst_bin;
    real         peak;
    real         worst;
    real         bound;
    real         quant;
    real         noise;
    apb_read(RX, CIR_INFO_ADDR, info);
    peak_bin = int'(info[9:0]);
    pairs    = int'(info[22:16]);
    if (info[24] !== 1'b1 || info[25] !== 1'b0 || pairs != N_CIR) begin
      fail($sformatf("frame %0d: CIR_INFO %08h, expected a main-bank estimate of %0d pairs",
                     number, info, N_CIR));
      return;
    end
    foreach (cir_have[b]) cir_have[b] = 1'b0;
    if (number == 0) cir_read(0, CIR_BINS);
    else begin
      cir_read(peak_bin + CIR_BINS - CIR_SPAN, 2 * CIR_SPAN + 1);
      for (int b = 0; b < CIR_BINS; b += 16) if (!cir_have[b]) cir_read(b, 1);
    end

    // The channel here interpolates linearly, so a chip's peak sample is
    // never below the chip level of 10 and the noise term needs no margin.
    peak  = $sqrt(real'(cir_re[peak_bin]) ** 2 + real'(cir_im[peak_bin]) ** 2);
    quant = CIR_K * (FE_STEPS / $sqrt(2.0) + 0.5) * 32.0 * real'(pairs);
    noise = CIR_K * noise_sigma * peak / (10.0 * 1024.0 * real'(pairs))
            * $sqrt(1024.0 * real'(pairs));
    bound = $sqrt(quant * quant + noise * noise);
    worst     = 0.0;
    worst_bin = -1;
    over      = 0;
    foreach (cir_have[b]) begin
      if (!cir_have[b]) continue;
      if ($sqrt(real'(cir_re[b]) ** 2 + real'(cir_im[b]) ** 2) > peak / 0.85)
        fail($sformatf("frame %0d: bin %0d larger than PEAK_BIN %0d", number, b, peak_bin));
      if (cir_distance(b, peak_bin) <= CIR_LOBE) continue;
      if (cir_level(b) > worst) begin
        worst     = cir_level(b);
        worst_bin = b;
      end
      if (cir_level(b) > bound) over++;
    end
    $display("frame %0d: estimate peak %0.0f at bin %0d, worst sidelobe %0.0f at bin %0d, bound %0.0f",
             number, peak, peak_bin, worst, worst_bin, bound);
    if (peak < 2.0 * bound)
      fail($sformatf("frame %0d: estimate peak %0.0f not clear of the bound %0.0f", number, peak,
                     bound));
    if (over > 0)
      fail($sformatf("frame %0d: %0d bins over the sidelobe bound %0.0f, worst %0.0f at bin %0d",
                     number, over, bound, worst, worst_bin));
  endtask

  // ===========================================================================
  // Frame list
  // ===========================================================================
  // +frames=R:M:L,R:M:L,... (rate, MAC header octets, payload octets)
  function automatic void parse_frames();
    int field;
    int value;
    int values[3];
    bit digit;
    field = 0;
    value = 0;
    digit = 1'b0;
    for (int i = 0; i <= frames_arg.len(); i++) begin
      byte c;
      c = (i < frames_arg.len()) ? frames_arg[i] : ",";
      if (c >= "0" && c <= "9") begin
        value = value * 10 + int'(c - "0");
        digit = 1'b1;
      end else if ((c == ":" || c == ",") && digit && field < 3) begin
        values[field] = value;
        field++;
        value = 0;
        digit = 1'b0;
        if (c == ",") begin
          if (field != 3) begin
            $display("TEST FAILED");
            $fatal(1, "bad +frames entry near position %0d", i);
          end
          frame_rate.push_back(values[0]);
          frame_mhr.push_back(values[1]);
          frame_len.push_back(values[2]);
          field = 0;
        end
      end else begin
        $display("TEST FAILED");
        $fatal(1, "bad +frames text at position %0d", i);
      end
    end
  endfunction

  // ===========================================================================
  // Main
  // ===========================================================================
  initial begin
    logic [31:0] id;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("frames=%s", frames_arg)) frames_arg = "3:2:20";
    if (!$value$plusargs("delay=%d", delay_int)) delay_int = 40;
    if (!$value$plusargs("frac=%f", delay_frac)) delay_frac = 0.0;
    if (!$value$plusargs("snr_db=%f", snr_db)) snr_db = 100.0;
    if (!$value$plusargs("ppm=%f", clock_ppm)) clock_ppm = 0.0;
    if (!$value$plusargs("nrep=%d", n_rep)) n_rep = 16;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 200000;
    if (!$value$plusargs("arm_after=%d", arm_after)) arm_after = -8;
    if (!$value$plusargs("carrier2=%d", carrier2)) carrier2 = 13;
    if (!$value$plusargs("det_threshold=%f", det_threshold)) det_threshold = 8.0;
    if (!$value$plusargs("expect_flags=%h", expect_flags)) expect_flags = 0;
    if (!$value$plusargs("max_bit_errors=%d", max_bit_errors)) max_bit_errors = 0;
    verbose  = $test$plusargs("verbose");
    check_ts = !$test$plusargs("no_ts_check");
    void'($urandom(seed));
    parse_frames();

    noise_sigma = (snr_db >= 100.0) ? 0.0 : $sqrt(PREAMBLE_PWR / (10.0 ** (snr_db / 10.0)) / 2.0);
    carrier_hz  = -clock_ppm * 1.0e-6 * SAMPLE_HZ * real'(carrier2) / 2.0;
    $display("channel: delay %0d + %0.3f samples, clock %0.2f ppm, carrier offset %0.1f Hz, noise sigma %0.3f",
             delay_int, delay_frac, clock_ppm, carrier_hz, noise_sigma);
    // A slower receiver clock reads ever later transmit samples
    if (real'(delay_int) + delay_frac < 3.0 - clock_ppm * 1.0e-6 * real'(max_cycles) * 3.0) begin
      $display("TEST FAILED");
      $fatal(1, "delay too short for the channel to stay causal");
    end

    errors = 0;
    rst_n  = 1'b0;
    for (int d = 0; d < DEVICES; d++) begin
      psel[d]      = 1'b0;
      penable[d]   = 1'b0;
      pwrite[d]    = 1'b0;
      paddr[d]     = '0;
      pwdata[d]    = '0;
      tx_tvalid[d] = 1'b0;
      tx_tdata[d]  = '0;
      tx_tkeep[d]  = '0;
      tx_tlast[d]  = 1'b0;
    end
    repeat (8) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    @(posedge clk);

    for (int d = 0; d < DEVICES; d++) begin
      apb_read(d, REG_ID, id);
      if (id != ID_VALUE) fail($sformatf("device %0d: ID %08h", d, id));
    end

    for (int i = 0; i < frame_rate.size(); i++)
      run_frame(i, frame_rate[i], frame_mhr[i], frame_len[i]);

    repeat (20) @(posedge clk);
    finish();
  end

endmodule
