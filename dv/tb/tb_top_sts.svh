// =============================================================================
// tb_top_sts.svh : top-level tests of STS frames
// =============================================================================

  // ===========================================================================
  // STS vectors
  // ===========================================================================
  typedef struct {
    logic [127:0] key;
    logic [127:0] v;
    logic [127:0] next_v;
    int           code;
    int           n_seg;
    int           advance;
  } sts_info_t;

  localparam logic [15:0] STS_ANT_DELAY[2] = '{16'd150, 16'd420};
  localparam int          STS_FP_WINDOW    = 56;
  localparam int          STS_TOL          = 32;

  mub_tb_tx_vec sts_vecs[$];
  sts_info_t    sts_infos[$];
  mub_tb_tx_vec data_vecs[$];
  int           sts_min_qual = 32;

  // set by the AoA tests while B's frames are AoA frames
  bit           aoa_frame_check = 1'b0;

  function automatic logic [127:0] sts_words(longint keys[string], string name);
    logic [127:0] value;
    for (int i = 0; i < 4; i++) value[127 - 32 * i -: 32] = 32'(keys[$sformatf("%s%0d", name, i)]);
    return value;
  endfunction

  function automatic bit sts_read_info(mub_tb_tx_vec vec, output sts_info_t info);
    longint keys[string];
    string  needed[$];
    string  values[3];
    if (!read_frame_keys(vec.dir, keys)) return 0;
    needed = '{"sts_seg", "n_seg"};
    values = '{"key", "v", "next_v"};
    foreach (values[k]) for (int i = 0; i < 4; i++)
      needed.push_back($sformatf("%s%0d", values[k], i));
    foreach (needed[i]) if (!keys.exists(needed[i])) begin
      fail($sformatf("%s/frame.txt: no %s", vec.dir, needed[i]));
      return 0;
    end
    info.key     = sts_words(keys, "key");
    info.v       = sts_words(keys, "v");
    info.next_v  = sts_words(keys, "next_v");
    info.code    = int'(keys["sts_seg"]);
    info.n_seg   = int'(keys["n_seg"]);
    info.advance = keys.exists("advance") ? int'(keys["advance"]) : 0;
    return 1;
  endfunction

  // every vector of +vecs, in order, STS frames and data frames apart
  task automatic sts_load_vecs();
    string names[$];
    vec_names(names);
    foreach (names[i]) begin
      mub_tb_tx_vec vec;
      sts_info_t    info;
      longint       keys[string];
      vec = load_vec(names[i]);
      if (!read_frame_keys(vec.dir, keys)) continue;
      if (!keys.exists("sts_seg")) begin
        data_vecs.push_back(vec);
        continue;
      end
      if (!sts_read_info(vec, info)) begin
        $display("TEST FAILED");
        $fatal(1, "vector set %s holds no whole STS frame", names[i]);
      end
      sts_vecs.push_back(vec);
      sts_infos.push_back(info);
    end
  endtask

  // a cover point that counts only when no check failed since errors_before
  function automatic void cover_if_clean(string name, int unsigned errors_before);
    if (error_count == errors_before) cover_hit(name);
  endfunction

  // ===========================================================================
  // Sessions
  // ===========================================================================
  // Key and both counters into the shadow bank with STS mode, then one commit.
  task automatic sts_session(int d, logic [127:0] key, logic [127:0] tx_v, logic [127:0] rx_v,
                             int code, int n_rep, int antenna = 0);
    mac[d].write_sts_key(key);
    mac[d].write_sts_tx_v(tx_v);
    mac[d].write_sts_rx_v(rx_v);
    mac[d].shadow.sts_mode = 1'b1;
    mac[d].shadow.sts_seg  = code;
    configure(d, mac[d].shadow.rate, 0, n_rep, antenna);
    mac[d].check_sts_state("after the session load");
  endtask

  // B listens continuously on the given port with an antenna delay on each
  // port, and a first-path window that the STS lags cover.
  task automatic sts_listen(logic [127:0] key, logic [127:0] rx_v, int code, int n_rep,
                            int antenna, bit rearm = 0);
    mac[1].shadow.rx_continuous = 1'b1;
    mac[1].shadow.rx_rearm      = rearm;
    mac[1].shadow.n_cir         = 8;
    mac[1].shadow.ant_delay[0]  = STS_ANT_DELAY[0];
    mac[1].shadow.ant_delay[1]  = STS_ANT_DELAY[1];
    sts_session(1, key, 128'(rng.next()), rx_v, code, n_rep, antenna);
    apb[1].write(REG_FP_CTRL, 32'(STS_FP_WINDOW) << 8 | 32'h40);
    mac[1].rx_start();
    apb[1].write(REG_RX_COUNTS, 32'hFFFF_FFFF);
    apb[1].write(REG_IRQ_STATUS, 32'h0000_03FF);
    apb[1].write(REG_ERROR, 32'h0000_003F);
  endtask

  // A sends with the vector's counter, relayed to B through the channel
  task automatic sts_sender(sts_info_t info, int n_rep, int antenna = 0);
    rx_take_channel();
    rx_source.relay_on = 1'b1;
    sts_session(0, info.key, info.v, 128'(rng.next()), info.code, n_rep, antenna);
  endtask

  // ===========================================================================
  // Transmit
  // ===========================================================================
  // An STS frame takes no packet, and A's TX counter advances at the start.
  // With delayed set the frame starts at a programmed time instead.
  task automatic sts_send(mub_tb_tx_vec vec, sts_info_t info, output mub_tb_dac_frame frame,
                          input bit delayed = 0);
    logic [39:0] when;
    if (mac[0].sts_active.tx_v !== info.v)
      fail($sformatf("test sequence: A's TX_V %h, vector %s made with %h",
                     mac[0].sts_active.tx_v, vec.dir, info.v));
    if (delayed) begin
      when      = time_for_lane(0, 1500, vec.lane, vec.sfd_offset);
      when[5:0] = 6'(rng.next());
      mac[0].tx_start_at(when, 0);
    end else begin
      mac[0].tx_start(0);
    end
    mac[0].advance_sts_tx(info.n_seg);
    mon[0].wait_frame(frame_clocks(vec) + (delayed ? 3000 : 0), frame);
    if (compare_dac("A", frame, vec)) cover_hit($sformatf("sts_tx_seg_%0d", info.code));
    if (delayed && frame != null) begin
      if (frame.sample_time(vec.sfd_offset) !== {when[39:6], 6'd0})
        fail($sformatf("delayed STS frame: SFD reference at the DAC at %h, programmed %h",
                       frame.sample_time(vec.sfd_offset), when));
      else cover_hit("sts_tx_delayed");
    end
    mac[0].check_tx_status(frame, vec.sfd_offset);
  endtask

  // ===========================================================================
  // Receive checks
  // ===========================================================================
  // The time of the first path's SFD reference at B's ADC, less the port's
  // antenna delay, as the RX timestamp gives it.
  function automatic logic [39:0] sts_true_time(longint start, int sfd_offset);
    logic [39:0] arrival;
    arrival = rx_map.time_at(arrival_ns(dev_a, start + sfd_offset, rx_first_path_ns()));
    return arrival - 40'(mac[1].active.ant_delay[mac[1].active.antenna]);
  endfunction

  // Trailer fields, the RX_STS registers and B's counter after one STS packet.
  // With expect_pass clear the frame must fail, and found says whether a lag
  // is expected to cross the threshold.
  task automatic sts_check_packet(string label, mub_tb_rx_pkt pkt, bit expect_pass,
                                  logic [39:0] true_time, logic [31:0] ctr, int n_seg,
                                  bit found = 1, logic [1:0] sts_errors = 2'b00);
    logic [31:0] rx_sts;
    logic [15:0] flags;
    logic [15:0] all_flags;
    longint      ts_error;
    longint      sts_error;
    int          diff;
    int unsigned errors_before;
    errors_before = error_count;
    all_flags = pkt.flags();
    flags     = all_flags;
    diff      = pkt.sts_diff();

    // the AoA fields of an AoA frame are checked by the AoA tests
    if (aoa_frame_check) flags[FLAG_AOA_INVALID] = 1'b0;
    note($sformatf("%s: flags %h, STS_DIFF %0d, quality %0d, timestamp %h", label, all_flags,
                   diff, pkt.quality(), pkt.timestamp()));

    // trailer-only packet of this bank
    if (pkt.octets.size() != 0)
      fail($sformatf("%s: STS packet with %0d data octets", label, pkt.octets.size()));
    if (!aoa_frame_check && (pkt.rate() != 0 || pkt.mhr_len() != 0 || pkt.payload_len() != 0))
      fail($sformatf("%s: rate %0d, MAC header %0d, payload %0d in an STS trailer", label,
                     pkt.rate(), pkt.mhr_len(), pkt.payload_len()));
    if (aoa_frame_check && (pkt.trailer[1][18:17] != 0 || pkt.mhr_len() != 0))
      fail($sformatf("%s: rate bits %b, MAC header %0d in an AoA trailer", label,
                     pkt.trailer[1][18:17], pkt.mhr_len()));
    if (pkt.generation() != mac[1].generation)
      fail($sformatf("%s: generation %0d, expected %0d", label, pkt.generation(),
                     mac[1].generation));
    if (pkt.antenna() != mac[1].active.antenna)
      fail($sformatf("%s: antenna %0d in the trailer", label, pkt.antenna()));

    // pass rule of the interface specification, 5.11.3
    if (!flags[FLAG_STS_FAIL] && (diff > STS_TOL || diff < -STS_TOL || pkt.quality() < sts_min_qual
                                  || flags[FLAG_TS_INVALID] || pkt.fp_offset() > 64 * 56))
      fail($sformatf("%s: STS_FAIL clear with STS_DIFF %0d, quality %0d, FP_OFFSET %0d", label,
                     diff, pkt.quality(), pkt.fp_offset()));
    if (expect_pass) begin
      if (flags != 0) fail($sformatf("%s: flags %h on a matching STS frame", label, flags));
      ts_error  = time_diff(pkt.timestamp(), true_time);
      sts_error = time_diff(pkt.timestamp() + 40'(longint'(diff)), true_time);
      note($sformatf("%s: timestamp %0d units from the SFD reference's arrival, STS path %0d",
                     label, ts_error, sts_error));
      // the same half-sample slack as the RX timestamp check
      if (ts_error > 32 || ts_error < -32)
        fail($sformatf("%s: RX timestamp %0d units from the arrival", label, ts_error));
      if (sts_error > 32 || sts_error < -32)
        fail($sformatf("%s: STS path %0d units from the arrival", label, sts_error));
      if (flags == 0) cover_hit($sformatf("sts_pass_seg_%0d", n_seg));
    end else begin
      if (!flags[FLAG_STS_FAIL])
        fail($sformatf("%s: STS_FAIL clear on a frame that must fail", label));
      if ((flags & ~(16'(1) << FLAG_STS_FAIL | 16'(1) << FLAG_ABORTED)) != 0)
        fail($sformatf("%s: flags %h beside STS_FAIL", label, flags));
      if (!found && (diff != 0 || pkt.quality() != 0))
        fail($sformatf("%s: STS_DIFF %0d and quality %0d with no lag over the threshold", label,
                       diff, pkt.quality()));
      if (flags[FLAG_STS_FAIL]) begin
        cover_hit("sts_fail");
        if (diff > STS_TOL || diff < -STS_TOL) cover_hit("sts_fail_tol");
        else if (diff == 0 && pkt.quality() == 0 && !flags[FLAG_ABORTED])
          cover_hit("sts_fail_no_path");
        else if (pkt.quality() < sts_min_qual) cover_hit("sts_fail_quality");
      end
    end

    // RX_STS and RX_STS_CTR are loaded from the packet
    apb[1].read(REG_RX_STS, rx_sts);
    if (rx_sts[RX_STS_DIFF_LSB+:12] !== pkt.trailer[1][31:20]
        || rx_sts[RX_STS_QUAL_LSB+:8] !== 8'(pkt.quality())
        || rx_sts[RX_STS_FAIL] !== flags[FLAG_STS_FAIL]
        || rx_sts[RX_STS_AOA_INV] !== all_flags[FLAG_AOA_INVALID]
        || rx_sts[RX_STS_AOA_CLIP] !== pkt.aoa_clip())
      fail($sformatf("%s: RX_STS %h against the packet's STS_DIFF %0d, quality %0d, STS_FAIL %b, AOA_INVALID %b, AOA_CLIP %b",
                     label, rx_sts, diff, pkt.quality(), flags[FLAG_STS_FAIL],
                     all_flags[FLAG_AOA_INVALID], pkt.aoa_clip()));
    apb[1].read_expect(REG_RX_STS_CTR, ctr);

    // ERROR.STS_LIMIT and STS_KEY only for a frame that may not use its counter
    apb[1].read(REG_ERROR, rx_sts);
    if ({rx_sts[ERROR_STS_LIMIT], rx_sts[ERROR_STS_KEY]} !== sts_errors)
      fail($sformatf("%s: ERROR %h, expected STS_LIMIT %b and STS_KEY %b", label, rx_sts,
                     sts_errors[1], sts_errors[0]));
    apb[1].write(REG_ERROR, 32'(1) << ERROR_STS_KEY | 32'(1) << ERROR_STS_LIMIT);

    // B's counter advances only on a pass
    if (expect_pass && !flags[FLAG_ABORTED]) mac[1].advance_sts_rx(n_seg);
    mac[1].check_sts_state(label);
    if (flags[FLAG_STS_FAIL]) cover_if_clean("sts_rx_ctr_kept_on_fail", errors_before);
  endtask

  task automatic sts_wait_packet(string label, int limit, output mub_tb_rx_pkt pkt);
    wait_rx_packet(limit, pkt);
    if (pkt == null) fail($sformatf("%s: no packet from B", label));
  endtask

  // One frame from A to B, and B's packet against the expected outcome
  task automatic sts_exchange(string label, mub_tb_tx_vec vec, sts_info_t info, bit expect_pass,
                              bit found = 1, logic [1:0] sts_errors = 2'b00, bit delayed = 0);
    mub_tb_dac_frame frame;
    mub_tb_rx_pkt    pkt;
    logic [31:0]     ctr;
    int              starts_before;
    ctr           = mac[1].sts_active.rx_v[31:0];
    starts_before = rx_source.starts.size();
    if (!mac[0].sts_ready() || (!mac[1].sts_ready() && !sts_errors[0]))
      fail($sformatf("test sequence: %s sent with STS_READY clear on A or B", label));
    sts_send(vec, info, frame, delayed);
    sts_wait_packet(label, 20000, pkt);
    if (pkt == null) return;
    if (rx_source.starts.size() != starts_before + 1)
      fail($sformatf("%s: %0d frame starts relayed", label,
                     rx_source.starts.size() - starts_before));
    sts_check_packet(label, pkt, expect_pass, sts_true_time(rx_source.starts[$], vec.sfd_offset),
                     ctr, info.n_seg, found, sts_errors);
    mac[0].check_sts_state(label);
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================
  // Frames of one session from A to B, matching key and counter, each sent
  // when the previous packet is in, the last one at a programmed time.
  // +sts_antenna selects the port of both devices.
  task automatic test_sts_link();
    int antenna;
    sts_load_vecs();
    if (!$value$plusargs("sts_antenna=%d", antenna)) antenna = 0;
    sts_listen(sts_infos[0].key, sts_infos[0].v, sts_infos[0].code, sts_vecs[0].n_rep, antenna);
    sts_sender(sts_infos[0], sts_vecs[0].n_rep, antenna);
    foreach (sts_vecs[i]) begin
      sts_exchange($sformatf("STS frame %0d", i), sts_vecs[i], sts_infos[i], 1'b1, 1'b1, 2'b00,
                   i + 1 == sts_vecs.size());
      cover_hit($sformatf("sts_rx_antenna_%0d", antenna));
    end
  endtask

  // Frames started at once after the previous one with no commit between:
  // every frame takes the next blocks on both sides.
  task automatic test_sts_back_to_back();
    mub_tb_dac_frame frame;
    mub_tb_dac_frame frames[$];
    logic [31:0]     ctrs[$];
    logic [39:0]     truth[$];
    sts_load_vecs();
    sts_listen(sts_infos[0].key, sts_infos[0].v, sts_infos[0].code, sts_vecs[0].n_rep, 0);
    sts_sender(sts_infos[0], sts_vecs[0].n_rep);
    // each start follows the previous frame's last sample at once, and the
    // status records are read after the last frame
    foreach (sts_vecs[i]) begin
      ctrs.push_back(mac[1].sts_active.rx_v[31:0] + 32'(16 * sts_infos[0].n_seg * i));
      if (mac[0].sts_active.tx_v !== sts_infos[i].v)
        fail($sformatf("test sequence: A's TX_V %h, frame %0d made with %h",
                       mac[0].sts_active.tx_v, i, sts_infos[i].v));
      mac[0].tx_start(0);
      mac[0].advance_sts_tx(sts_infos[i].n_seg);
      mon[0].wait_frame(frame_clocks(sts_vecs[i]), frame);
      frames.push_back(frame);
      truth.push_back(sts_true_time(rx_source.starts[$], sts_vecs[i].sfd_offset));
    end
    foreach (sts_vecs[i]) begin
      if (compare_dac("A", frames[i], sts_vecs[i]))
        cover_hit($sformatf("sts_tx_seg_%0d", sts_infos[i].code));
      mac[0].check_tx_status(frames[i], sts_vecs[i].sfd_offset);
      if (i > 0 && frames[i] != null && frames[i-1] != null) begin
        note($sformatf("back-to-back frame %0d: %0d clocks after the previous one", i,
                       frames[i].start_cycle - frames[i-1].end_cycle));
        if (frames[i].start_cycle > frames[i-1].end_cycle + 40)
          fail($sformatf("back-to-back frame %0d started %0d clocks after the previous one", i,
                         frames[i].start_cycle - frames[i-1].end_cycle));
      end
    end
    rx_wait_packets(sts_vecs.size(), 20000);
    if (rx_done_b.size() != sts_vecs.size())
      fail($sformatf("%0d packets from B for %0d back-to-back frames", rx_done_b.size(),
                     sts_vecs.size()));
    foreach (sts_vecs[i]) begin
      mub_tb_rx_pkt pkt;
      if (rx_done_b.size() == 0) break;
      pkt = rx_done_b.pop_front();
      // RX_STS holds the last packet's result, so only the last one is compared
      if (i + 1 == sts_vecs.size())
        sts_check_packet($sformatf("back-to-back frame %0d", i), pkt, 1'b1, truth[i], ctrs[i],
                         sts_infos[i].n_seg);
      else if (pkt.flags() != 0)
        fail($sformatf("back-to-back frame %0d: flags %h", i, pkt.flags()));
      else mac[1].advance_sts_rx(sts_infos[i].n_seg);
    end
    mac[0].check_sts_state("after the back-to-back frames");
    mac[1].check_sts_state("after the back-to-back frames");
    cover_hit("sts_back_to_back");
  endtask

  // A wrong key and wrong counters on B fail and leave B's counter, then a
  // resynchronised B passes. Vectors: consecutive frames of one session.
  task automatic test_sts_mismatch();
    logic [127:0] v;
    sts_load_vecs();
    if (sts_vecs.size() < 8) begin
      fail("mismatch test needs eight consecutive frames");
      return;
    end
    sts_listen(~sts_infos[0].key, sts_infos[0].v, sts_infos[0].code, sts_vecs[0].n_rep, 0);
    sts_sender(sts_infos[0], sts_vecs[0].n_rep);
    sts_exchange("wrong key", sts_vecs[0], sts_infos[0], 1'b0, 1'b0);

    // B one frame behind, then one frame ahead. A key load needs both
    // counters loaded again before STS_READY returns.
    mac[1].write_sts_key(sts_infos[0].key);
    mac[1].write_sts_tx_v(128'(rng.next()));
    mac[1].write_sts_rx_v(sts_infos[0].v);
    mac[1].commit();
    sts_exchange("counter one frame behind", sts_vecs[1], sts_infos[1], 1'b0, 1'b0);
    mac[1].write_sts_rx_v(sts_infos[3].v);
    mac[1].commit();
    sts_exchange("counter one frame ahead", sts_vecs[2], sts_infos[2], 1'b0, 1'b0);

    // same blocks, other sender identifier
    v        = sts_infos[3].v;
    v[127:96] = ~v[127:96];
    mac[1].write_sts_rx_v(v);
    mac[1].commit();
    sts_exchange("other sender identifier", sts_vecs[3], sts_infos[3], 1'b0, 1'b0);
    cover_hit("sts_mismatch");

    // a receive counter with no room for the frame, then a key load without
    // the counters: both fail at once, whatever the frame carries
    mac[1].write_sts_rx_v({sts_infos[4].v[127:32],
                           32'hFFFF_FFFF - 32'(16 * sts_infos[4].n_seg) + 32'd1});
    mac[1].commit();
    sts_exchange("receive counter past the limit", sts_vecs[4], sts_infos[4], 1'b0, 1'b0, 2'b10);
    cover_hit("sts_fail_rx_limit");
    mac[1].write_sts_key(sts_infos[0].key);
    mac[1].commit();
    mac[1].check_sts_state("after a key load alone");
    sts_exchange("receiver not ready", sts_vecs[5], sts_infos[5], 1'b0, 1'b0, 2'b01);
    cover_hit("sts_fail_rx_not_ready");
    mac[1].write_sts_tx_v(128'(rng.next()));

    // A matching frame under a quality limit that no path reaches, written
    // while the frame's preamble is on air: STS_CTRL is read when the search
    // starts, after the last STS sample. Then a pass.
    mac[1].write_sts_rx_v(sts_infos[6].v);
    mac[1].commit();
    sts_min_qual = 255;
    fork
      begin
        while (mon[0].current == null || mon[0].current.re.size() < 4096) @(posedge dev_a.clk);
        apb[1].write(REG_STS_CTRL, STS_CTRL_RESET | 32'hFF << STS_MIN_QUAL_LSB);
        cover_hit("sts_ctrl_in_frame");
      end
    join_none
    sts_exchange("quality under STS_MIN_QUAL", sts_vecs[6], sts_infos[6], 1'b0);
    sts_min_qual = 32;
    apb[1].write(REG_STS_CTRL, STS_CTRL_RESET);
    mac[1].write_sts_rx_v(sts_infos[7].v);
    mac[1].commit();
    sts_exchange("resynchronised", sts_vecs[7], sts_infos[7], 1'b1);
  endtask

  // Commits with and without counter writes, a key load without counters,
  // and the counter limit.
  task automatic test_sts_commit();
    mub_tb_tx_vec vec;
    logic [31:0]  errors;
    sts_load_vecs();
    if (sts_vecs.size() < 3) begin
      fail("commit test needs two consecutive frames and a new session");
      return;
    end
    sts_listen(sts_infos[0].key, sts_infos[0].v, sts_infos[0].code, sts_vecs[0].n_rep, 1);
    sts_sender(sts_infos[0], sts_vecs[0].n_rep);
    sts_exchange("first frame", sts_vecs[0], sts_infos[0], 1'b1);

    // other settings committed: the counters keep their advances
    mac[0].shadow.ant_delay[0] = 16'(rng.next());
    mac[0].write_shadow();
    mac[0].commit();
    mac[1].shadow.n_cir = 6;
    mac[1].write_shadow();
    mac[1].commit();
    mac[0].check_sts_state("after a commit without STS writes");
    mac[1].check_sts_state("after a commit without STS writes");
    sts_exchange("after commits without STS writes", sts_vecs[1], sts_infos[1], 1'b1);
    cover_hit("sts_commit_keeps_counter");

    // new counters on both sides
    mac[0].write_sts_tx_v(sts_infos[2].v);
    mac[0].commit();
    mac[1].write_sts_rx_v(sts_infos[2].v);
    mac[1].commit();
    sts_exchange("after commits with new counters", sts_vecs[2], sts_infos[2], 1'b1);
    cover_hit("sts_commit_loads_counter");

    // a key load without counters clears STS_READY and refuses a start
    apb[0].write(REG_ERROR, 32'h0000_003F);
    mac[0].write_sts_key(sts_infos[2].key);
    mac[0].commit();
    begin
      int unsigned errors_before;
      errors_before = error_count;
      mac[0].check_sts_state("after a key load alone");
      cover_if_clean("sts_key_clears_ready", errors_before);
    end
    mac[0].tx_start(0, TXR_BAD_LEN);
    mac[0].check_tx_status(null, 0);
    apb[0].read(REG_ERROR, errors);
    if (!errors[ERROR_STS_KEY])
      fail($sformatf("A: ERROR %h after a start without STS_READY", errors));
    else cover_hit("sts_refused_not_ready");

    // a counter with no room for the frame's blocks
    apb[0].write(REG_ERROR, 32'h0000_003F);
    mac[0].write_sts_tx_v({sts_infos[2].v[127:32],
                           32'hFFFF_FFFF - 32'(16 * sts_infos[2].n_seg) + 32'd1});
    mac[0].write_sts_rx_v(sts_infos[2].v);
    mac[0].commit();
    mac[0].check_sts_state("after a counter load near the limit");
    mac[0].tx_start(0, TXR_BAD_LEN);
    mac[0].check_tx_status(null, 0);
    apb[0].read(REG_ERROR, errors);
    if (!errors[ERROR_STS_LIMIT])
      fail($sformatf("A: ERROR %h after a start past the limit", errors));
    else cover_hit("sts_refused_limit");
    mac[0].check_sts_state("after the refused starts");
    if (mon[0].frames.size() != 0 || mon[0].current != null)
      fail("a refused STS start reached the DAC");
  endtask

  // Abort on A inside the STS, then on B inside the STS. Software then puts
  // B back on A's counter from ACT_STS_TX_CTR, as it would from its peer.
  task automatic test_sts_abort();
    mub_tb_dac_frame frame;
    mub_tb_rx_pkt    pkt;
    logic [31:0]     ctr;
    logic [31:0]     status;
    int              sts_start;
    sts_load_vecs();
    if (sts_vecs.size() < 4 || data_vecs.size() != 1) begin
      fail("abort test needs four consecutive frames and a data frame");
      return;
    end
    sts_listen(sts_infos[0].key, sts_infos[0].v, sts_infos[0].code, sts_vecs[0].n_rep, 0, 1'b1);
    sts_sender(sts_infos[0], sts_vecs[0].n_rep);
    sts_start = sts_vecs[0].sfd_offset + 1024;
    src[0].send_vec(data_vecs[0]);

    // A stops inside the first segment's chips
    ctr = mac[1].sts_active.rx_v[31:0];
    mac[0].tx_start(0);
    mac[0].advance_sts_tx(sts_infos[0].n_seg);
    mac[0].expected[$].expect_result = TXR_ABORTED;
    while (mon[0].current == null || mon[0].current.re.size() < sts_start + rng.range(0, 2047))
      @(posedge dev_a.clk);
    mac[0].abort();
    mon[0].wait_frame(8, frame);
    if (frame == null) fail("A still sending 8 clocks after an abort");
    mac[0].check_tx_status(null, 0);
    begin
      int unsigned errors_before;
      errors_before = error_count;
      mac[0].check_sts_state("after an abort inside the STS");
      cover_if_clean("sts_tx_ctr_advance_on_abort", errors_before);
    end
    apb[0].read(REG_STATUS, status);
    if (!status[STATUS_PKT_READY]) fail("A's data packet left the buffer at an STS abort");
    cover_hit("sts_abort_tx");
    sts_wait_packet("frame aborted by A", 20000, pkt);
    if (pkt != null) begin
      // the chips that were sent may or may not carry the check, so only
      // the packet's consistency with the registers is required
      note($sformatf("frame aborted by A: flags %h, STS_DIFF %0d, quality %0d", pkt.flags(),
                     pkt.sts_diff(), pkt.quality()));
      sts_check_packet("frame aborted by A", pkt, !pkt.flags()[FLAG_STS_FAIL],
                       sts_true_time(rx_source.starts[$], sts_vecs[0].sfd_offset), ctr,
                       sts_infos[0].n_seg, 1'b1);
    end
    mac[1].write_sts_rx_v(sts_infos[1].v);
    mac[1].commit();
    sts_exchange("frame after A's abort", sts_vecs[1], sts_infos[1], 1'b1);

    // B aborts inside the STS: ABORTED and STS_FAIL, no advance
    ctr = mac[1].sts_active.rx_v[31:0];
    mac[0].tx_start(0);
    mac[0].advance_sts_tx(sts_infos[2].n_seg);
    while (mon[0].current == null
           || mon[0].current.re.size() < sts_start + 600 + rng.range(0, 2047))
      @(posedge dev_a.clk);
    apb[1].read(REG_STATUS, status);
    if (status[2:0] != STATE_RX_FRAME)
      fail($sformatf("B in state %0d inside the STS, not receiving", status[2:0]));
    mac[1].abort();
    sts_wait_packet("frame aborted by B", 5000, pkt);
    if (pkt != null) begin
      if (pkt.flags() != (16'(1) << FLAG_ABORTED | 16'(1) << FLAG_STS_FAIL))
        fail($sformatf("frame aborted by B: flags %h, expected ABORTED and STS_FAIL",
                       pkt.flags()));
      if (pkt.sts_diff() != 0 || pkt.quality() != 0)
        fail($sformatf("frame aborted by B: STS_DIFF %0d, quality %0d", pkt.sts_diff(),
                       pkt.quality()));
      sts_check_packet("frame aborted by B", pkt, 1'b0, '0, ctr, sts_infos[2].n_seg, 1'b0);
      cover_hit("sts_abort_rx");
    end
    mon[0].wait_frame(frame_clocks(sts_vecs[2]), frame);
    void'(compare_dac("A", frame, sts_vecs[2]));
    mac[0].check_tx_status(frame, sts_vecs[2].sfd_offset);
    rx_wait_listen("after B's abort");

    mac[1].write_sts_rx_v(sts_infos[3].v);
    mac[1].commit();
    sts_exchange("frame after B's abort", sts_vecs[3], sts_infos[3], 1'b1);

    // the packet written before the aborted frame goes out whole, with B stopped
    mac[1].command(CMD_RX_STOP);
    mac[0].shadow.sts_mode = 1'b0;
    mac[0].shadow.rate     = data_vecs[0].rate;
    mac[0].shadow.mhr_len  = data_vecs[0].mhr_len;
    mac[0].write_shadow();
    mac[0].commit();
    mac[0].tx_start(data_vecs[0].mhr_len + data_vecs[0].payload_len);
    mon[0].wait_frame(frame_clocks(data_vecs[0]), frame);
    if (compare_dac("A", frame, data_vecs[0])) cover_hit("sts_abort_keeps_packet");
    mac[0].check_tx_status(frame, data_vecs[0].sfd_offset);
  endtask

  // A data packet written before an STS frame stays buffered through it and
  // is sent in the data frame started at once after the STS frame ends.
  // Vectors: an STS frame, then a data frame.
  task automatic test_sts_then_data();
    mub_tb_tx_vec    data;
    mub_tb_dac_frame frame;
    mub_tb_rx_pkt    pkt;
    logic [31:0]     status;
    logic [31:0]     ctr;
    logic [39:0]     truth;
    sts_load_vecs();
    if (sts_vecs.size() != 1 || data_vecs.size() != 1) begin
      fail("STS-then-data test needs an STS vector and a data vector");
      return;
    end
    data = data_vecs[0];
    sts_listen(sts_infos[0].key, sts_infos[0].v, sts_infos[0].code, sts_vecs[0].n_rep, 0);
    sts_sender(sts_infos[0], sts_vecs[0].n_rep);
    src[0].send_vec(data);

    // a late STS start writes LATE with zero octets, advances nothing and
    // leaves the packet
    mac[0].tx_start_at(dev_a.dev_time - 40'(192 * 1000), 0, TXR_LATE);
    mac[0].check_tx_status(null, 0);
    mac[0].check_sts_state("after a late STS start");
    apb[0].read(REG_STATUS, status);
    if (!status[STATUS_PKT_READY]) fail("A's data packet left the buffer at a late STS start");
    else cover_hit("sts_tx_late");

    // the STS frame leaves the packet in place
    ctr = mac[1].sts_active.rx_v[31:0];
    mac[0].tx_start(0);
    mac[0].advance_sts_tx(sts_infos[0].n_seg);
    while (mon[0].current == null) @(posedge dev_a.clk);
    apb[0].read(REG_STATUS, status);
    if (!status[STATUS_PKT_READY]) fail("A's data packet left the buffer at the STS start");

    // both banks switch to data frames at the STS frame's end
    mac[0].shadow.sts_mode = 1'b0;
    mac[0].shadow.rate     = data.rate;
    mac[0].shadow.mhr_len  = data.mhr_len;
    mac[0].write_shadow();
    mac[0].commit(1'b0);
    do apb[1].read(REG_STATUS, status); while (status[2:0] != STATE_RX_FRAME);

    // The bank model applies a commit at once unless a frame is marked busy.
    // B's receive frame holds this one until the frame ends.
    mac[1].tx_busy         = 1'b1;
    mac[1].shadow.sts_mode = 1'b0;
    mac[1].write_shadow();
    mac[1].commit(1'b0);
    mon[0].wait_frame(frame_clocks(sts_vecs[0]), frame);
    truth = sts_true_time(rx_source.starts[$], sts_vecs[0].sfd_offset);
    mac[0].wait_commit_applied();
    mac[0].tx_start(data.mhr_len + data.payload_len);
    void'(compare_dac("A", frame, sts_vecs[0]));
    mac[0].check_tx_status(frame, sts_vecs[0].sfd_offset);

    sts_wait_packet("STS frame before the data frame", 20000, pkt);
    if (pkt != null)
      sts_check_packet("STS frame before the data frame", pkt, 1'b1, truth, ctr,
                       sts_infos[0].n_seg);
    mac[1].tx_busy = 1'b0;
    mac[1].apply_pending();
    mac[1].wait_commit_applied();
    mon[0].wait_frame(frame_clocks(data), frame);
    void'(compare_dac("A", frame, data));
    mac[0].check_tx_status(frame, data.sfd_offset);
    wait_rx_packet(20000, pkt);
    if (pkt == null) fail("data frame after the STS frame: no packet from B");
    else begin
      rx_check_whole("data frame after the STS frame", pkt, data, mac[1].generation, 16'h0);
      cover_hit("sts_then_data");
    end
  endtask

  // An early copy of the preamble and SFD alone, ahead of the real frame,
  // moves the preamble's first path but not the STS path, so the frame must
  // fail with STS_DIFF near the copy's lead. The same frame without the
  // copy then passes on the unchanged counter. Last, a copy twice as strong
  // and more than 7 samples ahead, which B tracks, puts the real path beyond
  // the STS lags, and that frame must fail too. Vectors: attack, clean,
  // strong attack on the next counter.
  task automatic test_sts_attack();
    mub_tb_rx_pkt pkt;
    logic [31:0]  ctr;
    int           lead;
    sts_load_vecs();
    if (sts_vecs.size() != 3 || sts_infos[0].advance == 0 || sts_infos[1].v !== sts_infos[0].v
        || sts_infos[2].advance <= 7 || sts_infos[2].v !== sts_infos[1].next_v) begin
      fail("attack test needs two attack vectors and a clean frame, as listed above");
      return;
    end

    // The copy is as strong as the frame, so B may track either. A lead of
    // 7 samples at most keeps the real path inside the STS lags (to +7) when
    // B tracks the copy.
    if (sts_infos[0].advance > 7)
      fail($sformatf("attack test: copy lead %0d is over 7 samples", sts_infos[0].advance));
    rx_take_channel();
    sts_listen(sts_infos[0].key, sts_infos[0].v, sts_infos[0].code, sts_vecs[0].n_rep, 0);
    lead = 64 * sts_infos[0].advance;

    ctr = mac[1].sts_active.rx_v[31:0];
    rx_source.pause(200);
    rx_source.play(sts_vecs[0], 1.0);
    while (!rx_source.idle()) @(posedge dev_a.clk);
    sts_wait_packet("frame behind an early preamble copy", 20000, pkt);
    if (pkt != null) begin
      longint ts_error;
      sts_check_packet("frame behind an early preamble copy", pkt, 1'b0, '0, ctr,
                       sts_infos[0].n_seg);
      if (pkt.sts_diff() < lead - 32 || pkt.sts_diff() > lead + 32)
        fail($sformatf("frame behind an early preamble copy: STS_DIFF %0d, copy leads by %0d",
                       pkt.sts_diff(), lead));
      else cover_hit("sts_attack_flagged");

      // the copy is the preamble's first path
      ts_error = time_diff(pkt.timestamp(), sts_true_time(rx_source.starts[$],
                                                          sts_vecs[0].sfd_offset));
      if (ts_error > 32 || ts_error < -32)
        fail($sformatf("frame behind an early preamble copy: RX timestamp %0d units off the copy",
                       ts_error));
    end

    ctr = mac[1].sts_active.rx_v[31:0];
    rx_wait_listen("after the attack frame");
    rx_source.pause(200);
    rx_source.play(sts_vecs[1], 1.0);
    while (!rx_source.idle()) @(posedge dev_a.clk);
    sts_wait_packet("clean frame", 20000, pkt);
    if (pkt != null)
      sts_check_packet("clean frame", pkt, 1'b1,
                       sts_true_time(rx_source.starts[$], sts_vecs[1].sfd_offset), ctr,
                       sts_infos[1].n_seg);

    // the strong copy: no STS path in the lags, or one far from the copy
    ctr = mac[1].sts_active.rx_v[31:0];
    rx_wait_listen("after the clean frame");
    rx_source.pause(200);
    rx_source.play(sts_vecs[2], 1.0);
    while (!rx_source.idle()) @(posedge dev_a.clk);
    sts_wait_packet("frame behind a strong early copy", 20000, pkt);
    if (pkt != null) begin
      longint ts_error;
      sts_check_packet("frame behind a strong early copy", pkt, 1'b0, '0, ctr,
                       sts_infos[2].n_seg);
      ts_error = time_diff(pkt.timestamp(), sts_true_time(rx_source.starts[$],
                                                          sts_vecs[2].sfd_offset));
      if (ts_error > 32 || ts_error < -32)
        fail($sformatf("frame behind a strong early copy: RX timestamp %0d units off the copy",
                       ts_error));
      if (pkt.flags()[FLAG_STS_FAIL]) cover_hit("sts_attack_strong_copy");
    end
  endtask

  // Signals in place of the chips that a sender without the key can make,
  // behind a half-level preamble copy 55 samples ahead: pairs that cancel in
  // every lag-zero pair sum, and energy only in the 56 samples before the
  // chips. Each frame must fail with no lag over the threshold, and the clean
  // frame after them passes on the unchanged counter. Vectors: attack frames with a field, then the clean
  // frame of the same counter.
  task automatic test_sts_attack_field();
    mub_tb_rx_pkt pkt;
    logic [31:0]  ctr;
    int           last;
    sts_load_vecs();
    last = sts_vecs.size() - 1;
    if (last < 1 || sts_infos[last].advance != 0) begin
      fail("field attack test needs attack frames and a clean frame");
      return;
    end
    rx_take_channel();
    sts_listen(sts_infos[0].key, sts_infos[0].v, sts_infos[0].code, sts_vecs[0].n_rep, 0);
    foreach (sts_vecs[i]) begin
      string label;
      label = i == last ? "clean frame" : $sformatf("frame %0d without the chips", i);
      if (sts_infos[i].v !== sts_infos[0].v) fail($sformatf("%s: another counter", label));
      ctr = mac[1].sts_active.rx_v[31:0];
      rx_wait_listen(label);
      rx_source.pause(200);
      rx_source.play(sts_vecs[i], 1.0);
      while (!rx_source.idle()) @(posedge dev_a.clk);
      sts_wait_packet(label, 20000, pkt);
      if (pkt == null) continue;
      if (i == last)
        sts_check_packet(label, pkt, 1'b1,
                         sts_true_time(rx_source.starts[$], sts_vecs[i].sfd_offset), ctr,
                         sts_infos[i].n_seg);
      else begin
        // no lag may reach the threshold, because E bounds every lag's mean power
        sts_check_packet(label, pkt, 1'b0, '0, ctr, sts_infos[i].n_seg, 1'b0);
        if (pkt.flags()[FLAG_STS_FAIL]) cover_hit($sformatf("sts_attack_field_%0d", i));
      end
    end
  endtask

  // A first path 60 samples ahead of a path 6 dB stronger, inside the
  // preamble's first-path window of 64 but beyond the STS lags, gives a
  // frame that must fail on FP_OFFSET (interface specification, 5.11.3).
  task automatic test_sts_fp_window();
    mub_tb_dac_frame frame;
    mub_tb_rx_pkt    pkt;
    logic [31:0]     ctr;
    real             first;
    sts_load_vecs();
    sts_listen(sts_infos[0].key, sts_infos[0].v, sts_infos[0].code, sts_vecs[0].n_rep, 0);
    sts_sender(sts_infos[0], sts_vecs[0].n_rep);
    apb[1].write(REG_FP_CTRL, 32'h0000_4040);
    first = channel[1].tap_delay[0];
    channel[1].clear_taps();
    channel[1].add_tap(first, 0.5, 2.0 * PI * rng.uniform());
    channel[1].add_tap(first + 60.0 * SAMPLE_PERIOD_NS, 1.0, 2.0 * PI * rng.uniform());
    channel[1].normalise();

    ctr = mac[1].sts_active.rx_v[31:0];
    sts_send(sts_vecs[0], sts_infos[0], frame);
    sts_wait_packet("first path beyond the STS lags", 20000, pkt);
    if (pkt == null) return;
    sts_check_packet("first path beyond the STS lags", pkt, 1'b0, '0, ctr, sts_infos[0].n_seg);
    if (pkt.fp_offset() <= 3584)
      fail($sformatf("first path beyond the STS lags: FP_OFFSET %0d, no first path reported",
                     pkt.fp_offset()));
    else if (pkt.flags()[FLAG_STS_FAIL]) cover_hit("sts_fail_fp_offset");
  endtask

  // Reset of B inside the STS, then of A inside the STS. A reset returns the
  // key, both counters, STS_READY, RX_STS and STS_CTRL to their reset values.
  // Each device then takes the session again, on A's counter after its last
  // accepted start, and the next frame passes. Vectors: consecutive frames.
  task automatic test_sts_reset();
    mub_tb_dac_frame frame;
    mub_tb_rx_pkt    pkt;
    logic [31:0]     status;
    logic [31:0]     ctr;
    int              sts_start;
    sts_load_vecs();
    if (sts_vecs.size() < 4) begin
      fail("reset test needs four consecutive frames");
      return;
    end
    sts_listen(sts_infos[0].key, sts_infos[0].v, sts_infos[0].code, sts_vecs[0].n_rep, 0);
    sts_sender(sts_infos[0], sts_vecs[0].n_rep);
    sts_start = sts_vecs[0].sfd_offset + 1024;

    // B is reset inside the STS and leaves no packet
    mac[0].tx_start(0);
    mac[0].advance_sts_tx(sts_infos[0].n_seg);
    while (mon[0].current == null || mon[0].current.re.size() < sts_start + rng.range(0, 2047))
      @(posedge dev_a.clk);
    apb[1].read(REG_STATUS, status);
    if (status[2:0] != STATE_RX_FRAME)
      fail($sformatf("B in state %0d inside the STS, not receiving", status[2:0]));
    reset_device(1, rng.range(2, 20));
    rx_map.capture();
    mac[1].check_sts_state("after B's reset");
    apb[1].read_expect(REG_RX_STS, 32'h0);
    apb[1].read_expect(REG_RX_STS_CTR, 32'h0);
    apb[1].read_expect(REG_STS_CTRL, STS_CTRL_RESET);
    mon[0].wait_frame(frame_clocks(sts_vecs[0]), frame);
    void'(compare_dac("A", frame, sts_vecs[0]));
    mac[0].check_tx_status(frame, sts_vecs[0].sfd_offset);
    wait_rx_packet(5000, pkt);
    if (pkt != null) fail("B delivered a packet for an STS frame cut by its reset");
    else cover_hit("sts_reset_rx");
    sts_listen(sts_infos[1].key, sts_infos[1].v, sts_infos[1].code, sts_vecs[1].n_rep, 0);
    sts_exchange("frame after B's reset", sts_vecs[1], sts_infos[1], 1'b1);

    // A is reset inside the STS. The chips sent before it may or may not
    // pass B's check, so only the packet's consistency is required.
    ctr = mac[1].sts_active.rx_v[31:0];
    mac[0].tx_start(0);
    while (mon[0].current == null || mon[0].current.re.size() < sts_start + rng.range(0, 2047))
      @(posedge dev_a.clk);
    reset_device(0, rng.range(2, 20));
    repeat (4) @(posedge dev_a.clk);
    mon[0].frames.delete();
    mac[0].check_sts_state("after A's reset");
    apb[0].read_expect(REG_STS_CTRL, STS_CTRL_RESET);
    sts_wait_packet("frame cut by A's reset", 20000, pkt);
    if (pkt != null)
      sts_check_packet("frame cut by A's reset", pkt, !pkt.flags()[FLAG_STS_FAIL],
                       sts_true_time(rx_source.starts[$], sts_vecs[2].sfd_offset), ctr,
                       sts_infos[2].n_seg);
    cover_hit("sts_reset_tx");

    // both back on the counter after A's last accepted start
    sts_session(0, sts_infos[3].key, sts_infos[3].v, 128'(rng.next()), sts_infos[3].code,
                sts_vecs[3].n_rep);
    if (mac[1].sts_active.rx_v !== sts_infos[3].v) begin
      mac[1].write_sts_rx_v(sts_infos[3].v);
      mac[1].commit();
    end
    sts_exchange("frame after A's reset", sts_vecs[3], sts_infos[3], 1'b1);
  endtask

  // Reset values, STS_SEG 3 refused, STS_READY and a start refused without it.
  task automatic test_sts_regs();
    logic [31:0] data;
    logic [31:0] errors;
    for (int d = 0; d < DEVICES; d++) begin
      apb[d].read_expect(REG_RX_STS, 32'h0);
      apb[d].read_expect(REG_RX_STS_CTR, 32'h0);
      apb[d].read_expect(REG_STS_CTRL, STS_CTRL_RESET);
      for (int i = 0; i < 4; i++) begin
        apb[d].read_expect(REG_STS_KEY0 + 12'(4 * i), 32'h0);
        apb[d].read_expect(REG_STS_TX_V0 + 12'(4 * i), 32'h0);
        apb[d].read_expect(REG_STS_RX_V0 + 12'(4 * i), 32'h0);
      end
      mac[d].check_sts_state("after reset");

      // the key reads zero, the counters read back, the active copies are read-only
      mac[d].write_sts_key({4{32'hA5A5_5A5A}});
      apb[d].read_expect(REG_STS_KEY0, 32'h0);
      mac[d].write_sts_tx_v({32'h1, 32'h2, 32'h3, 32'h4});
      apb[d].read_expect(REG_STS_TX_V0 + 12'd12, 32'h4);
      apb[d].write(REG_ACT_STS_TX_CTR, 32'h1, 1'b1);
      apb[d].write(REG_RX_STS, 32'h1, 1'b1);
      mac[d].check_sts_state("before any commit");

      // STS_SEG 3 is out of range and changes nothing
      apb[d].write(REG_FRAME_CFG, frame_cfg_word(mac[d].shadow) | 32'h3 << FRAME_STS_SEG, 1'b1);
      apb[d].read_expect(REG_FRAME_CFG, frame_cfg_word(mac[d].shadow));
      cover_hit("sts_seg_3_refused");

      // key and TX_V but no RX_V: not ready, and a start is refused
      mac[d].shadow.sts_mode = 1'b1;
      mac[d].write_shadow();
      mac[d].commit();
      mac[d].check_sts_state("after a commit without RX_V");
      apb[d].write(REG_ERROR, 32'h0000_003F);
      mac[d].tx_start(0, TXR_BAD_LEN);
      mac[d].check_tx_status(null, 0);
      apb[d].read(REG_ERROR, errors);
      if (!errors[ERROR_STS_KEY])
        fail($sformatf("%s: ERROR %h after an STS start without STS_READY", name_of(d), errors));
      mac[d].write_sts_rx_v({32'h5, 32'h6, 32'h7, 32'h8});
      mac[d].commit();
      mac[d].check_sts_state("after RX_V");
      apb[d].read(REG_STATUS, data);
      if (data[STATUS_STS_READY]) cover_hit("sts_ready");
      if (mon[d].frames.size() != 0 || mon[d].current != null)
        fail($sformatf("%s: a refused STS start reached the DAC", name_of(d)));
    end
  endtask
