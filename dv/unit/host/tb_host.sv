// =============================================================================
// tb_host.sv : unit testbench of the host
// =============================================================================

module tb_host;

  timeunit 1ns; timeprecision 1ps;

  import mub_pkg::*;
  import tb_host_pkg::*;

  localparam int WATCHDOG_CLOCKS = 400_000;
  localparam longint TIME_MOD = 64'd1 << 40;
  localparam longint SIDX_MOD = 64'd1 << 34;
  localparam int TX_FRAME_CLOCKS = 40;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================
  logic                      clk = 1'b0;
  logic                      rst_n = 1'b0;
  logic                      psel = 1'b0;
  logic                      penable = 1'b0;
  logic                      pwrite = 1'b0;
  logic         [      11:0] paddr = '0;
  logic         [      31:0] pwdata = '0;
  logic         [       3:0] pstrb = '0;
  logic         [       2:0] pprot = '0;
  logic         [      31:0] prdata;
  logic                      pready;
  logic                      pslverr;
  logic                      irq;
  logic         [TIME_W-1:0] dut_time;
  mub_cfg_s                  cfg;
  mub_live_s                 live;
  mub_tx_cmd_s               tx_cmd;
  mub_tx_stat_s              tx_stat = '0;
  mub_rx_cmd_s               rx_cmd;
  mub_acq_evt_s              acq_evt = '0;
  mub_rx_evt_s               rx_evt = '0;
  mub_ts_s                   ts = '0;
  mub_cir_req_s              cir_req;
  mub_cir_rsp_s              cir_rsp = '0;
  mub_sts_key_s              sts_tx;
  mub_sts_key_s              sts_rx;
  mub_sts_ctrl_s             sts_ctrl;
  mub_sts_res_s              sts_res = '0;
  mub_rx_sts_s               rx_sts = '0;
  mub_aoa_ctrl_s             aoa_ctrl;
  mub_aoa_cal_s              aoa_cal = '0;
  logic                      ant_swap = 1'b0;
  logic                      ant_swap_nxt = 1'b0;
  mub_aoa_res_s              rx_aoa = '0;
  logic                      ant_sel;
  logic                      rf_tx_en;
  logic                      rf_rx_en;

  always #1.5 clk = ~clk;

  // Swap request as the AoA unit gives it, the next value beside its flop
  always @(posedge clk) ant_swap <= rst_n && ant_swap_nxt;

  mub_host u_dut (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_psel    (psel),
      .i_penable (penable),
      .i_pwrite  (pwrite),
      .i_paddr   (paddr),
      .i_pwdata  (pwdata),
      .i_pstrb   (pstrb),
      .i_pprot   (pprot),
      .o_prdata  (prdata),
      .o_pready  (pready),
      .o_pslverr (pslverr),
      .o_irq     (irq),
      .o_time    (dut_time),
      .o_cfg     (cfg),
      .o_live    (live),
      .o_tx_cmd  (tx_cmd),
      .i_tx_stat (tx_stat),
      .o_rx_cmd  (rx_cmd),
      .i_acq_evt (acq_evt),
      .i_rx_evt  (rx_evt),
      .i_ts      (ts),
      .o_sts_tx  (sts_tx),
      .o_sts_rx  (sts_rx),
      .o_sts_ctrl(sts_ctrl),
      .i_sts_res (sts_res),
      .i_rx_sts  (rx_sts),
      .o_aoa_ctrl(aoa_ctrl),
      .i_aoa_cal (aoa_cal),
      .i_ant_swap(ant_swap),
      .i_ant_swap_nxt(ant_swap_nxt),
      .i_rx_aoa  (rx_aoa),
      .o_cir_req (cir_req),
      .i_cir_rsp (cir_rsp),
      .o_ant_sel (ant_sel),
      .o_rf_tx_en(rf_tx_en),
      .o_rf_rx_en(rf_rx_en)
  );

  // ===========================================================================
  // Checking
  // ===========================================================================
  int errors = 0;
  int checks = 0;

  // Clock index: stimulus changes on the falling edge of clock cyc, and the
  // monitors sample on the rising edge that ends it
  int cyc = 0;

  function automatic void check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("check failed at clock %0d: %s", cyc, what);
    end
  endfunction

  always @(posedge clk) begin
    cyc <= cyc + 1;
    if (cyc > WATCHDOG_CLOCKS) begin
      $display("TEST FAILED");
      $fatal(1, "watchdog: %0d clocks", cyc);
    end
  end

  task automatic to_clock(input int k);
    if (k < cyc) check(0, $sformatf("to_clock(%0d) called in clock %0d", k, cyc));
    while (cyc < k) @(negedge clk);
  endtask

  task automatic wait_clocks(input int n);
    to_clock(cyc + n);
  endtask

  // ===========================================================================
  // Register port
  // ===========================================================================
  // Called on a falling edge in clock k, the access phase is clock k + 2
  task automatic apb(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                     input logic [3:0] strb, output logic [31:0] rdata, output bit err,
                     output int access_clock);
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = wdata;
    pstrb   = write ? strb : 4'b0000;
    pprot   = 3'($urandom);
    @(negedge clk);
    penable = 1'b1;
    forever begin
      @(posedge clk);
      if (pready) break;
    end
    rdata        = prdata;
    err          = pslverr;
    access_clock = cyc;
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
  endtask

  task automatic wr(input logic [11:0] addr, input logic [31:0] data, input logic [3:0] strb = 4'hF,
                    input bit expect_err = 1'b0);
    logic [31:0] rdata;
    bit          err;
    int          access_clock;
    apb(1'b1, addr, data, strb, rdata, err, access_clock);
    check(err == expect_err, $sformatf(
          "write 0x%03h: PSLVERR %0b, expected %0b", addr, err, expect_err));
  endtask

  // Two writes with the shortest APB spacing, access phases in clocks a and a + 2
  task automatic wr_pair(input logic [11:0] addr0, input logic [31:0] data0,
                         input logic [11:0] addr1, input logic [31:0] data1, output int a);
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b1;
    paddr   = addr0;
    pwdata  = data0;
    pstrb   = 4'hF;
    @(negedge clk);
    penable = 1'b1;
    @(posedge clk);
    check(pready && !pslverr, "first write of a pair");
    a = cyc;
    @(negedge clk);
    penable = 1'b0;
    paddr   = addr1;
    pwdata  = data1;
    @(negedge clk);
    penable = 1'b1;
    @(posedge clk);
    check(pready && !pslverr && cyc == a + 2, "second write of a pair");
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
  endtask

  // A write in access clock a and a read in a + 2
  task automatic wr_rd_pair(input logic [11:0] waddr, input logic [31:0] wdata,
                            input logic [11:0] raddr, output logic [31:0] rdata, output int a);
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b1;
    paddr   = waddr;
    pwdata  = wdata;
    pstrb   = 4'hF;
    @(negedge clk);
    penable = 1'b1;
    @(posedge clk);
    check(pready && !pslverr, "write of a write and read pair");
    a = cyc;
    @(negedge clk);
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = raddr;
    pstrb   = 4'h0;
    @(negedge clk);
    penable = 1'b1;
    @(posedge clk);
    check(pready && !pslverr && cyc == a + 2, "read of a write and read pair");
    rdata = prdata;
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  // Write returning its access clock
  task automatic wr_at(input logic [11:0] addr, input logic [31:0] data, output int access_clock);
    logic [31:0] rdata;
    bit          err;
    apb(1'b1, addr, data, 4'hF, rdata, err, access_clock);
    check(!err, $sformatf("write 0x%03h: unexpected PSLVERR", addr));
  endtask

  task automatic rd(input logic [11:0] addr, output logic [31:0] data, input bit expect_err = 1'b0);
    bit err;
    int access_clock;
    apb(1'b0, addr, 32'd0, 4'h0, data, err, access_clock);
    check(err == expect_err, $sformatf(
          "read 0x%03h: PSLVERR %0b, expected %0b", addr, err, expect_err));
    if (expect_err) check(data == 32'd0, $sformatf("read 0x%03h: data with PSLVERR", addr));
  endtask

  task automatic rd_at(input logic [11:0] addr, output logic [31:0] data, output int access_clock);
    bit err;
    apb(1'b0, addr, 32'd0, 4'h0, data, err, access_clock);
    check(!err, $sformatf("read 0x%03h: unexpected PSLVERR", addr));
  endtask

  task automatic rd_check(input logic [11:0] addr, input logic [31:0] expected, input string what);
    logic [31:0] data;
    rd(addr, data);
    check(data == expected, $sformatf(
          "%s (0x%03h): read 0x%08h, expected 0x%08h", what, addr, data, expected));
  endtask

  task automatic rd_field(input logic [11:0] addr, input int lsb, input int width,
                          output logic [31:0] value);
    logic [31:0] data;
    rd(addr, data);
    value = (data >> lsb) & ((32'd1 << width) - 1);
  endtask

  task automatic read_state(output int state);
    logic [31:0] value;
    rd_field(A_STATUS, 0, 3, value);
    state = int'(value);
  endtask

  // ===========================================================================
  // Reference time model
  // ===========================================================================
  longint exp_time = 0;
  logic [31:0] mirror_load_lo = '0;
  logic [31:0] mirror_load_hi = '0;

  function automatic logic [31:0] strobed(input logic [31:0] old_value, input logic [31:0] value,
                                          input logic [3:0] strb);
    logic [31:0] mask;
    mask = {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
    return (old_value & ~mask) | (value & mask);
  endfunction

  wire apb_write_done = psel && penable && pready && pwrite && !pslverr;

  bit  time_valid = 1'b0;

  always @(posedge clk) begin
    if (time_valid)
      check(dut_time == exp_time[TIME_W-1:0], $sformatf(
            "device time 0x%010h, expected 0x%010h", dut_time, exp_time));
    if (!rst_n) begin
      time_valid     = 1'b1;
      exp_time       = 0;
      mirror_load_lo = '0;
      mirror_load_hi = '0;
    end else if (apb_write_done && paddr[11:2] == A_CMD[11:2] && pwdata[16] && pstrb[2]) begin
      exp_time = {mirror_load_hi[7:0], mirror_load_lo} & 40'hFF_FFFF_FFC0;
    end else begin
      exp_time = (exp_time + 192) % TIME_MOD;
    end
    if (rst_n && apb_write_done && paddr[11:2] == A_TIME_LOAD_LO[11:2])
      mirror_load_lo = strobed(mirror_load_lo, pwdata, pstrb);
    if (rst_n && apb_write_done && paddr[11:2] == A_TIME_LOAD_HI[11:2])
      mirror_load_hi = strobed(mirror_load_hi, pwdata, pstrb) & 32'hFF;
  end

  // Device time of clock k, while no load lies between clock k and this clock
  function automatic longint time_of(input int k);
    return ((exp_time + 192 * longint'(k - cyc)) % TIME_MOD + TIME_MOD) % TIME_MOD;
  endfunction

  // ===========================================================================
  // Output monitors
  // ===========================================================================
  int       start_clocks     [$];
  int       start_lanes      [$];
  int       drop_clocks      [$];
  int       tx_abort_clocks  [$];
  int       rx_abort_clocks  [$];
  int       restart_clocks   [$];
  int       arm_rise_clocks  [$];
  int       arm_fall_clocks  [$];
  int       cfg_change_clocks[$];
  mub_cfg_s prev_cfg;
  logic     prev_arm = 1'b0;

  always @(posedge clk) begin
    if (tx_cmd.start) begin
      start_clocks.push_back(cyc);
      start_lanes.push_back(int'(tx_cmd.lane));
    end
    if (tx_cmd.drop) drop_clocks.push_back(cyc);
    if (tx_cmd.abort) tx_abort_clocks.push_back(cyc);
    if (rx_cmd.abort) rx_abort_clocks.push_back(cyc);
    if (rx_cmd.restart) restart_clocks.push_back(cyc);
    if (rx_cmd.arm && !prev_arm) arm_rise_clocks.push_back(cyc);
    if (!rx_cmd.arm && prev_arm) arm_fall_clocks.push_back(cyc);
    if (cfg !== prev_cfg && cyc > 0) cfg_change_clocks.push_back(cyc);
    prev_arm = rx_cmd.arm;
    prev_cfg = cfg;
  end

  task automatic clear_logs();
    start_clocks.delete();
    start_lanes.delete();
    drop_clocks.delete();
    tx_abort_clocks.delete();
    rx_abort_clocks.delete();
    restart_clocks.delete();
    arm_rise_clocks.delete();
    arm_fall_clocks.delete();
    cfg_change_clocks.delete();
  endtask

  // ===========================================================================
  // Transmit path model
  // ===========================================================================
  int tx_packets = 0;
  int tx_octets = 100;
  int tx_frame_clocks = TX_FRAME_CLOCKS;
  bit tx_bad_len = 1'b0;
  int tx_done_clock = -1;
  bit tx_model_busy = 1'b0;
  int tx_sts_starts = 0;

  always @(posedge clk) begin
    tx_stat.result_valid <= 1'b0;
    tx_stat.done         <= 1'b0;
    tx_stat.aborted      <= 1'b0;
    tx_stat.pkt_ready    <= (tx_packets > 0);
    if (!rst_n) begin
      tx_model_busy = 1'b0;
      tx_stat.busy <= 1'b0;
    end else begin
      if (tx_cmd.start && cfg.sts_mode) begin
        // An STS start takes no packet and is refused without its counter
        tx_sts_starts++;
        tx_stat.result_valid <= 1'b1;
        tx_stat.octets       <= 11'd0;
        if (!sts_tx.ok) begin
          tx_stat.result <= TXR_BAD_LEN;
        end else begin
          tx_stat.result <= TXR_OK;
          tx_model_busy = 1'b1;
          tx_done_clock = cyc + tx_frame_clocks;
          tx_stat.busy <= 1'b1;
        end
      end else if (tx_cmd.start) begin
        tx_stat.result_valid <= 1'b1;
        tx_stat.octets       <= 11'(tx_octets);
        if (tx_packets == 0) begin
          tx_stat.result <= TXR_NO_PACKET;
        end else if (tx_bad_len) begin
          tx_stat.result <= TXR_BAD_LEN;
          tx_packets--;
        end else begin
          tx_stat.result <= TXR_OK;
          tx_packets--;
          tx_model_busy = 1'b1;
          tx_done_clock = cyc + tx_frame_clocks;
          tx_stat.busy <= 1'b1;
        end
      end
      if (tx_cmd.drop) begin
        check(!cfg.sts_mode, "tx_cmd.drop for an STS frame");
        tx_stat.result_valid <= 1'b1;
        tx_stat.result       <= (tx_packets == 0) ? TXR_NO_PACKET : TXR_DROPPED;
        tx_stat.octets       <= 11'(tx_octets);
        if (tx_packets > 0) tx_packets--;
      end
      if (tx_cmd.abort && tx_model_busy) begin
        tx_model_busy = 1'b0;
        tx_stat.aborted <= 1'b1;
        tx_stat.busy    <= 1'b0;
      end
      if (tx_model_busy && cyc + 1 == tx_done_clock) begin
        tx_model_busy = 1'b0;
        tx_stat.done <= 1'b1;
        tx_stat.busy <= 1'b0;
      end
    end
  end


  // ===========================================================================
  // Channel estimate model
  // ===========================================================================
  // A request seen at the end of clock c is answered in clock c + cir_latency
  int cir_latency = 4;
  int cir_due = -1;
  int cir_requests = 0;
  logic [9:0] cir_req_bin;

  function automatic logic signed [23:0] model_rail(input int bin, input bit im);
    int value;
    value = (bin * 40503 + (im ? 7_777_777 : 1_234_567)) % (1 << 24);
    return 24'(value - (1 << 23));
  endfunction

  function automatic logic [31:0] model_word(input int bin, input bit im);
    return 32'(signed'(model_rail(bin, im)));
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      cir_due = -1;
    end else if (cir_req.valid) begin
      cir_requests++;
      check(cir_rsp.readable, "bin request while the estimate is not readable");
      check(cir_due < 0, "bin request with one outstanding");
      cir_due     = cyc + cir_latency;
      cir_req_bin = cir_req.bin;
    end
  end

  always @(negedge clk) begin
    cir_rsp.valid = 1'b0;
    if (rst_n && cir_due >= 0 && cyc == cir_due) begin
      cir_rsp.valid    = 1'b1;
      cir_rsp.value.re = model_rail(int'(cir_req_bin), 1'b0);
      cir_rsp.value.im = model_rail(int'(cir_req_bin), 1'b1);
      cir_due          = -1;
    end
  end

  // ===========================================================================
  // Receive event drivers
  // ===========================================================================
  typedef enum int {
    EV_ACQUIRED,
    EV_SFD_FOUND,
    EV_SFD_TIMEOUT,
    EV_RELEASED,
    EV_HDR_VALID,
    EV_HDR_ERR,
    EV_FRAME_DONE,
    EV_DROPPED,
    EV_CUT
  } rx_event_e;

  task automatic set_event(input rx_event_e ev, input logic value);
    case (ev)
      EV_ACQUIRED:    acq_evt.acquired = value;
      EV_SFD_FOUND:   acq_evt.sfd_found = value;
      EV_SFD_TIMEOUT: acq_evt.sfd_timeout = value;
      EV_RELEASED:    acq_evt.released = value;
      EV_HDR_VALID:   rx_evt.hdr_valid = value;
      EV_HDR_ERR:     rx_evt.hdr_err = value;
      EV_FRAME_DONE:  rx_evt.frame_done = value;
      EV_DROPPED:     rx_evt.dropped = value;
      EV_CUT:         rx_evt.cut = value;
      default:        ;
    endcase
  endtask

  // One-clock pulse in clock k
  task automatic pulse_at(input rx_event_e ev, input int k);
    to_clock(k);
    set_event(ev, 1'b1);
    @(negedge clk);
    set_event(ev, 1'b0);
  endtask

  task automatic pulse(input rx_event_e ev);
    pulse_at(ev, cyc + 1);
  endtask

  // ===========================================================================
  // Common sequences
  // ===========================================================================
  tb_bank_t bank_model;

  function automatic tb_bank_t random_bank();
    tb_bank_t b;
    b.rate             = 3'($urandom_range(0, 5));
    b.mhr_len          = 5'($urandom_range(0, 16));
    b.n_rep            = 8'($urandom_range(16, 128));
    b.n_cir            = 7'(2 * $urandom_range(1, 4));
    b.ant_sel          = 1'($urandom);
    b.carrier_ratio2   = 5'($urandom_range(6, 16));
    b.rx_continuous    = 1'b0;
    b.rx_rearm         = 1'b0;
    b.turnaround_en    = 1'b0;
    b.ant_delay0       = 16'($urandom);
    b.ant_delay1       = 16'($urandom);
    b.listen_timeout   = 32'd0;
    b.turnaround_delay = 24'($urandom_range(0, 50));
    b.sts_mode         = 1'b0;
    b.sts_seg          = 2'($urandom_range(0, 2));
    b.aoa_mode         = 1'($urandom);
    return b;
  endfunction

  task automatic write_shadow(input tb_bank_t b);
    wr(A_FRAME_CFG, frame_word(b));
    wr(A_RF_CFG, rf_word(b));
    wr(A_ANT_DELAY, {b.ant_delay1, b.ant_delay0});
    wr(A_LISTEN_TIMEOUT, b.listen_timeout);
    wr(A_TURNAROUND, 32'(b.turnaround_delay));
  endtask

  function automatic bit cfg_matches(input tb_bank_t b, input mub_cfg_s c);
    return c.rate == b.rate && c.mhr_len == b.mhr_len && c.n_rep == b.n_rep
      && c.n_cir == b.n_cir && c.ant_sel == b.ant_sel && c.ant_delay0 == b.ant_delay0
      && c.ant_delay1 == b.ant_delay1 && c.listen_timeout == b.listen_timeout
      && c.carrier_ratio2 == b.carrier_ratio2 && c.rx_continuous == b.rx_continuous
      && c.rx_rearm == b.rx_rearm && c.turnaround_en == b.turnaround_en
      && c.turnaround_delay == b.turnaround_delay && c.sts_mode == b.sts_mode
      && c.sts_seg == b.sts_seg && c.aoa_mode == b.aoa_mode;
  endfunction

  // Boundary commit while idle, checked on o_cfg two clocks after the access
  task automatic commit_now(input tb_bank_t b);
    int         a;
    logic [7:0] gen;
    write_shadow(b);
    gen = cfg.gen;
    wr_at(A_CMD, C_COMMIT, a);
    to_clock(a + 2);
    check(cfg.gen == gen + 8'd1, "commit while idle: generation not incremented at a + 2");
    check(cfg_matches(b, cfg), "commit while idle: active bank differs from shadow");
    bank_model = b;

    // Let the monitors log the change before a caller clears them
    wait_clocks(1);
  endtask

  task automatic set_tx_time(input longint t);
    wr(A_TX_TIME_LO, t[31:0]);
    wr(A_TX_TIME_HI, 32'(t[39:32]));
  endtask

  task automatic set_commit_time(input longint t);
    wr(A_COMMIT_TIME_LO, t[31:0]);
    wr(A_COMMIT_TIME_HI, 32'(t[39:32]));
  endtask

  task automatic load_time(input longint t, output int access_clock);
    wr(A_TIME_LOAD_LO, t[31:0]);
    wr(A_TIME_LOAD_HI, 32'(t[39:32]));
    wr_at(A_CMD, C_TIME_LOAD, access_clock);
  endtask

  task automatic read_time(output longint t);
    logic [31:0] lo;
    logic [31:0] hi;
    rd(A_TIME_LO, lo);
    rd(A_TIME_HI, hi);
    t = {hi[7:0], lo};
  endtask

  typedef struct {
    int     valid;
    int     result;
    int     ant;
    int     gen;
    int     octets;
    int     count;
    longint dac_time;
    longint ant_time;
  } txs_rec_t;

  task automatic read_txs(output txs_rec_t r);
    logic [31:0] info;
    logic [31:0] lo;
    logic [31:0] hi;
    rd(A_TXS_INFO, info);
    r.valid  = int'(info[0]);
    r.result = int'(info[3:1]);
    r.ant    = int'(info[4]);
    r.gen    = int'(info[15:8]);
    r.octets = int'(info[26:16]);
    r.count  = int'(info[31:28]);
    rd(A_TXS_TIME_LO, lo);
    rd(A_TXS_TIME_HI, hi);
    check(hi[31:8] == 0, "TXS_TIME_HI upper bits set");
    r.dac_time = {hi[7:0], lo};
    rd(A_TXS_ANT_TIME_LO, lo);
    rd(A_TXS_ANT_TIME_HI, hi);
    check(hi[31:8] == 0, "TXS_ANT_TIME_HI upper bits set");
    r.ant_time = {hi[7:0], lo};
  endtask

  task automatic pop_txs();
    wr(A_TXS_POP, 32'd0);
  endtask

  // The generation is the active one unless the frame's is given
  task automatic expect_txs(input int result, input longint dac_time, input int octets,
                            input string what, input int gen = -1);
    txs_rec_t r;
    longint   delay;
    read_txs(r);
    if (gen < 0) gen = int'(cfg.gen);
    delay = bank_model.ant_sel ? longint'(bank_model.ant_delay1) : longint'(bank_model.ant_delay0);
    check(r.valid == 1, {what, ": no TX status record"});
    check(r.result == result, $sformatf("%s: result %0d, expected %0d", what, r.result, result));
    check(r.gen == gen, $sformatf("%s: generation %0d, expected %0d", what, r.gen, gen));
    check(r.ant == int'(bank_model.ant_sel), {what, ": antenna port"});
    check(r.octets == octets, $sformatf("%s: octets %0d, expected %0d", what, r.octets, octets));
    check(r.dac_time == dac_time, $sformatf(
          "%s: DAC time 0x%010h, expected 0x%010h", what, r.dac_time, dac_time));
    check(r.ant_time == (dac_time + delay) % TIME_MOD, $sformatf(
          "%s: antenna time 0x%010h, expected 0x%010h",
          what,
          r.ant_time,
          (dac_time + delay) % TIME_MOD
          ));
    pop_txs();
  endtask

  task automatic expect_state(input int state, input string what);
    int s;
    read_state(s);
    check(s == state, $sformatf("%s: state %0d, expected %0d", what, s, state));
  endtask

  task automatic clear_status();
    wr(A_IRQ_STATUS, 32'h7FF);
    wr(A_ERROR, 32'h3F);
  endtask

  task automatic bit_check(input logic [11:0] addr, input int bit_index, input bit expected,
                           input string what);
    logic [31:0] data;
    rd(addr, data);
    check(data[bit_index] == expected, $sformatf(
          "%s: bit %0d of 0x%03h is %0b", what, bit_index, addr, data[bit_index]));
  endtask

  // Expected start clock and lane of a delayed start, from the transmit contract:
  // t(s)[39:6] + 3 TX_LATENCY + lane = TX_TIME[39:6] - 2048 (N_rep + 8)
  task automatic delayed_target(input longint tx_time, input int n_rep, input int from_clock,
                                output int start_clock, output int lane);
    longint first;
    longint ahead;
    first       = ((tx_time >> 6) - 2048 * longint'(n_rep + SFD_PAIRS) + SIDX_MOD) % SIDX_MOD;
    ahead       = (first - 3 * TX_LATENCY - (time_of(from_clock) >> 6) + SIDX_MOD) % SIDX_MOD;
    start_clock = from_clock + int'(ahead / 3);
    lane        = int'(ahead % 3);
  endtask

  task automatic reset_dut();
    @(negedge clk);
    rst_n = 1'b0;
    wait_clocks(4);

    // Released by the rising edge itself, as a clocked reset driver does
    @(posedge clk);
    rst_n <= 1'b1;
    wait_clocks(2);
    tx_packets = 0;
    tx_bad_len = 1'b0;
    bank_model = reset_bank();
    clear_logs();
  endtask

  // ===========================================================================
  // Checked writes of the read-write registers
  // ===========================================================================
  // The write is refused with PSLVERR when the merged word is out of range
  task automatic write_checked(input reg_desc_t r, input logic [31:0] value,
                               input logic [3:0] strb, inout logic [31:0] previous,
                               input string what);
    logic [31:0] merged;
    bit          ok;
    merged = strobed(previous, value, strb) & r.mask;
    ok = word_ok(r.addr, merged);
    wr(r.addr, value, strb, !ok);
    if (ok) previous = merged;
    rd_check(r.addr, previous, $sformatf("%s (strobes %04b, %s)", what, strb, ok ? "taken" :
                                         "refused"));
  endtask

  // ===========================================================================
  // Test: registers
  // ===========================================================================
  task automatic test_regs();
    reg_desc_t        r;
    logic      [31:0] data;
    logic      [31:0] value;
    logic      [31:0] previous;
    logic      [ 3:0] strb;
    longint           t0;
    longint           t1;
    int               a;
    int               d;
    logic      [11:0] unmapped [14];

    $display("test_regs");

    // Reset values
    rd_check(A_ID, 32'h4D55_4201, "ID");
    rd_check(A_STATUS, 32'h0, "STATUS reset");
    rd_check(A_IRQ_STATUS, 32'h0, "IRQ_STATUS reset");
    rd_check(A_ERROR, 32'h0, "ERROR reset");
    rd_check(A_RX_COUNTS, 32'h0, "RX_COUNTS reset");
    rd_check(A_RX_TS_LO, 32'h0, "RX_TS_LO reset");
    rd_check(A_RX_TS_HI, 32'h0, "RX_TS_HI reset");
    rd_check(A_TXS_INFO, 32'h0, "TXS_INFO reset");
    rd_check(A_ACT_BASE, frame_word(reset_bank()), "ACT_FRAME_CFG reset");
    rd_check(A_ACT_BASE + 12'h4, rf_word(reset_bank()), "ACT_RF_CFG reset");
    for (int i = 2; i < 5; i++) rd_check(A_ACT_BASE + 12'(4 * i), 32'h0, "ACT bank reset");
    for (int i = 0; i < PLAIN_REGS; i++) begin
      r = plain_reg(i);
      rd_check(r.addr, r.reset, {r.name, " reset"});
    end
    check(cfg_matches(reset_bank(), cfg) && cfg.gen == 0, "o_cfg reset value");
    check(
        live.det_threshold == 16'h0800 && live.fp_factor == 8'h40 && live.fp_window == 7'd64
          && live.agc_enable && live.agc_target == 8'd128 && live.agc_blank == 6'd32
          && live.gain_manual == 6'd32,
        "o_live reset value");
    check(!irq && !rf_tx_en && !rf_rx_en && !rx_cmd.arm && !ant_sel, "control outputs after reset");

    // Read-write registers with full and partial strobes
    for (int i = 0; i < PLAIN_REGS; i++) begin
      r = plain_reg(i);
      previous = r.reset;
      for (int k = 0; k < 3; k++) begin
        value = $urandom;
        if (k == 0 && $urandom_range(0, 1)) begin
          if (r.addr == A_FRAME_CFG) value = frame_word(random_bank()) | (value & ~r.mask);
          if (r.addr == A_RF_CFG) value = rf_word(random_bank()) | (value & ~r.mask);
        end
        strb = (k == 0) ? 4'hF : ((k == 1) ? 4'($urandom_range(1, 14)) : 4'h0);
        write_checked(r, value, strb, previous, $sformatf("%s write %0d", r.name, k));
      end
      wr(r.addr, r.reset);
    end

    // Live registers reach o_live
    wr(A_DET_THRESHOLD, 32'h0000_1234);
    wr(A_FP_CTRL, 32'h0000_2A77);
    wr(A_AGC_CTRL, 32'h1505_9900);
    check(
        live.det_threshold == 16'h1234 && live.fp_factor == 8'h77 && live.fp_window == 7'h2A
          && !live.agc_enable && live.agc_target == 8'h99 && live.agc_blank == 6'h05
          && live.gain_manual == 6'h15,
        "o_live follows the live registers");
    wr(A_DET_THRESHOLD, 32'h0000_0800);
    wr(A_FP_CTRL, 32'h0000_4040);
    wr(A_AGC_CTRL, 32'h2020_8001);

    // Shadow writes do not reach o_cfg
    write_shadow(random_bank());
    check(cfg_matches(reset_bank(), cfg) && cfg.gen == 0, "shadow write changed o_cfg");
    write_shadow(reset_bank());

    // Read-only registers refuse writes
    for (int i = 0; i < RO_REGS; i++) begin
      if (ro_addr(i) == A_TIME_LO || ro_addr(i) == A_STATUS) continue;
      rd(ro_addr(i), previous);
      wr(ro_addr(i), ~previous, 4'hF, 1'b1);
      rd_check(ro_addr(i), previous, "read-only register after a refused write");
    end
    wr(A_TIME_LO, 32'h0, 4'hF, 1'b1);

    // Unmapped addresses
    unmapped = '{
        12'h06C,
        12'h07C,
        12'h094,
        12'h09C,
        12'h0BC,
        12'h0F0,
        12'h0FC,
        12'h0F4,
        12'h130,
        12'h13C,
        12'h140,
        12'h200,
        12'h800,
        12'hFFC
    };
    for (int i = 0; i < 14; i++) begin
      rd(unmapped[i], data, 1'b1);
      wr(unmapped[i], 32'hFFFF_FFFF, 4'hF, 1'b1);
    end

    // Write-only registers read zero, PADDR bits 1:0 ignored
    rd_check(A_CMD, 32'h0, "CMD reads zero");
    rd_check(A_TXS_POP, 32'h0, "TXS_POP reads zero");
    rd_check(12'h003, 32'h4D55_4201, "ID with PADDR[1:0] set");

    // Time reads follow the time of the access clock
    rd_at(A_TIME_LO, data, a);
    check(data == time_of(a) % (64'd1 << 32), "TIME_LO is the time of its access clock");
    read_time(t0);
    check(t0 != 0, "device time runs");

    // Time load with low bits set, then TIME_HI across a wrap of the low word
    load_time(40'h12_FFFF_F03F, a);
    to_clock(a + 1);
    check(dut_time == 40'h12_FFFF_F000, "time in the clock after the load");
    rd_at(A_TIME_LO, data, a);
    check({8'h12, data} == time_of(a), "TIME_LO after the load");
    wait_clocks(30);
    check(time_of(cyc) > 40'h13_0000_0000, "testbench: low word has wrapped");
    rd_check(A_TIME_HI, 32'h12, "TIME_HI holds the value copied by the TIME_LO read");
    rd_at(A_TIME_LO, data, a);
    rd_check(A_TIME_HI, 32'h13, "TIME_HI after a new TIME_LO read");
    t1 = time_of(a);
    check(data == t1[31:0], "TIME_LO after the wrap of the low word");

    // Interrupt and error status, W1C and strobes. An acquisition counts only while armed.
    clear_status();
    wr(A_CMD, C_RX_START);
    pulse(EV_ACQUIRED);
    pulse(EV_SFD_FOUND);
    pulse(EV_FRAME_DONE);
    pulse(EV_HDR_ERR);
    pulse(EV_DROPPED);
    pulse(EV_CUT);
    rd_check(A_IRQ_STATUS,
             (32'd1 << I_RX_ACQ) | (32'd1 << I_RX_SFD) | (32'd1 << I_RX_DONE) |
             (32'd1 << I_RX_HDR_ERR) | (32'd1 << I_ERROR),
             "IRQ_STATUS after receive events");
    rd_check(A_ERROR, (32'd1 << E_RX_DROPPED) | (32'd1 << E_RX_CUT), "ERROR after receive events");
    check(!irq, "o_irq with nothing enabled");
    wr_at(A_IRQ_ENABLE, 32'd1 << I_RX_SFD, a);
    check(irq, "o_irq in the clock after enabling a set bit");
    wr(A_IRQ_STATUS, 32'h3FF, 4'b0001);
    rd_check(A_IRQ_STATUS, 32'd1 << I_ERROR, "IRQ_STATUS clear under strobe 0001");
    check(!irq, "o_irq after clearing");
    wr(A_ERROR, 32'd1 << E_RX_CUT);
    rd_check(A_ERROR, 32'd1 << E_RX_DROPPED, "ERROR W1C of one bit");

    // Event in the clock of the clearing write keeps its bit
    fork
      wr(A_IRQ_STATUS, 32'h3FF);
      pulse_at(EV_FRAME_DONE, cyc + 2);
    join
    rd_check(A_IRQ_STATUS, 32'd1 << I_RX_DONE, "event in the clock of a W1C write");
    wr(A_IRQ_ENABLE, 32'd1 << I_RX_DONE);
    wait_clocks(3);
    check(irq, "o_irq is a level");
    clear_status();
    check(!irq, "o_irq after the clear");
    wr(A_IRQ_ENABLE, 32'd1 << I_RX_HDR_ERR);
    d = cyc + 1;
    pulse_at(EV_HDR_ERR, d);
    check(irq, "o_irq in the clock after the event");
    clear_status();
    wr(A_IRQ_ENABLE, 32'h0);

    // Receive counters, saturation and clearing under strobes
    wr(A_RX_COUNTS, 32'h0);
    repeat (3) pulse(EV_FRAME_DONE);
    repeat (2) pulse(EV_HDR_ERR);
    repeat (5) pulse(EV_SFD_TIMEOUT);
    pulse(EV_DROPPED);
    rd_check(A_RX_COUNTS, 32'h0105_0203, "RX_COUNTS");
    wr(A_RX_COUNTS, 32'h0, 4'b0101);
    rd_check(A_RX_COUNTS, 32'h0100_0200, "RX_COUNTS cleared under strobe 0101");
    fork
      wr(A_RX_COUNTS, 32'h0);
      pulse_at(EV_FRAME_DONE, cyc + 2);
    join
    rd_check(A_RX_COUNTS, 32'h0000_0001, "RX_COUNTS event in the clock of the clear");
    for (int i = 0; i < 260; i++) begin
      to_clock(cyc + 1);
      rx_evt.frame_done = 1'b1;
    end
    @(negedge clk);
    rx_evt.frame_done = 1'b0;
    rd_check(A_RX_COUNTS, 32'h0000_00FF, "RX_COUNTS saturates");
    wr(A_RX_COUNTS, 32'h0);
    clear_status();

    // Timestamp capture
    to_clock(cyc + 1);
    ts.valid     = 1'b1;
    ts.ts        = 40'hA5_1234_5678;
    ts.invalid   = 1'b1;
    ts.fp_offset = 16'hBEEF;
    @(negedge clk);
    ts = '0;
    rd_check(A_RX_TS_LO, 32'h1234_5678, "RX_TS_LO");
    rd_check(A_RX_TS_HI, 32'hBEEF_01A5, "RX_TS_HI");
  endtask

  // ===========================================================================
  // Test: transmit starts and TX status
  // ===========================================================================
  task automatic run_delayed(input longint tx_time, input int lane_expected, input string what);
    int a;
    int s;
    int lane;
    int n_rep;
    tx_packets = 1;
    clear_logs();
    set_tx_time(tx_time);
    n_rep = int'(cfg.n_rep);
    wr_at(A_CMD, C_TX_START_AT, a);
    delayed_target(tx_time, n_rep, a, s, lane);
    if (lane_expected >= 0) check(lane == lane_expected, {what, ": testbench lane choice"});
    to_clock(s + 1);
    check(start_clocks.size() == 1 && start_clocks[0] == s, $sformatf(
          "%s: start clock %0d, expected %0d", what, start_clocks.size() ? start_clocks[0] : -1, s
          ));
    check(start_lanes.size() == 1 && start_lanes[0] == lane, $sformatf(
          "%s: lane %0d, expected %0d", what, start_lanes.size() ? start_lanes[0] : -1, lane));
    check(drop_clocks.size() == 0, {what, ": unexpected drop"});
    to_clock(s + tx_frame_clocks + 2);
    expect_txs(R_SENT, tx_time & 40'hFF_FFFF_FFC0, tx_octets, what);
  endtask

  task automatic test_tx();
    int              a;
    int              s;
    int              lane;
    int              b;
    longint          tx_time;
    longint          expected;
    tb_bank_t        bank;
    txs_rec_t        r;
    logic     [31:0] count;
    int              reps     [3];

    $display("test_tx");
    reps = '{16, 77, 128};
    bank = random_bank();
    bank.n_rep = 8'd16;
    commit_now(bank);
    clear_status();

    // Immediate start: lane 0 in the clock after the access
    tx_packets = 1;
    clear_logs();
    wr_at(A_CMD, C_TX_START, a);
    to_clock(a + 1);
    check(tx_cmd.start && tx_cmd.lane == 0, "TX_START gives tx_cmd.start in a + 1, lane 0");
    expected = (((time_of(a + 1) >> 6) + 3 * TX_LATENCY + 2048 * (16 + SFD_PAIRS)) << 6) % TIME_MOD;
    to_clock(a + 2);
    check(rf_tx_en, "o_rf_tx_en while sending");
    expect_state(ST_TX_SEND, "immediate start");
    to_clock(a + 1 + tx_frame_clocks);
    check(tx_stat.done && rf_tx_en, "o_rf_tx_en in the clock of done");
    to_clock(a + 2 + tx_frame_clocks);
    check(!rf_tx_en, "o_rf_tx_en after done");
    expect_txs(R_SENT, expected, tx_octets, "immediate start");
    bit_check(A_IRQ_STATUS, I_TX_DONE, 1'b1, "TX_DONE interrupt");
    check(start_clocks.size() == 1, "one start");

    // Delayed start on each lane for several preamble lengths
    for (int i = 0; i < 3; i++) begin
      bank.n_rep = 8'(reps[i]);
      commit_now(bank);
      for (int l = 0; l < 3; l++) begin
        // SFD sample so that the start lands on lane l about 300 clocks ahead
        b = cyc + 2 + 2 * 5;
        tx_time = (((time_of(b) >> 6) + 3 * 300 + l + 3 * TX_LATENCY +
                    2048 * longint'(reps[i] + SFD_PAIRS)) << 6) | longint'($urandom_range(0, 63));
        run_delayed(tx_time % TIME_MOD, -1, $sformatf(
                    "delayed start, N_rep %0d, lane case %0d", reps[i], l));
      end
    end

    // Earliest start that is sent (start clock a + 2) and the first late one (a + 1)
    bank.n_rep = 8'd16;
    commit_now(bank);
    for (int lead = 2; lead >= 1; lead--) begin
      tx_packets = 1;
      clear_logs();
      set_tx_time(0);
      b = cyc + 8;
      tx_time = (((time_of(b + lead) >> 6) + 3 * TX_LATENCY + 2048 * (16 + SFD_PAIRS)) << 6) %
          TIME_MOD;
      set_tx_time(tx_time);
      wr_at(A_CMD, C_TX_START_AT, a);
      check(a == b, "testbench access clock prediction");
      to_clock(a + 3);
      if (lead == 2) begin
        check(start_clocks.size() == 1 && start_clocks[0] == a + 2 && start_lanes[0] == 0,
              "start clock a + 2 is sent");
        to_clock(a + 3 + tx_frame_clocks);
        expect_txs(R_SENT, tx_time, tx_octets, "start in a + 2");
      end else begin
        check(start_clocks.size() == 0 && drop_clocks.size() == 1 && drop_clocks[0] == a + 2,
              "start clock a + 1 is late, drop in a + 2");
        expect_txs(R_LATE, tx_time, tx_octets, "late inside the lead");
        check(tx_packets == 0, "late start dropped its packet");
      end
    end

    // Time in the past and beyond half the time range
    for (int i = 0; i < 2; i++) begin
      tx_packets = 1;
      clear_logs();
      if (i == 0) tx_time = (time_of(cyc) - 192 * 1000 + TIME_MOD) % TIME_MOD;
      else tx_time = (time_of(cyc) + (64'd1 << 39) + 64'd100000 * 192) % TIME_MOD;
      set_tx_time(tx_time);
      wr_at(A_CMD, C_TX_START_AT, a);
      to_clock(a + 4);
      check(start_clocks.size() == 0 && drop_clocks.size() == 1 && drop_clocks[0] == a + 2,
            "time past: drop in a + 2");
      expect_txs(R_LATE, tx_time & 40'hFF_FFFF_FFC0, tx_octets, "late start");
      bit_check(A_IRQ_STATUS, I_TX_FAIL, 1'b1, "TX_FAIL interrupt for a late start");
      clear_status();
    end

    // Just under half the range waits, then is aborted
    tx_packets = 1;
    clear_logs();
    tx_time = (time_of(cyc) + (64'd1 << 39) - 64'd1000 * 192 * 3000) % TIME_MOD;
    set_tx_time(tx_time);
    wr_at(A_CMD, C_TX_START_AT, a);
    wait_clocks(20);
    expect_state(ST_TX_WAIT, "far delayed start waits");
    check(drop_clocks.size() == 0, "far delayed start not dropped");
    wr_at(A_CMD, C_ABORT, a);
    to_clock(a + 1);
    check(tx_cmd.drop && !tx_cmd.abort && rx_cmd.abort, "abort while waiting drops the packet");
    to_clock(a + 3);
    expect_txs(R_ABORTED, tx_time & 40'hFF_FFFF_FFC0, tx_octets, "abort while waiting");
    expect_state(ST_IDLE, "after abort");

    // Device time wrapping during the wait
    load_time(TIME_MOD - 192 * 2000, a);
    to_clock(a + 1);
    tx_time = ((((TIME_MOD >> 6) + 3 * 500 + 1 + 3 * TX_LATENCY
                 + 2048 * longint'(16 + SFD_PAIRS)) << 6) + 64 * 0) % TIME_MOD;
    run_delayed(tx_time, -1, "delayed start across the time wrap");

    // A load during the wait moves the start with the time
    tx_packets = 1;
    clear_logs();
    tx_time = (((time_of(cyc) >> 6) + 3 * 5000 + 2 + 3 * TX_LATENCY +
                2048 * longint'(16 + SFD_PAIRS)) << 6) % TIME_MOD;
    set_tx_time(tx_time);
    wr_at(A_CMD, C_TX_START_AT, a);
    load_time(
        (tx_time - 64 * (2048 * longint'(16 + SFD_PAIRS) + 3 * TX_LATENCY + 3 * 200)) % TIME_MOD,
        b);
    s = b + 1 + 200;
    to_clock(s + 1);
    check(start_clocks.size() == 1 && start_clocks[0] == s && start_lanes[0] == 0, $sformatf(
          "start after a time load: clock %0d, expected %0d",
          start_clocks.size() ? start_clocks[0] : -1,
          s
          ));
    to_clock(s + tx_frame_clocks + 2);
    expect_txs(R_SENT, tx_time, tx_octets, "start after a time load");

    // A load past the start time makes the waiting start late
    tx_packets = 1;
    clear_logs();
    tx_time = (time_of(cyc) + 192 * 40000) % TIME_MOD;
    set_tx_time(tx_time);
    wr_at(A_CMD, C_TX_START_AT, a);
    load_time(tx_time, b);
    to_clock(b + 3);
    check(start_clocks.size() == 0 && drop_clocks.size() == 1 && drop_clocks[0] == b + 2,
          "load past the start time: drop two clocks after the load");
    expect_txs(R_LATE, tx_time & 40'hFF_FFFF_FFC0, tx_octets, "late after a load");

    // Refusals by the transmit path
    tx_packets = 0;
    clear_logs();
    wr_at(A_CMD, C_TX_START, a);
    expected = (((time_of(a + 1) >> 6) + 3 * TX_LATENCY + 2048 * (16 + SFD_PAIRS)) << 6) % TIME_MOD;
    to_clock(a + 3);
    expect_state(ST_IDLE, "after a refused start");
    expect_txs(R_NO_PACKET, expected, 0, "start with no packet");
    tx_packets = 1;
    tx_bad_len = 1'b1;
    wr_at(A_CMD, C_TX_START, a);
    expected = (((time_of(a + 1) >> 6) + 3 * TX_LATENCY + 2048 * (16 + SFD_PAIRS)) << 6) % TIME_MOD;
    to_clock(a + 3);
    expect_txs(R_BAD_LEN, expected, tx_octets, "start with a bad length");
    tx_bad_len = 1'b0;

    // Command ignored while sending, abort while sending
    tx_packets = 2;
    clear_logs();
    clear_status();
    wr_at(A_CMD, C_TX_START, a);
    wr(A_CMD, C_TX_START);
    bit_check(A_ERROR, E_CMD_IGNORED, 1'b1, "TX_START ignored while sending");
    clear_status();
    wr(A_CMD, C_RX_START);
    bit_check(A_ERROR, E_CMD_IGNORED, 1'b1, "RX_START ignored while sending");
    clear_status();
    wr(A_CMD, C_RX_STOP);
    bit_check(A_ERROR, E_CMD_IGNORED, 1'b1, "RX_STOP ignored while sending");
    expect_state(ST_TX_SEND, "still sending after ignored commands");
    check(start_clocks.size() == 1, "no second start while sending");
    wr_at(A_CMD, C_ABORT, b);
    to_clock(b + 1);
    check(tx_cmd.abort && rx_cmd.abort && !tx_cmd.drop, "abort while sending");
    to_clock(b + 2);
    check(!rf_tx_en, "o_rf_tx_en low after abort");
    expect_txs(R_ABORTED, (((time_of(a + 1
               ) >> 6) + 3 * TX_LATENCY + 2048 * (16 + SFD_PAIRS)) << 6) % TIME_MOD, tx_octets,
               "abort while sending");
    bit_check(A_IRQ_STATUS, I_ABORT, 1'b1, "ABORT interrupt");
    clear_status();
    tx_packets = 0;

    // FIFO depth, order and overflow
    tx_packets = 9;
    tx_bad_len = 1'b1;
    for (int i = 0; i < 9; i++) begin
      tx_octets = 10 + i;
      wr(A_CMD, C_TX_START);
      wait_clocks(2);
    end
    rd_field(A_STATUS, 16, 4, count);
    check(count == 8, "STATUS.TXS_COUNT is 8");
    bit_check(A_ERROR, E_TXS_OVERFLOW, 1'b1, "TXS_OVERFLOW after a ninth record");
    for (int i = 0; i < 8; i++) begin
      read_txs(r);
      check(r.valid == 1 && r.count == 8 - i && r.octets == 10 + i && r.result == R_BAD_LEN,
            $sformatf("FIFO record %0d: count %0d octets %0d", i, r.count, r.octets));
      pop_txs();
    end
    rd_check(A_TXS_INFO, 32'h0, "FIFO empty");
    pop_txs();
    rd_check(A_TXS_INFO, 32'h0, "pop of an empty FIFO");
    tx_octets  = 100;
    tx_bad_len = 1'b0;
    clear_status();
  endtask

  // ===========================================================================
  // Test: commit rules
  // ===========================================================================
  task automatic start_long_tx(output int a);
    tx_packets = 1;
    tx_frame_clocks = 400;
    wr_at(A_CMD, C_TX_START, a);
  endtask

  task automatic test_commit();
    tb_bank_t x;
    tb_bank_t y;
    int       a;
    int       b;
    int       c;
    int       d;
    int       t;
    int       gen;
    longint   ct;

    $display("test_commit");

    // Boundary commit while idle
    clear_logs();
    x = random_bank();
    commit_now(x);
    wait_clocks(1);
    check(cfg_change_clocks.size() == 1, $sformatf(
          "one o_cfg change for one commit, seen %0d", cfg_change_clocks.size()));
    bit_check(A_IRQ_STATUS, I_COMMIT, 1'b1, "COMMIT interrupt");
    check(ant_sel == x.ant_sel, "o_ant_sel from the active bank");
    for (int i = 0; i < 5; i++) begin
      logic [31:0] words[5];
      words = '{
          frame_word(x),
          rf_word(x),
          {x.ant_delay1, x.ant_delay0},
          x.listen_timeout,
          32'(x.turnaround_delay)
      };
      rd_check(A_ACT_BASE + 12'(4 * i), words[i], "ACT register");
    end

    // Request during a frame, a later shadow write and a replacing request
    start_long_tx(a);
    gen = int'(cfg.gen);
    clear_logs();
    x = random_bank();
    write_shadow(x);
    wr(A_CMD, C_COMMIT);
    write_shadow(random_bank());
    bit_check(A_STATUS, 4, 1'b1, "STATUS.PENDING during the frame");
    bit_check(A_STATUS, 5, 1'b0, "STATUS.TIMED for a boundary request");
    y = random_bank();
    write_shadow(y);
    wr(A_CMD, C_COMMIT);
    write_shadow(x);
    d = a + 1 + tx_frame_clocks;
    to_clock(d + 3);
    check(cfg_change_clocks.size() == 1 && cfg_change_clocks[0] == d + 2, $sformatf(
          "commit in a frame: o_cfg change at %0d, expected %0d",
          cfg_change_clocks.size() ? cfg_change_clocks[0] : -1,
          d + 2
          ));
    check(cfg_matches(y, cfg) && int'(cfg.gen) == (gen + 1) % 256,
          "replacing request applied once with its own contents");
    bank_model = y;
    tx_frame_clocks = TX_FRAME_CLOCKS;
    wait_clocks(4);
    clear_logs();

    // Commit while listening restarts the search
    write_shadow(x);
    wr_at(A_CMD, C_RX_START, a);
    wr_at(A_CMD, C_COMMIT, b);
    to_clock(b + 3);
    check(cfg_change_clocks.size() == 1 && cfg_change_clocks[0] == b + 2, "listening: applied");
    check(restart_clocks.size() == 1 && restart_clocks[0] == b + 2,
          "listening: rx_cmd.restart in the clock after the application");
    check(rx_cmd.arm, "still listening after the restart");
    bank_model = x;

    // Acquisition in the clock of the application wins
    clear_logs();
    y = random_bank();
    write_shadow(y);
    fork
      wr_at(A_CMD, C_COMMIT, b);
      pulse_at(EV_ACQUIRED, cyc + 3);
    join
    to_clock(b + 20);
    check(cfg_change_clocks.size() == 0, "acquisition in the commit clock: no application");
    check(restart_clocks.size() == 0, "acquisition in the commit clock: no restart");
    expect_state(ST_RX_FRAME, "frame after the acquisition");
    pulse(EV_SFD_FOUND);
    wait_clocks(10);
    check(cfg_change_clocks.size() == 0, "no application inside the receive frame");
    c = cyc + 1;
    pulse_at(EV_RELEASED, c);
    to_clock(c + 3);
    check(cfg_change_clocks.size() == 1 && cfg_change_clocks[0] == c + 2,
          "commit applied after the frame's release");
    check(cfg_matches(y, cfg), "commit contents after the frame");
    check(restart_clocks.size() == 0, "no restart after a single frame");
    bank_model = y;

    // Acquisition in the clock of the restart wins under the new bank
    clear_logs();
    x = random_bank();
    write_shadow(x);
    wr(A_CMD, C_RX_START);
    wait_clocks(2);
    c = cyc + 4;
    fork
      wr_at(A_CMD, C_COMMIT, b);
      pulse_at(EV_ACQUIRED, c);
      begin
        to_clock(c);
        #1;
        check(acq_evt.acquired && rx_cmd.restart, "acquisition and restart in one clock");
      end
    join
    to_clock(b + 4);
    check(cfg_change_clocks.size() == 1 && cfg_change_clocks[0] == b + 2,
          "acquisition with the restart: commit applied before it");
    check(restart_clocks.size() == 1 && restart_clocks[0] == b + 2,
          "acquisition with the restart: restart in the acquisition clock");
    check(cfg_matches(x, cfg), "acquisition with the restart: frame under the new bank");
    check(!rx_cmd.arm, "acquisition with the restart: single mode stops listening");
    expect_state(ST_RX_FRAME, "acquisition with the restart starts the frame");
    pulse(EV_SFD_FOUND);
    wait_clocks(5);
    pulse(EV_RELEASED);
    wait_clocks(3);
    expect_state(ST_IDLE, "single-mode frame after the restart ends in IDLE");
    bank_model = x;

    // Timed commit while idle, time ahead, low bits ignored
    clear_logs();
    x = random_bank();
    write_shadow(x);
    b  = cyc + 8;
    ct = time_of(b + 50) | 64'd37;
    set_commit_time(ct);
    wr_at(A_CMD, C_COMMIT_AT, a);
    check(a == b, "testbench access clock prediction");
    bit_check(A_STATUS, 5, 1'b1, "STATUS.TIMED");
    to_clock(a + 60);
    check(cfg_change_clocks.size() == 1 && cfg_change_clocks[0] == a + 50 + 2, $sformatf(
          "timed commit: o_cfg change at %0d, expected %0d",
          cfg_change_clocks.size() ? cfg_change_clocks[0] : -1,
          a + 52
          ));
    bank_model = x;

    // Timed commit with a time already past
    clear_logs();
    write_shadow(random_bank());
    set_commit_time((time_of(cyc) - 192 * 5000 + TIME_MOD) % TIME_MOD);
    wr_at(A_CMD, C_COMMIT_AT, a);
    to_clock(a + 5);
    check(cfg_change_clocks.size() == 1 && cfg_change_clocks[0] == a + 3,
          "timed commit in the past: applied at a + 2, seen at a + 3");

    // Timed commit due during a frame waits for the frame's end
    clear_logs();
    x = random_bank();
    write_shadow(x);
    start_long_tx(a);
    set_commit_time(time_of(cyc + 40));
    wr(A_CMD, C_COMMIT_AT);
    d = a + 1 + tx_frame_clocks;
    to_clock(d + 3);
    check(cfg_change_clocks.size() == 1 && cfg_change_clocks[0] == d + 2,
          "timed commit during a frame: applied after done");
    tx_frame_clocks = TX_FRAME_CLOCKS;
    bank_model = x;

    // Timed commit due in the clock of a TX command waits for that frame
    clear_logs();
    write_shadow(random_bank());
    tx_packets = 1;
    tx_frame_clocks = 100;
    b = cyc + 11;
    set_commit_time(time_of(b - 1));
    wr(A_CMD, C_COMMIT_AT);
    wr_at(A_CMD, C_TX_START, a);
    check(a == b, "testbench access clock prediction");
    d = a + 1 + tx_frame_clocks;
    to_clock(d + 3);
    check(cfg_change_clocks.size() == 1 && cfg_change_clocks[0] == d + 2,
          "timed commit due with a TX command: applied after the frame");
    tx_frame_clocks = TX_FRAME_CLOCKS;

    // Abort applies a boundary commit
    clear_logs();
    x = random_bank();
    write_shadow(x);
    start_long_tx(a);
    wr(A_CMD, C_COMMIT);
    wr_at(A_CMD, C_ABORT, b);
    to_clock(b + 3);
    check(cfg_change_clocks.size() == 1 && cfg_change_clocks[0] == b + 2,
          "abort applies a boundary commit in the next clock");
    check(cfg_matches(x, cfg), "contents after the abort");
    tx_frame_clocks = TX_FRAME_CLOCKS;
    wait_clocks(4);
    pop_txs();
    bank_model = x;

    // A timed commit stays armed across an abort
    clear_logs();
    y = random_bank();
    write_shadow(y);
    wr(A_CMD, C_RX_START);
    b = cyc;
    set_commit_time(time_of(b + 3000));
    wr(A_CMD, C_COMMIT_AT);
    pulse(EV_ACQUIRED);
    wr_at(A_CMD, C_ABORT, a);
    to_clock(a + 10);
    check(cfg_change_clocks.size() == 0, "timed commit not applied by the abort");
    bit_check(A_STATUS, 4, 1'b1, "timed commit still pending after the abort");
    to_clock(b + 3000 + 3);
    check(cfg_change_clocks.size() == 1 && cfg_change_clocks[0] == b + 3000 + 2,
          "timed commit applied at its time after the abort");
    bank_model = y;

    // Abort in the clock of the commit time, one clock before and one after
    for (int offset = -1; offset <= 1; offset++) begin
      clear_logs();
      x = random_bank();
      write_shadow(x);
      start_long_tx(a);
      b = cyc;
      set_commit_time(time_of(b + 20 + offset));
      wr(A_CMD, C_COMMIT_AT);
      to_clock(b + 20 - 2);
      wr_at(A_CMD, C_ABORT, c);
      check(c == b + 20, "testbench access clock prediction");
      to_clock(c + 5);
      t = (offset <= 0) ? c + 2 : c + 3;
      check(cfg_change_clocks.size() == 1 && cfg_change_clocks[0] == t, $sformatf(
            "abort with commit time at offset %0d: o_cfg change at %0d, expected %0d",
            offset,
            cfg_change_clocks.size() ? cfg_change_clocks[0] : -1,
            t
            ));
      tx_frame_clocks = TX_FRAME_CLOCKS;
      wait_clocks(4);
      pop_txs();
      bank_model = x;
    end

    // Generation wraps after 256 applications
    gen = int'(cfg.gen);
    for (int i = 0; i < 256; i++) wr(A_CMD, C_COMMIT);
    wait_clocks(3);
    check(int'(cfg.gen) == gen, "generation wraps modulo 256");
    clear_status();
  endtask

  // ===========================================================================
  // Test: receive sequencing
  // ===========================================================================
  task automatic test_rx();
    tb_bank_t bank;
    int       a;
    int       b;
    int       d;
    int       n;
    int       delays[3];

    $display("test_rx");

    // Listen time-out: armed for exactly N clocks
    bank = reset_bank();
    n = $urandom_range(5, 60);
    bank.listen_timeout = 32'(n);
    commit_now(bank);
    clear_logs();
    clear_status();
    wr_at(A_CMD, C_RX_START, a);
    to_clock(a + n + 5);
    check(arm_rise_clocks.size() == 1 && arm_rise_clocks[0] == a + 1, "arm rises in a + 1");
    check(arm_fall_clocks.size() == 1 && arm_fall_clocks[0] == a + 1 + n, $sformatf(
          "listen time-out %0d: arm fell at %0d, expected %0d",
          n,
          arm_fall_clocks.size() ? arm_fall_clocks[0] : -1,
          a + 1 + n
          ));
    check(!rf_rx_en, "o_rf_rx_en after the time-out");
    bit_check(A_IRQ_STATUS, I_RX_TIMEOUT, 1'b1, "RX_TIMEOUT interrupt");
    expect_state(ST_IDLE, "after time-out");

    // Acquisition in the last listening clock wins
    clear_logs();
    wr_at(A_CMD, C_RX_START, a);
    pulse_at(EV_ACQUIRED, a + n);
    wait_clocks(5);
    expect_state(ST_RX_FRAME, "acquisition in the time-out clock");
    pulse(EV_RELEASED);
    wait_clocks(2);
    expect_state(ST_IDLE, "single frame ends at release");

    // Single mode: arm falls after the acquisition, frame ends at release
    bank.listen_timeout = 0;
    commit_now(bank);
    clear_logs();
    wr_at(A_CMD, C_RX_START, a);
    d = a + 10;
    pulse_at(EV_ACQUIRED, d);
    to_clock(d + 2);
    check(arm_fall_clocks.size() == 1 && arm_fall_clocks[0] == d + 1, "single mode: arm falls");
    check(rf_rx_en, "o_rf_rx_en during the receive frame");
    pulse(EV_SFD_TIMEOUT);
    wait_clocks(1);
    check(rx_cmd.arm, "false alarm resumes listening");
    expect_state(ST_LISTEN, "after a false alarm");
    pulse(EV_ACQUIRED);
    pulse(EV_HDR_ERR);
    wait_clocks(1);
    expect_state(ST_IDLE, "header error ends a single frame");

    // Continuous mode keeps listening
    bank.rx_continuous = 1'b1;
    commit_now(bank);
    clear_logs();
    wr(A_CMD, C_RX_START);
    pulse(EV_ACQUIRED);
    wait_clocks(2);
    check(rx_cmd.arm, "continuous mode: arm stays high in the frame");
    pulse(EV_RELEASED);
    wait_clocks(2);
    expect_state(ST_LISTEN, "continuous mode listens after the frame");

    // Release and the next acquisition in one clock: the commit waits for the second frame
    clear_logs();
    pulse(EV_ACQUIRED);
    write_shadow(random_bank());
    wr(A_CMD, C_COMMIT);
    fork
      pulse_at(EV_RELEASED, cyc + 2);
      pulse_at(EV_ACQUIRED, cyc + 2);
    join
    wait_clocks(5);
    expect_state(ST_RX_FRAME, "next frame acquired in the clock of the release");
    check(cfg_change_clocks.size() == 0, "no commit between back-to-back frames");
    d = cyc + 1;
    pulse_at(EV_RELEASED, d);
    to_clock(d + 3);
    check(cfg_change_clocks.size() == 1 && cfg_change_clocks[0] == d + 2,
          "commit after the second frame");
    check(restart_clocks.size() == 1 && restart_clocks[0] == d + 2,
          "continuous mode: restart with the commit");
    bank.rx_continuous = 1'b1;
    write_shadow(bank);
    wr(A_CMD, C_COMMIT);
    wait_clocks(3);
    pulse(EV_ACQUIRED);
    wr(A_CMD, C_RX_STOP);
    expect_state(ST_RX_FRAME, "RX_STOP lets the frame finish");
    pulse(EV_RELEASED);
    wait_clocks(2);
    expect_state(ST_IDLE, "RX_STOP: idle after the frame");
    wr(A_CMD, C_RX_START);
    wr_at(A_CMD, C_RX_STOP, a);
    to_clock(a + 1);
    check(!rx_cmd.arm && !rf_rx_en, "RX_STOP while listening");
    wr(A_CMD, C_RX_STOP);
    bank.rx_continuous = 1'b0;
    commit_now(bank);

    // Turnaround after a sent frame
    delays = '{0, 1, 37};
    for (int i = 0; i < 3; i++) begin
      bank.turnaround_en = 1'b1;
      bank.turnaround_delay = 24'(delays[i]);
      commit_now(bank);
      clear_logs();
      tx_packets = 1;
      wr_at(A_CMD, C_TX_START, a);
      d = a + 1 + tx_frame_clocks;
      to_clock(d + delays[i] + 3);
      check(arm_rise_clocks.size() == 1 && arm_rise_clocks[0] == d + delays[i] + 1, $sformatf(
            "turnaround %0d: arm rose at %0d, expected %0d",
            delays[i],
            arm_rise_clocks.size() ? arm_rise_clocks[0] : -1,
            d + delays[i] + 1
            ));
      wr(A_CMD, C_RX_STOP);
      pop_txs();
    end
    bank.turnaround_en = 1'b0;
    commit_now(bank);

    // TX start while listening, while receiving and with an acquisition in its clock
    for (int k = 0; k < 3; k++) begin
      clear_logs();
      tx_packets = 1;
      wr(A_CMD, C_RX_START);
      if (k == 1) pulse(EV_ACQUIRED);
      if (k == 2) begin
        fork
          wr_at(A_CMD, C_TX_START, a);
          pulse_at(EV_ACQUIRED, cyc + 2);
        join
      end else begin
        wr_at(A_CMD, C_TX_START, a);
      end
      to_clock(a + 2);
      check(rx_abort_clocks.size() == 1 && rx_abort_clocks[0] == a + 1, $sformatf(
            "TX start case %0d: rx_cmd.abort in a + 1", k));
      check(start_clocks.size() == 1 && start_clocks[0] == a + 1, $sformatf(
            "TX start case %0d: start keeps its clock", k));
      if (k == 1)
        check(arm_fall_clocks.size() == 1 && arm_fall_clocks[0] < a + 1,
              "TX start in a single-mode frame: arm already low");
      else
        check(arm_fall_clocks.size() == 1 && arm_fall_clocks[0] == a + 1, $sformatf(
              "TX start case %0d: arm low from a + 1", k));
      check(!rx_cmd.arm && !rf_rx_en && rf_tx_en, "transmitting, receiver off");
      to_clock(a + tx_frame_clocks + 3);
      expect_state(ST_IDLE, "after the transmit frame");
      pop_txs();
    end

    // Abort with and without re-arm
    for (int i = 0; i < 2; i++) begin
      bank.rx_rearm = 1'(i);
      commit_now(bank);
      clear_logs();
      wr(A_CMD, C_RX_START);
      pulse(EV_ACQUIRED);
      wr_at(A_CMD, C_ABORT, a);
      to_clock(a + 3);
      check(rx_abort_clocks.size() == 1 && rx_abort_clocks[0] == a + 1, "abort: rx_cmd.abort");
      check(tx_abort_clocks.size() == 0, "abort: no tx abort without a frame");
      if (i == 1) begin
        check(arm_rise_clocks.size() == 2 && arm_rise_clocks[1] == a + 2,
              "re-arm: listening from a + 2");
        wr(A_CMD, C_RX_STOP);
      end else begin
        check(arm_rise_clocks.size() == 1 && !rx_cmd.arm, "no re-arm");
      end
    end
    bank.rx_rearm = 1'b0;
    commit_now(bank);
    clear_logs();
    wr_at(A_CMD, C_ABORT, a);
    to_clock(a + 2);
    check(rx_abort_clocks.size() == 1 && rx_abort_clocks[0] == a + 1, "abort while idle");
    clear_status();
  endtask

  // ===========================================================================
  // Test: acquisition in the clock after listening ends
  // ===========================================================================
  // A late event in clock d is aborted in d + 1 and leaves no other trace
  task automatic late_checks(input int d, input int arm_rises, input bit timeout,
                             input string what);
    logic [31:0] data;
    check(rx_abort_clocks.size() == 1 && rx_abort_clocks[0] == d + 1, $sformatf(
          "%s: rx_cmd.abort in %0d, expected one pulse in %0d (%0d pulses)",
          what,
          rx_abort_clocks.size() ? rx_abort_clocks[0] : -1,
          d + 1,
          rx_abort_clocks.size()
          ));
    check(arm_rise_clocks.size() == arm_rises, $sformatf(
          "%s: %0d arm rises, expected %0d", what, arm_rise_clocks.size(), arm_rises));
    check(restart_clocks.size() == 0, {what, ": no restart"});
    rd(A_IRQ_STATUS, data);
    check(!data[I_RX_ACQ], {what, ": no RX_ACQ"});
    check(data[I_RX_TIMEOUT] == timeout, $sformatf(
          "%s: RX_TIMEOUT %0b, expected %0b", what, data[I_RX_TIMEOUT], timeout));
  endtask

  task automatic test_late();
    tb_bank_t    bank;
    tb_bank_t    other;
    txs_rec_t    r;
    logic [31:0] data;
    int          a;
    int          b;
    int          d;
    int          n;

    $display("test_late");
    n = $urandom_range(20, 40);
    bank = reset_bank();
    bank.listen_timeout = 32'(n);
    commit_now(bank);

    // Acquisition in the last listening clock wins
    clear_logs();
    clear_status();
    wr_at(A_CMD, C_RX_START, a);
    pulse_at(EV_ACQUIRED, a + n);
    to_clock(a + n + 3);
    check(arm_fall_clocks.size() == 1 && arm_fall_clocks[0] == a + n + 1,
          "acquisition in the last listening clock: arm falls after it");
    check(rx_abort_clocks.size() == 0 && rf_rx_en, "acquisition in the last listening clock: frame");
    rd(A_IRQ_STATUS, data);
    check(data[I_RX_ACQ] && !data[I_RX_TIMEOUT],
          "acquisition in the last listening clock: RX_ACQ without RX_TIMEOUT");
    expect_state(ST_RX_FRAME, "acquisition in the last listening clock");
    check(u_dut.rx_seg_r == 2'd0, "frame latch of the first frame");
    pulse(EV_RELEASED);
    wait_clocks(2);
    expect_state(ST_IDLE, "after the frame");

    // One clock after the time-out: no frame, the latch keeps the first frame's value
    bank.sts_seg = 2'd2;
    commit_now(bank);
    clear_logs();
    clear_status();
    wr_at(A_CMD, C_RX_START, a);
    d = a + n + 1;
    pulse_at(EV_ACQUIRED, d);
    to_clock(d + 1);
    check(!rx_cmd.arm && !rf_rx_en, "late acquisition after the time-out: receiver off");
    to_clock(d + 4);
    check(arm_fall_clocks.size() == 1 && arm_fall_clocks[0] == d, "time-out: arm falls in d");
    late_checks(d, 1, 1'b1, "late acquisition after the time-out");
    check(u_dut.rx_seg_r == 2'd0, "late acquisition: frame latch unchanged");
    check(cfg_change_clocks.size() == 0, "late acquisition: no commit");
    expect_state(ST_IDLE, "late acquisition after the time-out");
    bank.sts_seg = 2'd0;
    bank.listen_timeout = 32'd0;
    commit_now(bank);

    // RX_STOP: acquisition in its access clock wins, one clock later it is late
    clear_logs();
    clear_status();
    wr(A_CMD, C_RX_START);
    fork
      wr_at(A_CMD, C_RX_STOP, a);
      pulse_at(EV_ACQUIRED, cyc + 2);
    join
    to_clock(a + 3);
    check(rx_abort_clocks.size() == 0, "acquisition in the clock of RX_STOP: no abort");
    bit_check(A_IRQ_STATUS, I_RX_ACQ, 1'b1, "acquisition in the clock of RX_STOP: RX_ACQ");
    expect_state(ST_RX_FRAME, "acquisition in the clock of RX_STOP");
    pulse(EV_RELEASED);
    wait_clocks(2);
    expect_state(ST_IDLE, "after the frame");
    clear_logs();
    clear_status();
    wr(A_CMD, C_RX_START);
    wr_at(A_CMD, C_RX_STOP, a);
    d = a + 1;
    pulse_at(EV_ACQUIRED, d);
    to_clock(d + 4);
    check(arm_fall_clocks.size() == 1 && arm_fall_clocks[0] == d, "RX_STOP: arm falls in d");
    late_checks(d, 1, 1'b0, "late acquisition after RX_STOP");
    expect_state(ST_IDLE, "late acquisition after RX_STOP");
    bank.listen_timeout = 32'(n);
    commit_now(bank);

    // Late event with RX_START in its clock: abort and arm together, then a full listen
    clear_logs();
    clear_status();
    wr_at(A_CMD, C_RX_START, a);
    d = a + n + 1;
    to_clock(d - 2);
    fork
      wr_at(A_CMD, C_RX_START, b);
      pulse_at(EV_ACQUIRED, d);
    join
    check(b == d, "testbench access clock prediction");
    to_clock(d + 1);
    check(rx_cmd.arm && rx_cmd.abort && rf_rx_en, "RX_START with a late event: arm and abort in d + 1");
    to_clock(d + n + 4);
    check(arm_fall_clocks.size() == 2 && arm_fall_clocks[1] == d + n + 1, $sformatf(
          "RX_START with a late event: listening for %0d clocks", n));
    late_checks(d, 2, 1'b1, "RX_START with a late event");
    expect_state(ST_IDLE, "RX_START with a late event, after its time-out");

    // A new listen after such a start still acquires
    clear_logs();
    clear_status();
    wr_at(A_CMD, C_RX_START, a);
    d = a + n + 1;
    to_clock(d - 2);
    fork
      wr_at(A_CMD, C_RX_START, b);
      pulse_at(EV_ACQUIRED, d);
    join
    pulse_at(EV_ACQUIRED, d + 5);
    to_clock(d + 7);
    bit_check(A_IRQ_STATUS, I_RX_ACQ, 1'b1, "acquisition in the listen after a late event");
    expect_state(ST_RX_FRAME, "acquisition in the listen after a late event");
    pulse(EV_RELEASED);
    wait_clocks(2);

    // Late event with TX_START in its clock
    clear_logs();
    clear_status();
    tx_packets = 1;
    wr_at(A_CMD, C_RX_START, a);
    d = a + n + 1;
    to_clock(d - 2);
    fork
      wr_at(A_CMD, C_TX_START, b);
      pulse_at(EV_ACQUIRED, d);
    join
    check(b == d, "testbench access clock prediction");
    to_clock(d + 2);
    check(start_clocks.size() == 1 && start_clocks[0] == d + 1, "TX_START with a late event: start");
    check(rf_tx_en && !rf_rx_en, "TX_START with a late event: transmitting");
    late_checks(d, 1, 1'b1, "TX_START with a late event");
    to_clock(d + tx_frame_clocks + 4);
    read_txs(r);
    check(r.valid == 1 && r.result == R_SENT, "TX_START with a late event: SENT record");
    pop_txs();
    expect_state(ST_IDLE, "TX_START with a late event, after the frame");

    // Late event with ABORT in its clock, without and with re-arm
    for (int rearm = 0; rearm < 2; rearm++) begin
      bank.rx_rearm = 1'(rearm);
      commit_now(bank);
      clear_logs();
      clear_status();
      wr_at(A_CMD, C_RX_START, a);
      d = a + n + 1;
      to_clock(d - 2);
      fork
        wr_at(A_CMD, C_ABORT, b);
        pulse_at(EV_ACQUIRED, d);
      join
      check(b == d, "testbench access clock prediction");
      to_clock(d + 3);
      if (rearm) check(arm_rise_clocks.size() == 2 && arm_rise_clocks[1] == d + 2,
                       "ABORT with a late event: re-armed in d + 2");
      late_checks(d, 1 + rearm, 1'b1, "ABORT with a late event");
      bit_check(A_IRQ_STATUS, I_ABORT, 1'b1, "ABORT with a late event: ABORT");
      expect_state(rearm ? ST_LISTEN : ST_IDLE, "ABORT with a late event");
      if (rearm) wr(A_CMD, C_RX_STOP);
    end
    bank.rx_rearm = 1'b0;
    commit_now(bank);

    // Late event in the clock of a timed commit's application: the commit goes
    other = bank;
    other.ant_sel = !bank.ant_sel;
    other.sts_seg = 2'd1;
    write_shadow(other);
    clear_logs();
    clear_status();
    wr_at(A_CMD, C_RX_START, a);
    d = a + n + 1;
    set_commit_time(time_of(d - 1));
    wr_at(A_CMD, C_COMMIT_AT, b);
    check(b < d - 1, "testbench: commit request before its time");
    pulse_at(EV_ACQUIRED, d);
    to_clock(d + 4);
    check(cfg_change_clocks.size() == 1 && cfg_change_clocks[0] == d + 1, $sformatf(
          "commit with a late event: o_cfg change in %0d, expected %0d",
          cfg_change_clocks.size() ? cfg_change_clocks[0] : -1,
          d + 1
          ));
    check(ant_sel == other.ant_sel, "commit with a late event: new port on o_ant_sel");
    late_checks(d, 1, 1'b1, "commit with a late event");
    bit_check(A_IRQ_STATUS, I_COMMIT, 1'b1, "commit with a late event: COMMIT");
    check(u_dut.rx_seg_r == 2'd0, "commit with a late event: frame latch unchanged");
    bank_model = other;
    clear_status();
  endtask

  // ===========================================================================
  // Test: RX_STOP against the end of a receive frame
  // ===========================================================================
  typedef enum int {
    STOP_THEN_SFD_TIMEOUT,
    STOP_THEN_RELEASED,
    STOP_THEN_HDR_ERR,
    STOP_WITH_SFD_TIMEOUT,
    STOP_WITH_ACQUISITION,
    STOP_THEN_RELEASED_AND_ACQUIRED
  } stop_case_e;

  // Ends in IDLE from the clock after the frame's end, never armed again
  task automatic stop_case(input stop_case_e kind, input bit continuous);
    string what;
    int    a;
    int    e;
    what = $sformatf("%s, %s mode", kind.name(), continuous ? "continuous" : "single");
    clear_logs();
    clear_status();
    wr(A_CMD, C_RX_START);
    if (kind == STOP_WITH_ACQUISITION) begin
      fork
        wr_at(A_CMD, C_RX_STOP, a);
        pulse_at(EV_ACQUIRED, cyc + 2);
      join
    end else begin
      pulse(EV_ACQUIRED);
      if (kind != STOP_WITH_SFD_TIMEOUT) wr_at(A_CMD, C_RX_STOP, a);
    end
    if (kind != STOP_WITH_SFD_TIMEOUT) expect_state(ST_RX_FRAME, {what, ": frame finishes"});
    case (kind)
      STOP_WITH_SFD_TIMEOUT: begin
        fork
          wr_at(A_CMD, C_RX_STOP, a);
          pulse_at(EV_SFD_TIMEOUT, cyc + 2);
        join
        e = a;
      end
      STOP_THEN_RELEASED: begin
        e = cyc + 1;
        pulse_at(EV_RELEASED, e);
      end
      STOP_THEN_HDR_ERR: begin
        e = cyc + 1;
        pulse_at(EV_HDR_ERR, e);
      end
      STOP_THEN_RELEASED_AND_ACQUIRED: begin
        e = cyc + 1;
        fork
          pulse_at(EV_RELEASED, e);
          pulse_at(EV_ACQUIRED, e);
        join
      end
      default: begin
        e = cyc + 1;
        pulse_at(EV_SFD_TIMEOUT, e);
      end
    endcase
    to_clock(e + 1);
    check(int'(u_dut.state) == ST_IDLE && !rf_rx_en && !rx_cmd.arm, $sformatf(
          "%s: state %0d, o_rf_rx_en %0b and arm %0b in the clock after the frame's end",
          what, u_dut.state, rf_rx_en, rx_cmd.arm));
    wait_clocks(40);
    check(arm_rise_clocks.size() == 1, $sformatf(
          "%s: %0d arm rises, expected 1", what, arm_rise_clocks.size()));
    if (kind == STOP_THEN_RELEASED_AND_ACQUIRED) begin
      check(rx_abort_clocks.size() == 1 && rx_abort_clocks[0] == e + 1,
            {what, ": acquisition after the stop aborted"});
    end else begin
      check(rx_abort_clocks.size() == 0, {what, ": no abort"});
    end
    expect_state(ST_IDLE, what);
  endtask

  task automatic test_rx_stop();
    tb_bank_t bank;
    int       a;
    int       e;

    $display("test_rx_stop");
    bank = reset_bank();
    for (int mode = 0; mode < 2; mode++) begin
      bank.rx_continuous = 1'(mode);
      bank.rx_rearm = 1'b0;
      commit_now(bank);
      for (int k = 0; k <= int'(STOP_THEN_RELEASED_AND_ACQUIRED); k++)
        stop_case(stop_case_e'(k), 1'(mode));

      // A new listen forgets the stop: a false alarm listens again
      clear_logs();
      wr(A_CMD, C_RX_START);
      pulse(EV_ACQUIRED);
      e = cyc + 1;
      pulse_at(EV_SFD_TIMEOUT, e);
      to_clock(e + 1);
      check(int'(u_dut.state) == ST_LISTEN && rx_cmd.arm && rf_rx_en, $sformatf(
            "mode %0d: a false alarm after a stopped frame listens again", mode));
      wr(A_CMD, C_RX_STOP);

      // So does the listen after an ABORT with re-arm
      bank.rx_rearm = 1'b1;
      commit_now(bank);
      clear_logs();
      wr(A_CMD, C_RX_START);
      pulse(EV_ACQUIRED);
      wr(A_CMD, C_RX_STOP);
      wr_at(A_CMD, C_ABORT, a);
      to_clock(a + 3);
      check(int'(u_dut.state) == ST_LISTEN, $sformatf("mode %0d: re-armed after the abort", mode));
      pulse(EV_ACQUIRED);
      e = cyc + 1;
      pulse_at(EV_SFD_TIMEOUT, e);
      to_clock(e + 1);
      check(int'(u_dut.state) == ST_LISTEN && rx_cmd.arm, $sformatf(
            "mode %0d: a false alarm after the re-arm listens again", mode));
      wr(A_CMD, C_RX_STOP);
    end
    bank.rx_continuous = 1'b0;
    bank.rx_rearm = 1'b0;
    commit_now(bank);
    clear_status();
  endtask

  // ===========================================================================
  // Test: commands that meet in one write or one clock
  // ===========================================================================
  task automatic test_corner();
    tb_bank_t        bank;
    logic     [31:0] data;
    longint          tx_time;
    longint          expected;
    int              a;
    int              b;
    int              s;
    int              lane;

    $display("test_corner");
    bank = reset_bank();
    bank.ant_delay0 = 16'h1234;
    commit_now(bank);

    // COMMIT and COMMIT_AT in one write make a timed request
    clear_logs();
    write_shadow(random_bank());
    b = cyc + 100;
    set_commit_time(time_of(b));
    wr_at(A_CMD, C_COMMIT | C_COMMIT_AT, a);
    bit_check(A_STATUS, 5, 1'b1, "both commit bits: timed");
    to_clock(b + 3);
    check(cfg_change_clocks.size() == 1 && cfg_change_clocks[0] == b + 2, $sformatf(
          "both commit bits: o_cfg change at %0d, expected %0d (%0d changes)",
          cfg_change_clocks.size() ? cfg_change_clocks[0] : -1,
          b + 2,
          cfg_change_clocks.size()
          ));
    commit_now(bank);

    // Priority of the sequencer bits in one write
    clear_logs();
    tx_packets = 1;
    wr_at(A_CMD, C_TX_START | C_RX_START | C_RX_STOP, a);
    to_clock(a + tx_frame_clocks + 4);
    check(start_clocks.size() == 1 && start_clocks[0] == a + 1, "TX_START wins over RX bits");
    check(arm_rise_clocks.size() == 0, "RX_START in the same write is dropped");
    pop_txs();
    clear_logs();
    tx_packets = 1;
    wr_at(A_CMD, C_ABORT | C_TX_START | C_TX_START_AT | C_RX_START, a);
    to_clock(a + 4);
    check(start_clocks.size() == 0 && rx_abort_clocks.size() == 1, "ABORT wins over every bit");
    expect_state(ST_IDLE, "after ABORT with other bits");
    rd_check(A_TXS_INFO, 32'h0, "no record for an abort while idle");
    tx_packets = 0;

    // STATUS flags
    tx_packets = 1;
    wait_clocks(2);
    bit_check(A_STATUS, 3, 1'b1, "STATUS.PKT_READY");
    tx_packets = 0;
    wr(A_CMD, C_RX_START);
    rd(A_STATUS, data);
    check(data[2:0] == ST_LISTEN && data[21] && !data[20], "STATUS while listening");
    wr(A_CMD, C_RX_STOP);

    // TIME_LOAD and TX_START in one write: the start follows the loaded time
    clear_logs();
    tx_packets = 1;
    wr(A_TIME_LOAD_LO, 32'h8000_0040);
    wr(A_TIME_LOAD_HI, 32'h0000_0077);
    wr_at(A_CMD, C_TX_START | C_TIME_LOAD, a);
    to_clock(a + 1);
    check(dut_time == 40'h77_8000_0040 && tx_cmd.start, "load and start in one write");
    expected = (((40'h77_8000_0040 >> 6) + 3 * TX_LATENCY + 2048 * (16 + SFD_PAIRS)) << 6)
      % TIME_MOD;
    to_clock(a + tx_frame_clocks + 3);
    expect_txs(R_SENT, expected, tx_octets, "start with a load in its write");

    // Abort in the clock of done leaves a SENT record
    clear_logs();
    tx_packets = 1;
    wr_at(A_CMD, C_TX_START, a);
    expected = (((time_of(a + 1) >> 6) + 3 * TX_LATENCY + 2048 * (16 + SFD_PAIRS)) << 6) % TIME_MOD;
    to_clock(a + 1 + tx_frame_clocks - 2);
    wr_at(A_CMD, C_ABORT, b);
    check(b == a + 1 + tx_frame_clocks, "testbench access clock prediction");
    to_clock(b + 3);
    check(tx_abort_clocks.size() == 0 && rx_abort_clocks.size() == 1,
          "abort in the clock of done: no tx_cmd.abort");
    expect_txs(R_SENT, expected, tx_octets, "abort in the clock of done");
    clear_status();

    // Abort in the clock of a delayed start, in the clock of its result, and in
    // the clock of a refusal
    for (int k = 0; k < 3; k++) begin
      clear_logs();
      tx_packets = (k == 2) ? 0 : 1;
      b = cyc + 8;
      tx_time = (((time_of(b + 30) >> 6) + 3 * TX_LATENCY + 2048 * (16 + SFD_PAIRS)) << 6) %
          TIME_MOD;
      set_tx_time(tx_time);
      wr_at(A_CMD, C_TX_START_AT, a);
      check(a == b, "testbench access clock prediction");
      delayed_target(tx_time, 16, a, s, lane);
      check(s == b + 30 && lane == 0, "testbench start clock");
      to_clock(s + (k > 0) - 2);
      wr_at(A_CMD, C_ABORT, b);
      check(b == s + (k > 0), "testbench access clock prediction");
      to_clock(b + 3);
      check(start_clocks.size() == 1 && start_clocks[0] == s, "delayed start before the abort");
      if (k == 2) begin
        check(tx_abort_clocks.size() == 0, "abort with a refusal: no tx_cmd.abort");
        expect_txs(R_NO_PACKET, tx_time, 0, "abort in the clock of a refusal");
      end else begin
        check(tx_abort_clocks.size() == 1 && tx_abort_clocks[0] == b + 1,
              "tx_cmd.abort after start");
        expect_txs(R_ABORTED, tx_time, (k == 0) ? 0 : tx_octets,
                   (k == 0) ? "abort in the start clock" : "abort in the result clock");
      end
    end
    clear_status();

    // A TX command in the clock after a late drop leaves the late frame its record
    clear_logs();
    tx_packets = 2;
    tx_time = (time_of(cyc) - 192 * 700 + TIME_MOD) % TIME_MOD;
    set_tx_time(tx_time);
    wr_pair(A_CMD, C_TX_START_AT, A_CMD, C_TX_START, a);
    expected = (((time_of(a + 3) >> 6) + 3 * TX_LATENCY + 2048 * (16 + SFD_PAIRS)) << 6) % TIME_MOD;
    to_clock(a + 4);
    check(drop_clocks.size() == 1 && drop_clocks[0] == a + 2 && start_clocks.size() == 1
            && start_clocks[0] == a + 3, "late drop, then a start accepted in the drop clock");
    expect_txs(R_LATE, tx_time & 40'hFF_FFFF_FFC0, tx_octets, "late frame before a new command");
    to_clock(a + 4 + tx_frame_clocks);
    expect_txs(R_SENT, expected, tx_octets, "command accepted in the clock of a late drop");
    clear_status();

    // Header error ends a continuous frame and listening resumes
    bank.rx_continuous = 1'b1;
    commit_now(bank);
    wr(A_CMD, C_RX_START);
    pulse(EV_ACQUIRED);
    pulse(EV_HDR_ERR);
    wait_clocks(1);
    expect_state(ST_LISTEN, "continuous mode after a header error");
    wr(A_CMD, C_RX_STOP);

    // A TX command during the turnaround cancels it
    bank.rx_continuous = 1'b0;
    bank.turnaround_en = 1'b1;
    bank.turnaround_delay = 24'd300;
    commit_now(bank);
    clear_logs();
    tx_packets = 2;
    wr_at(A_CMD, C_TX_START, a);
    to_clock(a + tx_frame_clocks + 5);
    expect_state(ST_TURN, "turnaround after the frame");
    wr_at(A_CMD, C_TX_START, b);
    to_clock(b + tx_frame_clocks + 5);
    expect_state(ST_TURN, "turnaround after the second frame");
    check(start_clocks.size() == 2 && start_clocks[1] == b + 1, "start during the turnaround");
    check(rx_abort_clocks.size() == 0, "no receiver abort from a turnaround");
    wr(A_CMD, C_RX_STOP);
    expect_state(ST_IDLE, "RX_STOP during the turnaround");
    check(arm_rise_clocks.size() == 0, "the receiver was never armed");
    pop_txs();
    pop_txs();
    clear_status();
  endtask

  // ===========================================================================
  // Test: random commands and events against the commit and record rules
  // ===========================================================================
  bit       rnd_on = 1'b0;
  bit       rnd_tx_busy = 1'b0;
  bit       rnd_tx_delayed = 1'b0;
  bit       rnd_tx_started = 1'b0;
  longint   rnd_tx_time = 0;
  longint   rnd_sfd_time = 0;
  bit       rnd_rx_frame = 1'b0;
  bit       rnd_forbid = 1'b0;
  mub_cfg_s rnd_cfg;
  int       rnd_results           [$];
  longint   rnd_times             [$];
  int       rnd_applied = 0;
  localparam int TXS_RECORDS = 8;

  wire bus_cmd = apb_write_done && paddr[11:2] == A_CMD[11:2];
  wire bus_abort = bus_cmd && pwdata[4] && pstrb[0];
  wire bus_tx = bus_cmd && |pwdata[1:0] && pstrb[0] && !pwdata[4];

  // STS model: shadow words and flags, pending and active values, loads
  logic   [127:0] m_shadow           [3];
  bit             m_shadow_flag      [3];
  logic   [127:0] m_pending          [3];
  bit             m_pending_flag     [3];
  logic   [127:0] m_active           [3];
  bit             m_loaded           [3];
  logic   [  7:0] m_gen = '0;
  bit             m_start_sts = 1'b0;
  int             m_start_seg = 0;
  int             m_rx_seg = 0;
  int             rnd_sts_late_clock = -1;
  int             rnd_tx_advances = 0;
  int             rnd_rx_advances = 0;

  // Events of the previous clock, taken into the model with its application
  bit             ev_request = 1'b0;
  int             ev_value = -1;
  int             ev_word = 0;
  logic   [ 31:0] ev_data = '0;
  logic   [  3:0] ev_strb = '0;
  bit             ev_tx_advance = 1'b0;
  int             ev_tx_seg = 0;
  bit             ev_rx_advance = 1'b0;
  int             ev_rx_seg = 0;

  function automatic bit m_ready();
    return m_loaded[0] && m_loaded[1] && m_loaded[2];
  endfunction

  always @(posedge clk) begin
    bit applied;
    if (rnd_on && rst_n) begin
      // The registers seen now hold the model state after the previous clock
      applied = (cfg.gen != m_gen);
      if (applied) begin
        if (m_pending_flag[0]) begin
          m_loaded[1] = m_pending_flag[1];
          m_loaded[2] = m_pending_flag[2];
          m_loaded[0] = 1'b1;
        end else begin
          m_loaded[1] = m_loaded[1] || m_pending_flag[1];
          m_loaded[2] = m_loaded[2] || m_pending_flag[2];
        end
      end
      if (ev_tx_advance) m_active[1] = stepped(m_active[1], ev_tx_seg);
      if (ev_rx_advance) m_active[2] = stepped(m_active[2], ev_rx_seg);
      for (int v = 0; v < 3; v++) begin
        if (applied && m_pending_flag[v]) m_active[v] = m_pending[v];
        if (applied) m_pending_flag[v] = 1'b0;
        if (ev_request) begin
          m_pending[v] = m_shadow[v];
          m_pending_flag[v] = m_pending_flag[v] || m_shadow_flag[v];
          m_shadow_flag[v] = 1'b0;
        end
      end
      if (ev_value >= 0) begin
        m_shadow[ev_value][127-32*ev_word-:32] = strobed(m_shadow[ev_value][127-32*ev_word-:32],
                                                         ev_data, ev_strb);
        m_shadow_flag[ev_value] = 1'b1;
      end
      m_gen = cfg.gen;

      check(sts_tx.key == m_active[0] && sts_rx.key == m_active[0], "random: active key");
      check(sts_tx.v == m_active[1], $sformatf(
            "random: TX_V 0x%032h, expected 0x%032h", sts_tx.v, m_active[1]));
      check(sts_rx.v == m_active[2], $sformatf(
            "random: RX_V 0x%032h, expected 0x%032h", sts_rx.v, m_active[2]));
      check(sts_tx.ok == may_use(m_ready(), m_active[1], int'(cfg.sts_seg))
              && sts_rx.ok == may_use(m_ready(), m_active[2], int'(cfg.sts_seg)),
            "random: ok outputs");

      // Events of this clock
      ev_request = bus_cmd && (pwdata[8] || pwdata[9]) && pstrb[1];
      ev_value = -1;
      if (apb_write_done && paddr[11:4] >= 8'h10 && paddr[11:4] <= 8'h12) begin
        ev_value = int'(paddr[11:4]) - 8'h10;
        ev_word  = int'(paddr[3:2]);
        ev_data  = pwdata;
        ev_strb  = pstrb;
      end
      ev_tx_advance = m_start_sts && tx_stat.result_valid && tx_stat.result == TXR_OK;
      ev_tx_seg = m_start_seg;
      if (ev_tx_advance) rnd_tx_advances++;
      m_start_sts = tx_cmd.start && cfg.sts_mode;
      m_start_seg = int'(cfg.sts_seg);
      ev_rx_advance = sts_res.valid && !sts_res.fail && !rx_cmd.abort;
      ev_rx_seg = m_rx_seg;
      if (ev_rx_advance) rnd_rx_advances++;
      if (acq_evt.acquired && rx_cmd.arm) m_rx_seg = int'(cfg.sts_seg);
    end
  end

  task automatic rnd_end_tx(input int result);
    rnd_results.push_back(result);
    rnd_times.push_back(rnd_tx_delayed ? (rnd_tx_time & 40'hFF_FFFF_FFC0) : rnd_sfd_time);
    rnd_tx_busy = 1'b0;
  endtask

  always @(posedge clk) begin
    if (rnd_on && rst_n) begin
      // A change seen in this clock was applied in the previous one
      if (cfg !== rnd_cfg) begin
        check(!rnd_forbid, "random: commit applied inside a frame or with a start");
        check(cfg.gen == rnd_cfg.gen + 8'd1, "random: generation steps by one");
        rnd_applied++;
      end
      rnd_cfg = cfg;
      check(!(tx_cmd.start && rx_cmd.arm), "random: start while the receiver is armed");
      check(!(rf_tx_en && rf_rx_en), "random: both RF enables");

      // Transmit frame bookkeeping, frame in progress through its ending clock
      if (tx_cmd.drop && rnd_tx_busy) rnd_end_tx(R_LATE);
      if (rnd_tx_busy && cyc == rnd_sts_late_clock) rnd_end_tx(R_LATE);
      if (tx_cmd.start) begin
        rnd_tx_started = 1'b1;
        if (rnd_tx_delayed)
          check(
              ((dut_time >> 6) + 3 * TX_LATENCY + tx_cmd.lane) % SIDX_MOD ==
                ((rnd_tx_time >> 6) - 2048 * longint'(cfg.n_rep + SFD_PAIRS) + SIDX_MOD) % SIDX_MOD,
              "random: delayed start clock and lane");
        else begin
          check(tx_cmd.lane == 0, "random: immediate start on lane 0");
          rnd_sfd_time = (((dut_time >> 6) + 3 * TX_LATENCY + 2048 * longint'(cfg.n_rep + SFD_PAIRS))
                          << 6) % TIME_MOD;
        end
      end
      rnd_forbid = rnd_tx_busy || rnd_rx_frame || (acq_evt.acquired && rx_cmd.arm) || tx_cmd.start
        || bus_tx;
      if (rnd_tx_busy) begin
        if (bus_abort) begin
          if (tx_stat.done) rnd_end_tx(R_SENT);
          else if (tx_stat.result_valid && tx_stat.result != TXR_OK && tx_stat.result != TXR_DROPPED)
            rnd_end_tx(tx_stat.result == TXR_BAD_LEN ? R_BAD_LEN : R_NO_PACKET);
          else rnd_end_tx(R_ABORTED);
        end else if (tx_stat.done) rnd_end_tx(R_SENT);
        else if (tx_stat.result_valid && tx_stat.result != TXR_OK && tx_stat.result != TXR_DROPPED)
          rnd_end_tx(tx_stat.result == TXR_BAD_LEN ? R_BAD_LEN : R_NO_PACKET);
      end

      // Receive frame bookkeeping
      if (rnd_rx_frame && (acq_evt.released || acq_evt.sfd_timeout || rx_evt.hdr_err))
        rnd_rx_frame = 1'b0;
      if (acq_evt.acquired && rx_cmd.arm) rnd_rx_frame = 1'b1;
      if (bus_abort || bus_tx) rnd_rx_frame = 1'b0;
    end
  end

  task automatic rnd_pop_all();
    txs_rec_t r;
    forever begin
      read_txs(r);
      if (!r.valid) break;
      check(rnd_results.size() > 0, "random: record without a TX command");
      if (rnd_results.size() > 0) begin
        check(r.result == rnd_results[0], $sformatf(
              "random: record result %0d, expected %0d", r.result, rnd_results[0]));
        check(r.dac_time == rnd_times[0], $sformatf(
              "random: record time 0x%010h, expected 0x%010h", r.dac_time, rnd_times[0]));
        void'(rnd_results.pop_front());
        void'(rnd_times.pop_front());
      end
      pop_txs();
    end
  endtask

  task automatic test_random();
    int       a;
    int       action;
    int       commands = 0;
    tb_bank_t bank;

    $display("test_random");
    bank = random_bank();
    bank.n_rep = 8'd16;
    for (int v = 0; v < 3; v++) begin
      m_shadow[v] = random_value(32'($urandom_range(0, 1 << 20)));
      write_value(A_STS_KEY0 + 12'(16 * v), m_shadow[v]);
      m_shadow_flag[v]  = 1'b0;
      m_pending[v]      = m_shadow[v];
      m_pending_flag[v] = 1'b0;
      m_active[v]       = m_shadow[v];
      m_loaded[v]       = 1'b1;
    end
    commit_now(bank);
    check(sts_tx.key == m_active[0] && sts_tx.v == m_active[1] && sts_rx.v == m_active[2],
          "random: first load of the key and counters");
    m_gen   = cfg.gen;
    rnd_cfg = cfg;
    rnd_on  = 1'b1;
    for (int i = 0; i < 2000; i++) begin
      action = $urandom_range(0, 99);

      // Keep the status FIFO below its depth, so no record is lost
      if (rnd_results.size() >= TXS_RECORDS - 2) rnd_pop_all();

      if (action < 14 && !rnd_tx_busy) begin
        tx_packets = $urandom_range(0, 2);
        tx_bad_len = ($urandom_range(0, 9) == 0);
        tx_frame_clocks = $urandom_range(5, 120);
        rnd_tx_delayed = $urandom_range(0, 1);
        rnd_tx_started = 1'b0;
        if (rnd_tx_delayed) begin
          // Start clock from 3 clocks behind to 150 ahead of the access clock
          rnd_tx_time = (
              (((time_of(cyc + 8) >> 6) + 3 * TX_LATENCY + 2048 * longint'(cfg.n_rep + SFD_PAIRS)) +
               3 * longint'($urandom_range(0, 153)) - 9 + $urandom_range(0, 2)) << 6) % TIME_MOD;
          rnd_tx_time = rnd_tx_time | $urandom_range(0, 63);
          set_tx_time(rnd_tx_time);
          wr_at(A_CMD, C_TX_START_AT, a);

          // An STS start that is late leaves no drop to see, only its record
          if (cfg.sts_mode && (((rnd_tx_time >> 6) - 2048 * longint'(cfg.n_rep + SFD_PAIRS)
                                - 3 * TX_LATENCY - 3 - (time_of(a + 1) >> 6)
                                + 2 * SIDX_MOD) % SIDX_MOD >= SIDX_MOD / 2))
            rnd_sts_late_clock = a + 2;
          else rnd_sts_late_clock = -1;
        end else begin
          wr_at(A_CMD, C_TX_START, a);
        end
        rnd_tx_busy = 1'b1;
        commands++;
      end else if (action < 24) begin
        wr(A_CMD, C_RX_START);
      end else if (action < 28) begin
        wr(A_CMD, C_RX_STOP);
      end else if (action < 34) begin
        wr(A_CMD, C_ABORT);
      end else if (action < 44) begin
        bank = random_bank();
        bank.n_rep = 8'($urandom_range(16, 20));
        bank.listen_timeout = ($urandom_range(0, 1)) ? 32'($urandom_range(1, 200)) : 32'd0;
        bank.rx_continuous = $urandom_range(0, 1);
        bank.rx_rearm = $urandom_range(0, 1);
        bank.turnaround_en = $urandom_range(0, 1);
        bank.sts_mode = ($urandom_range(0, 2) == 0);
        write_shadow(bank);

        // Some key and counter words, counters now and then near their limit
        if ($urandom_range(0, 1)) begin
          int v;
          v = $urandom_range(0, 2);
          wr(A_STS_KEY0 + 12'(16 * v + 4 * $urandom_range(0, 3)), $urandom, 4'($urandom));
          if (v > 0 && $urandom_range(0, 1))
            wr(A_STS_KEY0 + 12'(16 * v + 12), 32'hFFFF_FF00 + 32'($urandom_range(0, 255)));
        end
        if ($urandom_range(0, 1)) wr(A_CMD, C_COMMIT);
        else begin
          set_commit_time((time_of(cyc) + 192 * longint'($urandom_range(0, 300
                          )) - 192 * 20) % TIME_MOD);
          wr(A_CMD, C_COMMIT_AT);
        end
      end else if (action < 64) begin
        if (rx_cmd.arm && !rnd_rx_frame) pulse(EV_ACQUIRED);
      end else if (action < 76) begin
        if (rnd_rx_frame) begin
          case ($urandom_range(
              0, 4
          ))
            0: pulse(EV_SFD_TIMEOUT);
            1: pulse(EV_HDR_ERR);
            2: begin
              to_clock(cyc + 1);
              sts_res.valid = 1'b1;
              sts_res.fail  = ($urandom_range(0, 2) == 0) || !sts_rx.ok;
              @(negedge clk);
              sts_res = '0;
            end
            default: pulse(EV_RELEASED);
          endcase
        end
      end else if (action < 82) begin
        rnd_pop_all();
      end else begin
        wait_clocks($urandom_range(1, 60));
      end
    end

    // Passing receive result when the draws gave none
    // Seeds whose draws never made the receive side ready end with one
    // loaded session and one passing result, so every seed checks an RX_V
    // advance against the model on every simulator.
    if (rnd_rx_advances == 0) begin
      wr(A_CMD, C_ABORT);
      wait_clocks(5);
      for (int v = 0; v < 3; v++) begin
        for (int w = 0; w < 4; w++) begin
          wr(A_STS_KEY0 + 12'(16 * v + 4 * w), (v > 0 && w == 3) ? 32'd0 : $urandom, 4'hF);
        end
      end
      wr(A_CMD, C_COMMIT);
      wait_clocks(5);
      wr(A_CMD, C_RX_START);
      wait_clocks(2);
      if (rx_cmd.arm && !rnd_rx_frame) pulse(EV_ACQUIRED);
      wait_clocks(2);
      to_clock(cyc + 1);
      sts_res.valid = 1'b1;
      sts_res.fail  = !sts_rx.ok;
      @(negedge clk);
      sts_res = '0;
      wait_clocks(2);
    end

    // Drain: end any frame, then every accepted command has left one record
    wr(A_CMD, C_ABORT);
    wait_clocks(5);
    rnd_on = 1'b0;
    rnd_pop_all();
    check(rnd_results.size() == 0, $sformatf("random: %0d records missing", rnd_results.size()));
    bit_check(A_ERROR, E_TXS_OVERFLOW, 1'b0, "random: no record lost");
    check(rnd_applied > 0 && commands > 0, "random: the run applied commits and sent commands");
    $display("random: %0d TX commands, %0d commits applied, %0d TX_V and %0d RX_V advances",
             commands, rnd_applied, rnd_tx_advances, rnd_rx_advances);
    check(rnd_tx_advances > 0 && rnd_rx_advances > 0, "random: both counters advanced");
    rnd_sts_late_clock = -1;
    tx_bad_len = 1'b0;
    tx_frame_clocks = TX_FRAME_CLOCKS;
    clear_status();
  endtask

  // ===========================================================================
  // Test: reset in traffic and the first access after reset
  // ===========================================================================
  task automatic test_reset();
    tb_bank_t        bank;
    logic     [31:0] data;
    int              a;
    int              k;

    $display("test_reset");
    bank = random_bank();
    bank.rx_rearm = 1'b1;
    commit_now(bank);
    tx_packets = 3;
    tx_frame_clocks = 200;
    wr(A_CMD, C_TX_START);
    write_shadow(random_bank());
    wr(A_CMD, C_COMMIT);
    wr(A_IRQ_ENABLE, 32'h3FF);
    wr(A_DET_THRESHOLD, 32'h5555);
    wait_clocks(5);

    // Reset with an access phase in flight
    @(negedge clk);
    rst_n   = 1'b0;
    psel    = 1'b1;
    pwrite  = 1'b0;
    paddr   = A_ID;
    penable = 1'b0;
    @(negedge clk);
    penable = 1'b1;
    for (int i = 0; i < 4; i++) begin
      @(posedge clk);
      check(!pready, "no PREADY in reset");
      @(negedge clk);
      check(!irq && !rf_tx_en && !rf_rx_en && !rx_cmd.arm && tx_cmd == '0 && rx_cmd == '0,
            "control outputs in reset");
    end

    // Release with the access phase still held, PREADY only from the next clock
    rst_n = 1'b1;
    k = cyc;
    @(posedge clk);
    check(!pready, "no PREADY in the clock in which reset rises");
    @(posedge clk);
    check(pready && !pslverr && prdata == 32'h4D55_4201,
          "access completes in the first clock after reset");
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    tx_packets = 0;
    tx_frame_clocks = TX_FRAME_CLOCKS;
    bank_model = reset_bank();
    clear_logs();

    // State after reset
    check(cfg_matches(reset_bank(), cfg) && cfg.gen == 0, "o_cfg after reset");
    check(live.det_threshold == 16'h0800, "o_live after reset");
    rd_check(A_STATUS, 32'h0, "STATUS after reset");
    rd_check(A_TXS_INFO, 32'h0, "TX status FIFO after reset");
    rd_check(A_IRQ_ENABLE, 32'h0, "IRQ_ENABLE after reset");
    rd_check(A_FRAME_CFG, frame_word(reset_bank()), "FRAME_CFG after reset");
    wait_clocks(5);
    check(cfg_change_clocks.size() == 0, "the pending commit did not survive reset");

    // Setup phase in the clock in which reset rises, access in the next clock
    @(negedge clk);
    rst_n = 1'b0;
    wait_clocks(3);
    rst_n   = 1'b1;
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b1;
    paddr   = A_DET_THRESHOLD;
    pwdata  = 32'h0000_4321;
    pstrb   = 4'hF;
    k = cyc;
    @(negedge clk);
    penable = 1'b1;
    @(posedge clk);
    check(pready && !pslverr && cyc == k + 1, "write in the first clock after reset");
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    rd_check(A_DET_THRESHOLD, 32'h0000_4321, "write in the first clock after reset landed");
    wr(A_DET_THRESHOLD, 32'h0000_0800);

    // Normal traffic after reset
    tx_packets = 1;
    clear_logs();
    wr_at(A_CMD, C_TX_START, a);
    to_clock(a + 2);
    check(start_clocks.size() == 1 && start_clocks[0] == a + 1, "start after reset");
    to_clock(a + tx_frame_clocks + 3);
    pop_txs();
    clear_status();
  endtask

  // ===========================================================================
  // Test: frame setting limits
  // ===========================================================================
  function automatic logic [31:0] frame_fields(input int rate, input int mhr_len, input int n_rep,
                                               input int n_cir);
    return 32'(rate) | (32'(mhr_len) << 4) | (32'(n_rep) << 16) | (32'(n_cir) << 24);
  endfunction

  function automatic logic [31:0] ratio_field(input int ratio2);
    return 32'(ratio2) << 8;
  endfunction

  // One write whose outcome is given by hand and must also match the model
  task automatic limit_case(input logic [11:0] addr, input logic [31:0] value,
                            input logic [3:0] strb, input bit ok, input string what);
    reg_desc_t   r;
    logic [31:0] previous;
    logic [31:0] merged;
    mub_cfg_s    cfg_before;
    r = plain_reg(addr == A_FRAME_CFG ? 0 : 1);
    rd(addr, previous);
    merged = strobed(previous, value, strb) & r.mask;
    check(word_ok(addr, merged) == ok, $sformatf("%s: limit model disagrees with the case", what));
    cfg_before = cfg;
    wr(addr, value, strb, !ok);
    rd_check(addr, ok ? merged : previous, what);
    check(cfg == cfg_before, {what, ": o_cfg changed by a shadow write"});
  endtask

  task automatic test_limits();
    reg_desc_t        r;
    logic      [31:0] frame_model;
    logic      [31:0] rf_model;
    logic      [31:0] value;
    logic      [31:0] previous;
    logic      [ 3:0] strb;
    int               a;

    $display("test_limits");
    clear_status();

    // Each limit and one past it, full writes
    limit_case(A_FRAME_CFG, frame_fields(0, 0, 16, 8), 4'hF, 1'b1, "rate 0");
    limit_case(A_FRAME_CFG, frame_fields(5, 0, 16, 8), 4'hF, 1'b1, "rate 5");
    limit_case(A_FRAME_CFG, frame_fields(6, 0, 16, 8), 4'hF, 1'b0, "rate 6");
    limit_case(A_FRAME_CFG, frame_fields(7, 0, 16, 8), 4'hF, 1'b0, "rate 7");
    limit_case(A_FRAME_CFG, frame_fields(3, 16, 16, 8), 4'hF, 1'b1, "MAC header 16");
    limit_case(A_FRAME_CFG, frame_fields(3, 17, 16, 8), 4'hF, 1'b0, "MAC header 17");
    limit_case(A_FRAME_CFG, frame_fields(3, 31, 16, 8), 4'hF, 1'b0, "MAC header 31");
    limit_case(A_FRAME_CFG, frame_fields(3, 0, 16, 2), 4'hF, 1'b1, "N_rep 16");
    limit_case(A_FRAME_CFG, frame_fields(3, 0, 15, 2), 4'hF, 1'b0, "N_rep 15");
    limit_case(A_FRAME_CFG, frame_fields(3, 0, 0, 2), 4'hF, 1'b0, "N_rep 0");
    limit_case(A_FRAME_CFG, frame_fields(3, 0, 128, 8), 4'hF, 1'b1, "N_rep 128");
    limit_case(A_FRAME_CFG, frame_fields(3, 0, 129, 8), 4'hF, 1'b0, "N_rep 129");
    limit_case(A_FRAME_CFG, frame_fields(3, 0, 255, 8), 4'hF, 1'b0, "N_rep 255");
    limit_case(A_FRAME_CFG, frame_fields(3, 0, 16, 2), 4'hF, 1'b1, "N_cir 2");
    limit_case(A_FRAME_CFG, frame_fields(3, 0, 16, 1), 4'hF, 1'b0, "N_cir 1");
    limit_case(A_FRAME_CFG, frame_fields(3, 0, 16, 0), 4'hF, 1'b0, "N_cir 0");
    limit_case(A_FRAME_CFG, frame_fields(3, 0, 16, 3), 4'hF, 1'b0, "N_cir 3, odd");
    limit_case(A_FRAME_CFG, frame_fields(3, 0, 128, 63), 4'hF, 1'b0, "N_cir 63, odd");
    limit_case(A_FRAME_CFG, frame_fields(3, 0, 72, 64), 4'hF, 1'b1, "N_cir 64");
    limit_case(A_FRAME_CFG, frame_fields(3, 0, 128, 65), 4'hF, 1'b0, "N_cir 65");
    limit_case(A_FRAME_CFG, frame_fields(3, 0, 128, 66), 4'hF, 1'b0, "N_cir 66");
    limit_case(A_FRAME_CFG, frame_fields(3, 0, 128, 127), 4'hF, 1'b0, "N_cir 127");
    limit_case(A_FRAME_CFG, frame_fields(3, 0, 71, 64), 4'hF, 1'b0, "N_rep 71 with N_cir 64");
    limit_case(A_FRAME_CFG, frame_fields(3, 0, 28, 20), 4'hF, 1'b1, "N_rep 28 with N_cir 20");
    limit_case(A_FRAME_CFG, frame_fields(3, 0, 27, 20), 4'hF, 1'b0, "N_rep 27 with N_cir 20");
    limit_case(A_FRAME_CFG, frame_fields(3, 0, 17, 10), 4'hF, 1'b0, "N_rep 17 with N_cir 10");
    limit_case(A_FRAME_CFG, 32'h8000_0E08 | frame_fields(3, 0, 16, 8), 4'hF, 1'b1,
               "reset fields with the unused bits set");
    limit_case(A_FRAME_CFG, frame_fields(3, 0, 16, 8) | 32'h0000_5000, 4'hF, 1'b1,
               "STS mode with STS_SEG 2");
    limit_case(A_FRAME_CFG, frame_fields(3, 0, 16, 8) | 32'h0000_7000, 4'hF, 1'b0,
               "STS mode with STS_SEG 3");
    limit_case(A_FRAME_CFG, frame_fields(3, 0, 16, 8) | 32'h0000_6000, 4'hF, 1'b0,
               "STS_SEG 3 without STS mode");
    limit_case(A_FRAME_CFG, 32'h0000_7000, 4'b0010, 1'b0, "STS_SEG 3 alone");
    limit_case(A_FRAME_CFG, 32'hFFFF_3FFF, 4'b0010, 1'b1,
               "STS mode and STS_SEG 1 alone with the unused bits of the byte");
    limit_case(A_FRAME_CFG, frame_fields(3, 0, 16, 8) | 32'h0000_6000, 4'b1101, 1'b1,
               "STS_SEG 3 not strobed");
    limit_case(A_FRAME_CFG, frame_fields(3, 0, 16, 8), 4'hF, 1'b1, "back to the reset fields");
    limit_case(A_RF_CFG, ratio_field(6), 4'hF, 1'b1, "carrier ratio field 6");
    limit_case(A_RF_CFG, ratio_field(5), 4'hF, 1'b0, "carrier ratio field 5");
    limit_case(A_RF_CFG, ratio_field(0), 4'hF, 1'b0, "carrier ratio field 0");
    limit_case(A_RF_CFG, ratio_field(16), 4'hF, 1'b1, "carrier ratio field 16");
    limit_case(A_RF_CFG, ratio_field(17), 4'hF, 1'b0, "carrier ratio field 17");
    limit_case(A_RF_CFG, ratio_field(31) | 32'h0007_0001, 4'hF, 1'b0,
               "carrier ratio field 31 with the flags");
    limit_case(A_RF_CFG, ratio_field(13), 4'hF, 1'b1, "carrier ratio field 13");

    // Partial writes are checked on the merged word
    limit_case(A_FRAME_CFG, frame_fields(3, 0, 16, 8), 4'hF, 1'b1, "start from N_rep 16, N_cir 8");
    limit_case(A_FRAME_CFG, frame_fields(0, 0, 0, 10), 4'b1000, 1'b0, "N_cir 10 alone over N_rep 16");
    limit_case(A_FRAME_CFG, frame_fields(0, 0, 18, 0), 4'b0100, 1'b1, "N_rep 18 alone");
    limit_case(A_FRAME_CFG, frame_fields(0, 0, 0, 10), 4'b1000, 1'b1, "N_cir 10 alone over N_rep 18");
    limit_case(A_FRAME_CFG, frame_fields(0, 0, 17, 0), 4'b0100, 1'b0, "N_rep 17 alone under N_cir 10");
    limit_case(A_FRAME_CFG, frame_fields(0, 0, 16, 0), 4'b0100, 1'b0, "N_rep 16 alone under N_cir 10");
    limit_case(A_FRAME_CFG, frame_fields(7, 31, 16, 8), 4'b1100, 1'b1,
               "N_rep 16 and N_cir 8 in one write, bad low bytes not strobed");
    limit_case(A_FRAME_CFG, frame_fields(0, 0, 129, 0), 4'b0100, 1'b0, "N_rep 129 alone");
    limit_case(A_FRAME_CFG, frame_fields(0, 0, 128, 0), 4'b0100, 1'b1, "N_rep 128 alone");
    limit_case(A_FRAME_CFG, frame_fields(0, 0, 0, 64), 4'b1000, 1'b1, "N_cir 64 alone");
    limit_case(A_FRAME_CFG, frame_fields(0, 0, 0, 121), 4'b1000, 1'b0, "N_cir 121 alone");
    limit_case(A_FRAME_CFG, frame_fields(0, 0, 71, 0), 4'b0100, 1'b0, "N_rep 71 alone under N_cir 64");
    limit_case(A_FRAME_CFG, frame_fields(6, 0, 0, 0), 4'b0001, 1'b0, "rate 6 alone");
    limit_case(A_FRAME_CFG, frame_fields(7, 16, 0, 0), 4'b0010, 1'b1,
               "MAC header bit 8 alone, rate 7 not strobed");
    limit_case(A_FRAME_CFG, frame_fields(3, 1, 0, 0), 4'b0001, 1'b0,
               "MAC header low bits make 17 with bit 8");
    limit_case(A_FRAME_CFG, frame_fields(5, 0, 0, 0), 4'b0001, 1'b1,
               "rate 5 and MAC header 16 across two bytes");
    limit_case(A_FRAME_CFG, 32'hFFFF_FFFF, 4'b0000, 1'b1, "no strobe");
    limit_case(A_RF_CFG, 32'hFFFF_FF01, 4'b0001, 1'b1, "antenna bit alone, ratio not strobed");
    limit_case(A_RF_CFG, ratio_field(5), 4'b0010, 1'b0, "carrier ratio field 5 alone");
    limit_case(A_RF_CFG, 32'h0000_E000 | ratio_field(6), 4'b0010, 1'b1,
               "carrier ratio field 6 alone with unused bits");
    limit_case(A_RF_CFG, 32'h0007_0000 | ratio_field(17), 4'b0110, 1'b0,
               "carrier ratio field 17 with the mode flags");
    limit_case(A_RF_CFG, 32'h0007_0000 | ratio_field(31), 4'b0100, 1'b1,
               "mode flags alone, ratio not strobed");
    limit_case(A_RF_CFG, ratio_field(16), 4'b0010, 1'b1, "carrier ratio field 16 alone");

    // A refused write sets no error or interrupt bit
    rd_check(A_ERROR, 32'h0, "ERROR after refused writes");
    rd_check(A_IRQ_STATUS, 32'h0, "IRQ_STATUS after refused writes");

    // Random writes against the model, then a commit of what was kept
    for (int i = 0; i < 400; i++) begin
      r = plain_reg($urandom_range(0, 1));
      rd(r.addr, previous);
      if (r.addr == A_FRAME_CFG) begin
        value = frame_fields(
            $urandom_range(0, 7),
            $urandom_range(0, 18),
            $urandom_range(0, 3) == 0 ? $urandom_range(0, 255) : $urandom_range(14, 130),
            $urandom_range(0, 3) == 0 ? $urandom_range(0, 127) : $urandom_range(0, 66)
        ) | ($urandom & ~r.mask) | (32'($urandom_range(0, 15)) << 12);
      end else begin
        value = (32'($urandom) & ~ratio_field(31)) | ratio_field($urandom_range(4, 18));
      end
      strb = 4'($urandom_range(0, 15));
      write_checked(r, value, strb, previous, $sformatf("random limit write %0d", i));
    end
    rd(A_FRAME_CFG, frame_model);
    rd(A_RF_CFG, rf_model);
    check(frame_word_ok(frame_model) && rf_word_ok(rf_model), "shadow bank left in range");
    wr_at(A_CMD, C_COMMIT, a);
    to_clock(a + 2);
    check(
        cfg.rate == frame_model[2:0] && cfg.mhr_len == frame_model[8:4]
          && cfg.n_rep == frame_model[23:16] && cfg.n_cir == frame_model[30:24]
          && cfg.sts_mode == frame_model[12] && cfg.sts_seg == frame_model[14:13]
          && cfg.aoa_mode == frame_model[FRAME_AOA_MODE] && cfg.ant_sel == rf_model[0] && cfg.carrier_ratio2 == rf_model[12:8]
          && cfg.rx_continuous == rf_model[16] && cfg.rx_rearm == rf_model[17]
          && cfg.turnaround_en == rf_model[18],
        "committed bank equals the last accepted shadow words");

    // Refused writes before a commit leave the accepted values
    wr(A_FRAME_CFG, frame_fields(6, 0, 16, 8), 4'hF, 1'b1);
    wr(A_RF_CFG, ratio_field(20), 4'hF, 1'b1);
    wr_at(A_CMD, C_COMMIT, a);
    to_clock(a + 2);
    check(cfg.rate == frame_model[2:0] && cfg.carrier_ratio2 == rf_model[12:8],
          "commit after refused writes keeps the accepted values");
    rd_check(A_ACT_BASE, frame_model & plain_reg(0).mask, "ACT_FRAME_CFG after refused writes");
  endtask

  // ===========================================================================
  // Test: channel estimate readout
  // ===========================================================================
  // Read with the count of wait states, from the first access clock
  task automatic cir_access(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                            input logic [3:0] strb, output logic [31:0] rdata, output bit err,
                            output int waits);
    int first;
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = wdata;
    pstrb   = write ? strb : 4'b0000;
    @(negedge clk);
    penable = 1'b1;
    first   = cyc;
    forever begin
      @(posedge clk);
      if (pready) break;
      check(prdata == 32'd0 && !pslverr, "read data or PSLVERR during wait states");
    end
    rdata = prdata;
    err   = pslverr;
    waits = cyc - first;
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
  endtask

  task automatic cir_read(input logic [11:0] addr, input logic [31:0] expected,
                          input bit expect_err, input int expect_waits, input string what);
    logic [31:0] data;
    bit          err;
    int          waits;
    cir_access(1'b0, addr, 32'd0, 4'h0, data, err, waits);
    check(err == expect_err && data == expected && waits == expect_waits, $sformatf(
          "%s: data 0x%08h PSLVERR %0b after %0d wait states, expected 0x%08h %0b %0d", what,
          data, err, waits, expected, expect_err, expect_waits));
  endtask

  function automatic logic [31:0] info_word(input int peak_bin, input int pairs, input bit valid);
    return 32'(peak_bin) | (32'(pairs) << 16) | (32'(valid) << 24);
  endfunction

  task automatic set_estimate(input bit readable, input int peak_bin, input int pairs);
    @(negedge clk);
    cir_rsp.readable = readable;
    cir_rsp.peak_bin = 10'(peak_bin);
    cir_rsp.pairs    = 7'(pairs);
  endtask

  task automatic test_cir();
    logic [31:0] data;
    logic [31:0] bin_model;
    logic [31:0] value;
    logic [ 3:0] strb;
    int          requests;
    int          k;

    $display("test_cir");

    // Reset values, estimate not readable
    cir_read(A_CIR_CTRL, 32'h0, 1'b0, 0, "CIR_CTRL reset");
    cir_read(A_CIR_IM, 32'h0, 1'b0, 0, "CIR_IM reset");
    cir_read(A_CIR_INFO, 32'h0, 1'b0, 0, "CIR_INFO reset");
    rd_check(A_CIR_CTRL, 32'h1, "CIR_IM read advances BIN");
    wr(A_CIR_CTRL, 32'h0);

    // Refused while not readable: no wait, zero data, no capture, BIN kept
    requests = cir_requests;
    cir_read(A_CIR_RE, 32'h0, 1'b1, 0, "CIR_RE while not readable");
    check(cir_requests == requests, "no bin request while not readable");
    rd_check(A_CIR_CTRL, 32'h0, "BIN after a refused CIR_RE");
    for (int i = 1; i < 4; i++) wr(A_CIR_CTRL + 12'(4 * i), 32'hFFFF_FFFF, 4'hF, 1'b1);

    // Summary fields
    // Bit 25 is reserved and reads 0
    set_estimate(1'b1, 10'h2A5, 7'h3C);
    cir_read(A_CIR_INFO, info_word(10'h2A5, 7'h3C, 1'b1), 1'b0, 0, "CIR_INFO");
    set_estimate(1'b1, 10'h3FF, 7'h7F);
    cir_read(A_CIR_INFO, info_word(10'h3FF, 7'h7F, 1'b1), 1'b0, 0, "CIR_INFO at full scale");

    // Byte strobes of CIR_CTRL
    bin_model = 32'h0;
    for (int i = 0; i < 16; i++) begin
      value = $urandom;
      strb  = 4'(i);
      wr(A_CIR_CTRL, value, strb);
      bin_model = strobed(bin_model, value, strb) & 32'h3FF;
      rd_check(A_CIR_CTRL, bin_model, $sformatf("CIR_CTRL under strobes %04b", strb));
    end

    // Wait states follow the bin latency, other registers wait none
    for (int latency = 1; latency <= 8; latency++) begin
      k = $urandom_range(0, 1023);
      cir_latency = latency;
      wr(A_CIR_CTRL, 32'(k));
      requests = cir_requests;
      cir_read(A_CIR_RE, model_word(k, 1'b0), 1'b0, latency, $sformatf(
               "CIR_RE of bin %0d, latency %0d", k, latency));
      check(cir_requests == requests + 1, "one bin request per CIR_RE read");
      cir_read(A_CIR_IM, model_word(k, 1'b1), 1'b0, 0, "CIR_IM after CIR_RE");
      cir_read(A_CIR_CTRL, 32'((k + 1) % 1024), 1'b0, 0, "BIN after CIR_IM");
      cir_read(A_CIR_IM, model_word(k, 1'b1), 1'b0, 0, "second CIR_IM returns the capture");
      cir_read(A_ID, 32'h4D55_4201, 1'b0, 0, "ID with the estimate readable");
    end
    cir_latency = 4;

    // Walk across the wrap of BIN
    wr(A_CIR_CTRL, 32'd1021);
    for (int i = 0; i < 5; i++) begin
      k = (1021 + i) % 1024;
      cir_read(A_CIR_RE, model_word(k, 1'b0), 1'b0, 4, $sformatf("walk CIR_RE bin %0d", k));
      cir_read(A_CIR_IM, model_word(k, 1'b1), 1'b0, 0, $sformatf("walk CIR_IM bin %0d", k));
    end
    rd_check(A_CIR_CTRL, 32'd2, "BIN after the wrap from 1,023");

    // The estimate goes away during the wait: the read still completes
    wr(A_CIR_CTRL, 32'd77);
    cir_latency = 6;
    fork
      cir_read(A_CIR_RE, model_word(77, 1'b0), 1'b0, 6, "CIR_RE across a frame start");
      begin
        to_clock(cyc + 3);
        cir_rsp.readable = 1'b0;
      end
    join
    cir_read(A_CIR_IM, model_word(77, 1'b1), 1'b0, 0, "CIR_IM after a frame start");
    cir_read(A_CIR_RE, 32'h0, 1'b1, 0, "CIR_RE after the frame start");
    cir_read(A_CIR_IM, model_word(77, 1'b1), 1'b0, 0, "refused CIR_RE captured nothing");
    cir_latency = 4;

    // Reset in the wait states of a read
    set_estimate(1'b1, 10'h100, 7'd8);
    wr(A_CIR_CTRL, 32'd300);
    cir_latency = 8;
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = A_CIR_RE;
    @(negedge clk);
    penable = 1'b1;
    requests = cir_requests;
    @(posedge clk);
    check(!pready, "CIR_RE waits");
    @(negedge clk);
    @(negedge clk);
    rst_n = 1'b0;
    cir_rsp.readable = 1'b0;
    cir_rsp.peak_bin = '0;
    cir_rsp.pairs = '0;
    for (int i = 0; i < 12; i++) begin
      @(posedge clk);
      check(!pready && !pslverr && prdata == 32'd0, "no transfer completes in reset");
      check(!cir_req.valid, "no bin request in reset");
      @(negedge clk);
    end
    rst_n = 1'b1;
    @(posedge clk);
    check(!pready, "no PREADY in the clock in which reset rises");
    @(posedge clk);
    check(pready && pslverr && prdata == 32'd0,
          "held CIR_RE completes with PSLVERR in the first clock after reset");
    check(cir_requests == requests + 1, "only the request before reset was sent");
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    bank_model = reset_bank();
    clear_logs();
    cir_read(A_CIR_CTRL, 32'h0, 1'b0, 0, "CIR_CTRL after reset");
    cir_read(A_CIR_IM, 32'h0, 1'b0, 0, "CIR_IM after reset");

    // Accesses in the first clock after reset: a CIR_CTRL write, then a CIR_RE read
    cir_latency = 5;
    for (int pass = 0; pass < 2; pass++) begin
      @(negedge clk);
      rst_n = 1'b0;
      wait_clocks(3);
      rst_n   = 1'b1;
      psel    = 1'b1;
      penable = 1'b0;
      pwrite  = (pass == 0);
      paddr   = (pass == 0) ? A_CIR_CTRL : A_CIR_RE;
      pwdata  = 32'h0000_0155;
      pstrb   = (pass == 0) ? 4'h3 : 4'h0;
      cir_rsp.readable = (pass == 1);
      k = cyc;
      @(negedge clk);
      penable = 1'b1;
      forever begin
        @(posedge clk);
        if (pready) break;
      end
      if (pass == 0) begin
        check(!pslverr && cyc == k + 1, "CIR_CTRL write in the first clock after reset");
      end else begin
        check(!pslverr && cyc == k + 1 + 5 && prdata == model_word(0, 1'b0),
              "CIR_RE in the first clock after reset waits for bin 0");
      end
      @(negedge clk);
      psel    = 1'b0;
      penable = 1'b0;
      pwrite  = 1'b0;
      if (pass == 0) rd_check(A_CIR_CTRL, 32'h155, "CIR_CTRL write in the first clock landed");
    end
    cir_read(A_CIR_IM, model_word(0, 1'b1), 1'b0, 0, "capture of the first read after reset");
    cir_rsp = '0;
    cir_latency = 4;
    bank_model = reset_bank();
    clear_logs();
  endtask

  // ===========================================================================
  // Test: STS registers, key and counter banks, advances and STS frames
  // ===========================================================================
  localparam logic [127:0] FIPS_KEY = 128'h0001_0203_0405_0607_0809_0A0B_0C0D_0E0F;

  function automatic logic [31:0] value_word(input logic [127:0] value, input int i);
    return value[127-32*i-:32];
  endfunction

  function automatic logic [127:0] random_value(input logic [31:0] low);
    return {32'($urandom), 32'($urandom), 32'($urandom), low};
  endfunction

  // Counter after one frame of 16 N_seg blocks
  function automatic logic [127:0] stepped(input logic [127:0] v, input int seg);
    longint low;
    low = (longint'(v[31:0]) + 16 * (longint'(1) << seg)) % (longint'(1) << 32);
    return {v[127:32], low[31:0]};
  endfunction

  // A frame may use V when STS_READY is set and V[31:0] + 16 N_seg <= FFFFFFFF
  function automatic bit may_use(input bit ready, input logic [127:0] v, input int seg);
    return ready && (longint'(v[31:0]) + 16 * (longint'(1) << seg) <= 64'hFFFF_FFFF);
  endfunction

  task automatic write_value(input logic [11:0] base, input logic [127:0] value);
    for (int i = 0; i < 4; i++) wr(base + 12'(4 * i), value_word(value, i));
  endtask

  task automatic commit_idle(output int a);
    wr_at(A_CMD, C_COMMIT, a);
    to_clock(a + 2);
  endtask

  task automatic expect_ready(input bit ready, input string what);
    bit_check(A_STATUS, S_STS_READY, ready, what);
  endtask

  task automatic expect_values(input logic [127:0] key, input logic [127:0] tx_v,
                               input logic [127:0] rx_v, input string what);
    check(sts_tx.key == key && sts_rx.key == key, $sformatf(
          "%s: key 0x%032h / 0x%032h, expected 0x%032h", what, sts_tx.key, sts_rx.key, key));
    check(sts_tx.v == tx_v, $sformatf("%s: TX_V 0x%032h, expected 0x%032h", what, sts_tx.v, tx_v));
    check(sts_rx.v == rx_v, $sformatf("%s: RX_V 0x%032h, expected 0x%032h", what, sts_rx.v, rx_v));
    rd_check(A_ACT_STS_TX_CTR, tx_v[31:0], {what, ": ACT_STS_TX_CTR"});
    rd_check(A_ACT_STS_RX_CTR, rx_v[31:0], {what, ": ACT_STS_RX_CTR"});
  endtask

  task automatic sts_bank(input int seg, output tb_bank_t b);
    b = reset_bank();
    b.sts_mode = 1'b1;
    b.sts_seg = 2'(seg);
    commit_now(b);
  endtask

  // Immediate STS start: TX_V is taken in the start clock and advances at the end
  // of the result clock when the frame may use it
  task automatic sts_tx_frame(input int seg, input bit ready, input string what);
    int           a;
    int           s;
    bit           ok;
    longint       expected;
    logic [127:0] prior;
    logic [127:0] after;
    prior = sts_tx.v;
    ok = may_use(ready, prior, seg);
    after = ok ? stepped(prior, seg) : prior;
    tx_packets = 1;
    clear_logs();
    clear_status();
    wr(A_IRQ_ENABLE, 32'd1 << I_ERROR);
    wr_at(A_CMD, C_TX_START, a);
    s = a + 1;
    expected = (((time_of(s) >> 6) + 3 * TX_LATENCY + 2048 * (16 + SFD_PAIRS)) << 6) % TIME_MOD;
    to_clock(s);
    check(tx_cmd.start && sts_tx.ok == ok && sts_tx.v == prior, $sformatf(
          "%s: start clock, ok %0b expected %0b", what, sts_tx.ok, ok));
    to_clock(s + 1);
    check(tx_stat.result_valid && sts_tx.v == prior && !irq, {what, ": result clock"});
    to_clock(s + 2);
    check(sts_tx.v == after, $sformatf(
          "%s: TX_V 0x%032h after the result, expected 0x%032h", what, sts_tx.v, after));
    check(irq == !ok, {what, ": error interrupt after the result"});
    to_clock(s + tx_frame_clocks + 2);
    check(drop_clocks.size() == 0 && tx_packets == 1, {what, ": packet untouched"});
    expect_txs(ok ? R_SENT : R_BAD_LEN, expected, 0, what);
    bit_check(A_ERROR, E_STS_KEY, !ok && !ready, {what, ": ERROR.STS_KEY"});
    bit_check(A_ERROR, E_STS_LIMIT, !ok && ready, {what, ": ERROR.STS_LIMIT"});
    wr(A_IRQ_ENABLE, 32'h0);
    clear_status();
    tx_packets = 0;
  endtask

  // Receive frame of the active bank: acquisition in clock q, a check result
  // in clock r, release after it
  task automatic sts_rx_frame(input int seg, input bit ready, input bit fail, input string what);
    int           q;
    int           r;
    bit           ok;
    logic [127:0] prior;
    logic [127:0] after;
    prior = sts_rx.v;
    ok = may_use(ready, prior, seg);
    after = (ok && !fail) ? stepped(prior, seg) : prior;
    clear_status();
    wr(A_CMD, C_RX_START);
    q = cyc + 2;
    pulse_at(EV_ACQUIRED, q);
    pulse(EV_SFD_FOUND);
    r = cyc + 20;
    to_clock(r);
    sts_res.valid = 1'b1;
    sts_res.fail  = fail || !ok;
    sts_res.ctr   = prior[31:0];
    #1;
    check(sts_rx.v == prior, {what, ": RX_V in the result clock"});
    @(negedge clk);
    sts_res = '0;
    check(sts_rx.v == after, $sformatf(
          "%s: RX_V 0x%032h after the result, expected 0x%032h", what, sts_rx.v, after));
    pulse(EV_RELEASED);
    wait_clocks(2);
    expect_state(ST_IDLE, {what, ": frame ends at the release"});
    bit_check(A_ERROR, E_STS_KEY, !ok && !ready, {what, ": ERROR.STS_KEY"});
    bit_check(A_ERROR, E_STS_LIMIT, !ok && ready, {what, ": ERROR.STS_LIMIT"});
    clear_status();
  endtask

  // Delayed start whose start clock s lies lead clocks after its access clock a
  task automatic delayed_at(input int lead, output int a, output int s, output longint tx_time);
    int b;
    int lane;
    b = cyc + 8;
    tx_time = (((time_of(b + lead) >> 6) + 3 * TX_LATENCY + 2048 * longint'(cfg.n_rep + SFD_PAIRS))
               << 6) % TIME_MOD;
    set_tx_time(tx_time);
    wr_at(A_CMD, C_TX_START_AT, a);
    check(a == b, "testbench access clock prediction");
    delayed_target(tx_time, int'(cfg.n_rep), a, s, lane);
    check(s == b + lead && lane == 0, "testbench start clock");
  endtask

  task automatic test_sts();
    tb_bank_t        bank;
    logic     [127:0] key;
    logic     [127:0] tx_v;
    logic     [127:0] rx_v;
    logic     [127:0] next_v;
    logic     [ 31:0] data;
    logic     [ 31:0] value;
    longint           tx_time;
    longint           expected_time;
    int               a;
    int               b;
    int               s;
    int               seg;

    $display("test_sts");

    // Reset values
    check(sts_tx == '0 && sts_rx == '0, "key outputs after reset");
    check(sts_ctrl.thresh == 8'h80 && sts_ctrl.floor_shift == 3'd4 && sts_ctrl.tol == 11'h020
            && sts_ctrl.min_qual == 8'h20, "o_sts_ctrl after reset");
    expect_ready(1'b0, "STS_READY after reset");
    rd_check(A_RX_STS, 32'h0, "RX_STS after reset");
    rd_check(A_RX_STS_CTR, 32'h0, "RX_STS_CTR after reset");
    rd_check(A_ACT_STS_TX_CTR, 32'h0, "ACT_STS_TX_CTR after reset");
    rd_check(A_ACT_STS_RX_CTR, 32'h0, "ACT_STS_RX_CTR after reset");
    for (int i = 0; i < 4; i++) rd_check(A_STS_KEY0 + 12'(4 * i), 32'h0, "key word after reset");

    // STS_CTRL is live
    value = 32'h7123_4567 & 32'h77FF_FFFF;
    wr_at(A_STS_CTRL, 32'h7123_4567, a);
    to_clock(a + 1);
    check(sts_ctrl.thresh == value[7:0] && sts_ctrl.min_qual == value[15:8]
            && sts_ctrl.tol == value[26:16] && sts_ctrl.floor_shift == value[30:28],
          "o_sts_ctrl in the clock after the write");
    rd_check(A_STS_CTRL, value, "STS_CTRL read back");
    wr(A_STS_CTRL, 32'h4020_2080);

    // Key words are write-only, no value reaches the active bank before a commit
    key  = FIPS_KEY;
    tx_v = random_value(32'h0000_1000);
    rx_v = random_value(32'h0000_2000);
    for (int i = 0; i < 4; i++) wr(A_STS_KEY0 + 12'(4 * i), value_word(key, i));
    write_value(A_STS_TX_V0, tx_v);
    write_value(A_STS_RX_V0, rx_v);
    for (int i = 0; i < 4; i++) begin
      rd_check(A_STS_KEY0 + 12'(4 * i), 32'h0, "key word reads zero");
      rd_check(A_STS_TX_V0 + 12'(4 * i), value_word(tx_v, i), "TX_V word read back");
      rd_check(A_STS_RX_V0 + 12'(4 * i), value_word(rx_v, i), "RX_V word read back");
    end
    check(sts_tx == '0 && sts_rx == '0, "shadow writes leave the active key and counters");
    expect_ready(1'b0, "STS_READY before the commit");

    // One commit loads all three, byte 0 of each word in bits 31:24
    wr_at(A_CMD, C_COMMIT, a);
    to_clock(a + 1);
    check(sts_tx.key == '0 && !sts_tx.ok, "active key unchanged in the clock of the application");
    to_clock(a + 2);
    check(sts_tx.key == 128'h0001_0203_0405_0607_0809_0A0B_0C0D_0E0F,
          "key word order, byte 0 in bits 127:120");
    check(sts_tx.ok && sts_rx.ok, "ok with STS_READY and room");
    expect_values(key, tx_v, rx_v, "first load");
    expect_ready(1'b1, "STS_READY after loading all three");

    // STS transmit frames advance TX_V by 16 N_seg, data frames do not
    for (seg = 0; seg < 3; seg++) begin
      sts_bank(seg, bank);
      sts_tx_frame(seg, 1'b1, $sformatf("STS frame, STS_SEG %0d", seg));
    end
    next_v = sts_tx.v;
    check(next_v == stepped(stepped(stepped(tx_v, 0), 1), 2), "TX_V after three STS frames");
    check(sts_rx.v == rx_v, "RX_V untouched by transmit frames");
    bank.sts_mode = 1'b0;
    commit_now(bank);
    tx_packets = 1;
    wr_at(A_CMD, C_TX_START, a);
    to_clock(a + tx_frame_clocks + 3);
    expect_txs(R_SENT, (((time_of(a + 1) >> 6) + 3 * TX_LATENCY + 2048 * (16 + SFD_PAIRS)) << 6)
               % TIME_MOD, tx_octets, "data frame in between");
    check(sts_tx.v == next_v, "a data frame leaves TX_V");

    // A commit without counter writes keeps the advanced values
    commit_now(bank);
    expect_values(key, next_v, rx_v, "commit without STS writes");

    // A write with no strobes still marks its value, so the commit reloads it
    wr(A_STS_TX_V0 + 12'h8, 32'hFFFF_FFFF, 4'b0000);
    rd_check(A_STS_TX_V0 + 12'h8, value_word(tx_v, 2), "write without strobes changes no bit");
    commit_idle(a);
    expect_values(key, tx_v, rx_v, "reload after a write without strobes");

    // Partial strobes merge into the shadow word
    wr(A_STS_RX_V0 + 12'h4, 32'hA5A5_A5A5, 4'b0101);
    rx_v[95:64] = (value_word(rx_v, 1) & 32'hFF00_FF00) | 32'h00A5_00A5;
    rd_check(A_STS_RX_V0 + 12'h4, value_word(rx_v, 1), "RX_V1 under strobes 0101");
    commit_idle(a);
    expect_values(key, tx_v, rx_v, "load after a partial write");
    expect_ready(1'b1, "STS_READY kept by a load of RX_V alone");

    // Late and aborted delayed STS starts touch no packet and write 0 octets
    sts_bank(1, bank);
    tx_packets = 1;
    clear_logs();
    tx_time = (time_of(cyc) - 192 * 1000 + TIME_MOD) % TIME_MOD;
    set_tx_time(tx_time);
    wr_at(A_CMD, C_TX_START_AT, a);
    to_clock(a + 4);
    check(drop_clocks.size() == 0 && start_clocks.size() == 0, "late STS start: no drop, no start");
    expect_txs(R_LATE, tx_time & 40'hFF_FFFF_FFC0, 0, "late STS start");
    check(sts_tx.v == tx_v, "late STS start leaves TX_V");
    clear_logs();
    delayed_at(300, a, s, tx_time);
    wr_at(A_CMD, C_ABORT, b);
    to_clock(b + 3);
    check(drop_clocks.size() == 0 && tx_abort_clocks.size() == 0 && rx_abort_clocks.size() == 1,
          "abort of a waiting STS start: no drop");
    expect_txs(R_ABORTED, tx_time, 0, "abort of a waiting STS start");
    check(sts_tx.v == tx_v && tx_packets == 1, "aborted waiting STS start leaves TX_V");
    clear_status();

    // An STS frame aborted after its result has used its blocks
    clear_logs();
    tx_frame_clocks = 400;
    wr_at(A_CMD, C_TX_START, a);
    expected_time = (((time_of(a + 1) >> 6) + 3 * TX_LATENCY + 2048 * (16 + SFD_PAIRS)) << 6) %
        TIME_MOD;
    wait_clocks(30);
    wr_at(A_CMD, C_ABORT, b);
    to_clock(b + 3);
    check(tx_abort_clocks.size() == 1 && drop_clocks.size() == 0, "abort of an STS frame");
    expect_txs(R_ABORTED, expected_time, 0, "STS frame aborted while sending");
    tx_v = stepped(tx_v, 1);
    check(sts_tx.v == tx_v, "aborted STS frame keeps its advance");
    tx_frame_clocks = TX_FRAME_CLOCKS;

    // Abort in the start clock: the advance meets the application of a commit
    for (int load = 0; load < 2; load++) begin
      clear_logs();
      delayed_at(40, a, s, tx_time);
      next_v = random_value(32'h0100_0000 * (load + 1));
      if (load) write_value(A_STS_TX_V0, next_v);
      wr(A_CMD, C_COMMIT);
      bit_check(A_STATUS, 4, 1'b1, "commit pending behind the delayed STS start");
      to_clock(s - 2);
      wr_at(A_CMD, C_ABORT, b);
      check(b == s, "testbench access clock prediction");
      to_clock(s + 1);
      check(tx_stat.result_valid && tx_stat.result == TXR_OK, "result in the clock after the abort");
      to_clock(s + 2);
      tx_v = load ? next_v : stepped(tx_v, 1);
      check(sts_tx.v == tx_v, $sformatf(
            "advance with an application, load %0d: TX_V 0x%032h, expected 0x%032h", load,
            sts_tx.v, tx_v));
      to_clock(s + 4);
      check(cfg_change_clocks.size() == 1 && cfg_change_clocks[0] == s + 2,
            "commit applied in the result clock");
      expect_txs(R_ABORTED, tx_time, 0, "STS frame aborted in its start clock", int'(cfg.gen - 8'd1));
    end

    // A counter write and a read in the clock of an advance
    delayed_at(30, a, s, tx_time);
    to_clock(s - 1);
    wr_at(A_STS_TX_V0 + 12'hC, 32'h0000_5000, b);
    check(b == s + 1, "testbench access clock prediction");
    to_clock(s + 2);
    check(sts_tx.v == stepped(tx_v, 1), "advance with a write in its clock");
    rd_check(A_STS_TX_V0 + 12'hC, 32'h0000_5000, "write in the clock of an advance");
    to_clock(s + tx_frame_clocks + 2);
    pop_txs();
    tx_v = stepped(tx_v, 1);
    delayed_at(30, a, s, tx_time);
    to_clock(s - 1);
    rd_at(A_ACT_STS_TX_CTR, data, b);
    check(b == s + 1 && data == tx_v[31:0], "ACT_STS_TX_CTR in the clock of an advance");
    to_clock(s + 2);
    rd_check(A_ACT_STS_TX_CTR, stepped(tx_v, 1), "ACT_STS_TX_CTR after the advance");
    to_clock(s + tx_frame_clocks + 2);
    pop_txs();
    tx_v = stepped(tx_v, 1);

    // A commit request in the clock of an advance waits for the frame and loads
    delayed_at(30, a, s, tx_time);
    to_clock(s - 1);
    wr_at(A_CMD, C_COMMIT, b);
    check(b == s + 1, "testbench access clock prediction");
    to_clock(s + 2);
    check(sts_tx.v == stepped(tx_v, 1), "advance with a commit request in its clock");
    to_clock(s + tx_frame_clocks + 3);
    tx_v = {tx_v[127:32], 32'h0000_5000};
    check(sts_tx.v == tx_v, "request made in the clock of an advance loads the written value");
    pop_txs();

    // A replacing request keeps the written flags of the one it replaces
    bank.sts_mode = 1'b0;
    commit_now(bank);
    tx_frame_clocks = 300;
    tx_packets = 1;
    wr_at(A_CMD, C_TX_START, a);
    next_v = random_value(32'h0000_7000);
    write_value(A_STS_TX_V0, next_v);
    wr(A_CMD, C_COMMIT);
    bank.rate = 3'd1;
    write_shadow(bank);
    wr(A_CMD, C_COMMIT);
    to_clock(a + 1 + tx_frame_clocks + 3);
    check(cfg.rate == 3'd1 && sts_tx.v == next_v, "replacing request keeps the TX_V load");
    bank_model = bank;
    tx_v = next_v;
    tx_frame_clocks = TX_FRAME_CLOCKS;
    pop_txs();

    // Counter limit on transmit: the last frame that fits, then a refusal
    for (seg = 0; seg < 3; seg++) begin
      sts_bank(seg, bank);
      tx_v = {tx_v[127:32], 32'hFFFF_FFFF - 32'(16 << seg)};
      write_value(A_STS_TX_V0, tx_v);
      commit_idle(a);
      check(sts_tx.ok, $sformatf("STS_SEG %0d: ok with V[31:0] + 16 N_seg = FFFFFFFF", seg));
      sts_tx_frame(seg, 1'b1, $sformatf("last frame below the limit, STS_SEG %0d", seg));
      check(!sts_tx.ok && sts_tx.v[31:0] == 32'hFFFF_FFFF, "no room after the last frame");
      sts_tx_frame(seg, 1'b1, $sformatf("frame past the limit, STS_SEG %0d", seg));
      tx_v = {tx_v[127:32], 32'hFFFF_FFFF - 32'(16 << seg) + 32'd1};
      write_value(A_STS_TX_V0, tx_v);
      commit_idle(a);
      check(!sts_tx.ok, $sformatf("STS_SEG %0d: no room one block past the limit", seg));
    end

    // Room depends on the active STS_SEG
    tx_v = {tx_v[127:32], 32'hFFFF_FFDF};
    rx_v = {rx_v[127:32], 32'hFFFF_FFBF};
    write_value(A_STS_TX_V0, tx_v);
    write_value(A_STS_RX_V0, rx_v);
    for (seg = 0; seg < 3; seg++) begin
      sts_bank(seg, bank);
      check(sts_tx.ok == may_use(1'b1, tx_v, seg) && sts_rx.ok == may_use(1'b1, rx_v, seg),
            $sformatf("room for STS_SEG %0d", seg));
    end

    // Receive results advance RX_V only when they pass
    tx_v = random_value(32'h0000_9000);
    rx_v = random_value(32'h0000_3000);
    write_value(A_STS_TX_V0, tx_v);
    write_value(A_STS_RX_V0, rx_v);
    commit_idle(a);
    for (seg = 0; seg < 3; seg++) begin
      sts_bank(seg, bank);
      sts_rx_frame(seg, 1'b1, 1'b0, $sformatf("passing STS frame, STS_SEG %0d", seg));
      sts_rx_frame(seg, 1'b1, 1'b1, $sformatf("failing STS frame, STS_SEG %0d", seg));
    end

    // A commit requested in an STS receive frame waits for its release, and a
    // counter write in the result clock takes effect with the advance
    rx_v = sts_rx.v;
    wr(A_CMD, C_RX_START);
    pulse(EV_ACQUIRED);
    pulse(EV_SFD_FOUND);
    next_v = random_value(32'h0000_0500);
    write_value(A_STS_RX_V0, next_v);
    clear_logs();
    wr(A_CMD, C_COMMIT);
    b = cyc + 6;
    fork
      begin
        to_clock(b - 2);
        wr_at(A_STS_RX_V0 + 12'hC, 32'h0000_0600, a);
      end
      begin
        to_clock(b);
        sts_res.valid = 1'b1;
        sts_res.fail  = 1'b0;
        @(negedge clk);
        sts_res = '0;
      end
    join
    check(a == b, "testbench access clock prediction");
    check(sts_rx.v == stepped(rx_v, 2), "RX advance with a counter write in its clock");
    wait_clocks(10);
    check(cfg_change_clocks.size() == 0, "commit waits in an STS receive frame");
    s = cyc + 2;
    pulse_at(EV_RELEASED, s);
    to_clock(s + 3);
    check(cfg_change_clocks.size() == 1 && cfg_change_clocks[0] == s + 2,
          "commit applied in the clock after the release of an STS receive frame");
    check(sts_rx.v == next_v, "the commit loads RX_V as it was at the request");
    commit_idle(a);
    rx_v = {next_v[127:32], 32'h0000_0600};
    check(sts_rx.v == rx_v, "the next commit loads the word written after the request");

    rx_v = {rx_v[127:32], 32'hFFFF_FFC0};
    write_value(A_STS_RX_V0, rx_v);
    commit_idle(a);
    sts_rx_frame(2, 1'b1, 1'b0, "receive frame past the limit");
    check(sts_tx.v == tx_v, "receive frames leave TX_V");

    // A result in the clock of rx_cmd.abort is discarded
    rx_v = sts_rx.v;
    wr(A_STS_RX_V0 + 12'hC, 32'h0000_4000);
    commit_idle(a);
    rx_v = {rx_v[127:32], 32'h0000_4000};
    wr(A_CMD, C_RX_START);
    pulse(EV_ACQUIRED);
    pulse(EV_SFD_FOUND);
    clear_logs();
    wr_at(A_CMD, C_ABORT, b);
    to_clock(b + 1);
    sts_res.valid = 1'b1;
    sts_res.fail  = 1'b0;
    #1;
    check(rx_cmd.abort, "testbench: result in the clock of rx_cmd.abort");
    @(negedge clk);
    sts_res = '0;
    check(sts_rx.v == rx_v, "result in the clock of rx_cmd.abort does not advance RX_V");

    // TX start during an STS receive frame, in the clock of its SFD: the
    // transmit path takes TX_V unadvanced and RX_V does not move
    wr(A_CMD, C_RX_START);
    pulse(EV_ACQUIRED);
    clear_logs();
    tx_v = sts_tx.v;
    s = cyc + 3;
    fork
      wr_at(A_CMD, C_TX_START, a);
      pulse_at(EV_SFD_FOUND, s);
      for (int k = 0; k <= 3; k++) begin
        to_clock(s - 1 + k);
        #1;
        if (k == 1)
          check(tx_cmd.start && acq_evt.sfd_found && sts_tx.ok,
                "SFD in the clock of tx_cmd.start");
        check(sts_rx.v == rx_v, $sformatf("RX_V unchanged %0d clocks after the TX command", k));
        check(sts_tx.v == ((k < 3) ? tx_v : stepped(tx_v, 2)), $sformatf(
              "TX_V %0d clocks after the TX command", k));
      end
    join
    check(a == s - 1, "testbench access clock prediction");
    check(start_clocks.size() == 1 && start_clocks[0] == a + 1 && rx_abort_clocks.size() == 1
            && rx_abort_clocks[0] == a + 1, "TX start with the SFD of a receive frame");
    to_clock(a + tx_frame_clocks + 3);
    pop_txs();
    clear_status();

    // A passing receive result in the clock of an accepted TX command
    // advances RX_V, one in the clock of tx_cmd.start and rx_cmd.abort is
    // dropped, and TX_V moves only with its own start
    for (int k = 0; k < 2; k++) begin
      wr(A_CMD, C_RX_START);
      pulse(EV_ACQUIRED);
      pulse(EV_SFD_FOUND);
      clear_logs();
      tx_v = sts_tx.v;
      rx_v = sts_rx.v;
      b = cyc + 2;
      next_v = (k == 0) ? stepped(rx_v, 2) : rx_v;
      fork
        wr_at(A_CMD, C_TX_START, a);
        begin
          to_clock(b + k);
          sts_res.valid = 1'b1;
          sts_res.fail  = 1'b0;
          @(negedge clk);
          sts_res = '0;
        end
        begin
          to_clock(b + 1);
          #1;
          check(tx_cmd.start && rx_cmd.abort && sts_tx.v == tx_v && sts_rx.v == (k == 0 ? next_v :
                rx_v), $sformatf("result %0d clocks after the TX command: start clock", k));
        end
      join
      check(a == b, "testbench access clock prediction");
      to_clock(a + 3);
      check(sts_tx.v == stepped(tx_v, 2) && sts_rx.v == next_v, $sformatf(
            "result %0d clocks after the TX command: each counter by its own rule", k));
      to_clock(a + tx_frame_clocks + 3);
      pop_txs();
      rx_v = sts_rx.v;
    end
    clear_status();

    // RX_STS shows a packet from the clock after it is written
    for (int k = 0; k < 2; k++) begin
      b = cyc + 4;
      fork
        begin
          to_clock(b - 2 + k);
          rd_at(A_RX_STS, data, a);
        end
        begin
          to_clock(b);
          rx_sts.valid       = 1'b1;
          rx_sts.diff        = 12'sd100 + 12'(k);
          rx_sts.quality     = 8'h11;
          rx_evt.frame_done  = 1'b1;
          @(negedge clk);
          rx_sts            = '0;
          rx_evt.frame_done = 1'b0;
        end
      join
      check(a == b + k, "testbench access clock prediction");
      check(data == ((k == 0) ? 32'h0 : 32'h0011_0065), $sformatf(
            "RX_STS read %0d clocks after the packet: 0x%08h", k, data));
    end

    // RX_STS and RX_STS_CTR follow the STS packets only
    to_clock(cyc + 1);
    rx_sts.valid   = 1'b1;
    rx_sts.fail    = 1'b1;
    rx_sts.diff    = -12'sd5;
    rx_sts.quality = 8'hC3;
    rx_sts.ctr     = 32'h89AB_CDEF;
    @(negedge clk);
    rx_sts.valid = 1'b0;
    rx_sts.diff  = 12'sd77;
    rx_sts.ctr   = 32'h1;
    rd_check(A_RX_STS, 32'h01C3_0FFB, "RX_STS from a failed packet");
    rd_check(A_RX_STS_CTR, 32'h89AB_CDEF, "RX_STS_CTR");
    to_clock(cyc + 1);
    rx_sts.valid   = 1'b1;
    rx_sts.fail    = 1'b0;
    rx_sts.diff    = 12'sd2047;
    rx_sts.quality = 8'h05;
    @(negedge clk);
    rx_sts = '0;
    rd_check(A_RX_STS, 32'h0005_07FF, "RX_STS from a passed packet");
    rd_check(A_RX_STS_CTR, 32'h1, "RX_STS_CTR of the second packet");

    // STS_READY: a key load counts only the counter loads with it or after it
    reset_dut();
    sts_bank(0, bank);
    write_value(A_STS_TX_V0, tx_v);
    write_value(A_STS_RX_V0, rx_v);
    commit_idle(a);
    expect_ready(1'b0, "both counters without a key");
    check(!sts_tx.ok && !sts_rx.ok, "no ok without a key");
    sts_tx_frame(0, 1'b0, "STS start without a key");
    sts_rx_frame(0, 1'b0, 1'b1, "STS receive frame without a key");
    write_value(A_STS_KEY0, key);
    commit_idle(a);
    expect_ready(1'b0, "key after the counters");
    write_value(A_STS_TX_V0, tx_v);
    commit_idle(a);
    expect_ready(1'b0, "key and TX_V");
    write_value(A_STS_RX_V0, rx_v);
    commit_idle(a);
    expect_ready(1'b1, "key, then TX_V, then RX_V");
    commit_idle(a);
    expect_ready(1'b1, "commit without STS writes keeps STS_READY");
    key = random_value($urandom);
    write_value(A_STS_KEY0, key);
    write_value(A_STS_RX_V0, rx_v);
    commit_idle(a);
    expect_ready(1'b0, "new key with RX_V only");
    check(sts_tx.key == key && !sts_tx.ok && !sts_rx.ok, "new key is active, no ok");
    write_value(A_STS_KEY0, key);
    write_value(A_STS_TX_V0, tx_v);
    write_value(A_STS_RX_V0, rx_v);
    commit_idle(a);
    expect_ready(1'b1, "key and both counters in one commit");
    wr(A_STS_KEY0 + 12'h4, 32'hFFFF_FFFF, 4'b0000);
    commit_idle(a);
    expect_ready(1'b0, "key reloaded alone by a write without strobes");
    check(sts_tx.key == key, "key unchanged by a write without strobes");

    // Reset clears the key, the counters, their flags and STS_READY
    write_value(A_STS_TX_V0, tx_v);
    write_value(A_STS_RX_V0, rx_v);
    commit_idle(a);
    expect_ready(1'b1, "ready before the reset");
    write_value(A_STS_KEY0, random_value(32'h1));
    write_value(A_STS_TX_V0, random_value(32'h2));
    write_value(A_STS_RX_V0, random_value(32'h3));
    wr(A_STS_CTRL, 32'h0);
    reset_dut();
    check(sts_tx == '0 && sts_rx == '0, "key outputs after a reset");
    expect_ready(1'b0, "STS_READY after a reset");
    rd_check(A_STS_CTRL, 32'h4020_2080, "STS_CTRL after a reset");
    rd_check(A_STS_TX_V0 + 12'hC, 32'h0, "TX_V3 after a reset");
    commit_idle(a);
    expect_ready(1'b0, "the written flags did not survive the reset");
    check(sts_tx == '0 && sts_rx == '0, "the shadow values did not survive the reset");
    clear_status();
  endtask

  // ===========================================================================
  // Test: angle-of-arrival registers
  // ===========================================================================
  int         cal_start_clocks[$];
  logic [4:0] cal_start_fields[$];

  always @(posedge clk) begin
    if (aoa_ctrl.cal_start) begin
      cal_start_clocks.push_back(cyc);
      cal_start_fields.push_back({aoa_ctrl.cal_load, aoa_ctrl.cal_log2n});
    end
  end

  // Completion of a calibration run in clock k
  task automatic cal_done_at(input int k, input logic [15:0] mean, input logic [7:0] coherence,
                             input bit load);
    to_clock(k);
    aoa_cal.done      = 1'b1;
    aoa_cal.load      = load;
    aoa_cal.mean      = mean;
    aoa_cal.coherence = coherence;
    @(negedge clk);
    aoa_cal.done      = 1'b0;
    aoa_cal.load      = 1'b0;
    aoa_cal.mean      = 16'($urandom);
    aoa_cal.coherence = 8'($urandom);
  endtask

  // AoA fields of an STS packet, given to the host in clock k
  task automatic rx_aoa_at(input int k, input mub_aoa_res_s fields);
    to_clock(k);
    rx_sts.valid = 1'b1;
    rx_aoa       = fields;
    @(negedge clk);
    rx_sts.valid = 1'b0;
    rx_aoa       = mub_aoa_res_s'({$urandom, $urandom, $urandom});
  endtask

  function automatic mub_aoa_res_s random_aoa();
    mub_aoa_res_s f;
    f         = mub_aoa_res_s'({$urandom, $urandom, $urandom});
    f.frame   = 1'b1;
    f.invalid = 1'b0;
    return f;
  endfunction

  function automatic logic [31:0] res_word(input bit done, input logic [7:0] coherence,
                                           input logic [15:0] mean);
    return {done, 7'd0, coherence, mean};
  endfunction

  // Called in clock a + 1 of a write, so one clock more lets the monitor log clock a + 1
  task automatic expect_starts(input int count, input int clock, input logic [4:0] fields,
                               input string what);
    wait_clocks(1);
    check(cal_start_clocks.size() == count, $sformatf(
          "%s: %0d cal_start pulses, expected %0d", what, cal_start_clocks.size(), count));
    if (clock >= 0 && cal_start_clocks.size() == count) begin
      check(cal_start_clocks[count-1] == clock, $sformatf(
            "%s: cal_start in clock %0d, expected %0d", what, cal_start_clocks[count-1], clock));
      check(cal_start_fields[count-1] == fields, $sformatf(
            "%s: LOAD and LOG2N %02h with START, expected %02h", what, cal_start_fields[count-1],
            fields));
    end
  endtask

  // The swap request takes its value from the next clock, as a flop does
  task automatic set_swap(input logic value);
    @(negedge clk);
    ant_swap_nxt = value;
    @(negedge clk);
    #0.1;
  endtask

  task automatic test_aoa();
    tb_bank_t         bank;
    mub_aoa_res_s     fields;
    mub_aoa_res_s     kept;
    logic      [31:0] data;
    logic      [31:0] value;
    logic      [31:0] ctrl_model;
    logic      [ 3:0] strb;
    logic      [15:0] phase;
    bit               start_expected;
    bit               err;
    int               a;
    int               b;
    int               starts;

    $display("test_aoa");
    clear_status();
    cal_start_clocks.delete();
    cal_start_fields.delete();

    // Reset values and the control outputs
    rd_check(A_AOA_CFG, 32'h0000_8000, "AOA_CFG reset");
    rd_check(A_AOA_CAL, 32'h0, "AOA_CAL reset");
    rd_check(A_AOA_CAL_CTRL, 32'h0, "AOA_CAL_CTRL reset");
    rd_check(A_AOA_CAL_RES, 32'h0, "AOA_CAL_RES reset");
    rd_check(A_RX_AOA, 32'h0, "RX_AOA reset");
    rd_check(A_RX_AOA_INFO, 32'h0, "RX_AOA_INFO reset");
    rd_check(A_RX_STS, 32'h0, "RX_STS reset");
    check(aoa_ctrl.spacing == 16'h8000 && aoa_ctrl.cal_phase == '0 && !aoa_ctrl.cal_start
            && !aoa_ctrl.cal_load && aoa_ctrl.cal_log2n == '0, "o_aoa_ctrl after reset");
    check(!cfg.aoa_mode, "AOA_MODE of the active bank after reset");

    // Live settings reach o_aoa_ctrl in the clock after the access clock
    fork
      wr_at(A_AOA_CFG, 32'hABCD_1234, a);
      begin
        to_clock(cyc + 2);
        check(aoa_ctrl.spacing == 16'h8000, "SPACING in the access clock of its write");
      end
    join
    check(cyc == a + 1 && aoa_ctrl.spacing == 16'h1234, "SPACING in the clock after the write");
    rd_check(A_AOA_CFG, 32'h0000_1234, "AOA_CFG keeps bits 15:0 only");
    wr(A_AOA_CFG, 32'h0000_5678, 4'b0010);
    rd_check(A_AOA_CFG, 32'h0000_5634, "AOA_CFG under strobe 0010");
    fork
      wr_at(A_AOA_CAL, 32'h0000_F00D, a);
      begin
        to_clock(cyc + 2);
        check(aoa_ctrl.cal_phase == '0, "PHASE in the access clock of its write");
      end
    join
    check(cyc == a + 1 && aoa_ctrl.cal_phase == 16'hF00D, "PHASE in the clock after the write");

    // START gives one cal_start with the LOAD and LOG2N of its own write
    wr_at(A_AOA_CAL_CTRL, 32'h0000_0053, a);
    expect_starts(1, a + 1, {1'b1, 4'd5}, "START with LOAD and LOG2N 5");
    rd_check(A_AOA_CAL_CTRL, 32'h0000_0052, "AOA_CAL_CTRL reads START as zero");
    check(aoa_ctrl.cal_load && aoa_ctrl.cal_log2n == 4'd5 && !aoa_ctrl.cal_start,
          "stored LOAD and LOG2N between starts");
    wr_at(A_AOA_CAL_CTRL, 32'h0000_0030, a);
    expect_starts(1, -1, '0, "write with START clear");
    rd_check(A_AOA_CAL_CTRL, 32'h0000_0030, "AOA_CAL_CTRL after a write with START clear");
    wr(A_AOA_CAL_CTRL, 32'h0000_0073, 4'b1110);
    expect_starts(1, -1, '0, "START not strobed");
    rd_check(A_AOA_CAL_CTRL, 32'h0000_0030, "AOA_CAL_CTRL under strobe 1110");
    wr_at(A_AOA_CAL_CTRL, 32'hFFFF_FFF1, a);
    expect_starts(2, a + 1, {1'b0, 4'd15}, "START with LOG2N 15, passed as written");
    rd_check(A_AOA_CAL_CTRL, 32'h0000_00F0, "AOA_CAL_CTRL keeps LOAD and LOG2N only");

    // Random writes against a model of the stored bits and the starts
    ctrl_model = 32'h0000_00F0;
    starts = 2;
    for (int i = 0; i < 40; i++) begin
      value = $urandom;
      strb  = 4'($urandom_range(0, 15));
      apb(1'b1, A_AOA_CAL_CTRL, value, strb, data, err, a);
      check(!err, "random AOA_CAL_CTRL write refused");
      ctrl_model = strobed(ctrl_model, value, strb) & 32'h0000_00F2;
      start_expected = strb[0] && value[0];
      if (start_expected) starts++;
      expect_starts(starts, start_expected ? a + 1 : -1, {ctrl_model[1], ctrl_model[7:4]}, $sformatf(
                    "random AOA_CAL_CTRL write %0d", i));
      rd_check(A_AOA_CAL_CTRL, ctrl_model, $sformatf("AOA_CAL_CTRL after random write %0d", i));
    end

    // STATUS.AOA_CAL_BUSY follows the calibration state
    rd_check(A_STATUS, 32'h0, "STATUS while no run is busy");
    @(negedge clk);
    aoa_cal.busy = 1'b1;
    rd_check(A_STATUS, 32'd1 << S_AOA_CAL_BUSY, "STATUS.AOA_CAL_BUSY");
    @(negedge clk);
    aoa_cal.busy = 1'b0;
    rd_check(A_STATUS, 32'h0, "STATUS after the run");

    // A completion without LOAD sets DONE and the interrupt, seen from the next clock
    wr(A_AOA_CAL, 32'h0000_1111);
    fork
      rd_at(A_AOA_CAL_RES, data, a);
      cal_done_at(cyc + 2, 16'hBEEF, 8'h7A, 1'b0);
    join
    check(data == 32'h0, "AOA_CAL_RES in the clock of the completion");
    rd_check(A_AOA_CAL_RES, res_word(1'b1, 8'h7A, 16'hBEEF), "AOA_CAL_RES after a completion");
    rd_check(A_AOA_CAL, 32'h0000_1111, "AOA_CAL after a completion without LOAD");
    rd_check(A_IRQ_STATUS, 32'd1 << I_AOA_CAL_DONE, "IRQ_STATUS.AOA_CAL_DONE");
    check(!irq, "o_irq with AOA_CAL_DONE not enabled");
    wr(A_IRQ_ENABLE, 32'd1 << I_AOA_CAL_DONE);
    check(irq, "o_irq with AOA_CAL_DONE enabled");
    wr(A_IRQ_STATUS, 32'd1 << I_AOA_CAL_DONE);
    check(!irq, "o_irq after clearing AOA_CAL_DONE");
    rd_check(A_AOA_CAL_RES, res_word(1'b1, 8'h7A, 16'hBEEF), "AOA_CAL_RES after the IRQ clear");

    // A completion with LOAD also loads the phase, seen from the next clock
    fork
      wr_at(A_AOA_CAL_CTRL, 32'h0000_0033, a);
      cal_done_at(cyc + 4, 16'h9ABC, 8'hFF, 1'b1);
    join
    rd_check(A_AOA_CAL, 32'h0000_9ABC, "AOA_CAL loaded with MEAN");
    check(aoa_ctrl.cal_phase == 16'h9ABC, "o_aoa_ctrl.cal_phase after the load");
    rd_check(A_AOA_CAL_RES, res_word(1'b1, 8'hFF, 16'h9ABC), "AOA_CAL_RES after the loading run");
    bit_check(A_IRQ_STATUS, I_AOA_CAL_DONE, 1'b1, "AOA_CAL_DONE of the loading run");
    check(irq, "o_irq for the loading run");
    wr(A_IRQ_STATUS, 32'd1 << I_AOA_CAL_DONE);

    // START clears DONE from a + 2 and keeps MEAN and COHERENCE
    wr_rd_pair(A_AOA_CAL_CTRL, 32'h0000_0001, A_AOA_CAL_RES, data, a);
    check(data == res_word(1'b0, 8'hFF, 16'h9ABC), $sformatf(
          "AOA_CAL_RES two clocks after START: 0x%08h", data));

    // A software write of AOA_CAL in the clock of a LOAD loses
    fork
      wr_at(A_AOA_CAL, 32'h0000_5555, a);
      cal_done_at(cyc + 2, 16'h7777, 8'h10, 1'b1);
    join
    rd_check(A_AOA_CAL, 32'h0000_7777, "LOAD against a write of AOA_CAL in one clock");
    check(aoa_ctrl.cal_phase == 16'h7777, "o_aoa_ctrl.cal_phase after LOAD against a write");

    // Without LOAD the software write of that clock is kept
    fork
      wr_at(A_AOA_CAL, 32'h0000_4444, a);
      cal_done_at(cyc + 2, 16'h3333, 8'h20, 1'b0);
    join
    rd_check(A_AOA_CAL, 32'h0000_4444, "write of AOA_CAL with a completion without LOAD");
    rd_check(A_AOA_CAL_RES, res_word(1'b1, 8'h20, 16'h3333), "AOA_CAL_RES of that completion");
    wr(A_IRQ_STATUS, 32'd1 << I_AOA_CAL_DONE);

    // A completion in the access clock of a START takes effect, and DONE is cleared again
    starts = cal_start_clocks.size();
    fork
      wr_at(A_AOA_CAL_CTRL, 32'h0000_0083, a);
      cal_done_at(cyc + 2, 16'h2222, 8'h30, 1'b1);
    join
    expect_starts(starts + 1, a + 1, {1'b1, 4'd8}, "START in the clock of a completion");
    rd_check(A_AOA_CAL_RES, res_word(1'b0, 8'h30, 16'h2222),
             "AOA_CAL_RES after a completion in the access clock of START");
    rd_check(A_AOA_CAL, 32'h0000_2222, "LOAD of a completion in the access clock of START");
    bit_check(A_IRQ_STATUS, I_AOA_CAL_DONE, 1'b1, "AOA_CAL_DONE kept after the START");
    check(irq, "o_irq after a completion in the access clock of START");
    wr(A_IRQ_STATUS, 32'd1 << I_AOA_CAL_DONE);

    // A completion in the clock of cal_start is dropped
    starts = cal_start_clocks.size();
    fork
      wr_at(A_AOA_CAL_CTRL, 32'h0000_0083, a);
      cal_done_at(cyc + 3, 16'h1111, 8'h40, 1'b1);
    join
    expect_starts(starts + 1, a + 1, {1'b1, 4'd8}, "START before a completion");
    rd_check(A_AOA_CAL_RES, res_word(1'b0, 8'h30, 16'h2222),
             "AOA_CAL_RES after a completion in the clock of cal_start");
    rd_check(A_AOA_CAL, 32'h0000_2222, "no LOAD in the clock of cal_start");
    bit_check(A_IRQ_STATUS, I_AOA_CAL_DONE, 1'b0, "no AOA_CAL_DONE in the clock of cal_start");
    check(!irq, "o_irq after a completion in the clock of cal_start");

    // RX_AOA, RX_AOA_INFO and the RX_STS bits follow each STS packet from the next clock
    fields = random_aoa();
    fields.clip = 1'b1;
    fork
      rd_at(A_RX_AOA, data, a);
      rx_aoa_at(cyc + 2, fields);
    join
    check(data == 32'h0, "RX_AOA in the clock of the packet");
    rd_check(A_RX_AOA, {fields.angle, fields.pdoa}, "RX_AOA after a packet");
    rd_check(A_RX_AOA_INFO, {fields.mag1, fields.mag0}, "RX_AOA_INFO after a packet");
    rd_check(A_RX_STS, 32'd1 << RX_STS_AOA_CLIP, "RX_STS with AOA_CLIP");
    kept = fields;
    @(negedge clk);
    rx_aoa = random_aoa();
    wait_clocks(3);
    rd_check(A_RX_AOA, {kept.angle, kept.pdoa}, "RX_AOA holds without a packet");
    rd_check(A_RX_AOA_INFO, {kept.mag1, kept.mag0}, "RX_AOA_INFO holds without a packet");
    fields = '0;
    fields.frame = 1'b1;
    fields.invalid = 1'b1;
    rx_aoa_at(cyc + 1, fields);
    rd_check(A_RX_AOA, 32'h0, "RX_AOA of an invalid AoA packet");
    rd_check(A_RX_AOA_INFO, 32'h0, "RX_AOA_INFO of an invalid AoA packet");
    rd_check(A_RX_STS, 32'd1 << RX_STS_AOA_INVALID, "RX_STS with AOA_INVALID");
    fields = random_aoa();
    fields.clip = 1'b0;
    rx_aoa_at(cyc + 1, fields);
    rd_check(A_RX_AOA, {fields.angle, fields.pdoa}, "RX_AOA after a second packet");
    rd_check(A_RX_STS, 32'h0, "RX_STS of a valid AoA packet without clipping");
    rx_aoa_at(cyc + 1, '0);
    rd_check(A_RX_AOA, 32'h0, "RX_AOA of an STS packet of no AoA frame");
    rd_check(A_RX_AOA_INFO, 32'h0, "RX_AOA_INFO of an STS packet of no AoA frame");

    // AOA_MODE through the shadow, pending and active banks
    bank = reset_bank();
    bank.aoa_mode = 1'b1;
    wr(A_FRAME_CFG, frame_word(bank));
    rd_check(A_FRAME_CFG, frame_word(bank), "FRAME_CFG with AOA_MODE");
    rd_check(A_ACT_BASE, frame_word(reset_bank()), "ACT_FRAME_CFG before the commit");
    check(!cfg.aoa_mode, "o_cfg.aoa_mode before the commit");
    wr_at(A_CMD, C_COMMIT, a);
    check(!cfg.aoa_mode, "o_cfg.aoa_mode in the clock after the commit request");
    to_clock(a + 2);
    check(cfg.aoa_mode && cfg_matches(bank, cfg), "o_cfg.aoa_mode from a + 2");
    rd_check(A_ACT_BASE, frame_word(bank), "ACT_FRAME_CFG with AOA_MODE");
    bank_model = bank;

    // A commit requested in a receive frame waits for its end
    wr_at(A_CMD, C_RX_START, a);
    pulse(EV_ACQUIRED);
    wait_clocks(2);
    expect_state(ST_RX_FRAME, "receive frame for the AoA commit");
    bank.aoa_mode = 1'b0;
    wr(A_FRAME_CFG, frame_word(bank));
    wr(A_CMD, C_COMMIT);
    wait_clocks(5);
    check(cfg.aoa_mode, "AOA_MODE kept during the frame");
    rd_check(A_ACT_BASE, frame_word(bank_model), "ACT_FRAME_CFG during the frame");
    b = cyc + 1;
    pulse_at(EV_RELEASED, b);
    to_clock(b + 2);
    check(!cfg.aoa_mode, "AOA_MODE cleared by the commit after the frame");
    bank_model = bank;
    expect_state(ST_IDLE, "after the AoA commit");
    clear_status();

    // o_ant_sel swaps only in RX_FRAME, on either frame port
    for (int port = 0; port < 2; port++) begin
      bank = reset_bank();
      bank.ant_sel = port[0];
      commit_now(bank);
      set_swap(1'b1);
      check(ant_sel == port[0], "swap request while idle");
      wr_at(A_CMD, C_RX_START, a);
      check(ant_sel == port[0], "swap request while listening");
      b = cyc + 1;
      pulse_at(EV_ACQUIRED, b);
      check(cyc == b + 1 && ant_sel == !port[0], "swap in the first clock of the receive frame");
      set_swap(1'b0);
      check(ant_sel == port[0], "frame port without the swap request");
      set_swap(1'b1);
      check(ant_sel == !port[0], "swap request in the receive frame");

      // A TX start that aborts the frame sends on the frame's port
      tx_packets = 1;
      clear_logs();
      fork
        wr_at(A_CMD, C_TX_START, a);
        begin
          to_clock(cyc + 2);
          #0.1;
          check(ant_sel == !port[0], "swap in the access clock of the TX start");
          to_clock(cyc + 1);
          #0.1;
          check(tx_cmd.start && rf_tx_en && ant_sel == port[0],
                "frame port in the clock of tx_cmd.start");
        end
      join
      for (int k = 0; k < 12; k++) begin
        @(negedge clk);
        check(ant_sel == port[0], "frame port while sending");
      end
      check(start_clocks.size() == 1 && start_clocks[0] == a + 1, $sformatf(
            "TX start during the AoA frame: %0d starts, first in clock %0d, access clock %0d",
            start_clocks.size(), start_clocks.size() ? start_clocks[0] : -1, a));
      check(rx_abort_clocks.size() == 1 && rx_abort_clocks[0] == a + 1,
            "receive frame aborted by the TX start");
      ant_swap_nxt = 1'b0;
      to_clock(a + tx_frame_clocks + 4);
      pop_txs();
      expect_state(ST_IDLE, "after the TX start");
    end
    bank = reset_bank();
    commit_now(bank);
    clear_status();

    // Reset returns every AoA register to its reset value
    wr(A_AOA_CFG, 32'h0000_0101);
    wr(A_AOA_CAL, 32'h0000_0202);
    wr(A_AOA_CAL_CTRL, 32'h0000_0042);
    cal_done_at(cyc + 1, 16'h0303, 8'h04, 1'b0);
    rx_aoa_at(cyc + 1, random_aoa());
    bank.aoa_mode = 1'b1;
    commit_now(bank);
    reset_dut();
    rd_check(A_AOA_CFG, 32'h0000_8000, "AOA_CFG after a reset");
    rd_check(A_AOA_CAL, 32'h0, "AOA_CAL after a reset");
    rd_check(A_AOA_CAL_CTRL, 32'h0, "AOA_CAL_CTRL after a reset");
    rd_check(A_AOA_CAL_RES, 32'h0, "AOA_CAL_RES after a reset");
    rd_check(A_RX_AOA, 32'h0, "RX_AOA after a reset");
    rd_check(A_RX_AOA_INFO, 32'h0, "RX_AOA_INFO after a reset");
    rd_check(A_IRQ_STATUS, 32'h0, "IRQ_STATUS after a reset");
    rd_check(A_ACT_BASE, frame_word(reset_bank()), "ACT_FRAME_CFG after a reset");
    check(aoa_ctrl.spacing == 16'h8000 && aoa_ctrl.cal_phase == '0 && !aoa_ctrl.cal_load
            && aoa_ctrl.cal_log2n == '0 && !cfg.aoa_mode, "AoA outputs after a reset");
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================
  initial begin
    string test_name;
    if (!$value$plusargs("test=%s", test_name)) test_name = "all";
    bank_model = reset_bank();
    @(negedge clk);
    wait_clocks(3);
    rst_n = 1'b1;
    wait_clocks(2);

    if (test_name == "regs" || test_name == "all") test_regs();
    if (test_name == "tx" || test_name == "all") begin
      reset_dut();
      test_tx();
    end
    if (test_name == "commit" || test_name == "all") begin
      reset_dut();
      test_commit();
    end
    if (test_name == "rx" || test_name == "all") begin
      reset_dut();
      test_rx();
    end
    if (test_name == "late" || test_name == "all") begin
      reset_dut();
      test_late();
    end
    if (test_name == "rx_stop" || test_name == "all") begin
      reset_dut();
      test_rx_stop();
    end
    if (test_name == "reset" || test_name == "all") begin
      reset_dut();
      test_reset();
    end
    if (test_name == "corner" || test_name == "all") begin
      reset_dut();
      test_corner();
    end
    if (test_name == "limits" || test_name == "all") begin
      reset_dut();
      test_limits();
    end
    if (test_name == "cir" || test_name == "all") begin
      reset_dut();
      test_cir();
    end
    if (test_name == "sts" || test_name == "all") begin
      reset_dut();
      test_sts();
    end
    if (test_name == "aoa" || test_name == "all") begin
      reset_dut();
      test_aoa();
    end
    if (test_name == "random" || test_name == "all") begin
      reset_dut();
      test_random();
    end

    wait_clocks(5);
    $display("%0d checks, %0d errors", checks, errors);
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else begin
      $display("TEST FAILED");
      $fatal(1, "%0d checks failed", errors);
    end
    $finish;
  end

endmodule
