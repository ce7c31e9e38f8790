// =============================================================================
// tb_mub_rx.sv : unit testbench of the receive back end
// =============================================================================

module tb_mub_rx;

  import mub_pkg::*;
  import mub_rx_tb_pkg::*;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================
  logic               clk = 1'b0;
  logic               rst_n = 1'b0;
  mub_cfg_s           cfg;
  mub_rx_cmd_s        rx_cmd;
  mub_tl_s            tl;
  mub_est_s           est;
  mub_ts_s            ts;
  mub_sym_s           sym;
  mub_rxhdr_s         rxhdr;
  mub_rx_evt_s        evt;
  logic        [31:0] sts_ctr;
  mub_sts_res_s       sts_res;
  mub_rx_sts_s        rx_sts;
  mub_aoa_res_s       aoa_in;
  mub_aoa_res_s       aoa_out;
  logic               tvalid;
  logic               tready;
  logic        [31:0] tdata;
  logic        [ 3:0] tkeep;
  logic               tlast;
  logic               tuser;

  always #1.5024 clk = !clk;

  mub_rx dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_cfg      (cfg),
      .i_rx_cmd   (rx_cmd),
      .i_tl       (tl),
      .i_est      (est),
      .i_ts       (ts),
      .i_sym      (sym),
      .i_sts_ctr  (sts_ctr),
      .i_sts_res  (sts_res),
      .i_aoa      (aoa_in),
      .o_rxhdr    (rxhdr),
      .o_evt      (evt),
      .o_sts      (rx_sts),
      .o_aoa      (aoa_out),
      .o_rx_tvalid(tvalid),
      .i_rx_tready(tready),
      .o_rx_tdata (tdata),
      .o_rx_tkeep (tkeep),
      .o_rx_tlast (tlast),
      .o_rx_tuser (tuser)
  );

  // ===========================================================================
  // Test state
  // ===========================================================================
  typedef struct {
    int     id;
    octet_q data;
    int     flags;
    int     flags_optional;
    bit     prefix_ok;
    bit     cut_len_known;
    int     cut_words;
    bit     dropped;
    bit     drop_expected;
    bit     drop_known;
    longint ts;
    int     gen;
    int     ant;
    int     rate;
    int     mhr;
    int     len;
    int     fp_offset;
    bit     hdr_may_be_zero;
    int     quality;
    bit     sts;
    int     sts_diff;
    longint sts_ctr;
    bit     aoa;
    bit     aoa_clip;
    int     aoa_pdoa;
    int     aoa_angle;
    int     aoa_mag0;
    int     aoa_mag1;
  } exp_s;

  localparam int SFD_GAP = 1000;

  exp_s   expq            [$];
  int     errors;
  int     checks;
  int     packets;
  int     frame_id;
  int     seed;
  int     fast;
  longint cycle;
  longint max_cycles;
  int     ready_mode;
  int     ready_pct;
  bit     stop_seen;
  bit     hdr_valid_seen;
  longint exp_end_idx;
  int     hdr_valid_count;
  int     hdr_err_count;
  int     stop_count;
  int     done_count;
  int     drop_count;
  int     cur_id;
  int     model_used;
  int     model_pkts;
  int     done_gen        [$];
  mub_rx_sts_s done_sts   [$];
  mub_aoa_res_s done_aoa  [$];
  int     cut_events;
  int     cut_packets;
  int     hdr_err_before;
  bit     quiet_stop;
  int     noise_level;
  int     noisy_crc;

  function automatic void fail(string msg);
    errors++;
    $error("%0t: %s", $time, msg);
  endfunction

  // ===========================================================================
  // Watchdog
  // ===========================================================================
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > max_cycles) begin
      $display("TEST FAILED");
      $fatal(1, "watchdog: %0d cycles", cycle);
    end
  end

  // ===========================================================================
  // Stream sink
  // ===========================================================================
  always @(posedge clk) begin
    unique case (ready_mode)
      0:       tready <= 1'b1;
      1:       tready <= ($urandom_range(99) < ready_pct);
      default: tready <= 1'b0;
    endcase
  end

  logic [31:0] beats     [$];
  logic [ 3:0] keeps     [$];
  logic [31:0] hold_data;
  logic [ 3:0] hold_keep;
  logic        hold_last;
  logic        hold_user;
  logic        held;

  always @(posedge clk) begin
    if (!rst_n) begin
      held <= 1'b0;
      beats.delete();
      keeps.delete();
      if (tvalid) fail("TVALID high in reset");
    end else begin
      if (held && !(tvalid && tdata === hold_data && tkeep === hold_keep
                    && tlast === hold_last && tuser === hold_user)) begin
        fail("stream changed while stalled");
      end
      held <= tvalid && !tready;
      hold_data <= tdata;
      hold_keep <= tkeep;
      hold_last <= tlast;
      hold_user <= tuser;
      if (tvalid && tready) begin
        beats.push_back(tdata);
        keeps.push_back(tkeep);
        if (tlast) begin
          check_packet(tuser);
          beats.delete();
          keeps.delete();
        end
      end
    end
  end

  // ===========================================================================
  // Packet check
  // ===========================================================================
  function automatic void check_packet(bit user);
    exp_s   e;
    octet_q got;
    int     n;
    int     flags;
    int     w1;
    int     w2;
    int     w3;
    longint got_ts;
    int     nd;
    int     quality;

    packets++;
    n = beats.size();
    if (n < 4) begin
      fail($sformatf("packet of %0d beats", n));
      return;
    end
    while (expq.size() > 0 && expq[0].dropped) begin
      void'(expq.pop_front());
    end
    if (expq.size() == 0) begin
      fail("packet with no frame expected");
      return;
    end
    e  = expq.pop_front();
    nd = n - 4;
    if (e.drop_known && e.drop_expected) fail($sformatf("frame %0d was not dropped", e.id));
    for (int b = 0; b < nd; b++) begin
      if (b < nd - 1 && keeps[b] != 4'hF)
        fail($sformatf("frame %0d beat %0d keep %h", e.id, b, keeps[b]));
      for (int k = 0; k < 4; k++) begin
        if (keeps[b][k]) got.push_back(beats[b][8*k+:8]);
      end
      if (keeps[b] != 4'hF && keeps[b] != 4'h7 && keeps[b] != 4'h3 && keeps[b] != 4'h1) begin
        fail($sformatf("frame %0d non-contiguous keep %h", e.id, keeps[b]));
      end
    end
    for (int b = nd; b < n; b++) begin
      if (keeps[b] != 4'hF) fail($sformatf("frame %0d trailer keep %h", e.id, keeps[b]));
    end

    // Trailer
    got_ts  = {beats[nd+1][7:0], beats[nd]};
    w1      = beats[nd+1];
    w2      = beats[nd+2];
    w3      = beats[nd+3];
    flags   = w2 & 16'hFFFF;
    quality = (w2 >> 16) & 8'hFF;
    checks++;

    if ((flags & ~e.flags_optional) != e.flags) begin
      fail($sformatf(
           "frame %0d flags %h, expected %h (optional %h)", e.id, flags, e.flags, e.flags_optional
           ));
    end
    if (user != (flags != 0))
      fail($sformatf("frame %0d TUSER %0d with flags %h", e.id, user, flags));
    if (((w1 >> 8) & 8'hFF) != e.gen)
      fail($sformatf("frame %0d gen %0d, expected %0d", e.id, (w1 >> 8) & 8'hFF, e.gen));
    if (((w1 >> 19) & 1) != e.ant) fail($sformatf("frame %0d antenna", e.id));
    if (done_gen.size() == 0) begin
      fail($sformatf("frame %0d packet without evt.frame_done", e.id));
    end else if (done_gen.pop_front() != e.gen) begin
      fail($sformatf("frame %0d evt.gen differs from the trailer", e.id));
    end
    if (done_sts.size() > 0) begin
      mub_rx_sts_s s;
      s = done_sts.pop_front();
      if (s.valid != e.sts) fail($sformatf("frame %0d o_sts.valid %0d", e.id, s.valid));
      if (e.sts && (s.fail != ((flags >> F_STS_FAIL) & 1) || s.diff != 12'(e.sts_diff)
                    || s.quality != 8'(e.quality) || s.ctr != 32'(e.sts_ctr))) begin
        fail($sformatf("frame %0d o_sts fail %0d diff %0d quality %0d ctr %h", e.id, s.fail,
                       s.diff, s.quality, s.ctr));
      end
    end
    if (done_aoa.size() > 0) begin
      mub_aoa_res_s a;
      a = done_aoa.pop_front();
      if (e.sts && (a.frame != e.aoa || a.invalid != ((flags >> F_AOA_INVALID) & 1)
                    || a.clip != e.aoa_clip || a.pdoa != 16'(e.aoa_pdoa)
                    || a.angle != 16'(e.aoa_angle) || a.mag0 != 16'(e.aoa_mag0)
                    || a.mag1 != 16'(e.aoa_mag1))) begin
        fail($sformatf("frame %0d o_aoa frame %0d invalid %0d clip %0d pdoa %h angle %h mags %h %h",
                       e.id, a.frame, a.invalid, a.clip, a.pdoa, a.angle, a.mag0, a.mag1));
      end
    end
    if (flags & (1 << F_CUT)) cut_packets++;
    if ((!e.sts && (w1 >> 20) != 0) || (w2 >> 29) != 0 || (!e.sts && ((w3 >> 14) & 3) != 0)) begin
      fail($sformatf("frame %0d unlisted trailer bits set", e.id));
    end
    if (e.sts && ((w1 >> 20) & 12'hFFF) != (e.sts_diff & 12'hFFF)) begin
      fail($sformatf("frame %0d STS_DIFF %0d, expected %0d", e.id, (w1 >> 20) & 12'hFFF,
                     e.sts_diff));
    end
    // An STS frame has AOA_CLIP in the rate field's bit 16 and the angle in word 3
    if (e.sts) begin
      if (((w1 >> 16) & 7) != int'(e.aoa_clip) || ((w2 >> 24) & 31) != 0
          || (w3 & 16'hFFFF) != (e.aoa_angle & 16'hFFFF)) begin
        fail($sformatf("frame %0d STS word 1 bits 18:16 %0d, MAC header %0d, word 3 %h",
                       e.id, (w1 >> 16) & 7, (w2 >> 24) & 31, w3 & 16'hFFFF));
      end
    end else if (!((e.hdr_may_be_zero && ((w1 >> 16) & 7) == 0 && ((w2 >> 24) & 31) == 0
          && (w3 & 14'h3FFF) == 0)
          || (((w1 >> 16) & 7) == e.rate && ((w2 >> 24) & 31) == e.mhr
              && (w3 & 14'h3FFF) == e.len))) begin
      fail($sformatf(
           "frame %0d header fields rate %0d mhr %0d len %0d, expected %0d %0d %0d",
           e.id,
           (w1 >> 16) & 7,
           (w2 >> 24) & 31,
           w3 & 14'h3FFF,
           e.rate,
           e.mhr,
           e.len
           ));
    end
    if ((e.flags & (1 << F_TS_INV)) == 0) begin
      if (got_ts != e.ts)
        fail($sformatf("frame %0d timestamp %h, expected %h", e.id, got_ts, e.ts));
      if (((w3 >> 16) & 16'hFFFF) != e.fp_offset) fail($sformatf("frame %0d fp offset", e.id));
    end

    // Data
    if (e.cut_len_known && (flags & (1 << F_CUT))) begin
      if (nd != e.cut_words)
        fail($sformatf("frame %0d cut at %0d words, expected %0d", e.id, nd, e.cut_words));
    end
    if (got.size() > e.data.size()
        || (got.size() < e.data.size() && !e.prefix_ok && !(flags & (1 << F_CUT)))) begin
      fail($sformatf("frame %0d data %0d octets, expected %0d", e.id, got.size(), e.data.size()));
    end else begin
      foreach (got[k]) begin
        if (got[k] != e.data[k]) begin
          fail($sformatf("frame %0d octet %0d is %h, expected %h", e.id, k, got[k], e.data[k]));
          break;
        end
      end
    end

    // Link quality of frames that were not cut short, and the STS quality
    if (((flags & (1 << F_ABORTED)) == 0 || e.sts) && quality != e.quality) begin
      fail($sformatf("frame %0d quality %0d, expected %0d", e.id, quality, e.quality));
    end
  endfunction

  // ===========================================================================
  // Header and event monitor
  // ===========================================================================
  always @(posedge clk) begin
    if (rst_n) begin
      if (rxhdr.valid) begin
        hdr_valid_count++;
        hdr_valid_seen = 1'b1;
        if (longint'(rxhdr.end_idx) != exp_end_idx) begin
          fail($sformatf("end_idx %h, expected %h", rxhdr.end_idx, exp_end_idx));
        end
      end
      if (rxhdr.stop) begin
        stop_count++;
        stop_seen = 1'b1;
      end
      if (evt.hdr_err) hdr_err_count++;
      if (evt.frame_done) begin
        done_count++;
        done_gen.push_back(evt.gen);
        done_sts.push_back(rx_sts);
        done_aoa.push_back(aoa_out);
      end
      if (rx_sts.valid && !evt.frame_done) fail("o_sts.valid without evt.frame_done");
      if (evt.cut) cut_events++;
      if (evt.dropped) begin
        drop_count++;
        foreach (expq[k]) begin
          if (expq[k].id == cur_id) begin
            expq[k].dropped = 1'b1;
            if (expq[k].drop_known && !expq[k].drop_expected) begin
              fail($sformatf("frame %0d dropped unexpectedly", cur_id));
            end
          end
        end
      end
    end
  end

  // ===========================================================================
  // Stimulus
  // ===========================================================================
  task automatic idle_inputs();
    rx_cmd = '0;
    tl     = '0;
    est    = '0;
    ts     = '0;
    sym    = '0;
    sts_res = '0;
    sts_ctr = '0;
    aoa_in  = '0;
  endtask

  task automatic clocks(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic frame_start(int gen, int ant);
    cfg.gen     = 8'(gen);
    cfg.ant_sel = ant[0];
    @(negedge clk);
    tl.frame_start = 1'b1;
    @(negedge clk);
    tl.frame_start = 1'b0;
    // The bank may change once the frame has latched it
    cfg.gen        = 8'($urandom);
    cfg.ant_sel    = 1'($urandom);
  endtask

  task automatic pulse_est(bit short_est);
    @(negedge clk);
    est.valid     = 1'b1;
    est.short_est = short_est;
    @(negedge clk);
    est = '0;
  endtask

  task automatic pulse_sfd(longint idx);
    @(negedge clk);
    tl.sfd     = 1'b1;
    tl.sfd_idx = SIDX_W'(idx);
    @(negedge clk);
    tl.sfd = 1'b0;
  endtask

  task automatic pulse_ts(longint value, bit invalid, int offset);
    @(negedge clk);
    ts.valid     = 1'b1;
    ts.ts        = TIME_W'(value);
    ts.invalid   = invalid;
    ts.fp_offset = 16'(offset);
    @(negedge clk);
    ts = '0;
  endtask

  // The AoA fields come with the STS result
  task automatic pulse_sts(bit fail_flag, int diff, int quality, mub_aoa_res_s aoa = '0);
    @(negedge clk);
    sts_res.valid   = 1'b1;
    sts_res.fail    = fail_flag;
    sts_res.diff    = STS_DIFF_W'(diff);
    sts_res.quality = STS_QUAL_W'(quality);
    sts_res.ctr     = $urandom;
    aoa_in          = aoa;
    @(negedge clk);
    sts_res = '0;
    aoa_in  = '0;
  endtask

  task automatic pulse_abort();
    @(negedge clk);
    rx_cmd.abort = 1'b1;
    @(negedge clk);
    rx_cmd.abort = 1'b0;
  endtask

  // Symbols of blocks first .. last-1; returns early on rxhdr.stop or at abort_at
  task automatic drive_blocks(rx_frame f, int first, int last, int abort_at, output bit aborted);
    aborted = 1'b0;
    for (int b = first; b < last; b++) begin
      int p = (b < f.n_h) ? 4 : PRESPREAD[f.rate];
      int period = fast ? (8 * SYMBOLS / p + 40) : 1368;
      int t = 0;
      if (stop_seen) return;
      for (int g = 0; g < 8; g++) begin
        for (int k = 0; k < 12; k++) begin
          int s = 96 * b + 12 * g + k;
          if (s == abort_at) begin
            sym = '0;
            if (!quiet_stop) pulse_abort();
            aborted = 1'b1;
            return;
          end
          @(negedge clk);
          sym.valid = 1'b1;
          sym.first = (k == 0);
          sym.re    = SYM_W'(f.sym_re[s]);
          sym.im    = SYM_W'(f.sym_im[s]);
          sym.amp   = SYM_W'(f.amp);
          @(negedge clk);
          sym = '0;
          t += 2;
          if (!fast) begin
            clocks((k == 11) ? 171 - 12 * 14 + 12 : 12);
            t += (k == 11) ? 171 - 12 * 14 + 12 : 12;
          end
        end
      end
      if (fast && t < period) clocks(period - t);
    end
  endtask

  // Record the packet that a frame must produce
  function automatic exp_s expect_frame(rx_frame f, int gen, int ant, longint ts_value, bit ts_sent,
                                        bit ts_invalid, int fp_offset, bit short_est);
    exp_s e;
    e.id = frame_id;
    e.data = f.data();
    e.flags = 0;
    e.flags_optional = 0;
    e.prefix_ok = 1'b0;
    e.cut_len_known = 1'b0;
    e.cut_words = 0;
    e.dropped = 1'b0;
    e.drop_expected = 1'b0;
    e.drop_known = 1'b0;
    e.ts = ts_value;
    e.gen = gen;
    e.ant = ant;
    e.rate = f.hdr_rate & 7;
    e.mhr = f.hdr_mhr & 31;
    e.len = f.hdr_len & 14'h3FFF;
    e.fp_offset = fp_offset;
    e.hdr_may_be_zero = 1'b0;
    e.quality = f.rx_quality;
    e.sts = 1'b0;
    e.sts_diff = 0;
    e.sts_ctr = 0;
    e.aoa = 1'b0;
    e.aoa_clip = 1'b0;
    e.aoa_pdoa = 0;
    e.aoa_angle = 0;
    e.aoa_mag0 = 0;
    e.aoa_mag1 = 0;
    e.flags |= f.rx_flags;
    e.data = f.rx_data;
    check_model_frame(f);
    if (short_est) e.flags |= 1 << F_SHORT;
    if (!ts_sent || ts_invalid) e.flags |= 1 << F_TS_INV;
    return e;
  endfunction

  // One whole frame. abort_at counts symbols, -1 for none, -2 before the SFD
  task automatic run_frame(rx_frame f, int abort_at = -1, bit model_stall = 1'b0);
    int     gen = $urandom_range(255);
    int     ant = $urandom_range(1);
    bit     short_est = ($urandom_range(9) == 0);
    bit     ts_sent = ($urandom_range(19) != 0);
    bit     ts_invalid = ($urandom_range(19) == 0);
    int     fp_offset = $urandom_range(16'hFFFF);
    longint ts_value = {$urandom, $urandom} & 40'hFF_FFFF_FFFF;
    longint sfd_idx = {$urandom, $urandom} & 34'h3_FFFF_FFFF;
    bit     aborted;
    exp_s   e;
    // An early SFD can bring the estimate after the SFD
    bit     est_late = ($urandom_range(9) == 0);

    prepare(f);
    f.build();
    frame_id++;
    frame_start(gen, ant);
    clocks($urandom_range(40, 5));
    if (!est_late) pulse_est(short_est);
    clocks($urandom_range(40, 5));
    if (abort_at == -2) begin
      pulse_abort();
      clocks(20);
      return;
    end

    e = expect_frame(f, gen, ant, ts_value, ts_sent, ts_invalid, fp_offset, short_est);
    if (abort_at >= 0) begin
      e.flags &= ~((1 << F_CRC) | (1 << F_HCS) | (1 << F_INVALID));
      e.flags |= 1 << F_ABORTED;
      e.flags_optional = (1 << F_HCS) | (1 << F_INVALID);
      e.prefix_ok = 1'b1;
      e.hdr_may_be_zero = 1'b1;
    end
    if (model_stall) apply_stall_model(e);
    expq.push_back(e);
    cur_id = frame_id;
    stop_seen = 1'b0;
    hdr_valid_seen = 1'b0;
    hdr_err_before = hdr_err_count;
    exp_end_idx = (sfd_idx + 4096 * (f.n_h + f.n_p) - 1) & 34'h3_FFFF_FFFF;
    pulse_sfd(sfd_idx);
    clocks($urandom_range(60, 10));
    if (est_late) pulse_est(short_est);
    if (ts_sent) pulse_ts(ts_value, ts_invalid, fp_offset);
    clocks($urandom_range(60, 10));
    drive_blocks(f, 0, f.blocks, abort_at, aborted);
    // Acquisition needs at least 24 pairs before the next SFD, far longer than the decode
    clocks(SFD_GAP);
    if (!aborted) check_header_outcome(f);
  endtask

  // Amplitude reference and noise of one frame
  function automatic void prepare(rx_frame f);
    f.noise_seed = $urandom;
    f.amp = $urandom_range(400, 2047);
    f.noise = (noise_level * f.amp) / 1024;
  endfunction

  // With little noise the testbench receiver must agree with its own transmitter
  function automatic void check_model_frame(rx_frame f);
    int     intended = f.invalid ? (1 << F_INVALID) : f.hcs_bad ? (1 << F_HCS) :
        f.crc_bad ? (1 << F_CRC) : 0;
    octet_q d = f.data();
    checks++;
    if (!f.rx_header_ok && !f.invalid) fail($sformatf("frame %0d: model header decode", frame_id));
    if (f.noise <= 8) begin
      if (f.rx_flags != intended)
        fail($sformatf("frame %0d: model flags %h, built %h", frame_id, f.rx_flags, intended));
      if (f.rx_data != d) fail($sformatf("frame %0d: model data differs", frame_id));
      // Noise-free quality from ideal constellation points, as tabled in the unit description
      if ((intended & ((1 << F_INVALID) | (1 << F_HCS))) == 0
          && (f.rx_quality < f.quality * 0.9 - 2.0 || f.rx_quality > f.quality * 1.1 + 2.0)) begin
        fail($sformatf(
             "frame %0d: model quality %0d, noise-free %0.1f", frame_id, f.rx_quality, f.quality));
      end
    end
  endfunction

  function automatic void check_header_outcome(rx_frame f);
    checks++;
    if ((hdr_err_count - hdr_err_before) != ((f.rx_flags & ((1 << F_INVALID) | (1 << F_HCS))) ? 1 : 0)) begin
      fail($sformatf("frame %0d evt.hdr_err count %0d", frame_id, hdr_err_count - hdr_err_before));
    end
    if (f.rx_flags & ((1 << F_INVALID) | (1 << F_HCS))) begin
      if (!stop_seen) fail($sformatf("frame %0d header error without rxhdr.stop", frame_id));
      if (hdr_valid_seen) fail($sformatf("frame %0d rxhdr.valid on a bad header", frame_id));
    end else begin
      if (!hdr_valid_seen) fail($sformatf("frame %0d no rxhdr.valid", frame_id));
      if (stop_seen) fail($sformatf("frame %0d rxhdr.stop on a good header", frame_id));
    end
  endfunction

  // With the sink stalled throughout, buffer occupancy is exact. The reader
  // takes the first descriptor and prefetches two words into its output stage.
  function automatic void apply_stall_model(ref exp_s e);
    int free = 512 + ((model_used < 2) ? model_used : 2) - model_used;
    int words = (e.data.size() + 3) / 4;
    e.drop_known = 1'b1;
    if (free < 4 || model_pkts >= 8 + ((model_pkts > 0) ? 1 : 0)) begin
      e.drop_expected = 1'b1;
      return;
    end
    if (words > free - 4) begin
      e.flags |= 1 << F_CUT;
      e.cut_len_known = 1'b1;
      e.cut_words = free - 4;
      words = free - 4;
    end
    model_used += words + 4;
    model_pkts++;
  endfunction

  // Wait until the sink has taken every expected packet
  task automatic drain(int limit = 200000);
    int waited = 0;
    while (waited < limit) begin
      int pending = 0;
      foreach (expq[k]) if (!expq[k].dropped) pending++;
      if (pending == 0) break;
      clocks(100);
      waited += 100;
    end
    clocks(50);
    foreach (expq[k]) begin
      if (!expq[k].dropped) fail($sformatf("frame %0d packet missing", expq[k].id));
      else if (expq[k].drop_known && !expq[k].drop_expected) fail("unexpected drop");
    end
    foreach (expq[k]) begin
      if (expq[k].drop_known && expq[k].drop_expected && !expq[k].dropped) begin
        fail($sformatf("frame %0d not dropped", expq[k].id));
      end
    end
    expq.delete();
  endtask

  function automatic rx_frame random_frame(int rate = -1);
    rx_frame f;
    int r = (rate < 0) ? $urandom_range(5) : rate;
    int len;
    unique case ($urandom_range(
        9
    ))
      0:       len = 0;
      1:       len = 1;
      2:       len = 1500;
      default: len = $urandom_range(r == 0 ? 120 : 600);
    endcase
    f = new(r, $urandom_range(16), len);
    f.fill_random();
    return f;
  endfunction

  // One STS frame: trailer only with the STS fields. how: 0 passing result,
  // 1 failing result, 2 abort before the result, 3 result ahead of the
  // timestamp, 4 invalid timestamp, 5 closed by the next frame's SFD (the
  // caller sends it), 6 result ahead of the timestamp and an abort before
  // the timestamp. An AoA frame gets AoA fields with its result; any other
  // STS frame gets stray ones, which must not reach the packet.
  task automatic run_sts_frame(int how, bit aoa = 1'b0);
    int           gen = $urandom_range(255);
    int           ant = $urandom_range(1);
    bit           short_est = ($urandom_range(9) == 0);
    int           fp_offset = $urandom_range(16'hFFFF);
    longint       ts_value = {$urandom, $urandom} & 40'hFF_FFFF_FFFF;
    longint       sfd_idx = {$urandom, $urandom} & 34'h3_FFFF_FFFF;
    int           diff = $urandom_range(4094) - 2047;
    int           quality = $urandom_range(255);
    bit           sts_fail = (how == 1) || (how == 4) || ($urandom_range(3) == 0);
    longint       ctr = $urandom;
    int           hdr_before = hdr_valid_count + stop_count;
    mub_aoa_res_s fields;
    exp_s         e;

    // AoA fields as the AoA unit gives them: zero when invalid, and every
    // STS failure makes them invalid
    fields = mub_aoa_res_s'({$urandom, $urandom, $urandom});
    fields.frame = aoa;
    fields.invalid = 1'b0;
    if (aoa && (sts_fail || $urandom_range(3) == 0)) begin
      fields         = '0;
      fields.frame   = 1'b1;
      fields.invalid = 1'b1;
    end

    frame_id++;
    cfg.sts_mode = 1'b1;
    cfg.aoa_mode = aoa;
    sts_ctr      = 32'(ctr);
    frame_start(gen, ant);
    cfg.sts_mode = 1'($urandom);
    cfg.aoa_mode = 1'($urandom);
    sts_ctr      = $urandom;
    clocks($urandom_range(40, 5));
    pulse_est(short_est);
    clocks($urandom_range(40, 5));

    e.id = frame_id;
    e.data = {};
    e.flags = (short_est ? (1 << F_SHORT) : 0) | ((how == 4 || how == 6) ? (1 << F_TS_INV) : 0);
    e.flags_optional = 0;
    e.prefix_ok = 1'b0;
    e.cut_len_known = 1'b0;
    e.cut_words = 0;
    e.dropped = 1'b0;
    e.drop_expected = 1'b0;
    e.drop_known = 1'b0;
    e.ts = ts_value;
    e.gen = gen;
    e.ant = ant;
    e.rate = 0;
    e.mhr = 0;
    e.len = 0;
    e.fp_offset = fp_offset;
    e.hdr_may_be_zero = 1'b0;
    e.sts = 1'b1;
    e.sts_ctr = ctr;
    e.aoa = aoa;
    e.aoa_clip = 1'b0;
    e.aoa_pdoa = 0;
    e.aoa_angle = 0;
    e.aoa_mag0 = 0;
    e.aoa_mag1 = 0;
    if (how == 2 || how == 5) begin
      e.flags |= (1 << F_ABORTED) | (1 << F_STS_FAIL);
      e.sts_diff = 0;
      e.quality = 0;
    end else begin
      e.flags |= sts_fail ? (1 << F_STS_FAIL) : 0;
      e.sts_diff = diff;
      e.quality = quality;
    end
    if (how == 6) e.flags |= 1 << F_ABORTED;
    if (aoa && (how == 2 || how == 5 || how == 6 || fields.invalid)) begin
      e.flags |= 1 << F_AOA_INVALID;
    end else if (aoa) begin
      e.aoa_clip = fields.clip;
      e.aoa_pdoa = fields.pdoa;
      e.aoa_angle = fields.angle;
      e.aoa_mag0 = fields.mag0;
      e.aoa_mag1 = fields.mag1;
    end
    expq.push_back(e);
    cur_id = frame_id;

    pulse_sfd(sfd_idx);
    clocks($urandom_range(60, 10));
    if (how == 3 || how == 6) begin
      int done_before = done_count;
      pulse_sts(sts_fail, diff, quality, fields);
      clocks($urandom_range(200, 20));
      checks++;
      if (done_count != done_before) fail("STS packet closed ahead of the timestamp");
    end
    if (how == 6) begin
      pulse_abort();
    end else begin
      pulse_ts(ts_value, how == 4, fp_offset);
    end
    clocks($urandom_range(2000, 100));
    if (how == 2) pulse_abort();
    // A result in the clock of an abort or after it belongs to no frame
    if (how == 0 || how == 1 || how == 4 || how == 2) pulse_sts(sts_fail, diff, quality, fields);
    clocks(200);
    checks++;
    if (hdr_valid_count + stop_count != hdr_before) fail("rxhdr for an STS frame");
  endtask

  // ===========================================================================
  // Scenarios
  // ===========================================================================
  // STS frames of every outcome between data frames, with stray results
  task automatic test_sts();
    for (int round = 0; round < 3; round++) begin
      // A result while a data frame decodes belongs to no STS frame
      fork
        begin
          wait (dut.dec_r == 2'd1);
          clocks($urandom_range(50, 1));
          pulse_sts(1'($urandom), $urandom_range(4094) - 2047, $urandom_range(255));
        end
      join_none
      cfg.sts_mode = 1'b0;
      run_frame(random_frame());
      for (int how = 0; how < 6; how++) run_sts_frame(how);
      run_sts_frame(0);
      cfg.sts_mode = 1'b0;
      run_frame(random_frame());
      drain();
    end
  endtask

  // AoA frames of every outcome, STS frames without AoA and data frames with
  // AOA_MODE set, which must all leave the AoA fields clear
  task automatic test_aoa();
    for (int round = 0; round < 3; round++) begin
      cfg.sts_mode = 1'b0;
      cfg.aoa_mode = 1'b1;
      run_frame(random_frame());
      for (int how = 0; how < 7; how++) run_sts_frame(how, 1'b1);
      for (int k = 0; k < 4; k++) run_sts_frame(0, 1'b1);
      run_sts_frame(5, 1'b1);
      run_sts_frame(0, 1'b0);
      run_sts_frame(5, 1'b0);
      run_sts_frame(1, 1'b1);
      cfg.sts_mode = 1'b0;
      cfg.aoa_mode = 1'b1;
      run_frame(random_frame());
      drain();
    end
  endtask

  task automatic test_rates();
    int lens[4] = '{0, 1, 0, 1500};
    for (int r = 0; r < 6; r++) begin
      for (int k = 0; k < 4; k++) begin
        rx_frame f;
        int len = (k == 2) ? $urandom_range(2, 400) : lens[k];
        f = new(r, (k == 0) ? 0 : (k == 1) ? 16 : $urandom_range(16), len);
        f.fill_random();
        run_frame(f);
      end
    end
    drain();
  endtask

  task automatic test_mac_headers();
    for (int m = 0; m <= 16; m++) begin
      rx_frame f = new($urandom_range(2, 5), m, $urandom_range(0, 40));
      f.fill_random();
      run_frame(f);
    end
    drain();
  endtask

  task automatic test_errors();
    rx_frame f;
    for (int k = 0; k < 12; k++) begin
      f = random_frame();
      if (f.payload_len > 200) begin
        f.payload_len = 200;
        f.hdr_len = 200;
        f.fill_random();
      end
      unique case (k % 6)
        0: f.hdr_rate = 6 + (k % 2);
        1: f.hdr_rate = 7;
        2: f.hdr_mhr = 17 + $urandom_range(14);
        3: f.hdr_len = 1501 + $urandom_range(1000);
        4: f.hcs_bad = 1'b1;
        default: f.crc_bad = 1'b1;
      endcase
      run_frame(f);
      f = random_frame();
      run_frame(f);
    end
    drain();
  endtask

  task automatic test_backpressure();
    ready_mode = 1;
    for (int k = 0; k < 10; k++) begin
      ready_pct = $urandom_range(5, 95);
      run_frame(random_frame());
    end
    drain();
    ready_mode = 0;
  endtask

  // Sink stalled: a maximal frame, a cut frame, a dropped frame, then release
  task automatic test_cut_drop();
    rx_frame f;
    ready_mode = 2;
    model_used = 0;
    model_pkts = 0;
    f = new(5, 16, 1500);
    f.fill_random();
    run_frame(f, -1, 1'b1);
    f = new(5, 4, 900);
    f.fill_random();
    run_frame(f, -1, 1'b1);
    f = new(3, 2, 50);
    f.fill_random();
    run_frame(f, -1, 1'b1);
    f = new(2, 0, 0);
    f.fill_random();
    run_frame(f, -1, 1'b1);
    clocks(500);
    ready_mode = 1;
    ready_pct  = 30;
    drain();

    // The last partial word meets the reserve: 127 whole words fit after a maximal packet
    ready_mode = 2;
    model_used = 0;
    model_pkts = 0;
    f = new(4, 16, 1500);
    f.fill_random();
    run_frame(f, -1, 1'b1);
    f = new(3, 4, 127 * 4 + 2 - 4);
    f.fill_random();
    run_frame(f, -1, 1'b1);
    clocks(200);
    ready_mode = 0;
    drain();

    // Small frames stalled until the descriptor queue fills
    ready_mode = 2;
    model_used = 0;
    model_pkts = 0;
    for (int k = 0; k < 11; k++) begin
      f = new(5, $urandom_range(2), $urandom_range(8));
      f.fill_random();
      run_frame(f, -1, 1'b1);
    end
    clocks(200);
    ready_mode = 0;
    drain();
  endtask

  task automatic test_abort();
    for (int k = 0; k < 12; k++) begin
      rx_frame f = random_frame($urandom_range(1, 5));
      int total;
      f.build();
      total = 96 * (f.n_h + f.n_p);
      unique case (k % 4)
        0: run_frame(f, -2);
        1: run_frame(f, $urandom_range(total - 1));
        2: run_frame(f, 96 * f.n_h + $urandom_range(96 * f.n_p - 1));
        default: run_frame(f, $urandom_range(95));
      endcase
      run_frame(random_frame());

      // Symbols stop without an abort and the next SFD closes the frame
      f = random_frame($urandom_range(1, 5));
      f.build();
      quiet_stop = 1'b1;
      run_frame(f, 96 * f.n_h + $urandom_range(96 * f.n_p - 1));
      quiet_stop = 1'b0;
      run_frame(random_frame());
    end
    drain();
  endtask

  // The next frame starts while the previous one still decodes and drains
  task automatic test_back_to_back();
    rx_frame f;
    rx_frame g;
    exp_s    e;
    bit      aborted;
    int      gen = $urandom_range(255);
    int      ant = $urandom_range(1);
    ready_mode = 1;
    ready_pct = 50;
    f = random_frame();
    prepare(f);
    f.build();
    frame_start(gen, ant);
    for (int k = 0; k < 8; k++) begin
      longint sfd_idx = {$urandom, $urandom} & 34'h3_FFFF_FFFF;
      longint ts_value = {$urandom, $urandom} & 40'hFF_FFFF_FFFF;
      int     fp_offset = $urandom_range(16'hFFFF);
      int     next_gen = $urandom_range(255);
      int     next_ant = $urandom_range(1);
      frame_id++;
      e = expect_frame(f, gen, ant, ts_value, 1'b1, 1'b0, fp_offset, 1'b0);
      expq.push_back(e);
      cur_id = frame_id;
      stop_seen = 1'b0;
      hdr_valid_seen = 1'b0;
      hdr_err_before = hdr_err_count;
      exp_end_idx = (sfd_idx + 4096 * (f.n_h + f.n_p) - 1) & 34'h3_FFFF_FFFF;
      pulse_sfd(sfd_idx);
      clocks(20);
      pulse_ts(ts_value, 1'b0, fp_offset);
      drive_blocks(f, 0, f.blocks - 1, -1, aborted);
      g = random_frame();
      g.noise_seed = $urandom;
      g.build();
      fork
        drive_blocks(f, f.blocks - 1, f.blocks, -1, aborted);
        begin
          clocks(30);
          frame_start(next_gen, next_ant);
          clocks(20);
          pulse_est(1'b0);
        end
      join
      clocks(SFD_GAP);
      check_header_outcome(f);
      f   = g;
      gen = next_gen;
      ant = next_ant;
    end
    drain();
    ready_mode = 0;
  endtask

  // Payload bit errors at 16-QAM and 64-QAM, predicted by the testbench receiver
  task automatic test_noise();
    noise_level = 55;
    for (int k = 0; k < 16; k++) begin
      rx_frame f = random_frame($urandom_range(3, 5));
      run_frame(f);
      if (f.rx_flags & (1 << F_CRC)) noisy_crc++;
    end
    drain();
    $display("noise: %0d of 16 frames with CRC-32 errors", noisy_crc);
    noise_level = 4;
  endtask

  // The testbench's own model against the worked examples of the specification
  function automatic void check_model();
    uint_q  bits;
    uint_q  x;
    octet_q mac;
    string  expected = "1111111111111000000000000001000000000000";
    checks++;
    for (int k = 0; k < 24; k++) bits.push_back((24'h00304C >> k) & 1);
    if (hcs_of(bits) != 16'hDDCB) fail("model: HCS of the PHY header example");
    mac = '{8'hA5, 8'h3C};
    foreach (mac[k]) for (int b = 0; b < 8; b++) bits.push_back((mac[k] >> b) & 1);
    if (hcs_of(bits) != 16'hFCF8) fail("model: HCS of the MAC header example");
    x = scrambler_seq(40);
    foreach (x[k]) begin
      if (x[k] != ((expected[k] == "1") ? 1 : 0)) fail($sformatf("model: scrambler bit %0d", k));
    end
    mac = '{8'h31, 8'h32, 8'h33, 8'h34, 8'h35, 8'h36, 8'h37, 8'h38, 8'h39};
    if (crc32_of(mac) != 32'hCBF4_3926) fail("model: CRC-32 check value");
  endfunction

  // Reset in mid-packet and mid-frame, then traffic again from the first clock
  task automatic test_reset();
    rx_frame f;
    bit      aborted;
    ready_mode = 1;
    ready_pct  = 5;
    for (int k = 0; k < 3; k++) begin
      f = random_frame(5);
      f.payload_len = 1000;
      f.hdr_len = 1000;
      f.fill_random();
      run_frame(f);
      f = random_frame(3);
      prepare(f);
      f.build();
      frame_start(1, 0);
      stop_seen   = 1'b0;
      exp_end_idx = 4096 * (f.n_h + f.n_p) - 1;
      pulse_sfd(0);
      drive_blocks(f, 0, f.n_h + 1, -1, aborted);
      clocks($urandom_range(300));
      @(negedge clk);
      rst_n = 1'b0;
      expq.delete();
      done_gen.delete();
      packets = 0;
      done_count = 0;
      cut_events = 0;
      cut_packets = 0;
      clocks($urandom_range(5, 1));
      checks++;
      if (tvalid !== 1'b0) fail("TVALID high in reset");
      @(negedge clk);
      rst_n = 1'b1;
      run_frame(random_frame());
      drain();
    end
    ready_mode = 0;
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================
  initial begin
    string name;
    int    codeset_bad;

    errors = 0;
    checks = 0;
    packets = 0;
    frame_id = 0;
    cycle = 0;
    ready_mode = 0;
    ready_pct = 100;
    hdr_valid_count = 0;
    hdr_err_count = 0;
    stop_count = 0;
    done_count = 0;
    drop_count = 0;
    cut_events = 0;
    cut_packets = 0;
    quiet_stop = 1'b0;
    noise_level = 4;
    noisy_crc = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", name)) name = "rates";
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 20_000_000;
    fast = !$test$plusargs("air");
    void'($urandom(seed));

    check_model();
    build_codeset();
    codeset_bad = codeset_errors();
    checks++;
    if (codeset_bad != 0)
      fail($sformatf("codeset: %0d entries of C^T C differ from 64 I", codeset_bad));

    cfg = '0;
    idle_inputs();
    clocks(5);
    @(negedge clk);
    rst_n = 1'b1;
    clocks(5);

    unique case (name)
      "rates":        test_rates();
      "mhr":          test_mac_headers();
      "errors":       test_errors();
      "backpressure": test_backpressure();
      "cut_drop":     test_cut_drop();
      "abort":        test_abort();
      "b2b":          test_back_to_back();
      "reset":        test_reset();
      "noise":        test_noise();
      "sts":          test_sts();
      "aoa":          test_aoa();
      "all": begin
        test_mac_headers();
        test_errors();
        test_abort();
        test_cut_drop();
      end
      default:        fail($sformatf("unknown test %s", name));
    endcase

    clocks(100);
    checks++;
    if (done_count != packets) fail($sformatf("frame_done %0d, packets %0d", done_count, packets));
    if (packets == 0) fail("no packet received");
    if (cut_events != cut_packets)
      fail($sformatf("evt.cut %0d, cut packets %0d", cut_events, cut_packets));
    $display("test %s: %0d frames, %0d packets, %0d dropped, %0d checks, %0d errors", name,
             frame_id, packets, drop_count, checks, errors);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
      $fatal(1, "%0d errors", errors);
    end
    $finish;
  end

endmodule
