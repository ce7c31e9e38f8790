// =============================================================================
// tb_top.sv : two-device testbench and top-level tests
// =============================================================================

module tb_top #(
    parameter int GROUP = 0
);

  timeunit 1ns;
  timeprecision 1ps;

  // Test groups, one simulator build each (tb_top_groups.sv); any other
  // GROUP runs the transmit, receive and register tests
  localparam int GROUP_STS = 1;
  localparam int GROUP_AOA = 2;

  import mub_tb_regs_pkg::*;
  import mub_tb_pkg::*;

  `include "mub_tb_bench.svh"

  // ===========================================================================
  // Settings from plusargs
  // ===========================================================================
  string           vec_dir;
  string           vec_list;
  real             delay_ns;
  real             snr_db;
  bit              use_snr;
  int              taps;
  real             decay_ns;
  bit              use_channel;
  string           cover_list;
  string           profile;

  initial begin
    read_bench_settings();
    if (!$value$plusargs("vec_dir=%s", vec_dir)) vec_dir = ".";
    if (!$value$plusargs("vecs=%s", vec_list)) vec_list = "";
    if (!$value$plusargs("delay_ns=%f", delay_ns)) delay_ns = -1.0;
    use_snr = $value$plusargs("snr_db=%f", snr_db);
    if (!$value$plusargs("taps=%d", taps)) taps = 1;
    if (!$value$plusargs("decay_ns=%f", decay_ns)) decay_ns = 5.0;
    if (!$value$plusargs("channel=%d", use_channel)) use_channel = 1'b0;
    if (!$value$plusargs("cover=%s", cover_list)) cover_list = "";
    if (!$value$plusargs("profile=%s", profile)) profile = "";
  end

  // ===========================================================================
  // Environment
  // ===========================================================================
  function automatic void build_env();
    build_agents();

    // channel d carries the other device's DAC to device d's ADC
    for (int d = 0; d < DEVICES; d++) begin
      mub_tb_rng ch_rng;
      real       first;
      string     dump_path;
      ch_rng     = new_channel(d);
      first      = delay_ns >= 0.0 ? delay_ns : 20.0 + 10.0 * ch_rng.uniform();
      if (profile == "first_path") begin
        // weak first path 6 dB below and 10 ns ahead of the strongest
        channel[d].clear_taps();
        channel[d].add_tap(first, 0.5, 2.0 * PI * ch_rng.uniform());
        channel[d].add_tap(first + 10.0, 1.0, 2.0 * PI * ch_rng.uniform());
        channel[d].normalise();
      end else if (taps <= 1) begin
        channel[d].clear_taps();
        channel[d].add_tap(first, 1.0, 2.0 * PI * ch_rng.uniform());
      end else begin
        channel[d].exponential(taps, first, 2.0, decay_ns);
      end
      set_channel_offsets(d);
      if (use_snr) channel[d].set_snr(snr_db);
      if (use_channel)
        foreach (channel[d].tap_delay[t])
          note($sformatf("channel to %s: tap %0d at %.3f ns, power %.3f", name_of(d), t,
                         channel[d].tap_delay[t], channel[d].tap_re[t] ** 2
                         + channel[d].tap_im[t] ** 2));
      front[d] = new(name_of(d), vifs[d], use_channel ? channel[d] : null);
      if ($value$plusargs(d == 0 ? "adc_dump_a=%s" : "adc_dump_b=%s", dump_path))
        front[d].dump_to(dump_path);
    end
  endfunction


  // ===========================================================================
  // Checkers run in every test
  // ===========================================================================
  // Every RX packet is whole with good checks, or flagged.
  task automatic rx_checker(int d, ref mub_tb_rx_pkt checked[$]);
    mub_tb_rx_pkt pkt;
    forever begin
      wait_clock(d);
      while (sink[d].packets.size() > 0) begin
        pkt = sink[d].packets.pop_front();
        cover_hit($sformatf("rx_rate_%0d", pkt.rate()));
        for (int f = 0; f < 7; f++) if (pkt.flags()[f]) cover_hit($sformatf("rx_flag_%0d", f));
        check_rx_format(name_of(d), pkt, mac[d].sts_used, mac[d].aoa_used);

        // a frame lasts at most about 790,000 clocks before its packet ends
        if (!mac[d].generation_in_force(pkt.generation(),
                                        pkt.end_cycle > 800_000 ? pkt.end_cycle - 800_000 : 0,
                                        pkt.end_cycle))
          fail($sformatf("%s RX packet: generation %0d was not in force during the frame",
                         name_of(d), pkt.generation()));
        checked.push_back(pkt);
      end
    end
  endtask

  mub_tb_rx_pkt rx_done_a[$];
  mub_tb_rx_pkt rx_done_b[$];

  // a commit requested during a frame applies at its end
  task automatic frame_end_watch(int d);
    int seen;
    seen = 0;
    forever begin
      wait_clock(d);
      if (mon[d].frame_count != seen) begin
        seen = mon[d].frame_count;
        mac[d].frame_ended();
      end
      if (!vifs[d].rst_n) mac[d].tx_busy = 1'b0;
    end
  endtask

  // ===========================================================================
  // Common steps
  // ===========================================================================
  task automatic configure(int d, int rate, int mhr_len, int n_rep, int antenna = 0);
    mac[d].shadow.rate           = rate;
    mac[d].shadow.mhr_len        = mhr_len;
    mac[d].shadow.n_rep          = n_rep;
    mac[d].shadow.antenna        = antenna;
    mac[d].shadow.carrier_halves = int'(carrier_ratio * 2.0);
    mac[d].write_shadow();
    mac[d].commit();
  endtask

  function automatic mub_tb_tx_vec load_vec(string name);
    mub_tb_tx_vec vec;
    vec = new({vec_dir, "/", name});
    if (!vec.load()) begin
      $display("TEST FAILED");
      $fatal(1, "vector set %s unreadable", name);
    end
    return vec;
  endfunction

  function automatic void vec_names(ref string names[$]);
    split_list(vec_list, names);
    if (names.size() == 0) begin
      $display("TEST FAILED");
      $fatal(1, "no vector sets given (+vecs=)");
    end
  endfunction

  // frame length in clocks, with room for the pipeline
  function automatic int frame_clocks(mub_tb_tx_vec vec);
    return vec.samples / 3 + 2000;
  endfunction

  // Send the vector's packet, start it now and compare the DAC and status.
  // With mid_commit set, a commit is requested while the frame is on the
  // DAC. It must stay pending until the frame ends, and the frame must
  // report the generation in force at its start.
  task automatic send_and_check(int d, mub_tb_tx_vec vec, bit mid_commit = 0);
    mub_tb_dac_frame frame;
    logic [31:0]     status;
    configure(d, vec.rate, vec.mhr_len, vec.n_rep);
    src[d].send_vec(vec);
    repeat (rng.range(1, 20)) wait_clock(d);
    mac[d].tx_start(vec.mhr_len + vec.payload_len);
    if (mid_commit) begin
      while (vifs[d].dac_valid === 3'b000) wait_clock(d);
      mac[d].shadow.n_cir        = 2 * rng.range(1, 4);
      mac[d].shadow.ant_delay[0] = 16'(rng.next());
      mac[d].write_shadow();
      mac[d].commit(1'b0);
      apb[d].read(REG_STATUS, status);
      if (vifs[d].dac_valid !== 3'b000) begin
        cover_hit("commit_in_tx_frame");
        if (!status[STATUS_PENDING])
          fail($sformatf("%s: commit applied during a frame", name_of(d)));
      end
    end
    mon[d].wait_frame(frame_clocks(vec), frame);
    void'(compare_dac(name_of(d), frame, vec));
    if (frame != null && frame.first_lane != 0)
      fail($sformatf("%s: immediate frame opens on lane %0d", name_of(d), frame.first_lane));
    mac[d].check_tx_status(frame, vec.sfd_offset);
    if (mid_commit) mac[d].wait_commit_applied();
  endtask

  // A programmed time whose frame opens on the given lane, lead clocks or
  // more from now. Lane-0 indices step by three from the present clock's.
  function automatic logic [39:0] time_for_lane(int d, int lead, int lane, int sfd_offset);
    logic [33:0] first;
    first = vifs[d].dev_time[39:6] + 34'(3 * lead + lane);
    return {first + 34'(sfd_offset), 6'd0};
  endfunction

  // ===========================================================================
  // Tests
  // ===========================================================================
  // Immediate frames from the model's vectors, compared sample by sample.
  task automatic test_tx_vectors();
    string names[$];
    vec_names(names);
    foreach (names[i]) begin
      mub_tb_tx_vec vec;
      vec = load_vec(names[i]);
      note($sformatf("frame %s: rate %0d, MAC header %0d, payload %0d, N_rep %0d", names[i],
                     vec.rate, vec.mhr_len, vec.payload_len, vec.n_rep));
      send_and_check(0, vec, rng.chance(0.5));
    end
  endtask

  // Delayed frames: the SFD reference leaves the DAC at the programmed time
  // on the vector's lane, with the antenna port alternating. Bits 5:0 of the
  // programmed time are filled at random and must be ignored.
  task automatic test_tx_delayed();
    string names[$];
    vec_names(names);
    foreach (names[i]) begin
      mub_tb_tx_vec    vec;
      mub_tb_dac_frame frame;
      logic [39:0]     when;
      int              antenna;
      vec     = load_vec(names[i]);
      antenna = i % 2;
      mac[0].shadow.ant_delay[0] = 16'(rng.next());
      mac[0].shadow.ant_delay[1] = 16'(rng.next());
      configure(0, vec.rate, vec.mhr_len, vec.n_rep, antenna);
      src[0].send_vec(vec);
      when      = time_for_lane(0, 1500, vec.lane, vec.sfd_offset);
      when[5:0] = 6'(rng.next());
      note($sformatf("delayed frame %s at %h, lane %0d, antenna %0d", names[i], when, vec.lane,
                     antenna));
      mac[0].tx_start_at(when, vec.mhr_len + vec.payload_len);
      mon[0].wait_frame(frame_clocks(vec) + 3000, frame);
      void'(compare_dac("A", frame, vec));
      if (frame != null) begin
        if (frame.sample_time(vec.sfd_offset) !== {when[39:6], 6'd0})
          fail($sformatf("SFD reference at the DAC at %h, programmed %h",
                         frame.sample_time(vec.sfd_offset), when));
        if (frame.first_lane != vec.lane)
          fail($sformatf("delayed frame opens on lane %0d, expected %0d", frame.first_lane,
                         vec.lane));
        if (frame.ant_sel !== 1'(antenna))
          fail($sformatf("antenna select %b during the frame, port %0d", frame.ant_sel, antenna));
      end
      mac[0].check_tx_status(frame, vec.sfd_offset);
    end
  endtask

  // A start programmed in the past or inside the pipeline lead is not sent,
  // reports late with its programmed time and leaves the next frame intact.
  task automatic test_tx_late();
    string           names[$];
    mub_tb_tx_vec    vec;
    mub_tb_dac_frame frame;
    logic [39:0]     when;
    int              octets;
    vec_names(names);
    vec    = load_vec(names[0]);
    octets = vec.mhr_len + vec.payload_len;
    configure(0, vec.rate, vec.mhr_len, vec.n_rep);

    // one packet for each late start and one for the frame that follows
    repeat (3) src[0].send_vec(vec);
    when = dev_a.dev_time - 40'(192 * 1000);
    mac[0].tx_start_at(when, octets, TXR_LATE);
    mac[0].check_tx_status(null, 0);
    when = dev_a.dev_time + 40'(64 * vec.sfd_offset + 192 * 3);
    mac[0].tx_start_at(when, octets, TXR_LATE);
    mac[0].check_tx_status(null, 0);
    if (mon[0].frames.size() != 0 || mon[0].current != null)
      fail("a late delayed start reached the DAC");

    mac[0].tx_start(octets);
    mon[0].wait_frame(frame_clocks(vec), frame);
    void'(compare_dac("A", frame, vec));
    mac[0].check_tx_status(frame, vec.sfd_offset);
  endtask

  // The device time wraps between a delayed frame's first sample and its
  // SFD reference.
  task automatic test_tx_wrap();
    string           names[$];
    mub_tb_tx_vec    vec;
    mub_tb_dac_frame frame;
    logic [39:0]     when;
    logic [39:0]     near_end;
    vec_names(names);
    vec = load_vec(names[0]);
    configure(0, vec.rate, vec.mhr_len, vec.n_rep);
    src[0].send_vec(vec);

    near_end = 40'h0 - 40'(192 * 4000);
    mac[0].load_time(near_end);
    @(posedge dev_a.clk);
    when = time_for_lane(0, 1500, vec.lane, vec.sfd_offset);
    if (time_diff(when, 40'h0) <= 0 || time_diff(when, 40'h0) >= 64 * longint'(vec.sfd_offset))
      fail($sformatf("wrap test: programmed time %h does not straddle the wrap", when));
    mac[0].tx_start_at(when, vec.mhr_len + vec.payload_len);
    mon[0].wait_frame(frame_clocks(vec) + 6000, frame);
    void'(compare_dac("A", frame, vec));
    if (frame != null) begin
      if (frame.sample_time(vec.sfd_offset) !== {when[39:6], 6'd0})
        fail($sformatf("SFD reference at the DAC at %h, programmed %h across the wrap",
                       frame.sample_time(vec.sfd_offset), when));
      if (frame.start_time < near_end) fail("wrap test: the frame opened after the wrap");
      else cover_hit("tx_time_wrap");
    end
    mac[0].check_tx_status(frame, vec.sfd_offset);
  endtask

  // Oversize, short and over-long packets and a start with no packet, then a
  // good frame.
  task automatic test_tx_bad_length();
    string           names[$];
    mub_tb_tx_vec    vec;
    byte unsigned    data[$];
    int              ready_low;
    vec_names(names);
    vec = load_vec(names[0]);

    // over 1,516 octets: cut on write with TREADY held high
    configure(0, vec.rate, 0, vec.n_rep);
    data.delete();
    for (int i = 0; i < 2100; i++) data.push_back(8'(rng.next()));
    ready_low = src[0].stall_clocks;
    src[0].send_octets(data);
    ready_low = src[0].stall_clocks - ready_low;
    if (ready_low > 0)
      fail($sformatf("TREADY low for %0d clocks on an oversize packet", ready_low));
    mac[0].tx_start(1516, TXR_BAD_LEN);
    mac[0].check_tx_status(null, 0);

    // shorter than the MAC header, and 1,501 octets past it
    configure(0, vec.rate, 8, vec.n_rep);
    data.delete();
    for (int i = 0; i < 7; i++) data.push_back(8'(rng.next()));
    src[0].send_octets(data);
    mac[0].tx_start(7, TXR_BAD_LEN);
    mac[0].check_tx_status(null, 0);
    data.delete();
    for (int i = 0; i < 8 + 1501; i++) data.push_back(8'(rng.next()));
    src[0].send_octets(data);
    mac[0].tx_start(8 + 1501, TXR_BAD_LEN);
    mac[0].check_tx_status(null, 0);

    // no packet at all
    mac[0].tx_start(0, TXR_NO_PACKET);
    mac[0].check_tx_status(null, 0);
    if (mon[0].frames.size() != 0 || mon[0].current != null)
      fail("a refused start reached the DAC");

    send_and_check(0, vec);
  endtask

  // A commit between writing a packet and starting it changes the MAC header
  // length. The length is judged against the bank in force at the start.
  task automatic test_tx_commit_length();
    string           names[$];
    mub_tb_tx_vec    vec;
    mub_tb_dac_frame frame;
    int              octets;
    vec_names(names);
    vec    = load_vec(names[0]);
    octets = vec.mhr_len + vec.payload_len;
    if (octets >= 16)
      fail("commit-length test needs a packet of under 16 octets");

    // good under the old bank, short under the new one
    configure(0, vec.rate, vec.mhr_len, vec.n_rep);
    src[0].send_vec(vec);
    configure(0, vec.rate, octets + 1, vec.n_rep);
    mac[0].tx_start(octets, TXR_BAD_LEN);
    mac[0].check_tx_status(null, 0);

    // short under the old bank, good under the new one
    src[0].send_vec(vec);
    configure(0, vec.rate, vec.mhr_len, vec.n_rep);
    mac[0].tx_start(octets);
    mon[0].wait_frame(frame_clocks(vec), frame);
    void'(compare_dac("A", frame, vec));
    mac[0].check_tx_status(frame, vec.sfd_offset);
  endtask

  // Reset in mid-frame, then an APB access and a TX beat in the first clock
  // after reset ends, then a whole frame.
  task automatic test_tx_reset();
    string           names[$];
    mub_tb_tx_vec    vec;
    mub_tb_dac_frame frame;
    bit              accepted;
    logic [31:0]     cfg_word;
    vec_names(names);
    vec = load_vec(names[0]);
    configure(0, vec.rate, vec.mhr_len, vec.n_rep);
    src[0].send_vec(vec);
    mac[0].tx_start(vec.mhr_len + vec.payload_len);
    while (dev_a.dac_valid === 3'b000) @(posedge dev_a.clk);
    repeat (rng.range(10, vec.samples / 3 - 10)) @(posedge dev_a.clk);

    // reset for a random number of clocks
    if (dev_a.dac_valid !== 3'b000) cover_hit("reset_in_tx_frame");
    dev_a.rst_n <= 1'b0;
    repeat (rng.range(1, 20)) @(posedge dev_a.clk);
    mon[0].frames.delete();
    mac[0].reset_model();
    mac[0].shadow.rate           = vec.rate;
    mac[0].shadow.mhr_len        = vec.mhr_len;
    mac[0].shadow.n_rep          = vec.n_rep;
    mac[0].shadow.carrier_halves = int'(carrier_ratio * 2.0);
    cfg_word = frame_cfg_word(mac[0].shadow);

    // setup phase in the clock in which reset rises
    dev_a.rst_n   <= 1'b1;
    dev_a.psel    <= 1'b1;
    dev_a.penable <= 1'b0;
    dev_a.pwrite  <= 1'b1;
    dev_a.paddr   <= REG_FRAME_CFG;
    dev_a.pwdata  <= cfg_word;
    dev_a.pstrb   <= 4'hF;
    @(posedge dev_a.clk);
    if (dev_a.tx_tready !== 1'b0) fail("TX TREADY high in the clock in which reset rises");
    if (dev_a.pready !== 1'b0) fail("PREADY high in the clock in which reset rises");

    // access phase and first beat in the first clock after
    dev_a.penable   <= 1'b1;
    dev_a.tx_tvalid <= 1'b1;
    dev_a.tx_tdata  <= vec.beat_data[0];
    dev_a.tx_tkeep  <= vec.beat_keep[0];
    dev_a.tx_tlast  <= vec.beat_last[0];
    @(posedge dev_a.clk);
    if (dev_a.pready !== 1'b1) fail("APB access not accepted in the first clock after reset");
    if (dev_a.pslverr !== 1'b0) fail("PSLVERR on the first access after reset");
    if (dev_a.tx_tready !== 1'b1) fail("TX beat not accepted in the first clock after reset");
    if (dev_a.pready === 1'b1 && dev_a.tx_tready === 1'b1) cover_hit("access_after_reset");
    dev_a.psel      <= 1'b0;
    dev_a.penable   <= 1'b0;
    dev_a.tx_tvalid <= 1'b0;

    // the monitor has closed the frame cut by reset by now
    mon[0].frames.delete();

    // rest of the packet and the frame
    for (int i = 1; i < vec.beat_data.size(); i++)
      src[0].beat(vec.beat_data[i], vec.beat_keep[i], vec.beat_last[i], 1'b0, accepted);
    apb[0].read_expect(REG_ID, ID_VALUE);
    apb[0].read_expect(REG_FRAME_CFG, cfg_word);
    apb[0].read_expect(REG_ACT_FRAME_CFG, FRAME_CFG_RESET);
    apb[0].read_expect(REG_STATUS, 32'(GENERATION_RESET) << STATUS_GEN_LSB,
                       32'hFF << STATUS_GEN_LSB);
    mac[0].write_shadow();
    mac[0].commit();
    mac[0].tx_start(vec.mhr_len + vec.payload_len);
    mon[0].wait_frame(frame_clocks(vec), frame);
    void'(compare_dac("A", frame, vec));
    mac[0].check_tx_status(frame, vec.sfd_offset);
  endtask

  // Abort in mid-frame and while a delayed start waits. The DAC stops, the
  // record says ABORTED, a queued packet is kept and sent bit-exact next.
  task automatic test_tx_abort();
    string           names[$];
    mub_tb_tx_vec    vec;
    mub_tb_dac_frame frame;
    logic [31:0]     value;
    logic [39:0]     when;
    longint unsigned abort_cycle;
    int              octets;
    vec_names(names);
    vec    = load_vec(names[0]);
    octets = vec.mhr_len + vec.payload_len;
    configure(0, vec.rate, vec.mhr_len, vec.n_rep);
    apb[0].write(REG_IRQ_ENABLE, 32'h0000_0100);

    // two packets, the first aborted on air
    src[0].send_vec(vec);
    src[0].send_vec(vec);
    mac[0].tx_start(octets);
    while (dev_a.dac_valid === 3'b000) @(posedge dev_a.clk);
    repeat (rng.range(1, vec.samples / 3 - 50)) @(posedge dev_a.clk);
    mac[0].expected[$].expect_result = TXR_ABORTED;
    mac[0].abort();
    abort_cycle = dev_a.cycle;
    mon[0].wait_frame(8, frame);
    if (frame == null) fail("DAC still sending 8 clocks after an abort");
    else if (frame.end_cycle > abort_cycle + 3)
      fail($sformatf("DAC stopped %0d clocks after the abort's access clock",
                     frame.end_cycle - abort_cycle));
    else cover_hit("abort_in_tx_frame");

    // TX_SEND ends in the abort's access clock, so RF may drop first
    if (frame != null && frame.rf_low_clocks > 0 && frame.rf_low_first <= abort_cycle)
      fail($sformatf("RF transmit enable low in %0d clocks of the aborted frame", frame.rf_low_clocks));
    mac[0].check_tx_status(null, 0);
    apb[0].read(REG_IRQ_STATUS, value);
    if (!value[8]) fail("IRQ_STATUS.ABORT not set after an abort");
    if (dev_a.irq !== 1'b1) fail("IRQ low with the enabled ABORT status set");
    apb[0].write(REG_IRQ_STATUS, 32'h0000_0100);
    apb[0].read_expect(REG_STATUS, STATE_IDLE | 1 << STATUS_PKT_READY,
                       32'h7 | 1 << STATUS_PKT_READY);

    // a delayed start aborted while it waits drops the second packet, and
    // its record carries the count of the drop's result
    when = time_for_lane(0, 5000, 0, vec.sfd_offset);
    mac[0].tx_start_at(when, octets, TXR_ABORTED);
    repeat (50) @(posedge dev_a.clk);
    apb[0].read_expect(REG_STATUS, STATE_TX_WAIT, 32'h7);
    mac[0].abort();
    mac[0].check_tx_status(null, 0);
    repeat (5000 + vec.sfd_offset / 3) @(posedge dev_a.clk);
    if (mon[0].frames.size() != 0 || mon[0].current != null)
      fail("an aborted delayed start reached the DAC");
    apb[0].write(REG_IRQ_STATUS, 32'h0000_0100);
    apb[0].read_expect(REG_STATUS, STATE_IDLE, 32'h7 | 1 << STATUS_PKT_READY);

    // the next packet is whole
    send_and_check(0, vec);
  endtask

  // Start one frame on device A and return once its DAC has sent the given
  // number of samples.
  task automatic start_frame_until(mub_tb_tx_vec vec, int samples_sent);
    configure(0, vec.rate, vec.mhr_len, vec.n_rep);
    src[0].send_vec(vec);
    mac[0].tx_start(vec.mhr_len + vec.payload_len);
    while (mon[0].current == null || mon[0].current.re.size() < samples_sent)
      @(posedge dev_a.clk);
  endtask

  // finish device A's frame and its status
  task automatic finish_frame(mub_tb_tx_vec vec);
    mub_tb_dac_frame frame;
    mon[0].wait_frame(frame_clocks(vec), frame);
    void'(compare_dac("A", frame, vec));
    mac[0].check_tx_status(frame, vec.sfd_offset);
  endtask

  task automatic wait_rx_packet(int limit, output mub_tb_rx_pkt pkt);
    int count;
    count = 0;
    pkt   = null;
    while (rx_done_b.size() == 0 && count < limit) begin
      @(posedge dev_b.clk);
      count++;
    end
    if (rx_done_b.size() > 0) pkt = rx_done_b.pop_front();
  endtask

  // Abort device B in mid-payload: the open packet closes with the ABORTED
  // flag and, with RX_REARM set, B listens again within 333 clocks.
  task automatic test_rx_abort();
    string           names[$];
    mub_tb_tx_vec    vec;
    mub_tb_rx_pkt    pkt;
    logic [31:0]     status;
    logic [31:0]     irq_status;
    int              wait_clocks;
    vec_names(names);
    vec = load_vec(names[0]);
    mac[1].shadow.rx_rearm = 1'b1;
    configure(1, 3, 0, 16);
    mac[1].rx_start();

    // the header ends well before the midpoint of the payload
    start_frame_until(vec, vec.sfd_offset + (vec.samples - vec.sfd_offset) / 2);
    apb[1].read(REG_IRQ_STATUS, irq_status);
    apb[1].read(REG_STATUS, status);
    note($sformatf("B before the abort: state %0d, IRQ_STATUS %h", status[2:0], irq_status));
    if (!irq_status[3]) fail("B had not found the SFD by the middle of the payload");
    mac[1].abort();
    wait_clocks = 0;
    while (dev_b.rf_rx_en !== 1'b1 && wait_clocks < 400) begin
      @(posedge dev_b.clk);
      wait_clocks++;
    end
    if (wait_clocks > 333)
      fail($sformatf("B re-armed %0d clocks after the abort's access clock", wait_clocks));
    else cover_hit("rx_rearm_after_abort");
    apb[1].read(REG_STATUS, status);
    if (status[2:0] != STATE_LISTEN)
      fail($sformatf("B in state %0d after an abort with RX_REARM", status[2:0]));
    finish_frame(vec);

    wait_rx_packet(20000, pkt);
    if (pkt == null && irq_status[3]) fail("no packet from B for the frame aborted after its SFD");
    else if (!pkt.flags()[4]) fail($sformatf("aborted RX packet with flags %h", pkt.flags()));
    else cover_hit("rx_abort_in_frame");
  endtask

  // Reset device B in mid-frame, then an APB access and a one-beat TX packet
  // in its first clock after reset, then a whole frame received.
  task automatic test_rx_reset();
    string           names[$];
    mub_tb_tx_vec    vec;
    mub_tb_rx_pkt    pkt;
    logic [31:0]     cfg_word;
    vec_names(names);
    vec = load_vec(names[0]);
    configure(1, 3, 0, 16);
    mac[1].rx_start();
    start_frame_until(vec, vec.sfd_offset + rng.range(0, vec.samples - vec.sfd_offset - 1));

    if (dev_b.rf_rx_en === 1'b1) cover_hit("reset_in_rx_frame");
    dev_b.rst_n <= 1'b0;
    repeat (rng.range(2, 20)) @(posedge dev_b.clk);
    mac[1].reset_model();
    mac[1].shadow.carrier_halves = int'(carrier_ratio * 2.0);
    cfg_word = rf_cfg_word(mac[1].shadow);

    // setup phase in the clock in which reset rises
    dev_b.rst_n   <= 1'b1;
    dev_b.psel    <= 1'b1;
    dev_b.penable <= 1'b0;
    dev_b.pwrite  <= 1'b1;
    dev_b.paddr   <= REG_RF_CFG;
    dev_b.pwdata  <= cfg_word;
    dev_b.pstrb   <= 4'hF;
    @(posedge dev_b.clk);
    if (dev_b.pready !== 1'b0) fail("B: PREADY high in the clock in which reset rises");

    // access phase and a one-beat packet in the first clock after
    dev_b.penable   <= 1'b1;
    dev_b.tx_tvalid <= 1'b1;
    dev_b.tx_tdata  <= 32'(rng.next());
    dev_b.tx_tkeep  <= 4'hF;
    dev_b.tx_tlast  <= 1'b1;
    @(posedge dev_b.clk);
    if (dev_b.pready !== 1'b1) fail("B: APB access not accepted in the first clock after reset");
    if (dev_b.tx_tready !== 1'b1) fail("B: TX beat not accepted in the first clock after reset");
    if (dev_b.pready === 1'b1 && dev_b.tx_tready === 1'b1) cover_hit("access_after_rx_reset");
    dev_b.psel      <= 1'b0;
    dev_b.penable   <= 1'b0;
    dev_b.tx_tvalid <= 1'b0;
    apb[1].read_expect(REG_RF_CFG, cfg_word);
    apb[1].read_expect(REG_STATUS, 32'(1) << STATUS_PKT_READY);

    // no packet for the interrupted frame, then a good one
    finish_frame(vec);
    wait_rx_packet(5000, pkt);
    if (pkt != null) fail("B delivered a packet for a frame cut by its reset");
    configure(1, 3, 0, 16);
    mac[1].rx_start();
    repeat (100) @(posedge dev_b.clk);
    send_and_check(0, vec);
    wait_rx_packet(20000, pkt);
    if (pkt == null) fail("no packet from B after its reset");
    else if (pkt.flags() != 0) fail($sformatf("packet after B's reset has flags %h", pkt.flags()));
    else check_estimate(apb[1], channel[1], "frame after B's reset", mac[1].active.n_cir);
  endtask

  // Timed commits: one while idle applies when its time is reached, and one
  // that falls due during a transmit frame waits for the frame's end.
  task automatic test_commit_timed();
    string           names[$];
    mub_tb_tx_vec    vec;
    mub_tb_dac_frame frame;
    logic [31:0]     status;
    logic [39:0]     when;
    logic [39:0]     seen;
    longint          late;
    vec_names(names);
    vec = load_vec(names[0]);
    configure(0, vec.rate, vec.mhr_len, vec.n_rep);
    apb[0].write(REG_IRQ_ENABLE, 32'h0000_0080);
    apb[0].write(REG_IRQ_STATUS, 32'h0000_03FF);

    // idle: nothing changes before the time, the COMMIT interrupt soon after
    mac[0].shadow.n_cir        = 4;
    mac[0].shadow.ant_delay[1] = 16'(rng.next());
    mac[0].write_shadow();
    when      = dev_a.dev_time + 40'(192 * rng.range(2000, 4000));
    when[5:0] = 6'(rng.next());
    mac[0].commit_at(when);
    apb[0].read(REG_STATUS, status);
    if (!status[STATUS_PENDING] || !status[STATUS_TIMED])
      fail($sformatf("STATUS %h after a timed commit request", status));
    while (dev_a.irq !== 1'b1 && time_diff(dev_a.dev_time, when) < 192 * 100)
      @(posedge dev_a.clk);
    seen = dev_a.dev_time;
    late = time_diff(seen, {when[39:6], 6'd0});
    if (dev_a.irq !== 1'b1) fail("no COMMIT interrupt within 100 clocks of the commit time");
    else if (late < 0) fail($sformatf("timed commit applied %0d time units early", -late));
    else if (late > 192 * 6)
      fail($sformatf("COMMIT interrupt %0d clocks after the commit time", late / 192));
    else cover_hit("commit_timed_idle");
    mac[0].apply_pending();
    mac[0].wait_commit_applied();
    apb[0].write(REG_IRQ_STATUS, 32'h0000_0080);

    // due in mid-frame: applied only after the frame, which keeps its generation
    src[0].send_vec(vec);
    mac[0].tx_start(vec.mhr_len + vec.payload_len);
    while (dev_a.dac_valid === 3'b000) @(posedge dev_a.clk);
    mac[0].shadow.n_cir = 6;
    mac[0].write_shadow();
    mac[0].commit_at(dev_a.dev_time + 40'(192 * 200));
    repeat (400) @(posedge dev_a.clk);
    apb[0].read(REG_STATUS, status);
    if (dev_a.dac_valid !== 3'b000) begin
      cover_hit("commit_timed_in_frame");
      if (!status[STATUS_PENDING]) fail("a timed commit due in mid-frame was applied in the frame");
    end
    mon[0].wait_frame(frame_clocks(vec), frame);
    void'(compare_dac("A", frame, vec));
    mac[0].check_tx_status(frame, vec.sfd_offset);
    mac[0].wait_commit_applied();
  endtask

  // Register port at the top level: reset values, error responses and a
  // write that is refused leaving its register unchanged.
  task automatic test_regs();
    logic [31:0] data;
    bit          error_seen;
    for (int d = 0; d < DEVICES; d++) begin
      apb[d].read_expect(REG_ID, ID_VALUE);
      apb[d].read_expect(REG_FRAME_CFG, FRAME_CFG_RESET);
      apb[d].read_expect(REG_RF_CFG, RF_CFG_RESET);
      apb[d].read_expect(REG_ACT_FRAME_CFG, FRAME_CFG_RESET);
      apb[d].read_expect(REG_ACT_RF_CFG, RF_CFG_RESET);
      apb[d].read_expect(REG_STATUS, 32'h0);
      apb[d].read_expect(REG_CMD, 32'h0);
      apb[d].read_expect(REG_TXS_INFO, 32'h0);

      // no register at 0x06C or 0xFFC, and ID is read-only
      apb[d].read(12'h06C, data, 1'b1);
      if (data !== 32'h0) fail($sformatf("%s: read data %h with PSLVERR", name_of(d), data));
      apb[d].read(12'hFFC, data, 1'b1);
      apb[d].write(12'hFFC, 32'hFFFF_FFFF, 1'b1);
      apb[d].write(REG_ID, 32'h0, 1'b1);
      apb[d].read_expect(REG_ID, ID_VALUE);
      cover_hit("apb_error_response");

      // byte strobes on a shadow register
      apb[d].access(1'b1, REG_FRAME_CFG, 32'h0F0F_0F15, 4'b0001, data, error_seen);
      if (error_seen) fail($sformatf("%s: PSLVERR on a strobed write", name_of(d)));
      apb[d].read_expect(REG_FRAME_CFG, {FRAME_CFG_RESET[31:8], 8'h15});
    end
  endtask

  // Device A transmits through the channel and device B delivers the packet.
  task automatic test_loopback();
    string       names[$];
    bit          continuous;
    logic [31:0] status;
    logic [31:0] counts;
    vec_names(names);
    if (!$value$plusargs("rx_continuous=%d", continuous)) continuous = 1'b1;
    mac[1].shadow.rx_continuous = continuous;
    configure(1, 3, 0, 16);
    mac[1].rx_start();
    foreach (names[i]) begin
      mub_tb_tx_vec    vec;
      mub_tb_rx_pkt    pkt;
      byte unsigned    payload[$];
      byte unsigned    got[$];
      int              wait_clocks;
      vec = load_vec(names[i]);
      note($sformatf("loopback %s: rate %0d, payload %0d", names[i], vec.rate, vec.payload_len));
      if (vec.model_decode == 0)
        fail($sformatf("loopback %s: the reference receiver cannot decode this frame", names[i]));
      if (!continuous && i > 0) mac[1].rx_start();
      send_and_check(0, vec);

      // the receive pipeline drains about 2,500 clocks after the last sample
      wait_clocks = 0;
      while (rx_done_b.size() == 0 && wait_clocks < 20000) begin
        @(posedge dev_b.clk);
        wait_clocks++;
      end
      apb[1].read(REG_STATUS, status);
      apb[1].read(REG_RX_COUNTS, counts);
      note($sformatf("B after %s: state %0d, RX counts %h, gain word %0d", names[i],
                     status[2:0], counts, dev_b.gain));
      if (rx_done_b.size() == 0) begin
        fail($sformatf("loopback %s: no packet from B", names[i]));
        continue;
      end
      pkt = rx_done_b.pop_front();
      vec.payload(payload);
      got.delete();
      for (int k = vec.mhr_len; k < pkt.octets.size(); k++) got.push_back(pkt.octets[k]);
      if (pkt.flags() != 0) fail($sformatf("loopback %s: flags %h", names[i], pkt.flags()));
      if (pkt.rate() != vec.rate || pkt.mhr_len() != vec.mhr_len
          || pkt.payload_len() != vec.payload_len)
        fail($sformatf("loopback %s: trailer rate %0d, header %0d, payload %0d", names[i],
                       pkt.rate(), pkt.mhr_len(), pkt.payload_len()));
      if (pkt.generation() != mac[1].generation)
        fail($sformatf("loopback %s: trailer generation %0d, receiver bank %0d", names[i],
                       pkt.generation(), mac[1].generation));
      if (pkt.quality() == 0) fail($sformatf("loopback %s: link quality zero", names[i]));
      if (pkt.antenna() != mac[1].active.antenna)
        fail($sformatf("loopback %s: trailer antenna %0d", names[i], pkt.antenna()));
      for (int k = 0; k < vec.mhr_len && k < pkt.octets.size(); k++)
        if (pkt.octets[k] != vec.octets[k])
          fail($sformatf("loopback %s: MAC header octet %0d differs", names[i], k));
      if (got.size() != payload.size())
        fail($sformatf("loopback %s: %0d payload octets, sent %0d", names[i], got.size(),
                       payload.size()));
      else if (got != payload) fail($sformatf("loopback %s: payload octets differ", names[i]));
      if (crc32(got) != vec.crc)
        fail($sformatf("loopback %s: CRC-32 of the delivered payload %h, model %h", names[i],
                       crc32(got), vec.crc));
      if (crc32(payload) != vec.crc)
        fail($sformatf("loopback %s: CRC-32 of the sent payload %h, model %h", names[i],
                       crc32(payload), vec.crc));
      if (taps <= 1 && profile == "")
        check_estimate(apb[1], channel[1], $sformatf("loopback %s", names[i]),
                       mac[1].active.n_cir);
    end
  endtask

  // ===========================================================================
  // Checks of the testbench's own models against known values.
  task automatic test_model_check();
    byte unsigned   text[$];
    mub_tb_rng      check_rng;
    mub_tb_dac_mon  fake;
    mub_tb_channel  path;
    mub_tb_rx_front amp;
    real            sum, sum_sq, value, re, im, ts, t_step, expect_re, expect_im;

    // CRC-32 check value of "123456789"
    for (int c = 49; c <= 57; c++) text.push_back(8'(c));
    if (crc32(text) != 32'hCBF4_3926) fail($sformatf("crc32 check value %h", crc32(text)));

    // normal draws: mean 0 and variance 1 within sampling error
    check_rng = new(seed);
    sum       = 0.0;
    sum_sq    = 0.0;
    for (int i = 0; i < 40000; i++) begin
      value = check_rng.normal();
      sum += value;
      sum_sq += value * value;
    end
    if (sum / 40000.0 > 0.03 || sum / 40000.0 < -0.03 || sum_sq / 40000.0 > 1.04
        || sum_sq / 40000.0 < 0.96)
      fail($sformatf("normal draws: mean %f, variance %f", sum / 40000.0, sum_sq / 40000.0));

    // held samples through the pulse sum to one at every offset
    fake = new("model", dev_a);
    path = new(fake, 0.0, CLOCK_PERIOD_NS, check_rng);
    for (int f = 0; f < 97; f++) begin
      sum = 0.0;
      for (int i = -8; i <= 8; i++) sum += path.pulse_at(real'(f) / 97.0 + real'(i));
      if (sum > 1.0005 || sum < 0.9995)
        fail($sformatf("pulse sum %f at offset %0d/97", sum, f));
    end

    // a step of 10 crosses half height at its start plus the delay
    ts = CLOCK_PERIOD_NS / 3.0;
    for (int s = 0; s < 600; s++) begin
      fake.ring_re[s] = s >= 300 ? 10.0 : 0.0;
      fake.ring_im[s] = 0.0;
    end
    fake.samples_seen = 600;
    fake.last_active  = 599;
    for (int trial = 0; trial < 20; trial++) begin
      real delay, phase;
      delay = 20.0 + 5.0 * check_rng.uniform();
      phase = 2.0 * PI * check_rng.uniform();
      path.clear_taps();
      path.add_tap(delay, 1.0, phase);
      t_step    = 300.0 * ts + delay;
      expect_re = 5.0 * $cos(phase);
      expect_im = 5.0 * $sin(phase);
      path.sample_at(t_step, re, im);
      if ((re - expect_re) ** 2 + (im - expect_im) ** 2 > 1.0e-4)
        fail($sformatf("step at delay %f: (%f, %f), expected (%f, %f)", delay, re, im, expect_re,
                       expect_im));
      path.sample_at(t_step + 10.0 * ts, re, im);
      if ((re - 2.0 * expect_re) ** 2 + (im - 2.0 * expect_im) ** 2 > 1.0e-4)
        fail($sformatf("settled step: (%f, %f)", re, im));
    end

    // carrier offset turns the settled value at the set rate
    path.clear_taps();
    path.add_tap(20.0, 1.0, 0.0);
    path.set_offsets(8.0 * 0.9984, 10.0, -10.0);
    path.phase0 = 0.0;
    path.sample_at(500.0 * ts, re, im);
    value = 2.0 * PI * path.cfo_ghz * 500.0 * ts;
    if ((re - 10.0 * $cos(value)) ** 2 + (im - 10.0 * $sin(value)) ** 2 > 1.0e-4)
      fail($sformatf("carrier offset: (%f, %f), expected phase %f", re, im, value));

    // noise power at the set SNR
    path.set_offsets(8.0 * 0.9984, 0.0, 0.0);
    path.phase0 = 0.0;
    path.set_snr(-15.0);
    sum_sq = 0.0;
    for (int i = 0; i < 20000; i++) begin
      path.sample_at(500.0 * ts, re, im);
      sum_sq += (re - 10.0) ** 2 + im ** 2;
    end
    value = 100.0 / $pow(10.0, -1.5);
    if (sum_sq / 20000.0 > 1.04 * value || sum_sq / 20000.0 < 0.96 * value)
      fail($sformatf("noise power %f, expected %f", sum_sq / 20000.0, value));

    // second port: phase and lead of a path from 35 degrees, ports with RF offsets
    path.noise_on = 1'b0;
    path.cfo_ghz  = 0.0;
    path.phase0   = 0.0;
    path.clear_taps();
    path.add_tap(20.0, 1.0, 0.7, 35.0 * PI / 180.0);
    path.sample_at(300.0 * ts + 20.0 + 10.0 * ts, expect_re, expect_im);
    path.sample_ports(300.0 * ts + 20.0 + 10.0 * ts, 1.0, re, im);
    if (re != expect_re || im != expect_im) fail("one-port channel depends on the switch");
    path.set_ports(0.5, 8.0 * 0.9984, 0.3, -1.1);
    begin
      real re_0, im_0, re_1, im_1, turn, expect_turn, lead;
      path.sample_ports(300.0 * ts + 20.0 + 10.0 * ts, 0.0, re_0, im_0);
      path.sample_ports(300.0 * ts + 20.0 + 10.0 * ts, 1.0, re_1, im_1);
      turn        = $atan2(im_1 * re_0 - re_1 * im_0, re_1 * re_0 + im_1 * im_0);
      expect_turn = 2.0 * PI * 0.5 * $sin(35.0 * PI / 180.0) + (-1.1 - 0.3);
      expect_turn = expect_turn - 2.0 * PI * $floor((expect_turn + PI) / (2.0 * PI));
      if ((turn - expect_turn) ** 2 > 1.0e-12 || (re_0 - 10.0 * $cos(1.0)) ** 2
          + (im_0 - 10.0 * $sin(1.0)) ** 2 > 1.0e-4)
        fail($sformatf("second port: phase %f, expected %f, port 0 (%f, %f)", turn,
                       expect_turn, re_0, im_0));

      // port 1 crosses half height earlier by d sin(theta) / c
      lead = 0.5 * $sin(35.0 * PI / 180.0) / (8.0 * 0.9984);
      path.sample_ports(300.0 * ts + 20.0 - lead, 1.0, re_1, im_1);
      if ((re_1 * re_1 + im_1 * im_1 - 25.0) ** 2 > 1.0e-4 || lead < 0.035 || lead > 0.036)
        fail($sformatf("second port: %f at the half-height instant, lead %f ns",
                       $sqrt(re_1 * re_1 + im_1 * im_1), lead));

      // halfway through the switch both ports count half
      path.sample_ports(300.0 * ts + 20.0 + 10.0 * ts, 0.5, re, im);
      if ((re - 0.5 * (re_0 + 10.0 * $cos(expect_turn + 1.0))) ** 2 + (im - 0.5 * (im_0
          + 10.0 * $sin(expect_turn + 1.0))) ** 2 > 1.0e-4)
        fail($sformatf("second port: (%f, %f) halfway through the switch", re, im));
    end
    cover_hit("channel_two_ports");

    // amplifier law, settling and ADC clipping
    amp = new("model", dev_a, null);
    if (amp.quantise(100.0) != 6'd31 || amp.quantise(-100.0) != 6'b10_0000
        || amp.quantise(2.5) != 6'd3 || amp.quantise(-2.6) != 6'b11_1101)
      fail("ADC rounding or clipping");
    amp.gain_known   = 1'b1;
    amp.gain_from_db = -30.0;
    amp.gain_to_db   = 0.0;
    amp.change_time  = 100.0;
    if (amp.gain_db_now(100.0 + amp.settle_ns / 2.0) != -15.0
        || amp.gain_db_now(100.0 + amp.settle_ns) != 0.0)
      fail("amplifier settling");
    amp.port_from   = 0.0;
    amp.port_to     = 1.0;
    amp.switch_time = 100.0;
    if (amp.port_weight(100.0 + amp.switch_ns / 2.0) != 0.5
        || amp.port_weight(100.0 + amp.switch_ns) != 1.0 || amp.port_weight(100.0) != 0.0)
      fail("antenna switch settling");
  endtask

  `include "tb_top_rx.svh"
  `include "tb_top_sts.svh"
  `include "tb_top_aoa.svh"
  `include "tb_top_fp.svh"
  `include "tb_top_acq.svh"

  // ===========================================================================
  // Main sequence
  // ===========================================================================
  initial begin
    start_bench();
    fork
      reset_checker(0);
      frame_end_watch(0);
      reset_checker(1);
      frame_end_watch(1);
      rx_checker(0, rx_done_a);
      rx_checker(1, rx_done_b);
      watchdog();
    join_none

    start_devices();
    if (test_name.len() > 4 && test_name.substr(0, 3) == "aoa_") aoa_start();

    // One bench a test group keeps the simulator's build of each group small
    if (GROUP == GROUP_STS) begin
      case (test_name)
        "sts_link":          test_sts_link();
        "sts_back_to_back":  test_sts_back_to_back();
        "sts_mismatch":      test_sts_mismatch();
        "sts_commit":        test_sts_commit();
        "sts_abort":         test_sts_abort();
        "sts_then_data":     test_sts_then_data();
        "sts_attack":        test_sts_attack();
        "sts_regs":          test_sts_regs();
        "sts_fp_window":     test_sts_fp_window();
        "sts_reset":         test_sts_reset();
        "sts_attack_field":  test_sts_attack_field();
        default:             fail($sformatf("unknown test '%s'", test_name));
      endcase
    end else if (GROUP == GROUP_AOA) begin
      case (test_name)
        "aoa_angles":        test_aoa_angles();
        "aoa_calibration":   test_aoa_calibration();
        "aoa_nseg1":         test_aoa_nseg1();
        "aoa_mismatch":      test_aoa_mismatch();
        "aoa_abort":         test_aoa_abort();
        "aoa_reset":         test_aoa_reset();
        "aoa_commit":        test_aoa_commit();
        "aoa_no_sts":        test_aoa_no_sts();
        "aoa_regs":          test_aoa_regs();
        "aoa_other_port":    test_aoa_other_port();
        "aoa_tx_start":      test_aoa_tx_start();
        default:             fail($sformatf("unknown test '%s'", test_name));
      endcase
    end else begin
      case (test_name)
        "tx_vectors":        test_tx_vectors();
        "tx_delayed":        test_tx_delayed();
        "tx_late":           test_tx_late();
        "tx_wrap":           test_tx_wrap();
        "tx_bad_length":     test_tx_bad_length();
        "tx_commit_length":  test_tx_commit_length();
        "tx_reset":          test_tx_reset();
        "tx_abort":          test_tx_abort();
        "loopback":          test_loopback();
        "model_check":       test_model_check();
        "regs":              test_regs();
        "commit_timed":      test_commit_timed();
        "rx_abort":          test_rx_abort();
        "rx_reset":          test_rx_reset();
        "rx_back_to_back":   test_rx_back_to_back();
        "rx_errors":         test_rx_errors();
        "rx_backpressure":   test_rx_backpressure();
        "rx_drop_header":    test_rx_drop_header();
        "rx_hdr_gap":        test_rx_hdr_gap();
        "rx_short_est":      test_rx_short_est();
        "rx_drift":          test_rx_drift();
        "rx_ts_clean":       test_rx_ts_clean();
        "rx_weak_first":     test_rx_weak_first();
        "rx_ts_low_level":   test_rx_ts_low_level();
        "rx_acq_confirm":    test_rx_acq_confirm();
        default:             fail($sformatf("unknown test '%s'", test_name));
      endcase
    end

    // drain and final checks
    repeat (200) @(posedge dev_a.clk);
    if (mac[0].expected.size() != 0)
      fail($sformatf("%0d TX commands without a status record", mac[0].expected.size()));
    if (mon[0].frames.size() != 0)
      fail($sformatf("%0d unexpected frames at the DAC of A", mon[0].frames.size()));
    report_cover();
    report_estimates();
    check_cover(cover_list);
    finish_test();
  end

endmodule
