// =============================================================================
// tb_ctrl.sv : reconfiguration and sequencing tests of two devices
// =============================================================================

module tb_ctrl;

  timeunit 1ns;
  timeprecision 1ps;

  import mub_tb_regs_pkg::*;
  import mub_tb_pkg::*;

  `include "mub_tb_bench.svh"

  localparam int REARM_LIMIT   = 333;
  localparam int PAIR_CLOCKS   = 683;
  localparam int BLOCK_CLOCKS  = 1366;
  localparam int ESTIMATE_CLKS = 342;
  localparam int SHORT_WINDOW  = 4;
  localparam int STRONGEST_MAX = 3 * 64;

  // A receive frame ends one estimate window after its last sample has passed
  // the front end. The front end's own latency is not specified, so a commit
  // that waits for a receive frame is given this many clocks past that point.
  localparam int RELEASE_SLACK = 1000;

  // ===========================================================================
  // Settings from plusargs
  // ===========================================================================
  real             snr_db;
  string           cover_list;
  int              rounds;
  bit              reset_between;
  int              lead_clocks;

  initial begin
    read_bench_settings();
    if (!$value$plusargs("snr_db=%f", snr_db)) snr_db = 10.0;
    if (!$value$plusargs("cover=%s", cover_list)) cover_list = "";
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 2;
    if (!$value$plusargs("reset_between=%d", reset_between)) reset_between = 1'b0;
    if (!$value$plusargs("lead_clocks=%d", lead_clocks)) lead_clocks = 2000;
  end

  // ===========================================================================
  // Environment
  // ===========================================================================
  function automatic void build_env();
    build_agents();

    // channel d carries the other device's DAC to device d's ADC
    for (int d = 0; d < DEVICES; d++) begin
      mub_tb_rng ch_rng;
      ch_rng     = new_channel(d);
      channel[d].clear_taps();
      channel[d].add_tap(20.0 + 10.0 * ch_rng.uniform(), 1.0, 2.0 * PI * ch_rng.uniform());
      set_channel_offsets(d);
      channel[d].set_snr(snr_db);
      front[d] = new(name_of(d), vifs[d], channel[d]);
    end
  endfunction

  task automatic wait_clocks(int d, longint count);
    for (longint i = 0; i < count; i++) wait_clock(d);
  endtask

  function automatic longint now(int d);
    return longint'(vifs[d].cycle);
  endfunction

  // ===========================================================================
  // Configuration model
  // ===========================================================================
  // Clock n is the clock that ends at rising edge n, so a process woken by
  // edge n samples the port values of clock n. Every commit in these tests
  // flips the antenna port, which makes the clock in which o_cfg changes
  // visible on o_ant_sel.
  mub_tb_bank_t    shadow      [DEVICES];
  mub_tb_bank_t    active      [DEVICES];
  mub_tb_bank_t    pend_bank   [DEVICES];
  bit              pend_valid  [DEVICES];
  bit              pend_timed  [DEVICES];
  longint          pend_req    [DEVICES];
  longint          pend_due    [DEVICES];
  longint          pend_expect [DEVICES];
  int              generation  [DEVICES];
  longint          apply_cycle [DEVICES][$];
  int              apply_gen   [DEVICES][$];
  mub_tb_bank_t    apply_bank  [DEVICES][$];
  mub_tb_bank_t    reset_bank_value;

  // events seen on o_irq, with the gain word in the event's clock
  logic [31:0]     irq_enable  [DEVICES];
  longint          acq_cycle   [DEVICES][$];
  longint          sfd_cycle   [DEVICES][$];
  int              acq_gain    [DEVICES][$];
  bit              irq_prev    [DEVICES];
  bit              irq_clear   [DEVICES];

  // device time of clock base_cycle, valid until the next load or reset
  longint          base_cycle  [DEVICES];
  logic [39:0]     base_time   [DEVICES];
  bit              ant_prev    [DEVICES];
  bit              in_reset    [DEVICES];

  // receive packets after the format checks
  mub_tb_rx_pkt    rx_done     [DEVICES][$];
  mub_tb_dac_frame dac_dummy;

  // generation and commit-rule failures, for the reconfiguration summary
  int              gen_errors;

  // results of the last deliver()
  longint          last_tx_clock;
  int              delayed_on_sample;

  // the estimate's sidelobe check holds for single-path channels only
  bit              single_path [DEVICES];

  // TX status expectations, oldest first
  mub_tb_tx_expect_t tx_expect [DEVICES][$];

  function automatic mub_tb_bank_t default_bank();
    mub_tb_bank_t bank;
    bank.rate           = 3;
    bank.mhr_len        = 0;
    bank.n_rep          = 16;
    bank.n_cir          = 8;
    bank.antenna        = 0;
    bank.carrier_halves = 13;
    bank.rx_continuous  = 1'b0;
    bank.rx_rearm       = 1'b0;
    bank.turnaround_en  = 1'b0;
    bank.ant_delay[0]   = '0;
    bank.ant_delay[1]   = '0;
    bank.listen_timeout = '0;
    bank.turnaround     = '0;
    return bank;
  endfunction

  function automatic void reset_model(int d);
    shadow[d]      = default_bank();
    active[d]      = shadow[d];
    pend_valid[d]  = 1'b0;
    pend_expect[d] = -1;
    generation[d]  = 0;
    apply_cycle[d].delete();
    apply_gen[d].delete();
    apply_bank[d].delete();
    acq_cycle[d].delete();
    sfd_cycle[d].delete();
    acq_gain[d].delete();
    tx_expect[d].delete();
    irq_enable[d]  = '0;
    irq_clear[d]   = 1'b0;
    irq_prev[d]    = 1'b0;
    ant_prev[d]    = 1'b0;
  endfunction

  // generation and bank in force in clock x
  function automatic int gen_at(int d, longint x);
    int g;
    g = 0;
    for (int i = 0; i < apply_cycle[d].size(); i++) if (apply_cycle[d][i] < x) g = apply_gen[d][i];
    return g;
  endfunction

  function automatic mub_tb_bank_t bank_at(int d, longint x);
    mub_tb_bank_t bank;
    bank = default_bank();
    for (int i = 0; i < apply_cycle[d].size(); i++)
      if (apply_cycle[d][i] < x) bank = apply_bank[d][i];
    return bank;
  endfunction

  // whether generation g was in force in some clock from first to last
  function automatic bit generation_seen(int d, int g, longint first, longint last);
    if (gen_at(d, first) == g) return 1;
    for (int i = 0; i < apply_cycle[d].size(); i++)
      if (apply_cycle[d][i] >= first && apply_cycle[d][i] < last && apply_gen[d][i] == g)
        return 1;
    return 0;
  endfunction

  // no commit may be applied in clocks first to last (a frame in progress)
  function automatic void busy_window(int d, longint first, longint last, string what);
    for (int i = 0; i < apply_cycle[d].size(); i++)
      if (apply_cycle[d][i] >= first && apply_cycle[d][i] <= last) begin
        gen_errors++;
        fail($sformatf("%s: commit applied in clock %0d, inside %s (clocks %0d to %0d)",
                       name_of(d), apply_cycle[d][i], what, first, last));
      end
  endfunction

  function automatic void commit_applied(int d, longint c);
    int errors_at_entry;
    errors_at_entry = error_count;
    if (!pend_valid[d]) begin
      gen_errors++;
      fail($sformatf("%s: o_ant_sel changed after clock %0d with no commit pending", name_of(d),
                     c));
      return;
    end
    if (c <= pend_req[d])
      fail($sformatf("%s: commit applied in clock %0d, requested in clock %0d", name_of(d), c,
                     pend_req[d]));
    if (pend_timed[d] && c < pend_due[d])
      fail($sformatf("%s: timed commit applied in clock %0d, due from clock %0d", name_of(d),
                     c, pend_due[d]));
    if (pend_expect[d] >= 0 && c != pend_expect[d])
      fail($sformatf("%s: commit applied in clock %0d, expected in clock %0d", name_of(d), c,
                     pend_expect[d]));
    if (error_count != errors_at_entry) gen_errors++;
    active[d]      = pend_bank[d];
    generation[d]  = (generation[d] + 1) % 256;
    pend_valid[d]  = 1'b0;
    pend_expect[d] = -1;
    apply_cycle[d].push_back(c);
    apply_gen[d].push_back(generation[d]);
    apply_bank[d].push_back(active[d]);
    cover_hit(pend_timed[d] ? "commit_timed_applied" : "commit_boundary_applied");
  endfunction

  // ===========================================================================
  // Device time mapping
  // ===========================================================================
  function automatic logic [39:0] time_of_clock(int d, longint n);
    return base_time[d] + 40'(192 * (n - base_cycle[d]));
  endfunction

  // first clock whose device time is at or past t (bits 5:0 ignored)
  function automatic longint clock_reaching(int d, logic [39:0] t, longint after);
    longint diff;
    diff = time_diff({t[39:6], 6'd0}, time_of_clock(d, after));
    if (diff <= 0) return after;
    return after + (diff + 191) / 192;
  endfunction

  // clock n spans the instants from edge n-1 up to edge n
  function automatic longint clock_at(int d, real t);
    return longint'($floor((t - vifs[d].clk_t0) / vifs[d].clk_period)) + 1;
  endfunction

  function automatic real sample_period(int d);
    return vifs[d].clk_period / 3.0;
  endfunction

  // instant of the port sample whose device time is t
  function automatic real instant_of_time(int d, logic [39:0] t);
    longint samples;
    longint n;
    int     lane;
    samples = time_diff({t[39:6], 6'd0}, time_of_clock(d, base_cycle[d])) / 64;
    n       = base_cycle[d] + (samples >= 0 ? samples / 3 : -((2 - samples) / 3));
    lane    = int'(samples - 3 * (n - base_cycle[d]));
    return vifs[d].edge_time(longint'(n - 1)) + real'(lane) * sample_period(d);
  endfunction

  // device time, in units, at an instant (fractional)
  function automatic real time_at_instant(int d, real t, logic [39:0] origin);
    longint n;
    real    units;
    n     = clock_at(d, t);
    units = real'(time_diff(time_of_clock(d, n), origin));
    return units + 64.0 * (t - vifs[d].edge_time(longint'(n - 1))) / sample_period(d);
  endfunction

  // ===========================================================================
  // Monitors
  // ===========================================================================
  task automatic ctrl_monitor(int d);
    virtual mub_tb_dev_if vif;
    vif = vifs[d];
    forever begin
      wait_clock(d);
      if (vif.rst_n !== 1'b1) begin
        in_reset[d] = 1'b1;
        continue;
      end
      if (in_reset[d]) begin
        // first clock after reset: the active bank is the reset bank
        in_reset[d]    = 1'b0;
        base_cycle[d]  = now(d);
        base_time[d]   = vif.dev_time;
        ant_prev[d]    = vif.ant_sel;
        irq_prev[d]    = vif.irq;
        if (vif.ant_sel !== 1'b0)
          fail($sformatf("%s: o_ant_sel %b in the first clock after reset", name_of(d),
                         vif.ant_sel));
        continue;
      end

      if (vif.dev_time !== time_of_clock(d, now(d))) begin
        base_cycle[d] = now(d);
        base_time[d]  = vif.dev_time;
      end

      if ($isunknown(vif.ant_sel)) fail($sformatf("%s: o_ant_sel unknown", name_of(d)));
      else if (vif.ant_sel != ant_prev[d]) commit_applied(d, now(d) - 1);
      ant_prev[d] = vif.ant_sel;

      if (pend_valid[d] && pend_expect[d] >= 0 && now(d) > pend_expect[d] + 1) begin
        fail($sformatf("%s: commit not applied in clock %0d as expected", name_of(d),
                       pend_expect[d]));
        pend_expect[d] = -1;
      end

      if (vif.irq === 1'b1 && !irq_prev[d]) begin
        if (irq_enable[d][IRQ_RX_ACQ]) begin
          acq_cycle[d].push_back(now(d) - 1);
          acq_gain[d].push_back(int'(vif.gain));
        end
        if (irq_enable[d][IRQ_RX_SFD]) sfd_cycle[d].push_back(now(d) - 1);
        irq_clear[d] = 1'b1;
      end
      irq_prev[d] = vif.irq === 1'b1;
    end
  endtask

  // clears the enabled status bits after each rise of o_irq
  task automatic irq_clearer(int d);
    forever begin
      wait_clock(d);
      if (irq_clear[d] && vifs[d].rst_n === 1'b1) begin
        irq_clear[d] = 1'b0;
        apb[d].write(REG_IRQ_STATUS, irq_enable[d]);
      end
    end
  endtask

  // Every packet is whole with good checks, or flagged.
  task automatic rx_checker(int d);
    mub_tb_rx_pkt pkt;
    forever begin
      wait_clock(d);
      while (sink[d].packets.size() > 0) begin
        pkt = sink[d].packets.pop_front();
        for (int f = 0; f < 7; f++) if (pkt.flags()[f]) cover_hit($sformatf("rx_flag_%0d", f));
        check_rx_format(name_of(d), pkt);

        // a frame lasts at most about 790,000 clocks before its packet ends
        if (!generation_seen(d, pkt.generation(), longint'(pkt.end_cycle) - 800_000,
                             longint'(pkt.end_cycle))) begin
          gen_errors++;
          fail($sformatf("%s RX packet: generation %0d was not in force during the frame",
                         name_of(d), pkt.generation()));
        end
        rx_done[d].push_back(pkt);
      end
    end
  endtask

  // ===========================================================================
  // Register access
  // ===========================================================================
  task automatic reg_write(int d, logic [11:0] addr, logic [31:0] data, output longint clock);
    apb[d].write(addr, data);
    clock = now(d);
  endtask

  task automatic reg_read(int d, logic [11:0] addr, output logic [31:0] data);
    apb[d].read(addr, data);
  endtask

  // A write whose access phase is clock `clock`, the setup phase the one before.
  task automatic write_exact(int d, logic [11:0] addr, logic [31:0] data, longint clock);
    virtual mub_tb_dev_if vif;
    vif = vifs[d];
    while (apb[d].lock) wait_clock(d);
    apb[d].lock = 1'b1;
    if (now(d) > clock - 2)
      fail($sformatf("%s: exact write at clock %0d asked for at clock %0d", name_of(d), clock,
                     now(d)));
    while (now(d) < clock - 2) wait_clock(d);
    vif.psel    <= 1'b1;
    vif.penable <= 1'b0;
    vif.pwrite  <= 1'b1;
    vif.paddr   <= addr;
    vif.pwdata  <= data;
    vif.pstrb   <= 4'hF;
    wait_clock(d);
    vif.penable <= 1'b1;
    wait_clock(d);
    if (vif.pready !== 1'b1 || vif.pslverr !== 1'b0)
      fail($sformatf("%s: exact write to 0x%03h not completed in clock %0d", name_of(d), addr,
                     clock));
    if (now(d) != clock) fail($sformatf("%s: exact write slipped to clock %0d", name_of(d),
                                        now(d)));
    apb[d].idle_bus();
    apb[d].lock = 1'b0;
  endtask

  task automatic set_irq(int d, logic [31:0] mask);
    if ($test$plusargs("no_irq")) mask = '0;
    irq_enable[d] = mask;
    apb[d].write(REG_IRQ_ENABLE, mask);
    apb[d].write(REG_IRQ_STATUS, 32'hFFFF_FFFF);
  endtask

  task automatic read_state(int d, output int state);
    logic [31:0] status;
    apb[d].read(REG_STATUS, status);
    state = int'(status[2:0]);
  endtask

  task automatic expect_state(int d, int state, string where);
    int seen;
    read_state(d, seen);
    if (seen != state)
      fail($sformatf("%s: sequencer state %0d %s, expected %0d", name_of(d), seen, where, state));
  endtask

  task automatic command(int d, int bit_index, output longint clock);
    reg_write(d, REG_CMD, 32'(1) << bit_index, clock);
  endtask

  task automatic write_shadow(int d);
    apb[d].write(REG_FRAME_CFG, frame_cfg_word(shadow[d]));
    apb[d].write(REG_RF_CFG, rf_cfg_word(shadow[d]));
    apb[d].write(REG_ANT_DELAY, {shadow[d].ant_delay[1], shadow[d].ant_delay[0]});
    apb[d].write(REG_LISTEN_TIMEOUT, shadow[d].listen_timeout);
    apb[d].write(REG_TURNAROUND, 32'(shadow[d].turnaround));
  endtask

  // The shadow is written with the antenna port flipped against the active
  // bank, then committed. Only one commit may be outstanding at a time here,
  // so the flip always shows.
  task automatic request_commit(int d, bit timed, logic [39:0] when, output longint clock);
    shadow[d].antenna = 1 - active[d].antenna;
    write_shadow(d);
    if (timed) begin
      apb[d].write(REG_COMMIT_TIME_LO, when[31:0]);
      apb[d].write(REG_COMMIT_TIME_HI, 32'(when[39:32]));
    end
    pend_bank[d]   = shadow[d];
    pend_timed[d]  = timed;
    pend_expect[d] = -1;
    pend_req[d]    = now(d) + 1_000_000_000;
    pend_valid[d]  = 1'b1;
    command(d, timed ? CMD_COMMIT_AT : CMD_COMMIT, clock);
    pend_req[d]    = clock;
    pend_due[d]    = timed ? clock_reaching(d, when, clock + 1) + 1 : clock + 1;
  endtask

  task automatic wait_applied(int d, longint limit, string what);
    longint start;
    start = now(d);
    while (pend_valid[d] && now(d) - start < limit) wait_clock(d);
    if (pend_valid[d])
      fail($sformatf("%s: commit (%s) still pending after %0d clocks", name_of(d), what, limit));
  endtask

  // boundary commit while idle: applied in the clock after the access
  task automatic commit_idle(int d);
    longint      clock;
    logic [31:0] status;
    request_commit(d, 1'b0, '0, clock);
    pend_expect[d] = clock + 1;
    wait_applied(d, 50, "boundary, idle");
    apb[d].read(REG_STATUS, status);
    if (int'(status[STATUS_GEN_LSB+:8]) != generation[d] || status[STATUS_PENDING])
      fail($sformatf("%s: STATUS.GEN %0d pending %0b, model %0d", name_of(d),
                     status[STATUS_GEN_LSB+:8], status[STATUS_PENDING], generation[d]));
    apb[d].read_expect(REG_ACT_FRAME_CFG, frame_cfg_word(active[d]));
    apb[d].read_expect(REG_ACT_RF_CFG, rf_cfg_word(active[d]));
    apb[d].read_expect(REG_ACT_ANT_DELAY, {active[d].ant_delay[1], active[d].ant_delay[0]});
  endtask

  task automatic check_generation(int d);
    logic [31:0] status;
    apb[d].read(REG_STATUS, status);
    if (int'(status[STATUS_GEN_LSB+:8]) != generation[d])
      fail($sformatf("%s: STATUS.GEN %0d, model %0d", name_of(d), status[STATUS_GEN_LSB+:8],
                     generation[d]));
    if (!pend_valid[d] && status[STATUS_PENDING])
      fail($sformatf("%s: STATUS.PENDING set with no commit outstanding", name_of(d)));
  endtask

  task automatic reset_device_and_model(int d, int clocks);
    pulse_reset(d, clocks);
    reset_model(d);
    wait_clock(d);
  endtask

  // ===========================================================================
  // Frames
  // ===========================================================================
  typedef struct {
    int           rate;
    int           mhr_len;
    int           payload_len;
    byte unsigned octets[$];
  } frame_t;

  // packet held in the receive buffer across an abort
  frame_t          held_frame;
  longint          held_acq = -1;

  function automatic void make_frame(ref frame_t frame, input int rate, int mhr_len,
                                     int payload_len);
    frame.rate        = rate;
    frame.mhr_len     = mhr_len;
    frame.payload_len = payload_len;
    frame.octets.delete();
    for (int i = 0; i < mhr_len + payload_len; i++) frame.octets.push_back(8'(rng.next()));
  endfunction

  function automatic int ceil_div(int a, int b);
    return (a + b - 1) / b;
  endfunction

  function automatic int bits_per_block(int rate);
    case (rate)
      0: return 24;
      1: return 48;
      2: return 96;
      3: return 192;
      4: return 384;
      default: return 576;
    endcase
  endfunction

  // samples of a frame, from the air interface specification
  function automatic longint frame_samples(int n_rep, int rate, int mhr_len, int payload_len);
    int n_h, n_p;
    n_h = 1 + ceil_div(8 * mhr_len + 16, 24);
    n_p = ceil_div(8 * payload_len + 32, bits_per_block(rate));
    return 2048 * longint'(n_rep + 8) + 4096 * longint'(n_h + n_p);
  endfunction

  // Queue the expected TX status of a command accepted in clock a.
  function automatic void expect_tx(int d, longint a, bit delayed, logic [39:0] when,
                                    int octets, int result);
    mub_tb_tx_expect_t item;
    mub_tb_bank_t      bank;
    bank               = bank_at(d, a);
    item.delayed       = delayed;
    item.check_time    = 1'b1;
    item.generation    = gen_at(d, a);
    item.antenna       = bank.antenna;
    item.ant_delay     = bank.ant_delay[bank.antenna];
    item.expect_result = result;
    item.octets        = octets;
    if (delayed) item.time_value = {when[39:6], 6'd0};
    else
      item.time_value = {time_of_clock(d, a + 1) [39:6] + 34'(3 * TX_LATENCY + 2048 *
                                                            (bank.n_rep + 8)), 6'd0};
    tx_expect[d].push_back(item);
  endfunction

  task automatic tx_now(int d, int octets, output longint a);
    command(d, CMD_TX_START, a);
    expect_tx(d, a, 1'b0, '0, octets, TXR_SENT);
  endtask

  task automatic tx_at(int d, logic [39:0] when, int octets, output longint a,
                       input int result = TXR_SENT);
    apb[d].write(REG_TX_TIME_LO, when[31:0]);
    apb[d].write(REG_TX_TIME_HI, 32'(when[39:32]));
    command(d, CMD_TX_START_AT, a);
    expect_tx(d, a, 1'b1, when, octets, result);
  endtask

  // Pop the next TX status record and compare it with the oldest command.
  task automatic check_tx_status(int d, mub_tb_dac_frame frame, longint sfd_offset);
    mub_tb_tx_status_t rec;
    mub_tb_tx_expect_t item;
    bit                ok;
    mac[d].read_tx_status(rec, ok);
    if (!ok) return;
    if (tx_expect[d].size() == 0) begin
      fail($sformatf("%s: TX status record with no command outstanding", name_of(d)));
      return;
    end
    item = tx_expect[d].pop_front();
    cover_hit($sformatf("txs_result_%0d", rec.result));
    if (rec.result != item.expect_result)
      fail($sformatf("%s TX status: result %0d, expected %0d", name_of(d), rec.result,
                     item.expect_result));
    if (item.octets >= 0 && rec.octets != item.octets)
      fail($sformatf("%s TX status: %0d octets, expected %0d", name_of(d), rec.octets,
                     item.octets));
    if (rec.generation != item.generation) gen_errors++;
    if (rec.generation != item.generation)
      fail($sformatf("%s TX status: generation %0d, expected %0d", name_of(d), rec.generation,
                     item.generation));
    if (rec.antenna != item.antenna)
      fail($sformatf("%s TX status: antenna %0d, expected %0d", name_of(d), rec.antenna,
                     item.antenna));
    if (item.check_time && rec.dac_time !== item.time_value)
      fail($sformatf("%s TX status: DAC time %h, expected %h", name_of(d), rec.dac_time,
                     item.time_value));
    if (rec.ant_time !== rec.dac_time + 40'(item.ant_delay))
      fail($sformatf("%s TX status: antenna time %h, expected %h + %h", name_of(d),
                     rec.ant_time, rec.dac_time, item.ant_delay));
    if (frame != null && item.expect_result == TXR_SENT
        && frame.sample_time(int'(sfd_offset)) !== rec.dac_time)
      fail($sformatf("%s TX status: DAC time %h, SFD reference seen at the DAC at %h",
                     name_of(d), rec.dac_time, frame.sample_time(int'(sfd_offset))));
  endtask

  // last clock in which a frame had a sample on the DAC port
  function automatic longint frame_last_clock(mub_tb_dac_frame frame);
    return longint'(frame.start_cycle) + (frame.first_lane + frame.re.size() - 1) / 3;
  endfunction

  // receiving clocks of a frame's first and last samples at device rd
  function automatic longint arrival_clock(int rd, mub_tb_dac_frame frame, longint sample);
    int  td;
    real t;
    td = 1 - rd;
    t  = vifs[td].edge_time(longint'(frame.start_cycle - 1))
         + real'(frame.first_lane + sample) * sample_period(td) + channel[rd].tap_delay[0];
    return clock_at(rd, t);
  endfunction

  // predicted receiving clock of the first sample of a frame programmed at
  // `when` (SFD time) with n_rep pairs
  function automatic longint predicted_arrival(int td, int rd, logic [39:0] when, int n_rep);
    logic [39:0] first;
    real         t;
    first = {when[39:6], 6'd0} - 40'(64 * 2048 * longint'(n_rep + 8));
    t     = instant_of_time(td, first) + channel[rd].tap_delay[0];
    return clock_at(rd, t);
  endfunction

  // device-time value of td whose frame's first sample reaches rd in clock x
  function automatic logic [39:0] sfd_time_for_arrival(int td, int rd, longint x, int n_rep);
    real    t;
    longint n;
    t = vifs[rd].edge_time(longint'(x - 1)) - channel[rd].tap_delay[0];
    n = clock_at(td, t) + 1;
    return time_of_clock(td, n) + 40'(64 * 2048 * longint'(n_rep + 8));
  endfunction

  function automatic bit full_frame(mub_tb_rx_pkt pkt);
    return pkt != null && (pkt.flags() & 16'h0015) == 0;
  endfunction

  // wait for a started frame to reach the DAC
  task automatic wait_dac(int d, string what);
    longint      start;
    logic [31:0] status, info;
    start = now(d);
    while (vifs[d].dac_valid === 3'b000 && now(d) - start < 20000) wait_clock(d);
    if (vifs[d].dac_valid === 3'b000) begin
      apb[d].read(REG_STATUS, status);
      apb[d].read(REG_TXS_INFO, info);
      fail($sformatf("%s: %s, no frame at the DAC 20,000 clocks after TX_START (STATUS %h, %s %h)",
                     name_of(d), what, status, "TXS_INFO", info));
    end
  endtask

  // wait for the next acquisition (or SFD detection) seen on o_irq
  task automatic wait_event(int d, bit sfd, longint limit);
    int     count;
    longint start;
    count = sfd ? sfd_cycle[d].size() : acq_cycle[d].size();
    start = now(d);
    while ((sfd ? sfd_cycle[d].size() : acq_cycle[d].size()) == count && now(d) - start < limit)
      wait_clock(d);
    if ((sfd ? sfd_cycle[d].size() : acq_cycle[d].size()) == count)
      fail($sformatf("%s: no %s within %0d clocks", name_of(d),
                     sfd ? "SFD detection" : "acquisition", limit));
  endtask

  task automatic wait_packet(int d, longint limit, output mub_tb_rx_pkt pkt);
    longint start;
    start = now(d);
    pkt   = null;
    while (rx_done[d].size() == 0 && now(d) - start < limit) wait_clock(d);
    if (rx_done[d].size() > 0) pkt = rx_done[d].pop_front();
  endtask

  // latest acquisition seen at or before clock x
  function automatic longint last_acq(int d, longint x);
    longint q;
    q = -1;
    for (int i = 0; i < acq_cycle[d].size(); i++) if (acq_cycle[d][i] <= x) q = acq_cycle[d][i];
    return q;
  endfunction

  // A received packet against the frame sent, and its generation against the
  // bank in force at its acquisition (or in some clock from first to last
  // when the acquisition clock is not known).
  function automatic bit check_packet(int d, mub_tb_rx_pkt pkt, const ref frame_t frame,
                                      input longint acq, longint first, longint last,
                                      string what);
    mub_tb_bank_t bank;
    bit           good;
    good = 1'b1;
    if (pkt == null) begin
      fail($sformatf("%s: no packet for %s", name_of(d), what));
      return 0;
    end
    if (pkt.flags() != 0) begin
      fail($sformatf("%s: %s delivered with flags %h", name_of(d), what, pkt.flags()));
      good = 1'b0;
    end
    if (pkt.rate() != frame.rate || pkt.mhr_len() != frame.mhr_len
        || pkt.payload_len() != frame.payload_len) begin
      fail($sformatf("%s: %s trailer rate %0d, header %0d, payload %0d, sent %0d, %0d, %0d",
                     name_of(d), what, pkt.rate(), pkt.mhr_len(), pkt.payload_len(), frame.rate,
                     frame.mhr_len, frame.payload_len));
      good = 1'b0;
    end else if (pkt.flags() == 0 && pkt.octets != frame.octets) begin
      fail($sformatf("%s: %s octets differ from those sent", name_of(d), what));
      good = 1'b0;
    end
    if (acq >= 0) begin
      bank = bank_at(d, acq);
      if (pkt.generation() != gen_at(d, acq)) gen_errors++;
      if (pkt.generation() != gen_at(d, acq))
        fail($sformatf("%s: %s trailer generation %0d, bank of its acquisition clock %0d is %0d",
                       name_of(d), what, pkt.generation(), acq, gen_at(d, acq)));
      if (pkt.antenna() != bank.antenna)
        fail($sformatf("%s: %s trailer antenna %0d, bank of its acquisition %0d", name_of(d),
                       what, pkt.antenna(), bank.antenna));
    end else begin
      bit found;
      found = gen_at(d, first) == pkt.generation();
      for (int i = 0; i < apply_cycle[d].size(); i++)
        if (apply_cycle[d][i] >= first && apply_cycle[d][i] < last
            && apply_gen[d][i] == pkt.generation())
          found = 1'b1;
      if (!found) gen_errors++;
      if (!found)
        fail($sformatf("%s: %s trailer generation %0d was not in force from clock %0d to %0d",
                       name_of(d), what, pkt.generation(), first, last));
    end
    return good;
  endfunction

  // Send one frame from td to rd. The packet is written first, the start is
  // immediate or at `when`, and the DAC, the TX status and the packet are
  // checked. rx_acq gives the receiver's acquisition clock back.
  task automatic deliver(int td, int rd, const ref frame_t frame, input bit delayed,
                         logic [39:0] when, bit expect_rx, string what,
                         output longint rx_acq, output mub_tb_rx_pkt pkt,
                         input bit packet_queued = 0, longint started_at = -1);
    mub_tb_dac_frame dac;
    mub_tb_bank_t    bank;
    longint          a, samples, first, last, sfd_at;
    longint          start_wait;
    rx_acq = -1;
    pkt    = null;
    if (!packet_queued) src[td].send_octets(frame.octets);
    if (started_at >= 0) a = started_at;
    else if (delayed) tx_at(td, when, frame.octets.size(), a);
    else tx_now(td, frame.octets.size(), a);
    bank    = bank_at(td, a);
    samples = frame_samples(bank.n_rep, frame.rate, frame.mhr_len, frame.payload_len);

    start_wait = now(td);
    mon[td].wait_frame(int'(samples / 3) + 60000, dac);
    if (dac == null) begin
      fail($sformatf("%s: no DAC frame for %s", name_of(td), what));
      return;
    end
    if (dac.re.size() != samples)
      fail($sformatf("%s: %s has %0d samples at the DAC, expected %0d", name_of(td), what,
                     dac.re.size(), samples));
    if (delayed && dac.sample_time(2048 * (bank.n_rep + 8)) !== {when[39:6], 6'd0})
      fail($sformatf("%s: %s SFD reference left the DAC at %h, programmed %h", name_of(td),
                     what, dac.sample_time(2048 * (bank.n_rep + 8)), when));
    else if (delayed) begin
      cover_hit("delayed_on_sample");
      delayed_on_sample++;
    end
    last_tx_clock = frame_last_clock(dac);
    if (dac.ant_sel !== 1'(bank.antenna))
      fail($sformatf("%s: %s sent on antenna %b, bank says %0d", name_of(td), what,
                     dac.ant_sel, bank.antenna));
    busy_window(td, a, frame_last_clock(dac), {what, " (transmit)"});
    check_tx_status(td, dac, 2048 * (bank.n_rep + 8));
    if (!expect_rx) return;

    first  = arrival_clock(rd, dac, 0);
    last   = arrival_clock(rd, dac, samples - 1);
    sfd_at = arrival_clock(rd, dac, 2048 * (bank.n_rep + 8));
    wait_packet(rd, 40000, pkt);
    rx_acq = irq_enable[rd][IRQ_RX_ACQ] ? last_acq(rd, sfd_at) : -1;
    if (irq_enable[rd][IRQ_RX_ACQ] && pkt != null && rx_acq < first - 10)
      fail($sformatf("%s: no acquisition seen for %s (arrival from clock %0d)", name_of(rd),
                     what, first));
    // a frame that reached its SFD and passed its header lasts past its last
    // sample, while one lost to an SFD time-out or a header error ends early
    if (full_frame(pkt)) begin
      if (rx_acq >= 0) busy_window(rd, rx_acq, last, {what, " (receive)"});
      else busy_window(rd, sfd_at, last, {what, " (receive)"});
    end else if (rx_acq >= 0) busy_window(rd, rx_acq, rx_acq, {what, " (acquisition)"});
    void'(check_packet(rd, pkt, frame, rx_acq, first, sfd_at, what));
    if (full_frame(pkt) && pkt.flags() == 0 && single_path[rd]) begin
      mub_tb_bank_t rx_bank;
      rx_bank = bank_at(rd, rx_acq);
      check_estimate(apb[rd], channel[rd], what, rx_acq >= 0 ? rx_bank.n_cir : -1);
    end
  endtask

  // common bank for both devices, applied while idle
  task automatic configure(int d, int rate, int mhr_len, int n_rep, int n_cir);
    shadow[d].rate           = rate;
    shadow[d].mhr_len        = mhr_len;
    shadow[d].n_rep          = n_rep;
    shadow[d].n_cir          = n_cir;
    shadow[d].carrier_halves = int'(carrier_ratio * 2.0);
    commit_idle(d);
  endtask

  task automatic rx_start(int d);
    longint a;
    command(d, CMD_RX_START, a);
  endtask

  // bring a device back to IDLE whatever it was doing
  task automatic settle_idle(int d);
    int     state;
    longint a;
    read_state(d, state);
    if (state == STATE_IDLE) return;
    if (state == STATE_LISTEN) begin
      command(d, CMD_RX_STOP, a);
      return;
    end
    command(d, CMD_ABORT, a);
    wait_clocks(d, 4);
    read_state(d, state);
    if (state != STATE_IDLE) command(d, CMD_RX_STOP, a);
    wait_clocks(d, 4);
    apb[d].write(REG_IRQ_STATUS, 32'hFFFF_FFFF);
    while (tx_expect[d].size() > 0) begin
      tx_expect[d][0].expect_result = TXR_ABORTED;
      tx_expect[d][0].octets        = -1;
      check_tx_status(d, null, 0);
    end
  endtask

  // a time far enough ahead for a delayed start, in clocks from now
  function automatic logic [39:0] time_ahead(int d, longint clocks, int n_rep);
    return time_of_clock(d, now(d) + clocks) + 40'(64 * 2048 * longint'(n_rep + 8));
  endfunction

  // ===========================================================================
  // Commit in the clock of acquisition and of SFD detection
  // ===========================================================================
  // B listens in single mode. Before each frame B is given a timed commit
  // due in a chosen clock near its acquisition or SFD detection of the next
  // frame, found from the previous frames and corrected after each one.
  task automatic test_commit_race();
    frame_t       frame;
    mub_tb_rx_pkt pkt;
    longint       rx_acq, offset_acq, offset_sfd, x, e, c, arrive, last_arrive;
    logic [39:0]  when, commit_time;
    int           n_rep, target_offsets[$], kinds[$], attempts, hit_acq, hit_sfd, before_acq;
    n_rep = 32;
    configure(0, 3, 2, n_rep, 8);
    configure(1, 3, 2, n_rep, 8);
    make_frame(frame, 3, 2, 20);

    // probe frames for the event offsets from the first sample's arrival
    offset_acq = -1;
    offset_sfd = -1;
    for (int kind = 0; kind < 2; kind++) begin
      set_irq(1, kind == 0 ? 32'(1) << IRQ_RX_ACQ : 32'(1) << IRQ_RX_SFD);
      rx_start(1);
      when   = time_ahead(0, 3000, n_rep);
      arrive = predicted_arrival(0, 1, when, n_rep);
      deliver(0, 1, frame, 1'b1, when, 1'b1, "probe frame", rx_acq, pkt);
      if (kind == 0 && acq_cycle[1].size() > 0) offset_acq = acq_cycle[1][$] - arrive;
      if (kind == 1 && sfd_cycle[1].size() > 0) offset_sfd = sfd_cycle[1][$] - arrive;
      settle_idle(1);
    end
    note($sformatf("acquisition %0d and SFD detection %0d clocks after the first sample",
                   offset_acq, offset_sfd));
    if (offset_acq < 0 || offset_sfd < 0) begin
      fail("commit race: acquisition or SFD detection not seen on the probe frames");
      return;
    end

    // sweep: offsets from the predicted event clock, acquisition then SFD
    // the zero offsets after the first few are retries until the event
    // falls exactly in the due clock
    target_offsets = '{0, -1, 1, -3, 3, 0, 0, 0, 0, 0, 0, -1, 1, 0, 0, 0, 0, 0};
    kinds          = '{0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 1, 1, 1, 1, 1, 1, 1, 1};
    hit_acq        = 0;
    hit_sfd        = 0;
    before_acq     = 0;
    attempts       = 0;
    foreach (target_offsets[i]) begin
      bit is_acq;
      is_acq = kinds[i] == 0;
      if (is_acq && target_offsets[i] == 0 && hit_acq > 0 && i >= 5) continue;
      if (!is_acq && target_offsets[i] == 0 && hit_sfd > 0 && i >= 13) continue;
      attempts++;
      if (reset_between) begin
        reset_device_and_model(1, 4);
        configure(1, 3, 2, n_rep, 8);
      end
      set_irq(1, is_acq ? 32'(1) << IRQ_RX_ACQ : 32'(1) << IRQ_RX_SFD);
      rx_start(1);

      // A's frame and the clock in which B's commit falls due
      when   = time_ahead(0, 4000, n_rep);
      arrive = predicted_arrival(0, 1, when, n_rep);
      x      = arrive + (is_acq ? offset_acq : offset_sfd) + target_offsets[i];
      commit_time = time_of_clock(1, x - 1);
      shadow[1].n_cir = rng.chance(0.5) ? 8 : 16;
      shadow[1].ant_delay[0] = 16'(rng.next());
      request_commit(1, 1'b1, commit_time, c);
      if (pend_due[1] != x)
        fail($sformatf("commit race: commit time %h gives due clock %0d, wanted %0d",
                       commit_time, pend_due[1], x));
      deliver(0, 1, frame, 1'b1, when, 1'b1, $sformatf("race frame %0d", i), rx_acq, pkt);

      // outcome against the event seen in this frame
      e = -1;
      if (is_acq) begin
        for (int k = 0; k < acq_cycle[1].size(); k++)
          if (acq_cycle[1][k] > arrive - 100) e = acq_cycle[1][k];
      end else begin
        for (int k = 0; k < sfd_cycle[1].size(); k++)
          if (sfd_cycle[1][k] > arrive) e = sfd_cycle[1][k];
      end
      last_arrive = arrive + frame_samples(n_rep, 3, 2, 20) / 3 + 1;
      wait_applied(1, 5000, "race");
      c = apply_cycle[1].size() > 0 ? apply_cycle[1][$] : -1;
      note($sformatf("race %0d (%s): due %0d, event %0d, applied %0d, arrival %0d", i,
                     is_acq ? "acquisition" : "SFD", x, e, c, arrive));
      for (int k = 0; k < acq_cycle[1].size(); k++)
        if (acq_cycle[1][k] > arrive - 5000)
          note($sformatf("race %0d: acquisition in clock %0d", i, acq_cycle[1][k]));
      if (e < 0) fail($sformatf("commit race %0d: event not seen", i));
      else if (x < e && is_acq) begin
        before_acq++;
        cover_hit("commit_before_acq");
        if (e == x + 1) cover_hit("acq_in_restart_clock");
        if (c != x)
          fail($sformatf("commit race %0d: due in clock %0d before the acquisition in %0d, %s %0d",
                         i, x, e, "applied in", c));
      end else begin
        if (x == e) begin
          if (is_acq) begin
            hit_acq++;
            cover_hit("commit_at_acq");
          end else begin
            hit_sfd++;
            cover_hit("commit_at_sfd");
          end
        end else cover_hit(is_acq ? "commit_after_acq" : "commit_near_sfd");
        if (c <= e) fail($sformatf("commit race %0d: applied in %0d, at or before the event %0d",
                                   i, c, e));
        if (full_frame(pkt) && c <= last_arrive)
          fail($sformatf("commit race %0d: due %0d, event %0d, applied %0d, last sample %0d",
                         i, x, e, c, last_arrive));
        if (full_frame(pkt) && c > last_arrive + ESTIMATE_CLKS + RELEASE_SLACK)
          fail($sformatf("commit race %0d: applied in %0d, long after the frame ended (%0d)", i,
                         c, last_arrive));
        if (pkt != null && pkt.generation() != gen_at(1, x))
          fail($sformatf("commit race %0d: trailer generation %0d, expected the old %0d", i,
                         pkt.generation(), gen_at(1, x)));
      end
      check_generation(1);

      // follow the event for the next frames when nothing restarted the search
      if (e >= 0 && (c > e || !is_acq)) begin
        if (is_acq) offset_acq = e - arrive;
        else offset_sfd = e - arrive;
      end
      settle_idle(1);
    end
    note($sformatf("commit race: %0d frames, %0d at acquisition, %0d at SFD, %0d before",
                   attempts, hit_acq, hit_sfd, before_acq));
  endtask

  // ===========================================================================
  // Single frame A to B, for comparing set-ups
  // ===========================================================================
  task automatic test_single();
    frame_t       frame;
    mub_tb_rx_pkt pkt;
    longint       rx_acq;
    int           frames;
    if (!$value$plusargs("frames=%d", frames)) frames = 1;
    configure(0, 3, 2, 16, 8);
    configure(1, 3, 2, 16, 8);
    set_irq(1, 32'(1) << IRQ_RX_ACQ);
    for (int k = 0; k < frames; k++) begin
      make_frame(frame, 3, 2, 20);
      rx_start(1);
      wait_clocks(1, lead_clocks);
      if ($test$plusargs("delayed"))
        deliver(0, 1, frame, 1'b1, time_ahead(0, 100, 16), 1'b1, "frame", rx_acq, pkt);
      else deliver(0, 1, frame, 1'b0, '0, 1'b1, "frame", rx_acq, pkt);
      if (pkt != null)
        note($sformatf("frame %0d: flags %h, acquisition %0d, gain at acquisition %0d", k,
                       pkt.flags(), rx_acq, acq_gain[1].size() > 0 ? acq_gain[1][$] : -1));
      settle_idle(1);
    end
  endtask

  // ===========================================================================
  // Device time wrapping mid-frame
  // ===========================================================================
  task automatic test_wrap();
    frame_t       frame;
    mub_tb_rx_pkt pkt;
    longint       rx_acq, clock, first_b, offset_units;
    logic [39:0]  when, near_end, origin;
    real          t_sfd, ts_model, ts_seen, calib;
    bit           have_calib;
    mub_tb_dac_frame dac;
    int           n_rep;
    n_rep = 16;
    configure(0, 3, 0, n_rep, 8);
    configure(1, 3, 0, n_rep, 8);
    set_irq(1, 32'(1) << IRQ_RX_ACQ);
    make_frame(frame, 3, 0, 16);
    have_calib = 1'b0;

    // calibration frame, no wrap: timestamp against the SFD's instant at B
    for (int pass = 0; pass < 2; pass++) begin
      if (pass == 1) begin
        // both devices wrap mid-frame: A between its first sample and its SFD
        // reference, B between its estimate and its SFD reference
        near_end = 40'h0 - 40'(192 * 6000);
        mac[0].load_time(near_end);
        near_end = 40'h0 - 40'(192 * (3000 + PAIR_CLOCKS * 18));
        mac[1].load_time(near_end);
        wait_clocks(0, 3);
        wait_clocks(1, 3);
        cover_hit("time_loaded_near_wrap");
      end
      rx_start(1);
      when = time_ahead(0, 3000, n_rep);
      if (pass == 1 && !(time_diff(when, 40'h0) > 0
                         && time_diff(when, 40'h0) < 64 * 2048 * longint'(n_rep + 8)))
        fail($sformatf("wrap: programmed time %h does not put the wrap inside the preamble",
                       when));
      t_sfd  = instant_of_time(0, when) + channel[1].tap_delay[0];
      origin = time_of_clock(1, now(1));
      deliver(0, 1, frame, 1'b1, when, 1'b1, $sformatf("wrap frame %0d", pass), rx_acq, pkt);
      settle_idle(1);
      if (pkt == null || pkt.flags()[6]) begin
        if (pass == 0) fail("wrap: no timestamp on the calibration frame");
        else fail("wrap: no timestamp on the frame across the wrap");
        continue;
      end
      ts_model = time_at_instant(1, t_sfd, origin);
      ts_seen  = real'(time_diff(pkt.timestamp(), origin));
      note($sformatf("wrap frame %0d: timestamp %h, SFD at B %.1f units after %h", pass,
                     pkt.timestamp(), ts_model, origin));
      // A wrong wrap is off by far more than the two samples allowed here for
      // the pulse's reference instant and the timestamp error.
      if (ts_seen - ts_model > 128.0 || ts_seen - ts_model < -128.0)
        fail($sformatf("wrap frame %0d: timestamp %.1f units from the SFD's instant at B", pass,
                       ts_seen - ts_model));
      if (pass == 1 && pkt.timestamp() < near_end) cover_hit("rx_timestamp_wrapped");
      if (pass == 0) begin
        calib      = ts_seen - ts_model;
        have_calib = 1'b1;
      end else if (have_calib) begin
        if (ts_seen - ts_model - calib > 32.0 || ts_seen - ts_model - calib < -32.0)
          fail($sformatf("wrap: timestamp %h is %.1f units off the calibrated %.1f", 
                         pkt.timestamp(), ts_seen - ts_model, calib));
        if (pkt.timestamp() >= near_end) fail("wrap: receive frame did not straddle the wrap");
      end
    end

    // timed commit across the wrap while idle, then one due inside a frame
    near_end = 40'h0 - 40'(192 * 300);
    mac[1].load_time(near_end);
    wait_clocks(1, 3);
    shadow[1].ant_delay[1] = 16'(rng.next());
    request_commit(1, 1'b1, 40'(192 * 40), clock);
    pend_expect[1] = pend_due[1];
    if (pend_due[1] < clock + 300) fail("wrap: timed commit due before the wrap");
    wait_applied(1, 1000, "timed across the wrap");
    cover_hit("commit_across_wrap");
    check_generation(1);

    near_end = 40'h0 - 40'(192 * 5000);
    mac[1].load_time(near_end);
    wait_clocks(1, 3);
    rx_start(1);
    when = time_ahead(0, 4000, n_rep);
    first_b = predicted_arrival(0, 1, when, n_rep);
    shadow[1].ant_delay[1] = 16'(rng.next());
    request_commit(1, 1'b1, time_of_clock(1, first_b + PAIR_CLOCKS * 20), clock);
    if (time_diff(time_of_clock(1, first_b + PAIR_CLOCKS * 20), 40'h0) < 0)
      fail("wrap: mid-frame commit time is before the wrap");
    deliver(0, 1, frame, 1'b1, when, 1'b1, "frame with a timed commit across the wrap",
            rx_acq, pkt);
    wait_applied(1, 5000, "timed mid-frame");
    check_generation(1);
    settle_idle(1);
  endtask

  // ===========================================================================
  // AGC saturating on the first pair
  // ===========================================================================
  task automatic test_agc_saturation();
    frame_t       frame;
    mub_tb_rx_pkt pkt;
    longint       rx_acq, arrive;
    logic [39:0]  when;
    int           clips_before, clips_first_pair, gain_start, gain_end, n_rep;
    n_rep = 16;
    configure(0, 2, 2, n_rep, 8);
    configure(1, 2, 2, n_rep, 8);
    set_irq(1, 32'(1) << IRQ_RX_ACQ);
    make_frame(frame, 2, 2, 24);
    rx_start(1);

    // let the loop climb on noise alone, then make the signal strong
    wait_clocks(1, 4000);
    gain_start = int'(dev_b.gain);
    channel[1].tap_re[0] *= 2.0;
    channel[1].tap_im[0] *= 2.0;
    note($sformatf("B gain word %0d before the frame, signal raised by 6 dB", gain_start));
    if (gain_start < 40) fail($sformatf("AGC saturation: gain word %0d is not high", gain_start));

    when   = time_ahead(0, 2000, n_rep);
    arrive = predicted_arrival(0, 1, when, n_rep);
    fork
      begin
        while (now(1) < arrive) wait_clock(1);
        clips_before = front[1].clip_count;
        wait_clocks(1, PAIR_CLOCKS);
        clips_first_pair = front[1].clip_count - clips_before;
        gain_end = int'(dev_b.gain);
      end
    join_none
    deliver(0, 1, frame, 1'b1, when, 1'b1, "saturating frame", rx_acq, pkt);
    note($sformatf("first pair: %0d clipped ADC samples, gain word %0d to %0d",
                   clips_first_pair, gain_start, gain_end));
    if (clips_first_pair < 100)
      fail($sformatf("AGC saturation: only %0d clipped samples in the first pair",
                     clips_first_pair));
    else cover_hit("adc_saturated_first_pair");
    if (gain_end >= gain_start)
      fail($sformatf("AGC saturation: gain word %0d after the first pair, %0d before", gain_end,
                     gain_start));
    channel[1].tap_re[0] /= 2.0;
    channel[1].tap_im[0] /= 2.0;
    settle_idle(1);
  endtask

  // ===========================================================================
  // Delayed transmit programmed in the past
  // ===========================================================================
  task automatic test_late();
    frame_t          frame, late_frame;
    mub_tb_rx_pkt    pkt;
    mub_tb_dac_frame dac;
    longint          rx_acq, a;
    logic [39:0]     when;
    int              n_rep;
    n_rep = 16;
    configure(0, 3, 2, n_rep, 8);
    configure(1, 3, 2, n_rep, 8);
    set_irq(1, 32'(1) << IRQ_RX_ACQ);
    make_frame(late_frame, 3, 2, 30);
    make_frame(frame, 3, 2, 30);
    src[0].send_octets(late_frame.octets);
    src[0].send_octets(late_frame.octets);
    rx_start(1);

    // well past, then inside the pipeline lead
    when = time_of_clock(0, now(0) - 1000);
    tx_at(0, when, late_frame.octets.size(), a, TXR_LATE);
    check_tx_status(0, null, 0);
    when = time_of_clock(0, now(0) + 5) + 40'(64 * 2048 * longint'(n_rep + 8));
    tx_at(0, when, late_frame.octets.size(), a, TXR_LATE);
    check_tx_status(0, null, 0);
    wait_clocks(0, 50);
    if (mon[0].frames.size() != 0 || mon[0].current != null)
      fail("late: a late delayed start reached the DAC");
    else cover_hit("late_not_sent");

    // the next frame is unaffected, at the DAC and at B
    if (lead_clocks < 200) begin
      settle_idle(1);
      wait_clocks(0, 200);
      when = time_ahead(0, lead_clocks + 100, n_rep);
      rx_start(1);
    end else when = time_ahead(0, lead_clocks, n_rep);
    deliver(0, 1, frame, 1'b1, when, 1'b1, "frame after two late starts", rx_acq, pkt);
    check_generation(0);
    settle_idle(1);
  endtask

  // ===========================================================================
  // 1,500 octets at the lowest rate, then immediate turnaround
  // ===========================================================================
  task automatic test_long_turnaround();
    frame_t       long_frame, reply;
    mub_tb_rx_pkt pkt;
    longint       rx_acq, a;
    mub_tb_dac_frame dac;
    for (int dir = 0; dir < 2; dir++) begin
      int td, rd;
      td = dir;
      rd = 1 - dir;

      // the sender listens again right after its frame
      shadow[td].turnaround_en = 1'b1;
      shadow[td].turnaround    = '0;
      configure(td, 0, 0, 16, 8);
      shadow[rd].turnaround_en = 1'b0;
      configure(rd, 3, 0, 16, 8);
      set_irq(rd, 32'(1) << IRQ_RX_ACQ);
      set_irq(td, 32'(1) << IRQ_RX_ACQ);
      make_frame(long_frame, 0, 0, 1500);
      make_frame(reply, 3, 0, 20);
      src[rd].send_octets(reply.octets);
      rx_start(rd);
      wait_clocks(rd, 200);

      fork
        // the sender must be listening in the clock after its last sample
        begin
          while (mon[td].current == null) wait_clock(td);
          while (mon[td].current != null) wait_clock(td);
          if (vifs[td].rf_rx_en !== 1'b1) begin
            wait_clock(td);
            if (vifs[td].rf_rx_en !== 1'b1)
              fail($sformatf("%s: not listening in the clock after its last sample",
                             name_of(td)));
            else cover_hit("turnaround_zero_listening");
          end else cover_hit("turnaround_zero_listening");
        end
      join_none
      deliver(td, rd, long_frame, 1'b0, '0, 1'b1, $sformatf("1,500-octet frame %s to %s",
              name_of(td), name_of(rd)), rx_acq, pkt);
      expect_state(td, STATE_LISTEN, "after its frame with turnaround");

      // the receiver answers as soon as its packet is out
      deliver(rd, td, reply, 1'b0, '0, 1'b1, $sformatf("reply %s to %s", name_of(rd),
              name_of(td)), rx_acq, pkt, 1'b1);
      cover_hit($sformatf("long_turnaround_%s", name_of(td)));
      settle_idle(0);
      settle_idle(1);
    end
  endtask

  // ===========================================================================
  // Abort in every sequencer state, then re-arm and a good frame
  // ===========================================================================
  // B is aborted; A's next frame reaches B's ADC REARM_LIMIT clocks after the
  // abort's access clock.
  task automatic abort_then_frame(string state_name, bit a_busy, bit aborted_packet = 0);
    frame_t       frame;
    mub_tb_rx_pkt pkt;
    longint       a, abort_clock, rx_acq, dummy;
    logic [39:0]  when;
    int           state;
    logic [31:0]  value;
    make_frame(frame, 3, 2, 24);
    abort_clock = now(1) + 300;
    if (a_busy) begin
      command(0, CMD_ABORT, dummy);
      wait_clocks(0, 4);
      while (tx_expect[0].size() > 0) begin
        tx_expect[0][0].expect_result = TXR_ABORTED;
        tx_expect[0][0].octets        = -1;
        check_tx_status(0, null, 0);
      end
      wait_clocks(0, 8);
      mon[0].frames.delete();
    end
    src[0].send_octets(frame.octets);
    when = sfd_time_for_arrival(0, 1, abort_clock + REARM_LIMIT, active[0].n_rep);
    tx_at(0, when, frame.octets.size(), a);
    write_exact(1, REG_CMD, 32'(1) << CMD_ABORT, abort_clock);
    wait_clock(1);
    if (dev_b.rf_rx_en !== 1'b1)
      fail($sformatf("abort in %s: RF receive enable low in the clock after the abort",
                     state_name));
    wait_clock(1);
    if (dev_b.rf_rx_en !== 1'b1 || dev_b.dac_valid !== 3'b000)
      fail($sformatf("abort in %s: not listening or DAC active two clocks after the abort",
                     state_name));
    read_state(1, state);
    if (state != STATE_LISTEN)
      fail($sformatf("abort in %s: state %0d after the abort, expected LISTEN", state_name,
                     state));
    apb[1].read(REG_IRQ_STATUS, value);
    if (!value[IRQ_ABORT]) fail($sformatf("abort in %s: IRQ_STATUS.ABORT not set", state_name));
    apb[1].write(REG_IRQ_STATUS, 32'(1) << IRQ_ABORT);
    cover_hit($sformatf("abort_in_%s", state_name));

    // an open packet is closed with the abort flag, after any held packet and
    // ahead of the next frame's
    if (aborted_packet) begin
      wait_packet(1, 15000, pkt);
      if (pkt != null && held_acq >= 0) begin
        if (check_packet(1, pkt, held_frame, held_acq, 0, 0, "packet held over the abort"))
          cover_hit("held_packet_whole");
        held_acq = -1;
        wait_packet(1, 15000, pkt);
      end
      if (pkt == null) fail($sformatf("abort in %s: the open packet was not closed", state_name));
      else if (!pkt.flags()[FLAG_ABORTED] || !pkt.tuser)
        fail($sformatf("abort in %s: closed packet with flags %h, TUSER %0b", state_name,
                       pkt.flags(), pkt.tuser));
      else cover_hit("aborted_packet_flagged");
    end

    // the frame that follows, REARM_LIMIT clocks after the abort
    deliver(0, 1, frame, 1'b1, when, 1'b1, $sformatf("frame after the abort in %s",
            state_name), rx_acq, pkt, 1'b1, a);
    if (pkt != null && pkt.flags() == 0) cover_hit("rearm_frame_good");
  endtask

  task automatic test_abort_states();
    frame_t       frame;
    mub_tb_rx_pkt pkt;
    longint       a, rx_acq, dummy;
    logic [39:0]  when;
    mub_tb_dac_frame dac;
    int           state, n_rep;
    n_rep = 16;
    configure(0, 3, 2, n_rep, 8);
    shadow[1].rx_rearm = 1'b1;
    configure(1, 3, 2, n_rep, 8);
    set_irq(1, 32'(1) << IRQ_RX_ACQ);

    // IDLE
    note("abort case: IDLE");
    expect_state(1, STATE_IDLE, "before the first abort");
    abort_then_frame("IDLE", 1'b0);
    settle_idle(1);

    // TX_WAIT: the waiting frame's packet is dropped
    note("abort case: TX_WAIT");
    make_frame(frame, 3, 2, 24);
    src[1].send_octets(frame.octets);
    tx_at(1, time_ahead(1, 30000, n_rep), frame.octets.size(), a, TXR_ABORTED);
    expect_state(1, STATE_TX_WAIT, "after a delayed start");
    abort_then_frame("TX_WAIT", 1'b0);
    check_tx_status(1, null, 0);
    settle_idle(1);

    // TX_SEND
    note("abort case: TX_SEND");
    make_frame(frame, 3, 2, 24);
    src[1].send_octets(frame.octets);
    tx_now(1, frame.octets.size(), a);
    tx_expect[1][$].expect_result = TXR_ABORTED;
    wait_dac(1, "TX_SEND case");
    wait_clocks(1, rng.range(100, 5000));
    expect_state(1, STATE_TX_SEND, "while sending");
    abort_then_frame("TX_SEND", 1'b0);
    check_tx_status(1, null, 0);
    mon[1].frames.delete();
    settle_idle(1);

    // TURNAROUND
    note("abort case: TURNAROUND");
    shadow[1].turnaround_en = 1'b1;
    shadow[1].turnaround    = 24'd20000;
    commit_idle(1);
    make_frame(frame, 3, 2, 4);
    src[1].send_octets(frame.octets);
    tx_now(1, frame.octets.size(), a);
    mon[1].wait_frame(40000, dac);
    check_tx_status(1, dac, 2048 * (n_rep + 8));
    expect_state(1, STATE_TURNAROUND, "after a frame with a long turnaround");
    abort_then_frame("TURNAROUND", 1'b0);
    settle_idle(1);
    shadow[1].turnaround_en = 1'b0;
    shadow[1].turnaround    = '0;
    commit_idle(1);

    // LISTEN
    note("abort case: LISTEN");
    rx_start(1);
    wait_clocks(1, 2000);
    expect_state(1, STATE_LISTEN, "after RX_START");
    abort_then_frame("LISTEN", 1'b0);
    settle_idle(1);

    // RX_FRAME before the SFD: no packet may come out
    note("abort case: RX_FRAME");
    rx_start(1);
    make_frame(frame, 3, 2, 24);
    src[0].send_octets(frame.octets);
    tx_at(0, time_ahead(0, 1000, n_rep), frame.octets.size(), a);
    wait_event(1, 1'b0, 40000);
    wait_clocks(1, 2 * PAIR_CLOCKS);
    expect_state(1, STATE_RX_FRAME, "after acquisition");
    abort_then_frame("RX_FRAME_preamble", 1'b1);
    mon[0].frames.delete();
    settle_idle(1);

    // RX_FRAME in the payload, with the previous frame's packet held by a
    // stalled receive stream
    note("abort case: RX_FRAME");
    sink[1].ready_chance      = 0.0;
    sink[1].long_stall_chance = 0.0;
    rx_start(1);
    make_frame(held_frame, 3, 2, 40);
    src[0].send_octets(held_frame.octets);
    tx_at(0, time_ahead(0, 1000, n_rep), held_frame.octets.size(), a);
    mon[0].wait_frame(60000, dac);
    check_tx_status(0, dac, 2048 * (n_rep + 8));
    wait_clocks(1, 5000);
    held_acq = last_acq(1, now(1));
    if (dev_b.rx_tvalid !== 1'b1) fail("abort with the stream stalled: no packet held");
    settle_idle(1);
    set_irq(1, 32'(1) << IRQ_RX_SFD);
    rx_start(1);
    make_frame(frame, 2, 2, 300);
    src[0].send_octets(frame.octets);
    tx_at(0, time_ahead(0, 1000, n_rep), frame.octets.size(), a);
    wait_event(1, 1'b1, 40000);
    wait_clocks(1, 10 * BLOCK_CLOCKS);
    if (dev_b.rx_tvalid === 1'b1 && dev_b.rx_tready !== 1'b1) cover_hit("abort_with_rx_stalled");
    expect_state(1, STATE_RX_FRAME, "in the payload");
    set_irq(1, 32'(1) << IRQ_RX_ACQ);
    fork
      begin
        wait_clocks(1, 800);
        sink[1].ready_chance      = 0.7;
        sink[1].long_stall_chance = 0.002;
      end
    join_none
    abort_then_frame("RX_FRAME_stalled", 1'b1, 1'b1);
    mon[0].frames.delete();
    settle_idle(1);
  endtask

  // ===========================================================================
  // Timed commit and abort
  // ===========================================================================
  task automatic test_timed_abort();
    frame_t       frame;
    mub_tb_rx_pkt pkt;
    longint       a, c, abort_clock, rx_acq, dummy;
    logic [31:0]  status;
    int           n_rep;
    n_rep = 16;
    configure(0, 3, 2, n_rep, 8);
    configure(1, 3, 2, n_rep, 8);
    set_irq(1, 32'(1) << IRQ_RX_ACQ);

    // abort before the commit time: the commit waits for its time
    make_frame(frame, 3, 2, 24);
    src[1].send_octets(frame.octets);
    tx_now(1, frame.octets.size(), a);
    tx_expect[1][$].expect_result = TXR_ABORTED;
    shadow[1].ant_delay[0] = 16'(rng.next());
    request_commit(1, 1'b1, time_of_clock(1, now(1) + 6000), c);
    wait_clocks(1, 1500);
    command(1, CMD_ABORT, dummy);
    apb[1].read(REG_STATUS, status);
    if (!status[STATUS_PENDING] || !status[STATUS_TIMED])
      fail("timed commit: not pending and timed after an abort before its time");
    pend_expect[1] = pend_due[1];
    check_tx_status(1, null, 0);
    mon[1].frames.delete();
    wait_applied(1, 6000, "timed, abort before its time");
    cover_hit("timed_commit_survives_abort");
    check_generation(1);

    // abort and commit time in the same clock, in TX_SEND
    make_frame(frame, 3, 2, 24);
    src[1].send_octets(frame.octets);
    tx_now(1, frame.octets.size(), a);
    tx_expect[1][$].expect_result = TXR_ABORTED;
    wait_dac(1, "same-clock case");
    abort_clock = now(1) + 400;
    shadow[1].ant_delay[0] = 16'(rng.next());
    request_commit(1, 1'b1, time_of_clock(1, abort_clock - 1), c);
    if (pend_due[1] != abort_clock) fail("timed commit: due clock is not the abort's");
    pend_expect[1] = abort_clock + 1;
    write_exact(1, REG_CMD, 32'(1) << CMD_ABORT, abort_clock);
    wait_applied(1, 20, "timed, same clock as an abort in TX_SEND");
    cover_hit("timed_commit_with_abort_tx");
    check_tx_status(1, null, 0);
    mon[1].frames.delete();
    check_generation(1);

    // the same in RX_FRAME
    rx_start(1);
    make_frame(frame, 3, 2, 24);
    src[0].send_octets(frame.octets);
    tx_at(0, time_ahead(0, 1000, n_rep), frame.octets.size(), a);
    wait_event(1, 1'b0, 40000);
    abort_clock = now(1) + 1500;
    shadow[1].ant_delay[0] = 16'(rng.next());
    request_commit(1, 1'b1, time_of_clock(1, abort_clock - 1), c);
    pend_expect[1] = abort_clock + 1;
    write_exact(1, REG_CMD, 32'(1) << CMD_ABORT, abort_clock);
    wait_applied(1, 20, "timed, same clock as an abort in RX_FRAME");
    cover_hit("timed_commit_with_abort_rx");
    mon[0].wait_frame(60000, dac_dummy);
    check_tx_status(0, dac_dummy, 2048 * (n_rep + 8));
    check_generation(1);
    wait_clocks(1, 4000);
    while (rx_done[1].size() > 0) begin
      pkt = rx_done[1].pop_front();
      if (!pkt.flags()[FLAG_ABORTED])
        fail($sformatf("timed commit: packet of the aborted frame with flags %h", pkt.flags()));
    end

    // abort and commit time in the same clock while idle and while listening:
    // no frame is in progress, so the commit is applied in its own clock
    for (int listening = 0; listening < 2; listening++) begin
      if (listening) rx_start(1);
      abort_clock = now(1) + 300;
      shadow[1].ant_delay[0] = 16'(rng.next());
      request_commit(1, 1'b1, time_of_clock(1, abort_clock - 1), c);
      pend_expect[1] = abort_clock;
      write_exact(1, REG_CMD, 32'(1) << CMD_ABORT, abort_clock);
      wait_applied(1, 20, listening ? "timed, abort in LISTEN" : "timed, abort in IDLE");
      check_generation(1);
      expect_state(1, STATE_IDLE, "after the abort");
    end

    // a good frame under the new bank
    rx_start(1);
    make_frame(frame, 3, 2, 24);
    deliver(0, 1, frame, 1'b1, time_ahead(0, 2000, n_rep), 1'b1, "frame after the aborts",
            rx_acq, pkt);
    settle_idle(1);
  endtask

  // ===========================================================================
  // Live thresholds retuned mid-frame
  // ===========================================================================
  // weak first path 6 dB below and 10 ns ahead of the strongest
  function automatic void first_path_channel(int d);
    real first;
    first = channel[d].tap_delay[0];
    channel[d].clear_taps();
    channel[d].add_tap(first, 0.5, 2.0 * PI * rng.uniform());
    channel[d].add_tap(first + 10.0, 1.0, 2.0 * PI * rng.uniform());
    channel[d].normalise();
    single_path[d] = 1'b0;
  endfunction

  task automatic test_live();
    frame_t       frame;
    mub_tb_rx_pkt pkt;
    longint       rx_acq;
    int           n_rep, gain_low, gain_high, fp_low, fp_high, on_path;
    real          lead;
    logic [31:0]  fp_word, agc_word;
    n_rep = 16;
    configure(0, 2, 2, n_rep, 8);
    configure(1, 2, 2, n_rep, 8);
    set_irq(1, 32'(1) << IRQ_RX_ACQ);
    first_path_channel(1);
    gain_low  = -1;
    gain_high = -1;
    on_path   = 0;

    // At 10 dB per sample the first path's pair, at least 0.766 of the peak,
    // is far over pthr with the reset FP_FACTOR. The peak bin lies 0 to 1
    // sample after the strongest path's plateau point, so a frame timed on
    // the first path has an offset of 64 (lead + 0 to 1), with one more sample
    // each way left for the lag table and the noise. A path's bins fall under
    // 3 % of its height from 2.5 samples past its plateau point, so a window
    // of 4 bins holds none of the first path's and the search climbs the
    // strongest path's edge to bin 127 or 128.
    lead    = (channel[1].tap_delay[1] - channel[1].tap_delay[0]) / SAMPLE_PERIOD_NS;
    fp_low  = int'($floor(64.0 * (lead - 1.0)));
    fp_high = int'($ceil(64.0 * (lead + 2.0)));
    if (real'(SHORT_WINDOW) >= lead - 3.5)
      fail($sformatf("live: window of %0d bins reaches a first path %.2f samples ahead",
                     SHORT_WINDOW, lead));

    // frame k carries the settings written during frame k-1
    for (int k = 0; k < 5; k++) begin
      logic [39:0] when;
      longint      arrive;
      int          applied_before;
      rx_start(1);
      make_frame(frame, 2, 2, 120);
      when   = time_ahead(0, 2000, n_rep);
      arrive = predicted_arrival(0, 1, when, n_rep);
      applied_before = apply_cycle[1].size();
      fork
        begin
          logic [31:0] info;

          // retune in the payload of this frame, for the next one
          while (now(1) < arrive + PAIR_CLOCKS * (n_rep + 10)) wait_clock(1);

          // The search of this frame read its live settings when its estimate
          // was read out, which CIR_INFO.VALID shows.
          apb[1].read(REG_CIR_INFO, info);
          if (!info[24])
            fail($sformatf("live frame %0d: CIR_INFO %h at the write, estimate not read out",
                           k, info));
          apb[1].write(REG_DET_THRESHOLD, 32'(rng.range(16'h0400, 16'h1800)));
          case (k)
            0:       fp_word = {17'd0, 7'(SHORT_WINDOW), 8'h40};
            default: fp_word = 32'h0000_4040;
          endcase
          case (k)
            2:       agc_word = {2'b00, 6'd32, 2'b00, 6'd32, 8'h20, 7'd0, 1'b1};
            3:       agc_word = {2'b00, 6'd32, 2'b00, 6'd32, 8'hC0, 7'd0, 1'b1};
            default: agc_word = 32'h2020_8001;
          endcase
          apb[1].write(REG_FP_CTRL, fp_word);
          apb[1].write(REG_AGC_CTRL, agc_word);
          apb[1].read_expect(REG_FP_CTRL, fp_word);
          apb[1].read_expect(REG_AGC_CTRL, agc_word);
          cover_hit("live_write_mid_frame");
        end
      join_none
      deliver(0, 1, frame, 1'b1, when, 1'b1, $sformatf("live frame %0d", k), rx_acq, pkt);
      if (apply_cycle[1].size() != applied_before)
        fail($sformatf("live frame %0d: a live write changed the bank", k));
      check_generation(1);

      // first path, with FP_WINDOW 4 in frame 1 only
      if (pkt != null) begin
        note($sformatf("live frame %0d: first-path offset %0d, gain word %0d at acquisition",
                       k, pkt.fp_offset(), acq_gain[1].size() > 0 ? acq_gain[1][$] : -1));
        if (k == 1 && pkt.fp_offset() >= STRONGEST_MAX)
          fail($sformatf("live frame %0d: first-path offset %0d with FP_WINDOW %0d, expected under %0d on the strongest path",
                         k, pkt.fp_offset(), SHORT_WINDOW, STRONGEST_MAX));
        else if (k != 1 && (pkt.fp_offset() < fp_low || pkt.fp_offset() > fp_high))
          fail($sformatf("live frame %0d: first-path offset %0d with FP_WINDOW 64, expected %0d to %0d for a first path %.2f samples ahead",
                         k, pkt.fp_offset(), fp_low, fp_high, lead));
        else if (k <= 2) on_path++;
        if (k == 3 && acq_gain[1].size() > 0) gain_low = acq_gain[1][$];
        if (k == 4 && acq_gain[1].size() > 0) gain_high = acq_gain[1][$];
      end
      settle_idle(1);
    end
    if (on_path == 3) cover_hit("live_fp_window_effect");

    // a higher AGC target raises the gain
    if (gain_low >= 0 && gain_high >= 0 && gain_high - gain_low < 4)
      fail($sformatf("live: gain word %0d with AGC target 0x20 and %0d with 0xC0", gain_low,
                     gain_high));
    else if (gain_low >= 0 && gain_high >= 0) cover_hit("live_agc_target_effect");
  endtask

  // ===========================================================================
  // Reset under traffic, then access in the first clock after
  // ===========================================================================
  task automatic reset_with_access(int d, int clocks, const ref frame_t next);
    virtual mub_tb_dev_if vif;
    logic [31:0]          cfg_word;
    vif = vifs[d];
    sink[d].ready_chance      = 1.0;
    sink[d].long_stall_chance = 0.0;
    sink[d].stall_left        = 0;
    vif.rst_n <= 1'b0;
    repeat (clocks) wait_clock(d);
    reset_model(d);
    shadow[d].rate           = next.rate;
    shadow[d].mhr_len        = next.mhr_len;
    shadow[d].carrier_halves = int'(carrier_ratio * 2.0);
    cfg_word = frame_cfg_word(shadow[d]);
    while (apb[d].lock) wait_clock(d);
    apb[d].lock = 1'b1;

    // setup phase in the clock in which reset rises
    vif.rst_n   <= 1'b1;
    vif.psel    <= 1'b1;
    vif.penable <= 1'b0;
    vif.pwrite  <= 1'b1;
    vif.paddr   <= REG_FRAME_CFG;
    vif.pwdata  <= cfg_word;
    vif.pstrb   <= 4'hF;
    wait_clock(d);
    if (vif.pready !== 1'b0 || vif.tx_tready !== 1'b0 || vif.rx_tvalid !== 1'b0)
      fail($sformatf("%s: a port open in the clock in which reset rises", name_of(d)));

    // access phase, first beat and receive ready in the first clock after
    vif.penable   <= 1'b1;
    vif.tx_tvalid <= 1'b1;
    vif.tx_tdata  <= {next.octets[3], next.octets[2], next.octets[1], next.octets[0]};
    vif.tx_tkeep  <= 4'hF;
    vif.tx_tlast  <= 1'b0;
    wait_clock(d);
    if (vif.pready !== 1'b1 || vif.pslverr !== 1'b0)
      fail($sformatf("%s: APB access not completed in the first clock after reset", name_of(d)));
    if (vif.tx_tready !== 1'b1)
      fail($sformatf("%s: TX beat not accepted in the first clock after reset", name_of(d)));
    if (vif.rx_tready !== 1'b1)
      fail($sformatf("%s: testbench RX ready low after reset", name_of(d)));
    if (vif.rx_tvalid !== 1'b0)
      fail($sformatf("%s: RX stream offers a beat after reset", name_of(d)));
    if (vif.pready === 1'b1 && vif.tx_tready === 1'b1)
      cover_hit($sformatf("access_after_reset_%s", name_of(d)));
    vif.psel      <= 1'b0;
    vif.penable   <= 1'b0;
    vif.tx_tvalid <= 1'b0;
    apb[d].lock = 1'b0;
    sink[d].ready_chance      = 0.7;
    sink[d].long_stall_chance = 0.002;
  endtask

  task automatic test_reset();
    frame_t       frame, next;
    mub_tb_rx_pkt pkt;
    longint       rx_acq, a;
    logic [39:0]  when;
    bit           accepted;
    int           n_rep;
    n_rep = 16;
    for (int pass = 0; pass < 2; pass++) begin
      configure(0, 2, 4, n_rep, 8);
      configure(1, 2, 4, n_rep, 8);
      set_irq(1, 32'(1) << IRQ_RX_ACQ);
      rx_start(1);
      make_frame(frame, 2, 4, 200);
      src[0].send_octets(frame.octets);
      when = time_ahead(0, 1000, n_rep);
      tx_at(0, when, frame.octets.size(), a);
      make_frame(next, 2, 4, 40);
      if (pass == 0) begin
        // both devices in mid-frame
        while (now(0) < a + 1000 + PAIR_CLOCKS * (n_rep + 12)) wait_clock(0);
        if (dev_a.dac_valid !== 3'b000) cover_hit("reset_in_tx_frame");
        fork
          reset_with_access(0, rng.range(1, 20), next);
          reset_with_access(1, rng.range(1, 20), next);
        join
      end else begin
        // B holds the whole packet behind a stalled stream
        sink[1].ready_chance = 0.0;
        mon[0].wait_frame(80000, dac_dummy);
        wait_clocks(1, 6000);
        if (dev_b.rx_tvalid === 1'b1) cover_hit("reset_with_rx_pending");
        else fail("reset: B offers no beat to the stalled stream before the reset");
        check_tx_status(0, dac_dummy, 2048 * (n_rep + 8));
        reset_with_access(1, rng.range(1, 20), next);
        reset_device_and_model(0, 4);
      end
      mon[0].frames.delete();
      mon[0].current = null;

      // the rest of each packet begun after reset, then a good frame each way
      for (int d = 0; d < DEVICES; d++) begin
        if (pass == 1 && d == 0) begin
          src[0].send_octets(next.octets);
          continue;
        end
        for (int i = 4; i < next.octets.size(); i += 4) begin
          logic [31:0] word;
          logic [3:0]  keep;
          word = '0;
          keep = '0;
          for (int k = 0; k < 4; k++)
            if (i + k < next.octets.size()) begin
              word[8*k+:8] = next.octets[i+k];
              keep[k]      = 1'b1;
            end
          src[d].beat(word, keep, i + 4 >= next.octets.size(), 1'b0, accepted);
        end
      end
      for (int d = 0; d < DEVICES; d++) begin
        apb[d].read_expect(REG_ID, ID_VALUE);
        apb[d].read_expect(REG_ACT_FRAME_CFG, FRAME_CFG_RESET);
        apb[d].read_expect(REG_STATUS, 32'h0, 32'hFF07);
        shadow[d].rate    = next.rate;
        shadow[d].mhr_len = next.mhr_len;
        shadow[d].n_rep   = n_rep;
        shadow[d].n_cir = 8;
        commit_idle(d);
        set_irq(d, 32'(1) << IRQ_RX_ACQ);
      end
      wait_clocks(1, 200);
      rx_done[1].delete();
      rx_start(1);

      // B's packet from before the reset must never appear
      deliver(0, 1, next, 1'b1, time_ahead(0, 1500, n_rep), 1'b1, "frame after reset",
              rx_acq, pkt, 1'b1);
      rx_start(0);
      deliver(1, 0, next, 1'b1, time_ahead(1, 1500, n_rep), 1'b1, "frame B to A after reset",
              rx_acq, pkt, 1'b1);
      settle_idle(0);
      settle_idle(1);
    end
  endtask

  // ===========================================================================
  // Ranging rounds, each frame after a random commit
  // ===========================================================================
  int stat_frames;
  int stat_good;
  int stat_rearms;
  int stat_rearm_good;
  int stat_mid_commits;

  task automatic random_commit(int d, int n_rep, int rate, int mhr_len);
    longint clock;
    bit     timed;
    shadow[d].rate           = rate;
    shadow[d].mhr_len        = mhr_len;
    shadow[d].n_rep          = n_rep;
    shadow[d].n_cir          = 2 * rng.range(1, (n_rep - 8 > 16 ? 16 : n_rep - 8) / 2);
    shadow[d].carrier_halves = int'(carrier_ratio * 2.0);
    shadow[d].ant_delay[0]   = 16'(rng.next());
    shadow[d].ant_delay[1]   = 16'(rng.next());
    shadow[d].rx_rearm       = 1'b1;
    timed = rng.chance(0.5);
    request_commit(d, timed, time_of_clock(d, now(d) + rng.range(40, 1500)), clock);
    if (!timed) pend_expect[d] = clock + 1;
    else pend_expect[d] = pend_due[d];
  endtask

  task automatic ranging_frame(int td, int rd, string what, inout logic [39:0] rx_ts,
                               input bit have_ts);
    frame_t       frame;
    mub_tb_rx_pkt pkt;
    longint       rx_acq, arrive, abort_clock, dummy, a;
    logic [39:0]  when;
    int           n_rep, rate, mhr_len, payload_len;
    bit           do_abort, mid_commit;
    int           mid_device;
    n_rep       = 16 + 4 * rng.range(0, 4);
    rate        = rng.range(0, 4);
    mhr_len     = rng.range(0, 16);
    payload_len = rate == 0 ? rng.range(0, 12) : rng.range(0, 40);
    make_frame(frame, rate, mhr_len, payload_len);
    random_commit(td, n_rep, rate, mhr_len);
    random_commit(rd, n_rep, rate, mhr_len);
    wait_applied(td, 3000, "random, before a frame");
    wait_applied(rd, 3000, "random, before a frame");
    rx_start(rd);

    // the reply is programmed from the received timestamp, as a ranging
    // device does, or from the present time when there is none
    if (have_ts)
      when = rx_ts + 40'(192 * (longint'(rng.range(4000, 9000))))
             + 40'(64 * 2048 * longint'(n_rep + 8));
    else when = time_ahead(td, rng.range(2500, 6000), n_rep);
    if (time_diff(when, time_ahead(td, 1500, n_rep)) < 0) when = time_ahead(td, 2500, n_rep);
    src[td].send_octets(frame.octets);
    tx_at(td, when, frame.octets.size(), a);
    arrive = predicted_arrival(td, rd, when, n_rep);

    // some frames: abort the listener so that the frame arrives exactly at
    // the re-arm limit, others: a timed commit due inside the frame
    do_abort   = rng.chance(0.15) && arrive - REARM_LIMIT > now(rd) + 40;
    mid_commit = !do_abort && rng.chance(0.25);
    if (do_abort) begin
      abort_clock = arrive - REARM_LIMIT;
      write_exact(rd, REG_CMD, 32'(1) << CMD_ABORT, abort_clock);
      wait_clocks(rd, 2);
      if (vifs[rd].rf_rx_en !== 1'b1)
        fail($sformatf("%s: %s receiver not re-armed two clocks after the abort", what,
                       name_of(rd)));
      stat_rearms++;
      cover_hit("reconfig_rearm");
    end
    if (mid_commit) begin
      int     d;
      longint clock;
      d = rng.chance(0.5) ? td : rd;
      shadow[d].ant_delay[0] = 16'(rng.next());
      mid_device = d;
      request_commit(d, 1'b1, time_of_clock(d, arrive + rng.range(PAIR_CLOCKS * 6,
                                                                  PAIR_CLOCKS * (n_rep + 6))),
                     clock);
      stat_mid_commits++;
    end
    deliver(td, rd, frame, 1'b1, when, 1'b1, what, rx_acq, pkt, 1'b1, a);
    stat_frames++;
    if (pkt != null && pkt.flags() == 0 && pkt.octets == frame.octets) begin
      stat_good++;
      if (do_abort) stat_rearm_good++;
      rx_ts   = pkt.timestamp();
    end
    if (mid_commit) begin
      wait_applied(td, 6000, "timed, inside a frame");
      wait_applied(rd, 6000, "timed, inside a frame");
      if (mid_device == td && apply_cycle[td].size() > 0
          && apply_cycle[td][$] != last_tx_clock + 1)
        fail($sformatf("%s: commit due inside %s's frame applied in clock %0d, last sample %0d",
                       what, name_of(td), apply_cycle[td][$], last_tx_clock));
    end
    check_generation(td);
    check_generation(rd);
    settle_idle(rd);
  endtask

  task automatic test_reconfig();
    logic [39:0] ts;
    int          errors_before;
    stat_frames      = 0;
    stat_good        = 0;
    stat_rearms      = 0;
    stat_rearm_good  = 0;
    stat_mid_commits = 0;
    delayed_on_sample = 0;
    gen_errors        = 0;
    for (int d = 0; d < DEVICES; d++) begin
      shadow[d].rx_rearm = 1'b1;
      configure(d, 3, 0, 16, 8);
      set_irq(d, 32'(1) << IRQ_RX_ACQ);
    end
    errors_before = error_count;
    for (int r = 0; r < rounds; r++) begin
      ts = '0;
      ranging_frame(0, 1, $sformatf("round %0d poll", r), ts, 1'b0);
      ranging_frame(1, 0, $sformatf("round %0d response", r), ts, stat_good > 0);
      ranging_frame(0, 1, $sformatf("round %0d final", r), ts, 1'b0);
      if (r % 10 == 9)
        note($sformatf("reconfig: %0d rounds, %0d frames, %0d good, %0d errors", r + 1,
                       stat_frames, stat_good, error_count - errors_before));
    end
    note($sformatf("reconfig summary: %0d frames, %0d delivered good, %0d on their sample",
                   stat_frames, stat_good, delayed_on_sample));
    note($sformatf("reconfig summary: %0d re-arms (%0d good), %0d mid-frame commits, %0d errors",
                   stat_rearms, stat_rearm_good, stat_mid_commits, error_count - errors_before));
    note($sformatf("reconfig summary: %0d generation or commit-rule errors", gen_errors));
    if (stat_frames != 3 * rounds)
      fail($sformatf("reconfig: %0d frames run, %0d planned", stat_frames, 3 * rounds));
  endtask

  // ===========================================================================
  // Channel estimate readout
  // ===========================================================================
  localparam logic [31:0] CIR_SUMMARY = 32'h007F_03FF;

  longint      poll_clock [$];
  logic [31:0] poll_word  [$];
  bit          poll_stop;
  int          poll_re_checks;

  // a read of CIR_RE while VALID is clear: error, zero data, no wait state
  task automatic cir_re_refused(int d, string where);
    logic [31:0] data;
    bit          err;
    apb[d].access(1'b0, REG_CIR_RE, '0, 4'h0, data, err);
    if (!err || data !== 32'h0 || apb[d].last_waits != 0)
      fail($sformatf("%s: CIR_RE %s: PSLVERR %0b, data %h, %0d wait states", name_of(d), where,
                     err, data, apb[d].last_waits));
    else cover_hit("cir_re_refused");
  endtask

  // before any frame: nothing valid, BIN ten bits wide, read-only registers
  task automatic cir_rules_idle(int d);
    logic [31:0] data;
    apb[d].read_expect(REG_CIR_INFO, 32'h0);
    cir_re_refused(d, "after reset");
    apb[d].read_expect(REG_CIR_CTRL, 32'h0);
    apb[d].write(REG_CIR_CTRL, 32'hFFFF_FFFF);
    apb[d].read_expect(REG_CIR_CTRL, 32'h3FF);

    // CIR_IM returns the capture, zero since reset, and advances BIN past 1,023
    apb[d].read(REG_CIR_IM, data);
    if (data !== 32'h0) fail($sformatf("%s: CIR_IM %h before any capture", name_of(d), data));
    apb[d].read_expect(REG_CIR_CTRL, 32'h0);
    apb[d].read_expect(REG_CIR_CTRL, 32'h0);

    apb[d].write(REG_CIR_INFO, 32'hFFFF_FFFF, 1'b1);
    apb[d].write(REG_CIR_RE, 32'hFFFF_FFFF, 1'b1);
    apb[d].write(REG_CIR_IM, 32'hFFFF_FFFF, 1'b1);
    apb[d].read_expect(REG_CIR_INFO, 32'h0);
    apb[d].read_expect(REG_CIR_CTRL, 32'h0);
    cover_hit("cir_rules_idle");
  endtask

  // With a valid estimate: CIR_RE rereads the same bin, CIR_IM returns the
  // same capture and advances BIN at each read, and the walk wraps at 1,023.
  // Values are compared with the whole read made just previous.
  task automatic cir_rules_valid(int d);
    mub_tb_cir   estimate;
    logic [31:0] first_re, second_re, first_im, second_im, ctrl;
    bit          ok;
    int          bin;
    estimate = cir_checker(apb[d]);
    bin      = rng.range(0, 1023);
    apb[d].write(REG_CIR_CTRL, 32'(bin));
    apb[d].read(REG_CIR_RE, first_re);
    apb[d].read(REG_CIR_RE, second_re);
    apb[d].read_expect(REG_CIR_CTRL, 32'(bin));
    apb[d].read(REG_CIR_IM, first_im);
    apb[d].read(REG_CIR_IM, second_im);
    apb[d].read_expect(REG_CIR_CTRL, 32'((bin + 2) % 1024));
    if (first_re !== second_re || first_im !== second_im)
      fail($sformatf("%s: bin %0d read twice gives %h %h, then %h %h", name_of(d), bin, first_re,
                     first_im, second_re, second_im));
    if (estimate.have[bin]
        && (int'($signed(first_re)) != estimate.re[bin] || int'($signed(first_im)) != estimate.im[bin]))
      fail($sformatf("%s: bin %0d reads %h %h, the whole read gave %0d %0d", name_of(d), bin,
                     first_re, first_im, estimate.re[bin], estimate.im[bin]));

    // across the wrap
    estimate.seek(1021);
    for (int i = 0; i < 5; i++) begin
      bin = (1021 + i) % 1024;
      estimate.read_bin(ok);
      if (!ok) fail($sformatf("%s: PSLVERR on CIR_RE of bin %0d with VALID set", name_of(d), bin));
    end
    apb[d].read(REG_CIR_CTRL, ctrl);
    if (ctrl !== 32'd2) fail($sformatf("%s: CIR_CTRL %h after bins 1,021 to 2", name_of(d), ctrl));
    else cover_hit("cir_bin_wrap");
  endtask

  // CIR_INFO samples through a receive frame
  task automatic cir_poller(int d);
    logic [31:0] word;
    poll_clock.delete();
    poll_word.delete();
    poll_re_checks = 0;
    while (!poll_stop) begin
      apb[d].read(REG_CIR_INFO, word);
      poll_clock.push_back(now(d));
      poll_word.push_back(word);
      if (!word[CIR_VALID] && poll_re_checks < 2) begin
        poll_re_checks++;
        cir_re_refused(d, "while VALID is clear");
      end

      // leave the port free for two clocks, or other accesses starve
      wait_clocks(d, 2);
    end
  endtask

  // VALID holds through the acquisition clock, is clear from the next clock
  // until the new estimate is read out, and the summary does not change
  // while it is clear.
  function automatic void cir_valid_rules(int d, logic [31:0] previous, longint from, string what);
    longint acq;
    bit     cleared, set_again;
    acq = -1;
    for (int k = 0; k < acq_cycle[d].size(); k++)
      if (acq < 0 && acq_cycle[d][k] >= from) acq = acq_cycle[d][k];
    cleared   = 1'b0;
    set_again = 1'b0;
    foreach (poll_clock[i]) begin
      if (acq < 0 || poll_clock[i] <= acq) begin
        if (poll_word[i] !== previous)
          fail($sformatf("%s: %s: CIR_INFO %h in clock %0d, %h before the frame (acquisition %0d)",
                         name_of(d), what, poll_word[i], poll_clock[i], previous, acq));
      end else if (!set_again) begin
        if (poll_word[i][CIR_VALID]) begin
          set_again = 1'b1;
          if (!cleared)
            fail($sformatf("%s: %s: VALID still set in clock %0d after the acquisition in %0d",
                           name_of(d), what, poll_clock[i], acq));
        end else begin
          if (!cleared && poll_clock[i] == acq + 1) cover_hit("cir_valid_clear_first_clock");
          cleared = 1'b1;
          if ((poll_word[i] & CIR_SUMMARY) !== (previous & CIR_SUMMARY))
            fail($sformatf("%s: %s: CIR_INFO %h while VALID is clear, %h before the frame", name_of(d),
                           what, poll_word[i], previous));
        end
      end else if (!poll_word[i][CIR_VALID]) begin
        fail($sformatf("%s: %s: VALID fell again in clock %0d", name_of(d), what,
                       poll_clock[i]));
      end
    end
    if (acq >= 0 && !cleared)
      fail($sformatf("%s: %s: VALID never seen clear after the acquisition in clock %0d",
                     name_of(d), what, acq));
    if (acq >= 0 && cleared) cover_hit("cir_valid_cleared");
  endfunction

  // A's frame of N_rep 16 with B armed arm_offset clocks after its first
  // sample arrives, while CIR_INFO is polled.
  task automatic late_armed_frame(longint arm_offset, string what, output mub_tb_rx_pkt pkt);
    frame_t       frame;
    mub_tb_rx_pkt none;
    logic [39:0]  when;
    logic [31:0]  previous;
    longint       arrive, rx_acq, start;
    bit           sent;
    make_frame(frame, 3, 2, 20);
    apb[1].read(REG_CIR_INFO, previous);
    when      = time_ahead(0, 3000, 16);
    arrive    = predicted_arrival(0, 1, when, 16);
    start     = now(1);
    sent      = 1'b0;
    poll_stop = 1'b0;
    fork
      begin
        deliver(0, 1, frame, 1'b1, when, 1'b0, what, rx_acq, none);
        sent = 1'b1;
      end
      cir_poller(1);
    join_none
    while (now(1) < arrive + arm_offset) wait_clock(1);
    rx_start(1);
    while (!sent) wait_clock(0);
    wait_packet(1, 20000, pkt);
    poll_stop = 1'b1;
    wait_clocks(1, 20);
    cir_valid_rules(1, previous, start, what);
  endtask

  // Frames at N_cir 2, 8 and 64 read whole, then frames armed later each
  // time until the SFD stops the estimate before its first group is folded,
  // which leaves no estimate to read.
  task automatic test_cir_readout();
    frame_t           frame;
    mub_tb_rx_pkt     pkt;
    mub_tb_cir        estimate;
    mub_tb_cir_info_t info;
    longint           rx_acq, arm_offset;
    int               n_cir_list[3], n_rep, tries_limit, empty_hits;
    n_cir_list  = '{2, 8, 64};
    arm_offset  = 7 * PAIR_CLOCKS;
    tries_limit = 8;
    estimate    = cir_checker(apb[1]);
    set_irq(1, 32'(1) << IRQ_RX_ACQ);
    cir_rules_idle(1);

    foreach (n_cir_list[n]) begin
      int n_cir;
      n_cir = n_cir_list[n];
      n_rep = n_cir + 8 > 16 ? n_cir + 8 : 16;

      // whole estimate at the shortest preamble allowed for n_cir
      configure(0, 3, 2, n_rep, 8);
      configure(1, 3, 2, n_rep, n_cir);
      make_frame(frame, 3, 2, 20);
      rx_start(1);
      wait_clocks(1, 200);
      deliver(0, 1, frame, 1'b1, time_ahead(0, 2000, n_rep), 1'b1,
              $sformatf("N_cir %0d frame", n_cir), rx_acq, pkt);
      if (estimate.frames_checked > 0 && estimate.last_info.pairs == n_cir)
        cover_hit($sformatf("cir_pairs_%0d", n_cir));
      if (n == 0) cir_rules_valid(1);
      settle_idle(1);

      // late arming until no group is folded
      configure(0, 3, 2, 16, 8);
      empty_hits = 0;
      for (int t = 0; t < tries_limit && empty_hits == 0; t++) begin
        string what;
        what = $sformatf("N_cir %0d, armed %0d clocks late", n_cir, arm_offset);
        late_armed_frame(arm_offset, what, pkt);
        estimate.read_info(info);
        if (pkt == null) begin
          note($sformatf("%s: no packet", what));
          arm_offset -= PAIR_CLOCKS / 2;
        end else if (!pkt.flags()[FLAG_SHORT_EST]) begin
          note($sformatf("%s: whole estimate, flags %h", what, pkt.flags()));
          if (!info.valid || info.pairs != n_cir)
            fail($sformatf("%s: CIR_INFO %h after an unshortened frame", what, info.word));
          arm_offset += n_cir * PAIR_CLOCKS;
        end else if (info.valid) begin
          note($sformatf("%s: short estimate of %0d pairs, flags %h", what, info.pairs,
                         pkt.flags()));
          if (info.pairs % 2 != 0 || info.pairs >= n_cir)
            fail($sformatf("%s: shortened estimate of %0d pairs", what, info.pairs));
          estimate.check_single_path(what, channel[1], info.pairs, 1'b1);
          arm_offset += info.pairs * PAIR_CLOCKS;
        end else begin
          empty_hits++;
          note($sformatf("%s: no group folded, flags %h", what, pkt.flags()));
          if (!pkt.flags()[FLAG_TS_INVALID])
            fail($sformatf("%s: empty estimate without TS_INVALID, flags %h", what,
                           pkt.flags()));
          cir_re_refused(1, "after an estimate with no group folded");
          cover_hit($sformatf("cir_empty_%0d", n_cir));
        end
        settle_idle(1);
      end
      if (empty_hits == 0)
        fail($sformatf("no empty estimate at N_cir %0d in %0d late-armed frames", n_cir,
                       tries_limit));
    end
  endtask

  // ===========================================================================
  // RF receive enable of B, clock by clock
  // ===========================================================================
  // Each entry is a clock in which o_rf_rx_en differs from the clock before.
  longint rx_en_change [$];
  bit     rx_en_value  [$];

  task automatic rx_en_watch();
    bit previous;
    previous = 1'b0;
    forever begin
      wait_clock(1);
      if ((dev_b.rf_rx_en === 1'b1) != previous) begin
        previous = dev_b.rf_rx_en === 1'b1;
        rx_en_change.push_back(now(1));
        rx_en_value.push_back(previous);
      end
    end
  endtask

  function automatic bit rx_en_at(longint x);
    bit value;
    value = 1'b0;
    foreach (rx_en_change[i]) if (rx_en_change[i] <= x) value = rx_en_value[i];
    return value;
  endfunction

  // first clock after `from` in which o_rf_rx_en is high, -1 for none
  function automatic longint rx_en_rise_after(longint from);
    foreach (rx_en_change[i]) if (rx_en_change[i] > from && rx_en_value[i]) return rx_en_change[i];
    return -1;
  endfunction

  // ===========================================================================
  // Acquisition at the edge of listening
  // ===========================================================================
  // Every run resets both devices in a chosen clock and plays the same clean
  // frame into B with the same noise from the same clock after reset, so B
  // acquires in the same clock after RX_START each time. The first run finds
  // that clock q on o_irq (RX_ACQ alone enabled). The later runs end
  // listening by LISTEN_TIMEOUT or by RX_STOP so that the last clock in
  // LISTEN is q, q - 1 or q - 2, and only an acquisition in a listening
  // clock may start a frame. The runs repeat only while both devices run at
  // one rate, so the list gives neither device a clock offset.
  localparam int EDGE_NOISE_CLOCK = 40;
  localparam int EDGE_ARM_CLOCK   = 2000;
  localparam int EDGE_TX_CLOCK    = 3000;

  longint unsigned edge_rng_state;
  bit              edge_rng_spare_valid;
  real             edge_rng_spare;
  bit              edge_rng_saved;

  // kind 0 listens without limit, 1 ends listening by LISTEN_TIMEOUT and 2
  // by RX_STOP, in both cases after clock a + last_rel
  task automatic edge_run(string label, int kind, longint last_rel, bit expect_frame,
                          const ref frame_t frame, output longint acq_rel);
    mub_tb_dac_frame dac;
    mub_tb_rx_pkt    pkt;
    longint          base, a, tx;
    logic [31:0]     irq_status, counts, status;
    int              first_change;
    acq_rel = -1;

    // both devices reset from one clock of B, and the noise restarted
    base = (now(1) / 1000 + 2) * 1000;
    while (now(1) < base) wait_clock(1);
    fork
      reset_device_and_model(0, 8);
      reset_device_and_model(1, 8);
    join
    while (now(1) < base + EDGE_NOISE_CLOCK) wait_clock(1);
    @(negedge dev_b.clk);
    if (!edge_rng_saved) begin
      edge_rng_state       = channel[1].rng.state;
      edge_rng_spare_valid = channel[1].rng.have_spare;
      edge_rng_spare       = channel[1].rng.spare;
      edge_rng_saved       = 1'b1;
    end else begin
      channel[1].rng.state      = edge_rng_state;
      channel[1].rng.have_spare = edge_rng_spare_valid;
      channel[1].rng.spare      = edge_rng_spare;
    end

    // settings, then RX_START, TX_START and RX_STOP in their own clocks
    shadow[1].rx_continuous  = 1'b0;
    shadow[1].listen_timeout = kind == 1 ? 32'(last_rel) : '0;
    configure(0, frame.rate, frame.mhr_len, 16, 8);
    configure(1, frame.rate, frame.mhr_len, 16, 8);
    set_irq(1, 32'(1) << IRQ_RX_ACQ);
    src[0].send_octets(frame.octets);
    first_change = rx_en_change.size();
    a  = base + EDGE_ARM_CLOCK;
    tx = base + EDGE_TX_CLOCK;
    write_exact(1, REG_CMD, 32'(1) << CMD_RX_START, a);
    write_exact(0, REG_CMD, 32'(1) << CMD_TX_START, tx);
    expect_tx(0, tx, 1'b0, '0, frame.octets.size(), TXR_SENT);
    if (kind == 2) write_exact(1, REG_CMD, 32'(1) << CMD_RX_STOP, a + last_rel);

    // A's frame, B's packet if any, then B's registers
    mon[0].wait_frame(40000, dac);
    if (dac == null) begin
      fail($sformatf("%s: A sent no frame", label));
      return;
    end
    check_tx_status(0, dac, 2048 * 24);
    wait_packet(1, 20000, pkt);
    wait_clocks(1, 2000);
    apb[1].read(REG_IRQ_STATUS, irq_status);
    apb[1].read(REG_RX_COUNTS, counts);
    apb[1].read(REG_STATUS, status);
    if (acq_cycle[1].size() > 0) acq_rel = acq_cycle[1][0] - a;
    note($sformatf("%s: RX_START in clock %0d, last listening clock a + %0d, acquisitions %0d (first a + %0d), IRQ_STATUS %h, RX_COUNTS %h, packet %0b",
                   label, a, last_rel, acq_cycle[1].size(), acq_rel, irq_status, counts,
                   pkt != null));

    // listening starts in the clock after RX_START, and B ends idle
    if (rx_en_change.size() <= first_change || rx_en_change[first_change] != a + 1
        || !rx_en_value[first_change])
      fail($sformatf("%s: o_rf_rx_en did not rise in clock a + 1", label));
    if (rx_en_at(now(1)) || status[2:0] != STATE_IDLE)
      fail($sformatf("%s: B in state %0d, o_rf_rx_en %b at the end of the run", label,
                     status[2:0], dev_b.rf_rx_en));
    if (acq_cycle[1].size() > 1)
      fail($sformatf("%s: %0d acquisitions, expected at most one", label, acq_cycle[1].size()));
    if (irq_status[IRQ_RX_HDR_ERR] || count_byte(counts, 1) != 0 || count_byte(counts, 2) != 0
        || count_byte(counts, 3) != 0)
      fail($sformatf("%s: IRQ_STATUS %h, RX_COUNTS %h with a header error, false alarm or drop",
                     label, irq_status, counts));

    if (expect_frame) begin
      if (acq_cycle[1].size() == 0) fail($sformatf("%s: no acquisition seen", label));
      if (pkt == null) fail($sformatf("%s: no packet", label));
      else void'(check_packet(1, pkt, frame, acq_cycle[1].size() > 0 ? acq_cycle[1][0] : -1,
                              a, now(1), label));
      if (!irq_status[IRQ_RX_SFD] || !irq_status[IRQ_RX_DONE] || irq_status[IRQ_RX_TIMEOUT])
        fail($sformatf("%s: IRQ_STATUS %h, expected RX_SFD and RX_DONE without RX_TIMEOUT",
                       label, irq_status));
      if (count_byte(counts, 0) != 1)
        fail($sformatf("%s: RX_COUNTS %h, expected one frame delivered", label, counts));
      if (rx_en_change.size() != first_change + 2)
        fail($sformatf("%s: o_rf_rx_en changed %0d times, expected a rise and a fall", label,
                       rx_en_change.size() - first_change));
    end else begin
      if (acq_cycle[1].size() > 0)
        fail($sformatf("%s: RX_ACQ for an acquisition in clock a + %0d, after listening ended in clock a + %0d",
                       label, acq_rel, last_rel));
      if (pkt != null)
        fail($sformatf("%s: a packet (flags %h, %0d octets) for a frame acquired after listening ended",
                       label, pkt.flags(), pkt.octets.size()));
      if (irq_status[IRQ_RX_SFD] || irq_status[IRQ_RX_DONE]
          || irq_status[IRQ_RX_TIMEOUT] != (kind == 1))
        fail($sformatf("%s: IRQ_STATUS %h, expected %s", label, irq_status,
                       kind == 1 ? "RX_TIMEOUT alone" : "no receive event"));
      if (count_byte(counts, 0) != 0)
        fail($sformatf("%s: RX_COUNTS %h, expected no frame delivered", label, counts));
      if (rx_en_change.size() != first_change + 2
          || rx_en_change[first_change+1] != a + last_rel + 1)
        fail($sformatf("%s: o_rf_rx_en not high exactly from clock a + 1 to a + %0d", label,
                       last_rel));
    end
    rx_done[1].delete();
  endtask

  function automatic int count_byte(logic [31:0] counts, int field);
    return int'(counts[8*field+:8]);
  endfunction

  task automatic test_listen_edge();
    frame_t frame;
    longint q_rel, seen;
    string  names[3];
    fork
      rx_en_watch();
    join_none
    make_frame(frame, 3, 2, 20);
    names = '{"q - 2", "q - 1", "q"};

    edge_run("probe", 0, 0, 1'b1, frame, q_rel);
    if (q_rel < 0) begin
      fail("listen edge: the probe run saw no acquisition");
      return;
    end
    note($sformatf("listen edge: B acquires %0d clocks after the access clock of RX_START",
                   q_rel));

    for (int kind = 1; kind <= 2; kind++) begin
      for (int offset = -2; offset <= 0; offset++) begin
        string label;
        label = $sformatf("%s, last listening clock %s", kind == 1 ? "LISTEN_TIMEOUT" : "RX_STOP",
                          names[offset+2]);
        edge_run(label, kind, q_rel + offset, offset == 0, frame, seen);
        if (offset == 0 && seen != q_rel)
          fail($sformatf("%s: acquisition in clock a + %0d, the probe's in a + %0d, so the run did not repeat",
                         label, seen, q_rel));
        else if (offset == 0) cover_hit(kind == 1 ? "listen_edge_timeout_repeat"
                                                  : "listen_edge_stop_repeat");
        if (offset == -1) cover_hit(kind == 1 ? "listen_edge_timeout_after"
                                              : "listen_edge_stop_after");
      end
    end
  endtask

  // ===========================================================================
  // RX_STOP in a frame that ends in an SFD time-out
  // ===========================================================================
  // B is stopped while it shows RX_FRAME on a frame that ends in an SFD
  // time-out: A's preamble of 26 pairs against B's N_rep of 16, or noise
  // with DET_THRESHOLD 0. A boundary commit requested after the stop waits
  // for the frame, so o_ant_sel shows the clock after the time-out, in which
  // B must be idle. It must then stay idle, with no acquisition and no packet.
  task automatic stop_case(string label, bit continuous, bit on_noise);
    frame_t          frame;
    mub_tb_dac_frame dac;
    longint          a, stop, marker, applied, start, rise;
    logic [31:0]     counts_before, counts, irq_status, errors;
    int              state, polls, first_acq;
    settle_idle(1);
    shadow[1].rx_continuous  = continuous;
    shadow[1].listen_timeout = '0;
    configure(1, 3, 2, 16, 8);
    set_irq(1, 32'(1) << IRQ_RX_ACQ);
    apb[1].write(REG_ERROR, 32'h0000_003F);
    if (on_noise) apb[1].write(REG_DET_THRESHOLD, 32'h0);

    // the frame or the noise, until B shows RX_FRAME
    command(1, CMD_RX_START, a);
    if (!on_noise) begin
      make_frame(frame, 3, 2, 20);
      src[0].send_octets(frame.octets);
      tx_now(0, frame.octets.size(), start);
    end
    polls = 0;
    do begin
      read_state(1, state);
      polls++;
    end while (state != STATE_RX_FRAME && polls < 4000);
    if (state != STATE_RX_FRAME) begin
      fail($sformatf("%s: B never showed RX_FRAME", label));
      return;
    end

    // the stop, then the commit that marks the frame's end
    apb[1].read(REG_RX_COUNTS, counts_before);
    command(1, CMD_RX_STOP, stop);
    read_state(1, state);
    if (state != STATE_RX_FRAME)
      fail($sformatf("%s: B in state %0d after RX_STOP in RX_FRAME, expected the frame to go on",
                     label, state));
    first_acq = acq_cycle[1].size();
    request_commit(1, 1'b0, '0, marker);
    wait_applied(1, 30000, label);
    if (pend_valid[1]) return;
    applied = apply_cycle[1][$];
    note($sformatf("%s: RX_STOP in clock %0d, frame ended in clock %0d", label, stop, applied - 1));

    // idle from the clock after the time-out on
    if (!on_noise) begin
      mon[0].wait_frame(50000, dac);
      if (dac == null) fail($sformatf("%s: A sent no frame", label));
      else check_tx_status(0, dac, 2048 * (active[0].n_rep + 8));
    end
    wait_clocks(1, on_noise ? 40000 : 20000);
    if (!rx_en_at(applied - 1))
      fail($sformatf("%s: o_rf_rx_en low in clock %0d, the last clock of the frame", label,
                     applied - 1));
    if (rx_en_at(applied))
      fail($sformatf("%s: o_rf_rx_en high in clock %0d after the SFD time-out in clock %0d, expected IDLE",
                     label, applied, applied - 1));
    rise = rx_en_rise_after(applied);
    if (rise >= 0)
      fail($sformatf("%s: o_rf_rx_en high again in clock %0d after the stopped frame", label,
                     rise));
    read_state(1, state);
    if (state != STATE_IDLE)
      fail($sformatf("%s: B in state %0d after the stopped frame, expected IDLE", label, state));
    if (acq_cycle[1].size() != first_acq)
      fail($sformatf("%s: %0d acquisitions after RX_STOP, first in clock %0d", label,
                     acq_cycle[1].size() - first_acq, acq_cycle[1][first_acq]));
    if (rx_done[1].size() != 0)
      fail($sformatf("%s: %0d packets after RX_STOP", label, rx_done[1].size()));
    rx_done[1].delete();
    apb[1].read(REG_RX_COUNTS, counts);
    apb[1].read(REG_IRQ_STATUS, irq_status);
    apb[1].read(REG_ERROR, errors);
    note($sformatf("%s: RX_COUNTS %h before the stop, %h after, IRQ_STATUS %h", label, counts_before,
                   counts, irq_status));
    if (counts != counts_before + 32'h0001_0000)
      fail($sformatf("%s: RX_COUNTS %h, expected %h with one false alarm more", label, counts,
                     counts_before + 32'h0001_0000));
    if (irq_status[IRQ_RX_SFD] || irq_status[IRQ_RX_DONE] || irq_status[IRQ_RX_HDR_ERR])
      fail($sformatf("%s: IRQ_STATUS %h after the stopped frame", label, irq_status));
    if (errors[1]) fail($sformatf("%s: RX_STOP in RX_FRAME set CMD_IGNORED", label));
    if (on_noise) apb[1].write(REG_DET_THRESHOLD, 32'h0000_0800);
    apb[1].write(REG_IRQ_STATUS, 32'hFFFF_FFFF);
    cover_hit($sformatf("stop_sfd_timeout_%s_%s", on_noise ? "noise" : "preamble",
                        continuous ? "continuous" : "single"));
  endtask

  task automatic test_stop_sfd_timeout();
    fork
      rx_en_watch();
    join_none
    configure(0, 3, 2, 26, 8);
    stop_case("26-pair preamble, single mode", 1'b0, 1'b0);
    stop_case("26-pair preamble, continuous mode", 1'b1, 1'b0);
    stop_case("noise, single mode", 1'b0, 1'b1);
    stop_case("noise, continuous mode", 1'b1, 1'b1);
  endtask

  // ===========================================================================
  // Main sequence
  // ===========================================================================
  initial begin
    for (int d = 0; d < DEVICES; d++) begin
      in_reset[d]    = 1'b1;
      single_path[d] = 1'b1;
      base_cycle[d]  = 0;
      base_time[d]   = '0;
      reset_model(d);
    end
    start_bench();
    fork
      reset_checker(0);
      reset_checker(1);
      ctrl_monitor(0);
      ctrl_monitor(1);
      irq_clearer(0);
      irq_clearer(1);
      rx_checker(0);
      rx_checker(1);
      watchdog();
    join_none

    fork
      reset_device_and_model(0, 8);
      reset_device_and_model(1, 8);
    join
    repeat (20) @(posedge dev_a.clk);
    note($sformatf("test %s, seed %0d", test_name, seed));
    if (!$value$plusargs("error_limit=%d", error_limit)) error_limit = 200;

    case (test_name)
      "commit_race":     test_commit_race();
      "wrap":            test_wrap();
      "single":          test_single();
      "agc_saturation":  test_agc_saturation();
      "late":            test_late();
      "long_turnaround": test_long_turnaround();
      "abort_states":    test_abort_states();
      "timed_abort":     test_timed_abort();
      "live":            test_live();
      "reset":           test_reset();
      "reconfig":        test_reconfig();
      "cir_readout":     test_cir_readout();
      "listen_edge":     test_listen_edge();
      "stop_sfd_timeout": test_stop_sfd_timeout();
      default:           fail($sformatf("unknown test '%s'", test_name));
    endcase

    repeat (500) @(posedge dev_a.clk);
    for (int d = 0; d < DEVICES; d++) begin
      if (tx_expect[d].size() != 0)
        fail($sformatf("%s: %0d TX commands without a status record", name_of(d),
                       tx_expect[d].size()));
      if (mon[d].frames.size() != 0)
        fail($sformatf("%s: %0d unexpected frames at the DAC", name_of(d),
                       mon[d].frames.size()));
      if (rx_done[d].size() != 0)
        fail($sformatf("%s: %0d unexpected receive packets", name_of(d), rx_done[d].size()));
    end
    report_cover();
    report_estimates();
    check_cover(cover_list);
    finish_test();
  end

endmodule
