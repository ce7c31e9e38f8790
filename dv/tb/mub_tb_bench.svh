// =============================================================================
// mub_tb_bench.svh : two-device harness of the system testbenches
// =============================================================================

  localparam int DEVICES = 2;

  // ===========================================================================
  // Devices
  // ===========================================================================
  mub_tb_dev_if dev_a ();
  mub_tb_dev_if dev_b ();

  mub_tb_device u_dev_a (.dev(dev_a));
  mub_tb_device u_dev_b (.dev(dev_b));

  // ===========================================================================
  // Settings every testbench reads
  // ===========================================================================
  longint unsigned seed;
  string           test_name;
  real             ppm_a;
  real             ppm_b;
  real             carrier_ratio;
  real             clock_skew_ns;
  longint          max_cycles;

  // Offsets not given are zero, and B's first edge lags A's by a fraction of
  // two periods taken from the seed.
  function automatic void read_bench_settings();
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    clock_skew_ns = 2.0 * CLOCK_PERIOD_NS * real'(seed % 1000) / 1000.0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "";
    if (!$value$plusargs("ppm_a=%f", ppm_a)) ppm_a = 0.0;
    if (!$value$plusargs("ppm_b=%f", ppm_b)) ppm_b = 0.0;
    if (!$value$plusargs("carrier_ratio=%f", carrier_ratio)) carrier_ratio = 8.0;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 3_000_000;
  endfunction

  // ===========================================================================
  // Clocks
  // ===========================================================================
  function automatic real period_for(real ppm);
    return CLOCK_PERIOD_NS / (1.0 + ppm * 1.0e-6);
  endfunction

  // The plusargs are read in time step 0, so the clocks are set just after.
  initial begin
    #0;
    dev_a.clk_period = period_for(ppm_a);
    dev_b.clk_period = period_for(ppm_b);
    dev_a.clk_t0     = 5.0;
    dev_b.clk_t0     = 5.0 + clock_skew_ns;
  end

  // Clock waits name the interface instances. Verilator 5.052 stopped on a
  // null handle when forked module tasks waited through a virtual interface
  // variable.
  task automatic wait_clock(int d);
    if (d == 0) @(posedge dev_a.clk);
    else @(posedge dev_b.clk);
  endtask

  // A non-blocking write through the interface array fails in Verilator 5.052
  task automatic set_reset(int d, logic value);
    if (d == 0) dev_a.rst_n <= value;
    else dev_b.rst_n <= value;
  endtask

  // ===========================================================================
  // Agents
  // ===========================================================================
  mub_tb_rng            rng;
  mub_tb_apb            apb   [DEVICES];
  mub_tb_axis_src       src   [DEVICES];
  mub_tb_axis_sink      sink  [DEVICES];
  mub_tb_dac_mon        mon   [DEVICES];
  mub_tb_mac            mac   [DEVICES];
  mub_tb_rx_front       front [DEVICES];
  virtual mub_tb_dev_if vifs  [DEVICES];

  function automatic string name_of(int d);
    return d == 0 ? "A" : "B";
  endfunction

  // The three stream generators of each device are seeded in turn from rng.
  function automatic void build_agents();
    rng = new(seed);
    for (int d = 0; d < DEVICES; d++) begin
      mub_tb_rng stream_rng[3];
      stream_rng[0] = new(rng.next());
      stream_rng[1] = new(rng.next());
      stream_rng[2] = new(rng.next());
      apb[d]        = new(name_of(d), vifs[d], stream_rng[0]);
      src[d]        = new(name_of(d), vifs[d], stream_rng[1]);
      sink[d]       = new(name_of(d), vifs[d], stream_rng[2]);
      mon[d]        = new(name_of(d), vifs[d]);
      mac[d]        = new(name_of(d), vifs[d], apb[d]);
    end
  endfunction

  // ===========================================================================
  // Channels
  // ===========================================================================
  mub_tb_channel channel [DEVICES];

  // channel d carries the other device's DAC to device d's ADC
  function automatic mub_tb_rng new_channel(int d);
    mub_tb_rng channel_rng;
    channel_rng = new(rng.next());
    channel[d]  = new(mon[1-d], vifs[1-d].clk_t0, vifs[1-d].clk_period, channel_rng);
    return channel_rng;
  endfunction

  // The offsets draw a phase, so they are set after the taps.
  function automatic void set_channel_offsets(int d);
    channel[d].set_offsets(carrier_ratio * 0.9984, d == 1 ? ppm_a : ppm_b,
                           d == 1 ? ppm_b : ppm_a);
  endfunction

  task automatic start_agents();
    fork
      mon[0].run();
      sink[0].run();
      front[0].run();
      mon[1].run();
      sink[1].run();
      front[1].run();
    join_none
  endtask

  // Each testbench has its own build_env(), which calls build_agents() and
  // builds the front ends.
  task automatic start_bench();
    init_ports();
    #2;
    build_env();
    start_agents();
  endtask

  // ===========================================================================
  // Reset checker
  // ===========================================================================
  logic [5:0] gain_in_reset [DEVICES];

  // Ports stay closed while reset is low and in the clock in which it rises.
  task automatic reset_checker(int d);
    virtual mub_tb_dev_if vif;
    bit                   rst_prev;
    bit                   have_gain;
    vif       = vifs[d];
    rst_prev  = 1'b1;
    have_gain = 1'b0;
    forever begin
      wait_clock(d);

      // the first clock of a synchronous reset still shows the old state
      if (!vif.rst_n && rst_prev) begin
        rst_prev = 1'b0;
        continue;
      end
      if (!vif.rst_n || !rst_prev) begin
        if (vif.pready !== 1'b0) fail($sformatf("%s: PREADY not low in reset", name_of(d)));
        if (vif.tx_tready !== 1'b0) fail($sformatf("%s: TX TREADY not low in reset", name_of(d)));
        if (vif.rx_tvalid !== 1'b0) fail($sformatf("%s: RX TVALID not low in reset", name_of(d)));
        if (vif.irq !== 1'b0) fail($sformatf("%s: IRQ not low in reset", name_of(d)));
        if (vif.rf_tx_en !== 1'b0) fail($sformatf("%s: RF TX enable not low in reset", name_of(d)));
        if (vif.rf_rx_en !== 1'b0) fail($sformatf("%s: RF RX enable not low in reset", name_of(d)));
        if (vif.dac_valid !== 3'b000) fail($sformatf("%s: DAC valid in reset", name_of(d)));
        if (!vif.rst_n && $isunknown(vif.gain))
          fail($sformatf("%s: gain word unknown in reset", name_of(d)));
        if (!vif.rst_n) begin
          if (!have_gain) begin
            gain_in_reset[d] = vif.gain;
            have_gain        = 1'b1;
          end else if (vif.gain !== gain_in_reset[d]) begin
            fail($sformatf("%s: gain word %0d in reset, earlier %0d", name_of(d), vif.gain,
                           gain_in_reset[d]));
          end
        end
      end
      rst_prev = vif.rst_n;
    end
  endtask

  // ===========================================================================
  // Common steps
  // ===========================================================================
  task automatic init_ports();
    vifs[0] = dev_a;
    vifs[1] = dev_b;
    for (int d = 0; d < DEVICES; d++) begin
      vifs[d].rst_n     = 1'b0;
      vifs[d].psel      = 1'b0;
      vifs[d].penable   = 1'b0;
      vifs[d].pwrite    = 1'b0;
      vifs[d].paddr     = '0;
      vifs[d].pwdata    = '0;
      vifs[d].pstrb     = '0;
      vifs[d].pprot     = '0;
      vifs[d].tx_tvalid = 1'b0;
      vifs[d].tx_tdata  = '0;
      vifs[d].tx_tkeep  = '0;
      vifs[d].tx_tlast  = 1'b0;
      vifs[d].rx_tready = 1'b0;
      vifs[d].adc_re    = '0;
      vifs[d].adc_im    = '0;
    end
  endtask

  // reset held for the given clocks, released at the next edge
  task automatic pulse_reset(int d, int clocks);
    set_reset(d, 1'b0);
    repeat (clocks) wait_clock(d);
    set_reset(d, 1'b1);
    wait_clock(d);
  endtask

  task automatic reset_device(int d, int clocks);
    pulse_reset(d, clocks);
    mac[d].reset_model();
  endtask

  // A leaves reset first and B follows on its own clock
  task automatic start_devices();
    reset_device(0, 8);
    fork
      reset_device(1, 8);
    join_none
    repeat (20) @(posedge dev_a.clk);
    note($sformatf("test %s, seed %0d", test_name, seed));
  endtask

  task automatic watchdog();
    forever begin
      @(posedge dev_a.clk);
      if (dev_a.cycle > max_cycles) begin
        fail($sformatf("watchdog: %0d clocks passed", max_cycles));
        $display("TEST FAILED");
        $fatal(1, "watchdog");
      end
    end
  endtask

  task automatic finish_test();
    if (error_count == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED");
      $fatal(1, "%0d errors", error_count);
    end
  endtask
