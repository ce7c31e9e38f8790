// =============================================================================
// tb_mub_fe.sv : front-end testbench for DC, NCO, index and AGC
// =============================================================================

module tb_mub_fe;

  import mub_pkg::*;

  // ===========================================================================
  // Constants
  // ===========================================================================
  localparam real SAMPLE_RATE = 998.4e6;
  localparam real TWO_PI = 6.283185307179586;
  localparam real DEG = 57.29577951308232;
  localparam int SETTLE = 20;

  // ===========================================================================
  // Clock, reset and device time
  // ===========================================================================
  logic                         clk = 1'b0;
  logic                         rst_n;
  logic            [TIME_W-1:0] dev_time;
  longint unsigned              cycle;

  always #1.5024 clk = ~clk;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dev_time <= '0;
    end else begin
      dev_time <= dev_time + TIME_W'(TIME_PER_CLK);
    end
  end

  // ===========================================================================
  // DUT
  // ===========================================================================
  mub_cfg_s                            cfg;
  mub_live_s                           live;
  mub_rx_cmd_s                         rx_cmd;
  mub_fectl_s                          fectl;
  mub_tl_s                             tl;
  logic        [ LANES-1:0][ADC_W-1:0] adc_re;
  logic        [ LANES-1:0][ADC_W-1:0] adc_im;
  logic        [GAIN_W-1:0]            gain;
  mub_smp_s                            smp;

  mub_fe u_fe (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_time  (dev_time),
      .i_cfg   (cfg),
      .i_live  (live),
      .i_rx_cmd(rx_cmd),
      .i_adc_re(adc_re),
      .i_adc_im(adc_im),
      .i_fectl (fectl),
      .i_tl    (tl),
      .o_gain  (gain),
      .o_smp   (smp)
  );

  // ===========================================================================
  // Input models
  // ===========================================================================
  typedef enum {
    SRC_ZERO,
    SRC_DC,
    SRC_TONE,
    SRC_IMPULSE,
    SRC_AMP
  } source_e;

  source_e source;
  real     dc_re;
  real     dc_im;
  real     tone_hz;
  real     tone_amp;
  longint  impulse_idx;
  real     noise_sigma;
  real     amp_gain_db;
  int      amp_delay;
  int      gain_hist   [$];

  function automatic real fabs(real value);
    return (value < 0.0) ? -value : value;
  endfunction

  function automatic real gauss();
    real u1;
    real u2;
    u1 = real'($urandom_range(1, 1000000)) / 1000001.0;
    u2 = real'($urandom_range(0, 1000000)) / 1000001.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(TWO_PI * u2);
  endfunction

  function automatic logic [ADC_W-1:0] adc_code(real value);
    int code;
    code = int'($floor(value + 0.5));
    if (code > 31) code = 31;
    if (code < -32) code = -32;
    return ADC_W'(code);
  endfunction

  // The amplifier follows the gain word after amp_delay clocks, 1 dB per step
  always @(posedge clk) begin
    gain_hist.push_back(int'(gain));
    if (gain_hist.size() > amp_delay) begin
      amp_gain_db = real'(gain_hist.pop_front());
    end
  end

  always @(posedge clk) begin
    longint base;
    base = longint'(dev_time[TIME_W-1:TIME_W-SIDX_W]) + LANES;
    for (int k = 0; k < LANES; k++) begin
      real re;
      real im;
      longint n;
      n  = base + k;
      re = 0.0;
      im = 0.0;
      case (source)
        SRC_DC: begin
          re = dc_re + noise_sigma * gauss();
          im = dc_im + noise_sigma * gauss();
        end
        SRC_TONE: begin
          re = tone_amp * $cos(TWO_PI * tone_hz * real'(n) / SAMPLE_RATE);
          im = tone_amp * $sin(TWO_PI * tone_hz * real'(n) / SAMPLE_RATE);
        end
        SRC_IMPULSE: begin
          re = (n == impulse_idx) ? 31.0 : 0.0;
        end
        SRC_AMP: begin
          re = noise_sigma * $pow(10.0, (amp_gain_db - 30.0) / 20.0) * gauss();
          im = noise_sigma * $pow(10.0, (amp_gain_db - 30.0) / 20.0) * gauss();
        end
        default: ;
      endcase
      adc_re[k] <= adc_code(re);
      adc_im[k] <= adc_code(im);
    end
  end

  // ===========================================================================
  // Output statistics
  // ===========================================================================
  int     errors;
  int     checks;
  real    sum_re;
  real    sum_im;
  longint count;
  real    last_phase;
  bit     have_phase;
  real    max_step;
  real    step_sum;
  longint step_count;
  longint peak_idx;
  int     peak_val;

  function automatic void check(bit ok, string msg);
    checks++;
    if (!ok) begin
      errors++;
      $error("%0d: %s", cycle, msg);
    end
  endfunction

  task automatic clear_stats();
    sum_re     = 0.0;
    sum_im     = 0.0;
    count      = 0;
    have_phase = 1'b0;
    max_step   = 0.0;
    step_sum   = 0.0;
    step_count = 0;
    peak_val   = 0;
  endtask

  always @(posedge clk) begin
    if (rst_n && smp.valid) begin
      for (int k = 0; k < LANES; k++) begin
        real re;
        real im;
        re = real'(smp.s[k].re);
        im = real'(smp.s[k].im);
        sum_re += re;
        sum_im += im;
        count++;
        if (source == SRC_TONE) begin
          real phase;
          real step;
          phase = $atan2(im, re);
          if (have_phase) begin
            step = phase - last_phase;
            if (step > TWO_PI / 2.0) step -= TWO_PI;
            if (step < -TWO_PI / 2.0) step += TWO_PI;
            step_sum += step;
            step_count++;
            if (fabs(step) > max_step) max_step = fabs(step);
          end
          last_phase = phase;
          have_phase = 1'b1;
        end
        if (int'(smp.s[k].re) > peak_val) begin
          peak_val = int'(smp.s[k].re);
          peak_idx = longint'(smp.idx) + k;
        end
      end
    end
  end

  // ===========================================================================
  // Watchdog
  // ===========================================================================
  always @(posedge clk) begin
    cycle++;
    if (cycle > 100000) begin
      $display("TEST FAILED");
      $fatal(1, "watchdog: %0d clocks", cycle);
    end
  end

  // ===========================================================================
  // Helpers
  // ===========================================================================
  task automatic wait_clocks(int n);
    repeat (n) @(posedge clk);
  endtask

  function automatic int clamp_gain(int value);
    return (value < 0) ? 0 : (value > 63) ? 63 : value;
  endfunction

  // Constant ADC input of power re^2 + im^2 per sample, AGC enabled from a
  // manual start gain. The first step must come at the end of the first
  // window, and the next one a full window after the blanking.
  task automatic agc_step(string row, int re, int im, int start, int step);
    int first_at;
    int second_at;
    int first_gain;
    int second_gain;
    @(negedge clk);
    live.agc_enable  = 1'b0;
    live.gain_manual = GAIN_W'(start);
    source           = SRC_DC;
    noise_sigma      = 0.0;
    dc_re            = real'(re);
    dc_im            = real'(im);
    wait_clocks(10);
    check(int'(gain) == start, $sformatf("%s: manual gain %0d, expected %0d", row, gain, start));

    @(negedge clk);
    live.agc_enable = 1'b1;
    first_at = -1;
    for (int n = 1; n <= 80 && first_at < 0; n++) begin
      @(negedge clk);
      if (int'(gain) != start) begin
        first_at   = n;
        first_gain = int'(gain);
      end
    end

    if (step == 0 || clamp_gain(start + step) == start) begin
      wait_clocks(300);
      check(first_at < 0 && int'(gain) == start, $sformatf(
            "%s: gain moved from %0d to %0d", row, start, gain));
      return;
    end

    check(first_at >= 64 && first_at <= 70, $sformatf(
          "%s: first step after %0d clocks, expected one 64-clock window", row, first_at));
    check(first_gain == clamp_gain(start + step), $sformatf(
          "%s: gain %0d to %0d, expected %0d", row, start, first_gain, clamp_gain(start + step)));
    if (clamp_gain(first_gain + step) == first_gain) return;

    second_at = -1;
    for (int n = 1; n <= 160 && second_at < 0; n++) begin
      @(negedge clk);
      if (int'(gain) != first_gain) begin
        second_at   = n;
        second_gain = int'(gain);
      end
    end
    check(second_at >= 64 + int'(live.agc_blank) && second_at <= 72 + int'(live.agc_blank),
          $sformatf("%s: second step %0d clocks after the first, blanking %0d", row, second_at,
                    live.agc_blank));
    check(second_gain == clamp_gain(first_gain + step), $sformatf(
          "%s: second step %0d to %0d, expected %0d", row, first_gain, second_gain,
          clamp_gain(first_gain + step)));
  endtask

  task automatic load_nco(real hz);
    @(negedge clk);
    fectl.nco_freq = FREQ_W'(longint'(hz / SAMPLE_RATE * 4294967296.0));
    fectl.nco_load = 1'b1;
    @(negedge clk);
    fectl.nco_load = 1'b0;
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================
  string test_name;
  int    seed;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    if (!$value$plusargs("test=%s", test_name)) test_name = "dc_nco";

    errors           = 0;
    checks           = 0;
    cfg              = '0;
    live             = '0;
    rx_cmd           = '0;
    fectl            = '0;
    tl               = '0;
    source           = SRC_ZERO;
    noise_sigma      = 0.0;
    amp_delay        = SETTLE;
    amp_gain_db      = 30.0;
    live.gain_manual = 6'd30;
    rst_n            = 1'b0;
    wait_clocks(4);
    @(negedge clk);
    rst_n = 1'b1;

    case (test_name)

      // DC removal, DC hold, sample index and NCO derotation
      "dc_nco": begin
        // Mean of (5, -3) ADC steps removed to within half an output step
        source      = SRC_DC;
        dc_re       = 5.0;
        dc_im       = -3.0;
        noise_sigma = 4.0;
        wait_clocks(3000);
        clear_stats();
        wait_clocks(3000);
        check(fabs(sum_re / real'(count)) < 0.5 && fabs(sum_im / real'(count)) < 0.5, $sformatf(
              "DC left %0.3f %0.3f", sum_re / real'(count), sum_im / real'(count)));

        // Held estimate: a step of +2 ADC steps passes as +8 output steps
        @(negedge clk);
        fectl.hold_dc = 1'b1;
        dc_re = 7.0;
        wait_clocks(50);
        clear_stats();
        wait_clocks(3000);
        check(fabs(sum_re / real'(count) - 8.0) < 0.5, $sformatf(
              "held DC step shows %0.3f, expected 8", sum_re / real'(count)));
        @(negedge clk);
        fectl.hold_dc = 1'b0;

        // Sample index: an impulse comes out with its own ADC-port index
        source        = SRC_IMPULSE;
        wait_clocks(2000);
        impulse_idx = longint'(dev_time[TIME_W-1:TIME_W-SIDX_W]) + 301;
        clear_stats();
        wait_clocks(200);
        check(peak_idx == impulse_idx && peak_val > 100, $sformatf(
              "impulse at %0d (%0d), expected %0d", peak_idx, peak_val, impulse_idx));

        // NCO: a 1.5 MHz tone turns 0.54 degrees a sample until the NCO takes it out
        source   = SRC_TONE;
        tone_hz  = 1.5e6;
        tone_amp = 20.0;
        wait_clocks(2000);
        clear_stats();
        wait_clocks(1000);
        check(fabs(step_sum / real'(step_count) * DEG - 0.5409) < 0.02, $sformatf(
              "tone step %0.4f deg", step_sum / real'(step_count) * DEG));
        load_nco(tone_hz);
        wait_clocks(20);
        clear_stats();
        wait_clocks(2000);
        check(fabs(step_sum / real'(step_count) * DEG) < 0.02, $sformatf(
              "derotated step %0.4f deg", step_sum / real'(step_count) * DEG));

        // Phase continuity across a load: no sample-to-sample jump
        clear_stats();
        wait_clocks(50);
        load_nco(tone_hz - 1.0e6);
        wait_clocks(50);
        check(max_step * DEG < 4.0, $sformatf("largest step at load %0.2f deg", max_step * DEG));
        clear_stats();
        wait_clocks(2000);
        check(fabs(step_sum / real'(step_count) * DEG - 0.3606) < 0.02, $sformatf(
              "step after load %0.4f deg", step_sum / real'(step_count) * DEG));
      end

      // Manual gain, AGC attack from clipping, settling to target, hold
      "agc": begin
        live.gain_manual = 6'd55;
        wait_clocks(5);
        check(gain == 6'd55, $sformatf("manual gain %0d", gain));
        source          = SRC_AMP;
        noise_sigma     = 4.0;
        live.agc_target = 8'd128;
        live.agc_blank  = 6'd32;
        live.agc_enable = 1'b1;
        wait_clocks(6000);
        clear_stats();
        begin
          real power;
          power = 0.0;
          for (int i = 0; i < 2000; i++) begin
            @(posedge clk);
            for (int k = 0; k < LANES; k++) begin
              power += real'(int'(signed'(adc_re[k])) ** 2 + int'(signed'(adc_im[k])) ** 2);
            end
          end
          power = power / 6000.0;
          check(power > 0.7 * 128.0 && power < 1.4 * 128.0, $sformatf(
                "settled power %0.1f against 128, gain %0d", power, gain));
          $display("AGC settled at gain %0d, power %0.1f", gain, power);
        end

        // Held gain while the level drops by 10 dB
        @(negedge clk);
        fectl.hold_agc = 1'b1;
        begin
          logic [GAIN_W-1:0] held;
          held = gain;
          noise_sigma = 4.0 / 3.16;
          wait_clocks(2000);
          check(gain == held, $sformatf("gain moved under hold: %0d to %0d", held, gain));
          @(negedge clk);
          fectl.hold_agc = 1'b0;
          wait_clocks(3000);
          check(int'(gain) >= int'(held) + 7, $sformatf(
                "gain %0d after release from %0d", gain, held));
        end
      end

      // Every row of the step table at T = 20 per sample (3,840 per window),
      // the row boundaries, and the limits at 0 and 63
      "agc_steps": begin
        live.agc_target = 8'd20;
        live.agc_blank  = 6'd12;
        agc_step("clipped", 31, 0, 30, -6);
        agc_step("above 4 T", 9, 0, 30, -6);
        agc_step("at 4 T", 8, 4, 30, -3);
        agc_step("above 2 T", 8, 0, 30, -3);
        agc_step("at 2 T", 6, 2, 30, -1);
        agc_step("above 1.25 T", 6, 0, 30, -1);
        agc_step("at 1.25 T", 5, 0, 30, 0);
        agc_step("at T", 4, 2, 30, 0);
        agc_step("below 0.75 T", 3, 2, 30, 1);
        agc_step("at T / 2", 3, 1, 30, 1);
        agc_step("below T / 2", 2, 2, 30, 3);
        agc_step("at T / 4", 2, 1, 30, 3);
        agc_step("below T / 4", 1, 1, 30, 6);
        agc_step("zero input", 0, 0, 30, 6);
        agc_step("limit 63", 1, 1, 61, 6);
        agc_step("limit 0", 9, 0, 3, -6);
        agc_step("held at 63", 1, 1, 63, 6);
        agc_step("held at 0", 9, 0, 0, -6);

        // Clipping alone decides here, as 961 per sample lies between 2 T and 4 T
        live.agc_target = 8'd255;
        agc_step("clipped below 4 T", 31, 0, 30, -6);
      end

      default: check(1'b0, $sformatf("unknown test %s", test_name));

    endcase

    $display("%0d checks, %0d errors", checks, errors);
    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
