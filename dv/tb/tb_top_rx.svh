// =============================================================================
// tb_top_rx.svh : top-level receive tests of device B
// =============================================================================

  import mub_tb_rx_pkg::*;

  // ===========================================================================
  // Receive-test helpers
  // ===========================================================================
  mub_tb_rx_source    rx_source;
  mub_tb_rx_clock_map rx_map;

  // Device A's side of the channel to B comes from the test's own source.
  task automatic rx_take_channel();
    rx_source = new("A to B", dev_a);
    fork
      rx_source.run_source();
    join_none
    @(posedge dev_a.clk);
    channel[1].source = rx_source;
    rx_map = new(dev_b);
    rx_map.capture();
  endtask

  task automatic rx_listen(int n_rep);
    mac[1].shadow.rx_continuous = 1'b1;
    mac[1].shadow.n_cir         = 8;
    configure(1, 3, 0, n_rep);
    mac[1].rx_start();
    apb[1].write(REG_RX_COUNTS, 32'hFFFF_FFFF);
    apb[1].write(REG_IRQ_STATUS, 32'h0000_03FF);
    apb[1].write(REG_ERROR, 32'h0000_000F);
  endtask

  function automatic real rx_first_path_ns();
    real first;
    first = channel[1].tap_delay[0];
    foreach (channel[1].tap_delay[t])
      if (channel[1].tap_delay[t] < first) first = channel[1].tap_delay[t];
    return first;
  endfunction

  // The trailer's timestamp is the arrival of the first path's SFD reference
  // at B's ADC. Half a sample of slack leaves room for the estimator, as the
  // accuracy targets are measured elsewhere.
  function automatic void rx_check_timestamp(string label, mub_tb_rx_pkt pkt, longint start,
                                             int sfd_offset);
    logic [39:0] expected;
    longint      error;
    expected = rx_map.time_at(arrival_ns(dev_a, start + sfd_offset, rx_first_path_ns()));
    error    = time_diff(pkt.timestamp(), expected);
    note($sformatf("%s: RX timestamp %h, %0d units from the SFD reference's arrival", label,
                   pkt.timestamp(), error));
    if (error > 32 || error < -32)
      fail($sformatf("%s: RX timestamp %h, SFD reference arrived at %h (%0d units apart)", label,
                     pkt.timestamp(), expected, error));
  endfunction

  task automatic rx_wait_packets(int count, int limit);
    int clocks;
    clocks = 0;
    while (rx_done_b.size() < count && clocks < limit) begin
      @(posedge dev_b.clk);
      clocks++;
    end
  endtask

  // Header fields, data octets and generation of a packet of a whole frame.
  function automatic void rx_check_whole(string label, mub_tb_rx_pkt pkt, mub_tb_tx_vec vec,
                                         int generation, logic [15:0] flags);
    if (pkt.flags() != flags)
      fail($sformatf("%s: flags %h, expected %h", label, pkt.flags(), flags));
    if (pkt.rate() != vec.rate || pkt.mhr_len() != vec.mhr_len
        || pkt.payload_len() != vec.payload_len)
      fail($sformatf("%s: trailer rate %0d, MAC header %0d, payload %0d, sent %0d, %0d, %0d",
                     label, pkt.rate(), pkt.mhr_len(), pkt.payload_len(), vec.rate, vec.mhr_len,
                     vec.payload_len));
    if (pkt.octets.size() != vec.octets.size())
      fail($sformatf("%s: %0d data octets, sent %0d", label, pkt.octets.size(),
                     vec.octets.size()));
    else if (pkt.octets != vec.octets) fail($sformatf("%s: data octets differ", label));
    if (pkt.generation() != generation)
      fail($sformatf("%s: generation %0d, expected %0d", label, pkt.generation(), generation));
    if (pkt.antenna() != mac[1].active.antenna)
      fail($sformatf("%s: antenna %0d in the trailer", label, pkt.antenna()));
  endfunction

  // Counters of RX_COUNTS, each compared with its expected value.
  task automatic rx_check_counts(string label, int delivered, int header_errors, int dropped);
    logic [31:0] counts;
    apb[1].read(REG_RX_COUNTS, counts);
    if (count_field(counts, COUNT_DELIVERED) != delivered
        || count_field(counts, COUNT_HDR_ERR) != header_errors
        || count_field(counts, COUNT_DROPPED) != dropped)
      fail($sformatf("%s: RX_COUNTS %h, expected delivered %0d, header errors %0d, dropped %0d",
                     label, counts, delivered, header_errors, dropped));
    if (count_field(counts, COUNT_FALSE) != 0)
      note($sformatf("%s: %0d false alarms", label, count_field(counts, COUNT_FALSE)));
  endtask

  function automatic bit rx_same_prefix(byte unsigned a[$], byte unsigned b[$], int count);
    if (a.size() < count || b.size() < count) return 0;
    for (int i = 0; i < count; i++) if (a[i] != b[i]) return 0;
    return 1;
  endfunction

  task automatic rx_wait_listen(string label);
    logic [31:0] status;
    int          polls;
    polls = 0;
    do begin
      apb[1].read(REG_STATUS, status);
      polls++;
      if (status[2:0] != STATE_LISTEN) repeat (100) @(posedge dev_b.clk);
    end while (status[2:0] != STATE_LISTEN && polls < 400);
    if (status[2:0] != STATE_LISTEN)
      fail($sformatf("%s: B in state %0d, not listening", label, status[2:0]));
    else if (polls > 1) note($sformatf("%s: B listening again after %0d polls", label, polls));
  endtask

  task automatic rx_wait_source_sample(longint index);
    while (rx_source.samples_seen <= index) @(posedge dev_a.clk);
  endtask

  // ===========================================================================
  // Receive buffer prediction
  // ===========================================================================
  // One frame's outcome under held TREADY. The reservation needs four free
  // words and room in the queue, and data words then fit while more than the
  // reserve is free. A partial last word that finds only the reserve free
  // does not fit either, so such a frame is cut after its full words.
  typedef struct {
    bit packet;
    bit cut;
    int words;
  } rx_outcome_t;

  function automatic rx_outcome_t rx_reserve(int octets, inout int free_words, inout int held);
    rx_outcome_t outcome;
    int          room;
    int          total;
    outcome = '{packet: 1'b0, cut: 1'b0, words: 0};
    if (free_words < TRAILER_WORDS || held > WAITING_PACKETS) return outcome;
    room           = free_words - TRAILER_WORDS;
    total          = (octets + 3) / 4;
    outcome.packet = 1'b1;
    outcome.cut    = total > room;
    outcome.words  = outcome.cut ? room : total;
    free_words -= outcome.words + TRAILER_WORDS;
    if (held == 0) free_words += OUTPUT_WORDS;
    held++;
    return outcome;
  endfunction

  function automatic logic [3:0] rx_keep_of(int octets);
    if (octets == 0) return 4'h0;
    if (octets % 4 == 0) return 4'hF;
    return 4'((1 << (octets % 4)) - 1);
  endfunction

  // TKEEP of the last data beat of every packet of B, 0 for a trailer alone
  logic [3:0] rx_last_keep[$];

  task automatic rx_keep_watch();
    logic [3:0] keeps[$];
    forever begin
      @(posedge dev_b.clk);
      if (dev_b.rst_n !== 1'b1) keeps.delete();
      else if (dev_b.rx_tvalid === 1'b1 && dev_b.rx_tready === 1'b1) begin
        keeps.push_back(dev_b.rx_tkeep);
        if (dev_b.rx_tlast === 1'b1) begin
          rx_last_keep.push_back(keeps.size() > TRAILER_WORDS ?
                                 keeps[keeps.size()-TRAILER_WORDS-1] : 4'h0);
          keeps.delete();
        end
      end
    end
  endtask

  function automatic void rx_check_last_keep(string label, logic [3:0] expected);
    logic [3:0] keep;
    if (rx_last_keep.size() == 0) begin
      fail($sformatf("%s: no TKEEP record for the packet", label));
      return;
    end
    keep = rx_last_keep.pop_front();
    if (keep !== expected)
      fail($sformatf("%s: last data beat TKEEP %h, expected %h", label, keep, expected));
  endfunction

  // ===========================================================================
  // Back-to-back frames with a 20 dB step
  // ===========================================================================
  // Device A sends each pair of vectors as two frames, the second relayed
  // level_db stronger. It starts at the first access clock that the ports
  // let a MAC reach after the first frame (gap_samples below zero), or by a
  // delayed start gap_samples after the first frame's last sample. B listens
  // in continuous mode, and a commit requested during the first frame gives
  // the second frame the next generation. A preamble of N_cir + 8 pairs may
  // lose too much to the first frame's estimate window, so with strict
  // cleared the second frame need only follow the whole-or-flagged rule.
  task automatic test_rx_back_to_back();
    string names[$];
    int    gap;
    real   level_db;
    int    n_rep;
    bit    strict;
    vec_names(names);
    if (names.size() % 2 != 0) fail("back-to-back test needs vectors in pairs");
    if (!$value$plusargs("strict=%d", strict)) strict = 1'b1;
    if (!$value$plusargs("gap_samples=%d", gap)) gap = -1;
    if (!$value$plusargs("level_db=%f", level_db)) level_db = 20.0;
    rx_take_channel();
    rx_source.relay_on = 1'b1;
    n_rep = 16;
    foreach (names[i]) begin
      mub_tb_tx_vec vec;
      vec = load_vec(names[i]);
      if (vec.n_rep > n_rep) n_rep = vec.n_rep;
    end
    rx_listen(n_rep);

    for (int p = 0; p + 1 < names.size(); p += 2) begin
      mub_tb_tx_vec    vec[2];
      mub_tb_dac_frame frame[2];
      mub_tb_rx_pkt    pkt[2];
      longint          start[2];
      logic [39:0]     first_start;
      logic [39:0]     when;
      logic [31:0]     status;
      int              gain[2];
      int              clips;
      int              generation[2];
      int              first_log;
      int              packets;
      logic [31:0]     irq_status;
      string           label;
      vec[0] = load_vec(names[p]);
      vec[1] = load_vec(names[p+1]);
      label  = $sformatf("pair %s, %s", names[p], names[p+1]);
      if (vec[0].rate != vec[1].rate || vec[0].mhr_len != vec[1].mhr_len
          || vec[0].n_rep != vec[1].n_rep)
        fail($sformatf("%s: both frames of a pair need one frame setting", label));
      note($sformatf("%s: rate %0d, gap %0d samples, second frame %.1f dB stronger", label,
                     vec[0].rate, gap, level_db));

      // both packets buffered in A, levels for the relay
      configure(0, vec[0].rate, vec[0].mhr_len, vec[0].n_rep);
      src[0].send_vec(vec[0]);
      src[0].send_vec(vec[1]);
      rx_source.relay_levels.delete();
      rx_source.relay_levels.push_back(1.0);
      rx_source.relay_levels.push_back($pow(10.0, level_db / 20.0));
      first_log     = rx_source.starts.size();
      generation[0] = mac[1].generation;
      apb[1].write(REG_RX_COUNTS, 32'hFFFF_FFFF);

      // first frame, and a commit on B while it is received
      mac[0].tx_start(vec[0].mhr_len + vec[0].payload_len);
      while (mon[0].current == null) @(posedge dev_a.clk);
      first_start = mon[0].current.start_time;
      while (rx_source.starts.size() <= first_log) @(posedge dev_a.clk);
      start[0] = rx_source.starts[first_log];
      rx_wait_source_sample(start[0] + vec[0].sfd_offset + 100);
      gain[0] = int'(dev_b.gain);
      mac[1].shadow.rate = (mac[1].shadow.rate + 1) % 6;
      mac[1].write_shadow();
      mac[1].commit(1'b0);
      generation[1] = mac[1].generation;
      apb[1].read(REG_STATUS, status);
      if (status[2:0] != STATE_RX_FRAME || !status[STATUS_PENDING])
        fail($sformatf("%s: B state %0d, pending %0b after its SFD, expected a frame in progress",
                       label, status[2:0], status[STATUS_PENDING]));

      // the first frame's SFD is found within a pair of its reference
      rx_wait_source_sample(start[0] + vec[0].sfd_offset + 2048);
      apb[1].read(REG_IRQ_STATUS, irq_status);
      apb[1].write(REG_IRQ_STATUS, 32'h0000_03FF);
      if (!irq_status[IRQ_RX_SFD]) fail($sformatf("%s: B found no SFD in the first frame", label));

      // second frame as soon as A's transmit frame has ended
      apb[0].idle_max = 0;
      while (dev_a.rf_tx_en !== 1'b0) @(negedge dev_a.clk);
      if (gap < 0) begin
        mac[0].tx_start(vec[1].mhr_len + vec[1].payload_len);
      end else begin
        when = first_start + 40'(64 * (longint'(vec[0].samples) + gap + vec[1].sfd_offset));
        mac[0].tx_start_at(when, vec[1].mhr_len + vec[1].payload_len);
      end
      apb[0].idle_max = 3;
      while (rx_source.starts.size() <= first_log + 1) @(posedge dev_a.clk);
      start[1] = rx_source.starts[first_log+1];
      note($sformatf("%s: second frame starts %0d samples after the first one's last", label,
                     start[1] - start[0] - vec[0].samples));
      clips = front[1].clip_count;
      rx_wait_source_sample(start[1] + vec[1].sfd_offset + 100);
      clips   = front[1].clip_count - clips;
      gain[1] = int'(dev_b.gain);

      // both frames at A's DAC and their status
      for (int f = 0; f < 2; f++) begin
        mon[0].wait_frame(frame_clocks(vec[f]), frame[f]);
        void'(compare_dac("A", frame[f], vec[f]));
      end
      mac[0].check_tx_status(frame[0], vec[0].sfd_offset);
      mac[0].check_tx_status(frame[1], vec[1].sfd_offset);
      if (gap >= 0 && frame[1] != null && frame[1].sample_time(vec[1].sfd_offset) !== when)
        fail($sformatf("%s: second SFD reference at %h, programmed %h", label,
                       frame[1].sample_time(vec[1].sfd_offset), when));

      // the AGC follows the step
      note($sformatf("%s: gain word %0d then %0d, %0d clipped ADC samples", label, gain[0],
                     gain[1], clips));
      if (clips == 0) fail($sformatf("%s: no clipping on the stronger frame", label));
      if (real'(gain[0] - gain[1]) < level_db - 3.0 || real'(gain[0] - gain[1]) > level_db + 3.0)
        fail($sformatf("%s: gain word stepped from %0d to %0d for a %.1f dB step", label,
                       gain[0], gain[1], level_db));

      // One packet per frame that found its SFD, each with its own generation
      // and timestamp. Without strict, a second frame that lost too much of
      // its preamble may be missed or flagged.
      rx_wait_packets(2, 20000);
      repeat (2000) @(posedge dev_b.clk);
      apb[1].read(REG_IRQ_STATUS, irq_status);
      packets = irq_status[IRQ_RX_SFD] ? 2 : 1;
      if (strict && packets != 2) fail($sformatf("%s: B found no SFD in the second frame", label));
      if (rx_done_b.size() != packets) begin
        fail($sformatf("%s: %0d packets from B, expected %0d", label, rx_done_b.size(),
                       packets));
        rx_done_b.delete();
        continue;
      end
      for (int f = 0; f < packets; f++) begin
        string frame_label;
        frame_label = $sformatf("%s, frame %0d", label, f + 1);
        pkt[f]      = rx_done_b.pop_front();
        if (strict || f == 0 || pkt[f].flags() == 0) begin
          rx_check_whole(frame_label, pkt[f], vec[f], generation[f], 16'h0);
          rx_check_timestamp(frame_label, pkt[f], start[f], vec[f].sfd_offset);
        end else begin
          note($sformatf("%s: delivered with flags %h", frame_label, pkt[f].flags()));
          if (pkt[f].generation() != generation[f])
            fail($sformatf("%s: generation %0d, expected %0d", frame_label,
                           pkt[f].generation(), generation[f]));
          cover_hit("rx_back_to_back_flagged");
        end
      end
      if (packets == 1) cover_hit("rx_back_to_back_missed");
      else if (pkt[0].timestamp() == pkt[1].timestamp())
        fail($sformatf("%s: both packets carry timestamp %h", label, pkt[0].timestamp()));
      if (packets == 2 && pkt[1].flags() == 0)
        check_estimate(apb[1], channel[1], $sformatf("%s, frame 2", label), mac[1].active.n_cir);
      mac[1].wait_commit_applied();
      rx_check_counts(label, packets, 0, 0);
      if (gap < 0) cover_hit("rx_back_to_back_earliest");
      else cover_hit("rx_back_to_back_in_window");
      cover_hit($sformatf("rx_agc_step_rate_%0d", vec[0].rate));
    end
  endtask

  // ===========================================================================
  // Header and check errors
  // ===========================================================================
  // Frames from the reference model with invalid headers or failing checks are
  // played into B's channel in place of A's DAC. Each frame's frame.txt gives
  // its expected flags and data octets. The +vecs frames are played one at a
  // time, then the +chain frames back to back with no gap, so that each one
  // arrives while B still handles the one before.
  typedef struct {
    mub_tb_tx_vec vec;
    string        name;
    logic [15:0]  flags;
    int           octets;
    int           payload_field;
  } rx_fault_t;

  function automatic bit rx_load_fault(string name, output rx_fault_t fault);
    longint keys[string];
    fault.vec  = load_vec(name);
    fault.name = name;
    if (!read_frame_keys(fault.vec.dir, keys)) return 0;
    if (!keys.exists("expect_flags") || !keys.exists("expect_octets")
        || !keys.exists("hdr_payload_len")) begin
      fail($sformatf("%s/frame.txt: no expected outcome", fault.vec.dir));
      return 0;
    end
    fault.flags         = 16'(keys["expect_flags"]);
    fault.octets        = int'(keys["expect_octets"]);
    fault.payload_field = int'(keys["hdr_payload_len"]);
    return 1;
  endfunction

  // trailer and data against the frame's header and checks
  function automatic void rx_check_fault(string label, mub_tb_rx_pkt pkt, rx_fault_t fault,
                                         longint start);
    if (pkt.flags() != fault.flags)
      fail($sformatf("%s: flags %h, expected %h", label, pkt.flags(), fault.flags));
    if (pkt.tuser != (fault.flags != 0))
      fail($sformatf("%s: TUSER %0b on the last beat", label, pkt.tuser));
    if (pkt.rate() != fault.vec.rate || pkt.mhr_len() != fault.vec.mhr_len
        || pkt.payload_len() != fault.payload_field)
      fail($sformatf("%s: trailer rate %0d, MAC header %0d, payload %0d", label, pkt.rate(),
                     pkt.mhr_len(), pkt.payload_len()));
    if (pkt.octets.size() != fault.octets)
      fail($sformatf("%s: %0d data octets, expected %0d", label, pkt.octets.size(),
                     fault.octets));
    else if (fault.octets > 0 && pkt.octets != fault.vec.octets)
      fail($sformatf("%s: data octets differ from those sent", label));
    if (pkt.generation() != mac[1].generation)
      fail($sformatf("%s: generation %0d, bank %0d", label, pkt.generation(),
                     mac[1].generation));
    rx_check_timestamp(label, pkt, start, fault.vec.sfd_offset);
    if (fault.flags[FLAG_HDR_INVALID]) cover_hit("rx_error_header_invalid");
    if (fault.flags[FLAG_HCS_ERR]) cover_hit("rx_error_hcs");
    if (fault.flags[FLAG_CRC_ERR]) cover_hit("rx_error_crc");
  endfunction

  // Play a group of frames with the given gap and check one packet each.
  // Every packet counts as delivered, and a header error also in its own
  // counter. Section 5.9 leaves open whether frame_done follows hdr_err.
  task automatic rx_play_faults(string label, rx_fault_t faults[$], int gap,
                                inout int delivered, inout int header_errors);
    longint      start[$];
    int          pause;
    bit          any_header_error;
    logic [31:0] irq_status;
    logic [31:0] status;
    any_header_error = 1'b0;

    // A false alarm on the rest of an earlier frame ends at its SFD time-out.
    // Each group starts once B searches again, so that its outcome is exact.
    rx_wait_listen(label);
    foreach (faults[i]) begin
      note($sformatf("%s, frame %s: header rate %0d, MAC header %0d, payload field %0d, flags %h",
                     label, faults[i].name, faults[i].vec.rate, faults[i].vec.mhr_len,
                     faults[i].payload_field, faults[i].flags));
      pause = i == 0 ? 24 : gap;
      start.push_back(rx_source.samples_seen + rx_source.play_re.size() + pause);
      rx_source.pause(pause);
      rx_source.play(faults[i].vec, 1.0);
    end
    while (!rx_source.idle()) @(posedge dev_a.clk);
    for (int i = 0; i < faults.size(); i++)
      if (rx_source.starts.size() < faults.size() - i
          || rx_source.starts[rx_source.starts.size()-faults.size()+i] != start[i])
        fail($sformatf("%s: frame %s not logged where it was queued", label, faults[i].name));

    rx_wait_packets(faults.size(), 20000);
    repeat (1000) @(posedge dev_b.clk);
    if (rx_done_b.size() != faults.size())
      fail($sformatf("%s: %0d packets from B for %0d frames", label, rx_done_b.size(),
                     faults.size()));
    foreach (faults[i]) begin
      bit header_error;
      if (rx_done_b.size() == 0) break;
      rx_check_fault($sformatf("%s, frame %s", label, faults[i].name), rx_done_b.pop_front(),
                     faults[i], start[i]);
      header_error = faults[i].flags[FLAG_HDR_INVALID] || faults[i].flags[FLAG_HCS_ERR];
      any_header_error |= header_error;
      delivered++;
      if (header_error) header_errors++;
    end
    rx_done_b.delete();

    // counters, interrupt status and listening again
    rx_check_counts(label, delivered, header_errors, 0);
    apb[1].read(REG_IRQ_STATUS, irq_status);
    if (irq_status[IRQ_RX_HDR_ERR] != any_header_error || !irq_status[IRQ_RX_DONE])
      fail($sformatf("%s: IRQ_STATUS %h", label, irq_status));
    apb[1].write(REG_IRQ_STATUS, 32'h0000_03FF);

    // a false alarm on the rest of a frame still counts as listening
    apb[1].read(REG_STATUS, status);
    if (!(status[2:0] inside {STATE_LISTEN, STATE_RX_FRAME}) || dev_b.rf_rx_en !== 1'b1)
      fail($sformatf("%s: B in state %0d after the packets", label, status[2:0]));
  endtask

  task automatic test_rx_errors();
    string     names[$];
    string     chain_list;
    string     chain[$];
    rx_fault_t group[$];
    rx_fault_t fault;
    int        delivered;
    int        header_errors;
    vec_names(names);
    if (!$value$plusargs("chain=%s", chain_list)) chain_list = "";
    split_list(chain_list, chain);
    rx_take_channel();
    rx_listen(16);
    delivered     = 0;
    header_errors = 0;

    foreach (names[i]) begin
      if (!rx_load_fault(names[i], fault)) continue;
      group.delete();
      group.push_back(fault);
      rx_play_faults("alone", group, 0, delivered, header_errors);
      if (fault.flags == 0) begin
        check_estimate(apb[1], channel[1], $sformatf("frame %s", fault.name),
                       mac[1].active.n_cir);
        cover_hit("rx_good_after_errors");
      end
    end

    group.delete();
    foreach (chain[i]) if (rx_load_fault(chain[i], fault)) group.push_back(fault);
    if (group.size() > 0) begin
      rx_play_faults("chained", group, 0, delivered, header_errors);
      cover_hit("rx_error_chain");
    end
  endtask

  // ===========================================================================
  // Back-pressure on the RX stream
  // ===========================================================================
  // With hold set, TREADY stays low while every frame but the last arrives,
  // and the packets are predicted word by word from the buffer rules. A
  // frame reserves four trailer words at SFD detection, or is dropped when
  // fewer are free or eight packets wait behind the one being sent, and its
  // full words are written while the free words exceed the reserve. Once the
  // first packet is whole the output stage reads two of its words, which
  // frees them although TREADY is low. Without hold, TREADY is high with
  // probability ready_chance and every outcome allowed by those rules is
  // accepted. TREADY is then released and the last frame must arrive whole.
  task automatic test_rx_backpressure();
    string           names[$];
    mub_tb_tx_vec    vec[$];
    bit              hold;
    real             chance;
    int              free_words;
    int              held;
    bit              expect_packet[$];
    bit              expect_cut[$];
    int              expect_words[$];
    int              packets_seen;
    int              dropped;
    int              cuts;
    int              next_frame;
    logic [31:0]     irq_status;
    logic [31:0]     errors;
    logic [31:0]     counts;
    vec_names(names);
    if (names.size() < 2) fail("back-pressure test needs at least two vectors");
    if (!$value$plusargs("hold=%d", hold)) hold = 1'b1;
    if (!$value$plusargs("ready_chance=%f", chance)) chance = 0.002;
    foreach (names[i]) vec.push_back(load_vec(names[i]));
    fork
      rx_keep_watch();
    join_none
    rx_listen(16);
    sink[1].long_stall_chance = 0.0;
    sink[1].ready_chance      = hold ? 0.0 : chance;
    free_words                = BUFFER_WORDS;
    held                      = 0;

    // every frame but the last under back-pressure
    for (int i = 0; i + 1 < vec.size(); i++) begin
      rx_outcome_t outcome;
      note($sformatf("frame %s under back-pressure: rate %0d, %0d octets", names[i], vec[i].rate,
                     vec[i].octets.size()));
      send_and_check(0, vec[i]);
      apb[1].read(REG_IRQ_STATUS, irq_status);
      apb[1].write(REG_IRQ_STATUS, 32'h0000_03FF);
      if (!irq_status[IRQ_RX_SFD]) fail($sformatf("frame %s: B found no SFD", names[i]));
      outcome = rx_reserve(vec[i].octets.size(), free_words, held);
      expect_packet.push_back(outcome.packet);
      expect_cut.push_back(outcome.cut);
      expect_words.push_back(outcome.words);
      if (outcome.packet)
        note($sformatf("frame %s: expected %s with %0d data words, %0d words then free",
                       names[i], outcome.cut ? "cut" : "whole", outcome.words, free_words));
      else note($sformatf("frame %s: expected to be dropped", names[i]));
      if (hold && rx_done_b.size() != 0) fail("a packet left B while TREADY was low");
    end
    repeat (4000) @(posedge dev_b.clk);

    // release and collect what was held
    apb[1].read(REG_RX_COUNTS, counts);
    dropped = count_field(counts, COUNT_DROPPED);
    note($sformatf("before release: RX_COUNTS %h, %0d packets already out", counts,
                   rx_done_b.size()));
    sink[1].ready_chance = 0.7;
    rx_wait_packets(vec.size() - 1 - dropped, 40000);
    repeat (2000) @(posedge dev_b.clk);

    // one packet per frame that reserved its trailer, in order
    next_frame   = 0;
    packets_seen = 0;
    cuts         = 0;
    while (rx_done_b.size() > 0) begin
      mub_tb_rx_pkt pkt;
      int           match;
      string        label;
      logic [3:0]   keep;
      pkt   = rx_done_b.pop_front();
      keep  = rx_last_keep.size() > 0 ? rx_last_keep.pop_front() : 4'hX;
      match = -1;
      packets_seen++;
      for (int i = next_frame; i + 1 < vec.size() && match < 0; i++)
        if (pkt.octets.size() >= vec[i].mhr_len && pkt.mhr_len() == vec[i].mhr_len
            && pkt.payload_len() == vec[i].payload_len
            && rx_same_prefix(pkt.octets, vec[i].octets, vec[i].mhr_len))
          match = i;
      if (match < 0) begin
        fail($sformatf("RX packet %0d matches no frame after frame %0d", packets_seen,
                       next_frame));
        continue;
      end
      label = $sformatf("frame %s", names[match]);
      for (int i = next_frame; i < match; i++)
        if (hold && expect_packet[i]) fail($sformatf("frame %s: no packet", names[i]));
      next_frame = match + 1;
      if (hold && !expect_packet[match])
        fail($sformatf("%s: delivered, expected to be dropped", label));
      if (pkt.flags() == 0) begin
        rx_check_whole(label, pkt, vec[match], pkt.generation(), 16'h0);
        if (hold && expect_cut[match]) fail($sformatf("%s: not cut", label));
        if (keep !== rx_keep_of(vec[match].octets.size()))
          fail($sformatf("%s: last data beat TKEEP %h, expected %h", label, keep,
                         rx_keep_of(vec[match].octets.size())));
      end else if (pkt.flags() == 16'(1) << FLAG_CUT) begin
        cuts++;
        cover_hit("rx_cut");
        note($sformatf("%s: cut after %0d of %0d octets", label, pkt.octets.size(),
                       vec[match].octets.size()));
        if (pkt.octets.size() >= vec[match].octets.size())
          fail($sformatf("%s: cut packet holds %0d of %0d octets", label, pkt.octets.size(),
                         vec[match].octets.size()));
        else if (!rx_same_prefix(pkt.octets, vec[match].octets, pkt.octets.size()))
          fail($sformatf("%s: cut packet is not a prefix of the sent octets", label));
        if (pkt.octets.size() % 4 != 0)
          fail($sformatf("%s: cut packet of %0d octets ends inside a word", label,
                         pkt.octets.size()));
        if (hold && !expect_cut[match]) fail($sformatf("%s: cut, expected whole", label));
        if (hold && expect_cut[match] && pkt.octets.size() / 4 != expect_words[match])
          fail($sformatf("%s: cut after %0d words, the trailer reserve is reached at %0d",
                         label, pkt.octets.size() / 4, expect_words[match]));
        if (keep !== 4'hF && pkt.octets.size() > 0)
          fail($sformatf("%s: cut packet's last data beat TKEEP %h", label, keep));
      end else begin
        fail($sformatf("%s: flags %h", label, pkt.flags()));
      end
    end
    for (int i = next_frame; hold && i + 1 < vec.size(); i++)
      if (expect_packet[i]) fail($sformatf("frame %s: no packet", names[i]));

    // every frame that found its SFD is a packet or a drop
    if (packets_seen + dropped != vec.size() - 1)
      fail($sformatf("%0d packets and %0d drops for %0d frames", packets_seen, dropped,
                     vec.size() - 1));
    if (hold) begin
      int expect_dropped;
      expect_dropped = 0;
      foreach (expect_packet[i]) if (!expect_packet[i]) expect_dropped++;
      if (dropped != expect_dropped)
        fail($sformatf("RX_COUNTS shows %0d drops, expected %0d", dropped, expect_dropped));
    end
    if (dropped > 0) cover_hit("rx_dropped");
    if (cuts == 0 && dropped == 0) fail("the RX buffer never filled");
    apb[1].read(REG_ERROR, errors);
    if (errors[ERROR_RX_DROPPED] != (dropped > 0) || errors[ERROR_RX_CUT] != (cuts > 0))
      fail($sformatf("ERROR %h after %0d cuts and %0d drops", errors, cuts, dropped));
    rx_check_counts("after release", packets_seen, 0, dropped);

    // the last frame passes whole
    send_and_check(0, vec[$]);
    rx_wait_packets(1, 20000);
    if (rx_done_b.size() == 0) begin
      fail($sformatf("frame %s after release: no packet", names[$]));
    end else begin
      mub_tb_rx_pkt pkt;
      pkt = rx_done_b.pop_front();
      rx_check_whole($sformatf("frame %s after release", names[$]), pkt, vec[$],
                     mac[1].generation, 16'h0);
      rx_check_last_keep($sformatf("frame %s after release", names[$]),
                         rx_keep_of(vec[$].octets.size()));
      if (pkt.flags() == 0)
        check_estimate(apb[1], channel[1], $sformatf("frame %s after release", names[$]),
                       mac[1].active.n_cir);
    end
  endtask

  // ===========================================================================
  // Header errors that find no room
  // ===========================================================================
  // The +vecs frames but the last come from A through the relay while TREADY
  // is low, and must leave no room for a reservation. Each +faults frame is
  // then played into B. It leaves no packet and no delivered frame, but it
  // is still decoded, so it counts a drop and a header error and sets
  // RX_HDR_ERR. B must then search again.
  // After release the held packets leave as predicted and the last frame of
  // +vecs passes whole.
  task automatic test_rx_drop_header();
    string        names[$];
    string        fault_list;
    string        fault_names[$];
    mub_tb_tx_vec vec[$];
    rx_fault_t    faults[$];
    rx_fault_t    fault;
    rx_outcome_t  outcome[$];
    int           free_words;
    int           held;
    int           delivered;
    int           dropped;
    int           header_errors;
    int           packets;
    logic [31:0]  irq_status;
    logic [31:0]  errors;
    vec_names(names);
    if (!$value$plusargs("faults=%s", fault_list)) fault_list = "";
    split_list(fault_list, fault_names);
    if (names.size() < 2 || fault_names.size() == 0)
      fail("drop test needs fill frames, a last frame and +faults");
    foreach (names[i]) vec.push_back(load_vec(names[i]));
    foreach (fault_names[i]) if (rx_load_fault(fault_names[i], fault)) faults.push_back(fault);
    fork
      rx_keep_watch();
    join_none
    rx_take_channel();
    rx_source.relay_on = 1'b1;
    rx_listen(16);
    sink[1].long_stall_chance = 0.0;
    sink[1].ready_chance      = 0.0;
    free_words                = BUFFER_WORDS;
    held                      = 0;

    // fill the buffer
    for (int i = 0; i + 1 < vec.size(); i++) begin
      send_and_check(0, vec[i]);
      outcome.push_back(rx_reserve(vec[i].octets.size(), free_words, held));
      note($sformatf("fill frame %s: %0d octets, %s, %0d words then free", names[i],
                     vec[i].octets.size(), !outcome[i].packet ? "dropped" :
                     (outcome[i].cut ? "cut" : "whole"), free_words));
    end
    if (free_words >= TRAILER_WORDS && held <= WAITING_PACKETS)
      fail($sformatf("fill frames leave %0d words free, room for a reservation", free_words));
    repeat (4000) @(posedge dev_b.clk);
    rx_wait_listen("after the fill frames");
    packets = 0;
    foreach (outcome[i]) if (outcome[i].packet) packets++;
    delivered     = packets;
    dropped       = outcome.size() - packets;
    header_errors = 0;
    rx_check_counts("after the fill frames", delivered, header_errors, dropped);

    // header errors while no reservation can succeed
    foreach (faults[i]) begin
      string label;
      label = $sformatf("frame %s", faults[i].name);
      note($sformatf("%s: header rate %0d, MAC header %0d, payload field %0d, played while full",
                     label, faults[i].vec.rate, faults[i].vec.mhr_len, faults[i].payload_field));
      if (faults[i].flags[FLAG_HDR_INVALID] == 1'b0 && faults[i].flags[FLAG_HCS_ERR] == 1'b0)
        fail($sformatf("%s: not a header error frame", label));
      apb[1].write(REG_IRQ_STATUS, 32'h0000_03FF);
      apb[1].write(REG_ERROR, 32'h0000_000F);
      rx_source.pause(24);
      rx_source.play(faults[i].vec, 1.0);
      while (!rx_source.idle()) @(posedge dev_a.clk);
      repeat (2000) @(posedge dev_b.clk);
      dropped++;
      header_errors++;

      apb[1].read(REG_IRQ_STATUS, irq_status);
      apb[1].read(REG_ERROR, errors);
      if (!irq_status[IRQ_RX_SFD]) fail($sformatf("%s: B found no SFD", label));
      if (irq_status[IRQ_RX_DONE] || !irq_status[IRQ_RX_HDR_ERR])
        fail($sformatf("%s: IRQ_STATUS %h after a dropped frame", label, irq_status));
      if (!errors[ERROR_RX_DROPPED])
        fail($sformatf("%s: ERROR %h without RX_DROPPED", label, errors));
      rx_check_counts(label, delivered, header_errors, dropped);
      if (rx_done_b.size() != 0) fail($sformatf("%s: a packet left B while TREADY was low", label));
      rx_wait_listen($sformatf("%s, dropped", label));
      cover_hit("rx_drop_header_error");
    end

    // release and the held packets in order
    sink[1].ready_chance = 0.7;
    rx_wait_packets(packets, 40000);
    repeat (2000) @(posedge dev_b.clk);
    if (rx_done_b.size() != packets)
      fail($sformatf("%0d packets after release, expected %0d", rx_done_b.size(), packets));
    foreach (outcome[i]) begin
      mub_tb_rx_pkt pkt;
      string        label;
      label = $sformatf("fill frame %s", names[i]);
      if (!outcome[i].packet || rx_done_b.size() == 0) continue;
      pkt = rx_done_b.pop_front();
      if (!outcome[i].cut) begin
        rx_check_whole(label, pkt, vec[i], mac[1].generation, 16'h0);
        rx_check_last_keep(label, rx_keep_of(vec[i].octets.size()));
      end else begin
        if (pkt.flags() != 16'(1) << FLAG_CUT) fail($sformatf("%s: flags %h", label, pkt.flags()));
        if (pkt.rate() != vec[i].rate || pkt.mhr_len() != vec[i].mhr_len
            || pkt.payload_len() != vec[i].payload_len)
          fail($sformatf("%s: trailer rate %0d, MAC header %0d, payload %0d", label, pkt.rate(),
                         pkt.mhr_len(), pkt.payload_len()));
        if (pkt.octets.size() != 4 * outcome[i].words
            || !rx_same_prefix(pkt.octets, vec[i].octets, pkt.octets.size()))
          fail($sformatf("%s: cut packet of %0d octets, expected the first %0d words", label,
                         pkt.octets.size(), outcome[i].words));
        rx_check_last_keep(label, rx_keep_of(4 * outcome[i].words));
        cover_hit("rx_cut");
      end
    end
    rx_done_b.delete();
    rx_check_counts("after release", delivered, header_errors, dropped);

    // the next frame passes whole
    send_and_check(0, vec[$]);
    rx_wait_packets(1, 20000);
    if (rx_done_b.size() == 0) begin
      fail($sformatf("frame %s after release: no packet", names[$]));
    end else begin
      mub_tb_rx_pkt pkt;
      string        label;
      label = $sformatf("frame %s after release", names[$]);
      pkt   = rx_done_b.pop_front();
      rx_check_whole(label, pkt, vec[$], mac[1].generation, 16'h0);
      rx_check_last_keep(label, rx_keep_of(vec[$].octets.size()));
      rx_check_timestamp(label, pkt, rx_source.starts[$], vec[$].sfd_offset);
      if (pkt.flags() == 0)
        check_estimate(apb[1], channel[1], label, mac[1].active.n_cir);
      cover_hit("rx_good_after_drop");
    end
    rx_check_counts("after the last frame", delivered + 1, header_errors, dropped);
  endtask

  // ===========================================================================
  // Acquisitions and SFDs of B
  // ===========================================================================
  // With RX_ACQ and RX_SFD the only enabled causes, o_irq rises in the clock
  // after one of these events. The status is read and cleared at once, and
  // read again while o_irq stays high.
  logic [39:0] rx_acq_times[$];
  logic [39:0] rx_sfd_times[$];

  task automatic rx_acq_watch();
    logic [31:0] events;
    logic [31:0] causes;
    causes = 32'(1) << IRQ_RX_ACQ | 32'(1) << IRQ_RX_SFD;
    apb[1].write(REG_IRQ_ENABLE, causes);
    forever begin
      @(posedge dev_b.clk);
      if (dev_b.rst_n === 1'b1 && dev_b.irq === 1'b1) begin
        logic [39:0] when;
        when = dev_b.dev_time - 40'(192);
        apb[1].read(REG_IRQ_STATUS, events);
        events &= causes;
        if (events != 0) apb[1].write(REG_IRQ_STATUS, events);
        if (events[IRQ_RX_ACQ]) rx_acq_times.push_back(when);
        if (events[IRQ_RX_SFD]) rx_sfd_times.push_back(when);
        repeat (2) @(posedge dev_b.clk);
      end
    end
  endtask

  // source sample whose arrival at B's ADC falls at B's device time t
  function automatic longint rx_source_index(logic [39:0] t, longint reference);
    logic [39:0] at_reference;
    at_reference = rx_map.time_at(arrival_ns(dev_a, reference, rx_first_path_ns()));
    return reference + time_diff(t, at_reference) / 64;
  endfunction

  // Preamble pair of a frame on which an acquisition was confirmed. The
  // acquisition comes about 1,040 samples after the confirmed pair's a peak,
  // which is the last chip of a, 1,022 samples into the pair.
  localparam int RX_ACQ_AFTER_PAIR = 1022 + 1040;

  function automatic int rx_acq_pair(logic [39:0] t, longint start, output longint residual);
    longint offset;
    int     pair;
    offset   = rx_source_index(t, start) - start - RX_ACQ_AFTER_PAIR;
    pair     = int'($floor(real'(offset) / 2048.0 + 0.5));
    residual = offset - 2048 * longint'(pair);
    return pair;
  endfunction

  // Outcome of a frame of n_rep preamble pairs acquired on pair k, from
  // the estimate's stop table. The estimate starts on pair_num 4 and the
  // first SFD pair is negative, so it takes z = n_rep - 4 - k pairs. Pair
  // n_cir must be taken and found positive for a whole estimate. A short
  // one keeps the whole groups folded before the SFD, and with none folded
  // it is empty and the timestamp invalid.
  function automatic int rx_pairs_taken(int n_rep, int pair);
    return n_rep - 4 - pair;
  endfunction

  function automatic void rx_short_outcome(int taken, int n_cir, output int pairs,
                                           output logic [15:0] flags);
    flags = '0;
    if (taken > n_cir) begin
      pairs = n_cir;
      return;
    end
    flags[FLAG_SHORT_EST] = 1'b1;
    pairs                 = taken >= 3 ? 2 * ((taken - 1) / 2) : 0;
    if (pairs == 0) flags[FLAG_TS_INVALID] = 1'b1;
  endfunction

  task automatic rx_wait_state(string label, int state);
    logic [31:0] status;
    int          polls;
    polls = 0;
    do begin
      apb[1].read(REG_STATUS, status);
      polls++;
      if (status[2:0] != state) repeat (100) @(posedge dev_b.clk);
    end while (status[2:0] != state && polls < 400);
    if (status[2:0] != state)
      fail($sformatf("%s: B in state %0d, expected %0d", label, status[2:0], state));
  endtask

  // In continuous mode a false alarm after the frame starts a receive frame,
  // which clears CIR_INFO.VALID. The estimate is then not checked, but only
  // when an acquisition after the frame's SFD reference was logged.
  task automatic rx_check_estimate_unless_overtaken(string label, int pairs, longint sfd_index);
    logic [31:0] word;
    bit          overtaken;
    apb[1].read(REG_CIR_INFO, word);
    if (!word[CIR_VALID]) begin
      repeat (50) @(posedge dev_b.clk);
      overtaken = 1'b0;
      foreach (rx_acq_times[i])
        if (rx_source_index(rx_acq_times[i], sfd_index) > sfd_index) overtaken = 1'b1;
      if (overtaken) begin
        note($sformatf("%s: a later acquisition cleared the estimate before its readout", label));
        return;
      end
    end
    check_estimate(apb[1], channel[1], label, pairs);
  endtask

  function automatic string rx_describe(mub_tb_rx_pkt pkt);
    return $sformatf("flags %h, rate %0d, MAC header %0d, payload %0d, %0d octets, timestamp %h",
                     pkt.flags(), pkt.rate(), pkt.mhr_len(), pkt.payload_len(),
                     pkt.octets.size(), pkt.timestamp());
  endfunction

  // ===========================================================================
  // Header error in continuous mode, then a good frame after a gap
  // ===========================================================================
  // Each +vecs frame fails its HCS and its payload section is on air in
  // full. The +good frame follows it after each +gaps gap, in samples from
  // the failed frame's last sample. B listens in continuous mode and must
  // give the failed frame's flagged trailer, nothing for its data section,
  // and the good frame whole. A commit on B after the header error gives
  // the good frame the next generation. A lower +det_threshold makes B
  // acquire on the data section more often, so that a track is more likely
  // to be open when the good frame arrives.
  task automatic test_rx_hdr_gap();
    string        names[$];
    string        good_name;
    string        gap_list;
    string        gap_items[$];
    int           gaps[$];
    rx_fault_t    good;
    rx_fault_t    fault;
    rx_fault_t    faults[$];
    int           threshold;
    vec_names(names);
    if (!$value$plusargs("good=%s", good_name)) good_name = "";
    if (!$value$plusargs("gaps=%s", gap_list)) gap_list = "";
    split_list(gap_list, gap_items);
    foreach (gap_items[i]) gaps.push_back(int'(parse_number(gap_items[i])));
    if (good_name == "" || gaps.size() == 0) fail("header-gap test needs +good and +gaps");
    if (!rx_load_fault(good_name, good)) return;
    if (good.flags != 0) fail($sformatf("frame %s is not a good frame", good_name));
    foreach (names[i]) if (rx_load_fault(names[i], fault)) faults.push_back(fault);

    rx_take_channel();
    fork
      rx_acq_watch();
    join_none
    rx_listen(good.vec.n_rep);
    if ($value$plusargs("det_threshold=%d", threshold)) begin
      apb[1].write(REG_DET_THRESHOLD, 32'(threshold));
      note($sformatf("B's detection threshold %0d/256 of the noise mean", threshold));
    end

    foreach (faults[f]) begin
      if (!faults[f].flags[FLAG_HCS_ERR])
        fail($sformatf("frame %s: not an HCS failure", faults[f].name));
      foreach (gaps[g]) begin
        string        label;
        longint       start[2];
        longint       data_end;
        logic [39:0]  arm_mark;
        logic [31:0]  irq_status;
        mub_tb_rx_pkt pkt;
        int           data_tracks;
        int           generation[2];
        int           first_acq;
        int           first_sfd;
        int           state_at_good;
        int           good_pair;
        int           good_pairs;
        logic [15:0]  good_flags;
        longint       residual;
        label = $sformatf("frame %s, gap %0d samples", faults[f].name, gaps[g]);
        note($sformatf("%s: rate %0d, MAC header %0d, payload %0d, %0d samples, then frame %s",
                       label, faults[f].vec.rate, faults[f].vec.mhr_len,
                       faults[f].vec.payload_len, faults[f].vec.samples, good_name));

        // both frames queued with the gap between them
        rx_wait_listen(label);
        apb[1].write(REG_RX_COUNTS, 32'hFFFF_FFFF);
        apb[1].write(REG_IRQ_STATUS, 32'h0000_03FF);
        first_acq = rx_acq_times.size();
        first_sfd = rx_sfd_times.size();
        start[0]  = rx_source.samples_seen + rx_source.play_re.size() + 24;
        start[1]  = start[0] + faults[f].vec.samples + gaps[g];
        rx_source.pause(24);
        rx_source.play(faults[f].vec, 1.0);
        rx_source.pause(gaps[g]);
        rx_source.play(good.vec, 1.0);
        generation[0] = mac[1].generation;
        state_at_good = -1;
        fork
          begin
            logic [31:0] status;
            rx_wait_source_sample(start[1] + 300);
            apb[1].read(REG_STATUS, status);
            state_at_good = int'(status[2:0]);
          end
        join_none

        // the failed frame's trailer, then a commit while its data is on air
        rx_wait_packets(1, 4 * (start[1] - rx_source.samples_seen) / 3 + 40000);
        if (rx_done_b.size() == 0) begin
          fail($sformatf("%s: no packet for the failed frame", label));
        end else begin
          pkt = rx_done_b.pop_front();
          rx_check_fault($sformatf("%s, failed frame", label), pkt, faults[f], start[0]);
          if (pkt.generation() != generation[0])
            fail($sformatf("%s, failed frame: generation %0d, expected %0d", label,
                           pkt.generation(), generation[0]));
        end
        if (rx_source.samples_seen < start[1] - 3000) begin
          mac[1].shadow.rate = (mac[1].shadow.rate + 1) % 6;
          mac[1].write_shadow();
          mac[1].commit();
        end else begin
          fail($sformatf("%s: the failed frame's trailer came after its data section", label));
        end
        generation[1] = mac[1].generation;

        // the good frame, and nothing else
        while (!rx_source.idle()) @(posedge dev_a.clk);
        rx_wait_packets(1, 20000);
        repeat (3000) @(posedge dev_b.clk);
        if (rx_done_b.size() != 1) begin
          fail($sformatf("%s: %0d packets after the failed frame's trailer, expected 1", label,
                         rx_done_b.size()));
          foreach (rx_done_b[i])
            note($sformatf("%s: packet %0d: %s", label, i + 1, rx_describe(rx_done_b[i])));
        end

        // The good frame's acquisition sets its estimate. A track still open
        // on the data section ends at the first pair that holds the stronger
        // preamble, the search refills within a pair, and detection and
        // confirmation take the next two, one more with the window's delay.
        good_pair = -1;
        for (int i = first_acq; i < rx_acq_times.size(); i++)
          if (rx_source_index(rx_acq_times[i], start[0]) >= start[1]
              && rx_source_index(rx_acq_times[i], start[0]) < start[1] + good.vec.sfd_offset)
            good_pair = rx_acq_pair(rx_acq_times[i], start[1], residual);
        if (good_pair < 0) begin
          fail($sformatf("%s: no acquisition on the good frame", label));
        end else begin
          rx_short_outcome(rx_pairs_taken(good.vec.n_rep, good_pair), mac[1].active.n_cir,
                           good_pairs, good_flags);
          note($sformatf("%s: good frame acquired on pair %0d (%0d samples off), flags %h expected",
                         label, good_pair, residual, good_flags));
          if (good_pair > 5)
            fail($sformatf("%s: good frame acquired on pair %0d, expected by pair 5", label,
                           good_pair));
        end
        if (rx_done_b.size() > 0 && good_pair >= 0) begin
          pkt = rx_done_b.pop_back();
          rx_check_whole($sformatf("%s, good frame", label), pkt, good.vec, generation[1],
                         good_flags);
          if (pkt.tuser != (good_flags != 0))
            fail($sformatf("%s, good frame: TUSER %0b", label, pkt.tuser));
          if (!good_flags[FLAG_TS_INVALID])
            rx_check_timestamp($sformatf("%s, good frame", label), pkt, start[1],
                               good.vec.sfd_offset);
          if (pkt.flags() == good_flags && good_pairs > 0)
            rx_check_estimate_unless_overtaken($sformatf("%s, good frame", label), good_pairs,
                                               start[1] + good.vec.sfd_offset);
          if (good_flags[FLAG_SHORT_EST]) cover_hit("rx_hdr_gap_short_est");
        end
        rx_done_b.delete();

        // counters and events
        rx_check_counts(label, 2, 1, 0);
        apb[1].read(REG_IRQ_STATUS, irq_status);
        if (!irq_status[IRQ_RX_HDR_ERR] || !irq_status[IRQ_RX_DONE])
          fail($sformatf("%s: IRQ_STATUS %h", label, irq_status));

        // where B acquired
        data_tracks = 0;
        data_end    = start[0] + faults[f].vec.samples;
        for (int i = first_acq; i < rx_acq_times.size(); i++) begin
          longint index, offset;
          int     pair;
          index = rx_source_index(rx_acq_times[i], start[0]);
          if (index < start[0] + faults[f].vec.sfd_offset) begin
            pair = rx_acq_pair(rx_acq_times[i], start[0], offset);
            note($sformatf("%s: acquisition on pair %0d of the failed frame", label, pair));
          end else if (index < data_end + 1024) begin
            data_tracks++;
            note($sformatf("%s: acquisition %0d samples into the failed frame's data section",
                           label, index - start[0] - faults[f].vec.sfd_offset));
          end else if (index < start[1]) begin
            note($sformatf("%s: acquisition in the gap, %0d samples before the good frame",
                           label, start[1] - index));
          end else begin
            pair = rx_acq_pair(rx_acq_times[i], start[1], offset);
            note($sformatf("%s: acquisition on pair %0d of the good frame (%0d samples off)",
                           label, pair, offset));
          end
        end
        if (data_tracks > 0) cover_hit("rx_hdr_gap_data_track");
        for (int i = first_sfd; i < rx_sfd_times.size(); i++) begin
          longint index;
          index = rx_source_index(rx_sfd_times[i], start[0]);
          if (index < data_end) begin
            if (i != first_sfd)
              note($sformatf("%s: SFD found %0d samples into the failed frame's data section",
                             label, index - start[0] - faults[f].vec.sfd_offset));
          end else begin
            note($sformatf("%s: SFD found %0d samples after the good frame's SFD reference",
                           label, index - start[1] - good.vec.sfd_offset));
          end
        end

        // a track on the data section still open when the good frame came
        if (state_at_good < 0) fail($sformatf("%s: B's state at the good frame not read", label));
        else note($sformatf("%s: B in state %0d as the good frame arrived", label,
                            state_at_good));
        if (state_at_good == STATE_RX_FRAME) cover_hit("rx_hdr_gap_track_at_preamble");
        cover_hit(gaps[g] < 2048 ? "rx_hdr_gap_clocks" : "rx_hdr_gap_pairs");
      end
    end
  endtask

  // ===========================================================================
  // Short channel estimate after a late arm
  // ===========================================================================
  // B listens in single mode with N_cir pairs and is armed late into the
  // preamble of each frame, so that the SFD stops the estimate after z of
  // its pairs (+taken gives the z aimed at). z follows from the pair on
  // which the acquisition seen on o_irq was confirmed, and the expected
  // flags and pairs from the estimate's stop table (rx_short_outcome). Every
  // estimate that B offers for reading must pass the sidelobe bound of a
  // single path. With no group folded (z of 1 or 2) the estimate is empty
  // and a CIR_RE read is refused.
  task automatic test_rx_short_est();
    string        names[$];
    string        taken_list;
    string        taken_items[$];
    int           taken[$];
    int           n_cir;
    int           tries;
    real          arm_pairs;
    mub_tb_tx_vec vec;
    mub_tb_cir    estimate;
    vec_names(names);
    vec = load_vec(names[0]);
    if (!$value$plusargs("n_cir=%d", n_cir)) n_cir = 16;
    if (!$value$plusargs("tries=%d", tries)) tries = 3;
    if (!$value$plusargs("taken=%s", taken_list)) taken_list = "";
    split_list(taken_list, taken_items);
    foreach (taken_items[i]) taken.push_back(int'(parse_number(taken_items[i])));
    if (taken.size() == 0) fail("short-estimate test needs +taken");
    if (vec.n_rep < n_cir + 8) fail($sformatf("N_rep %0d is under N_cir + 8", vec.n_rep));
    estimate = cir_checker(apb[1]);

    rx_take_channel();
    fork
      rx_acq_watch();
    join_none
    mac[1].shadow.rx_continuous = 1'b0;
    mac[1].shadow.n_cir         = n_cir;
    configure(1, vec.rate, vec.mhr_len, vec.n_rep);
    apb[1].write(REG_RX_COUNTS, 32'hFFFF_FFFF);

    // B detects the first pair whose b peak reaches it after the arm, and
    // the next pair confirms it, so an arm half a pair ahead of pair k aims
    // at k. The arm is moved by the miss for the next try.
    foreach (taken[t]) begin
      int target_pair;
      bit reached;
      target_pair = vec.n_rep - 4 - taken[t];
      arm_pairs   = real'(target_pair) - 0.5;
      reached     = 1'b0;
      for (int attempt = 0; attempt < tries && !reached; attempt++) begin
        string            label;
        longint           start;
        longint           residual;
        logic [39:0]      arm_at;
        logic [39:0]      armed;
        int               first_acq;
        int               pair;
        int               z;
        int               pairs_expected;
        logic [15:0]      flags_expected;
        mub_tb_rx_pkt     pkt;
        mub_tb_cir_info_t info;
        bit               ok;
        label = $sformatf("aim %0d pairs taken, arm %.1f pairs in", taken[t], arm_pairs);

        // the frame, and B armed at the chosen point of its preamble
        rx_wait_state(label, STATE_IDLE);
        first_acq = rx_acq_times.size();
        start     = rx_source.samples_seen + rx_source.play_re.size() + 3000;
        rx_source.pause(3000);
        rx_source.play(vec, 1.0);
        arm_at = rx_map.time_at(arrival_ns(dev_a, start, rx_first_path_ns()))
                 + 40'(longint'(64.0 * 2048.0 * arm_pairs));
        while (time_diff(dev_b.dev_time, arm_at) < -192 * 4) @(posedge dev_b.clk);
        mac[1].rx_start();
        armed = apb[1].access_time;
        while (!rx_source.idle()) @(posedge dev_a.clk);
        rx_wait_packets(1, 20000);
        repeat (2000) @(posedge dev_b.clk);

        // acquired pair and pairs taken
        if (rx_acq_times.size() != first_acq + 1) begin
          fail($sformatf("%s: %0d acquisitions, expected one", label,
                         rx_acq_times.size() - first_acq));
          rx_done_b.delete();
          break;
        end
        pair = rx_acq_pair(rx_acq_times[first_acq], start, residual);
        z    = vec.n_rep - 4 - pair;
        note($sformatf("%s: armed %0d samples into the frame, acquired on pair %0d (%0d samples off), %0d pairs taken",
                       label, rx_source_index(armed, start) - start, pair, residual, z));
        if (residual > 512 || residual < -512)
          fail($sformatf("%s: acquisition %0d samples from the expected point of pair %0d",
                         label, residual, pair));
        if (z < 1) begin
          note($sformatf("%s: acquired too late for an estimate pair", label));
          rx_done_b.delete();
          arm_pairs -= 2.0;
          continue;
        end

        // expected outcome
        rx_short_outcome(z, n_cir, pairs_expected, flags_expected);

        // the packet
        if (rx_done_b.size() != 1) begin
          fail($sformatf("%s: %0d packets from B, expected 1", label, rx_done_b.size()));
          foreach (rx_done_b[i])
            note($sformatf("%s: packet %0d: %s", label, i + 1, rx_describe(rx_done_b[i])));
        end
        if (rx_done_b.size() > 0) begin
          pkt = rx_done_b.pop_front();
          rx_check_whole(label, pkt, vec, mac[1].generation, flags_expected);
          if (!flags_expected[FLAG_TS_INVALID]) rx_check_timestamp(label, pkt, start,
                                                                   vec.sfd_offset);
        end
        rx_done_b.delete();

        // The estimate that B offers must hold whole groups and pass the bound
        // of a single path. With no group folded nothing can be read.
        if (pairs_expected > 0) begin
          estimate.check_single_path(label, channel[1], pairs_expected, 1'b1);
        end else begin
          logic [31:0] data;
          estimate.read_info(info);
          if (info.valid) begin
            fail($sformatf("%s: CIR_INFO %h after an estimate with no whole group", label,
                           info.word));
            estimate.read_estimate(info, 1'b1, ok);
            if (ok) estimate.check_sidelobes(label, info, channel[1]);
          end else begin
            apb[1].read(REG_CIR_RE, data, 1'b1);
            if (data != 0) fail($sformatf("%s: refused CIR_RE read returned %h", label, data));
          end
        end
        cover_hit($sformatf("rx_short_est_taken_%0d", z));
        reached = z == taken[t];
        if (!reached) arm_pairs += real'(z - taken[t]);
      end
      if (!reached) fail($sformatf("no frame with %0d pairs taken in %0d tries", taken[t], tries));
    end
  endtask

  // ===========================================================================
  // Frames at low SNR and a large clock offset
  // ===========================================================================
  // Device A sends the +vecs frames in turn, +frames in all, through the
  // channel to B in continuous mode. Every packet must be whole with the
  // sent octets or flagged, and a frame may give no more than one. At
  // -15 dB per sample and 40 ppm the rake's tracked rate is noisy and its
  // slips come close together, which the rake's own assertions check while
  // the frames run. Few frames decode there, and a frame that B does not
  // deliver is counted only, because the requirements judge delivered frames.
  task automatic test_rx_drift();
    string        names[$];
    mub_tb_tx_vec vecs[$];
    int           frames;
    int           good;
    int           flagged;
    int           missed;
    logic [31:0]  counts;
    vec_names(names);
    foreach (names[i]) vecs.push_back(load_vec(names[i]));
    if (!$value$plusargs("frames=%d", frames)) frames = vecs.size();
    mac[1].shadow.rx_continuous = 1'b1;
    mac[1].shadow.n_cir         = 8;
    configure(1, 3, 0, 16);
    mac[1].rx_start();
    good    = 0;
    flagged = 0;
    missed  = 0;

    for (int f = 0; f < frames; f++) begin
      mub_tb_tx_vec vec;
      mub_tb_rx_pkt pkt;
      string        label;
      vec   = vecs[f % vecs.size()];
      label = $sformatf("frame %0d (%s)", f + 1, names[f % vecs.size()]);
      send_and_check(0, vec);
      wait_rx_packet(20000, pkt);
      if (pkt == null) begin
        note($sformatf("%s: not delivered", label));
        missed++;
        continue;
      end
      if (pkt.flags() == 0) begin
        rx_check_whole(label, pkt, vec, mac[1].generation, 16'h0);
        good++;
      end else begin
        note($sformatf("%s: delivered with flags %h", label, pkt.flags()));
        flagged++;
        cover_hit("rx_drift_flagged");
      end
      if (rx_done_b.size() != 0) begin
        fail($sformatf("%s: %0d further packets from B", label, rx_done_b.size()));
        rx_done_b.delete();
      end
    end
    apb[1].read(REG_RX_COUNTS, counts);
    note($sformatf("drift: %0d frames, %0d good, %0d flagged, %0d not delivered, RX_COUNTS %h",
                   frames, good, flagged, missed, counts));
    if (good + flagged == 0) fail("drift: B delivered no frame");
    if (count_field(counts, COUNT_DELIVERED) != good + flagged)
      fail($sformatf("drift: RX_COUNTS %h for %0d packets", counts, good + flagged));
    if (good > 0) cover_hit("rx_drift_good");
  endtask

  // ===========================================================================
  // Timestamps of a noise-free single path
  // ===========================================================================
  // A's frames reach B over one path with no noise, redrawn for every frame
  // with a delay uniform in 20 to 30 ns and a uniform phase. B's AGC is off
  // with GAIN_MANUAL at unity gain, so the signal spans about 10 ADC steps.
  // Every frame must be delivered whole, with the RX timestamp of the path.
  task automatic test_rx_ts_clean();
    string        names[$];
    mub_tb_tx_vec vecs[$];
    int           frames;
    int           gain;
    longint       worst;
    logic [31:0]  agc_word;
    vec_names(names);
    foreach (names[i]) vecs.push_back(load_vec(names[i]));
    if (!$value$plusargs("frames=%d", frames)) frames = vecs.size();
    if (!$value$plusargs("gain_manual=%d", gain)) gain = 30;
    if (channel[1].noise_on) fail("clean timestamp test: the channel to B carries noise");
    rx_take_channel();
    rx_source.relay_on = 1'b1;
    mac[1].shadow.rx_continuous = 1'b1;
    mac[1].shadow.n_cir         = 8;
    configure(1, 3, 0, 16);
    agc_word = 32'(gain) << 24 | 32'h0020_8000;
    apb[1].write(REG_AGC_CTRL, agc_word);
    apb[1].read_expect(REG_AGC_CTRL, agc_word);
    mac[1].rx_start();
    worst = 0;

    for (int f = 0; f < frames; f++) begin
      mub_tb_tx_vec vec;
      mub_tb_rx_pkt pkt;
      string        label;
      int           first_log;
      longint       start;
      logic [39:0]  expected;
      longint       error;
      vec   = vecs[f % vecs.size()];
      label = $sformatf("frame %0d (%s)", f + 1, names[f % vecs.size()]);

      // a new path while the channel is quiet
      channel[1].clear_taps();
      channel[1].add_tap(20.0 + 10.0 * rng.uniform(), 1.0, 2.0 * PI * rng.uniform());
      note($sformatf("%s: path at %.4f ns, phase %.3f rad", label, channel[1].tap_delay[0],
                     $atan2(channel[1].tap_im[0], channel[1].tap_re[0])));
      first_log = rx_source.starts.size();
      send_and_check(0, vec);
      if (rx_source.starts.size() <= first_log) begin
        fail($sformatf("%s: the frame was not relayed", label));
        continue;
      end
      start = rx_source.starts[first_log];
      wait_rx_packet(20000, pkt);
      if (pkt == null) begin
        fail($sformatf("%s: no packet from B", label));
        continue;
      end
      if (dev_b.gain !== 6'(gain)) fail($sformatf("%s: gain word %0d", label, dev_b.gain));
      rx_check_whole(label, pkt, vec, mac[1].generation, 16'h0);

      // the timestamp against the arrival of the SFD reference
      rx_check_timestamp(label, pkt, start, vec.sfd_offset);
      expected = rx_map.time_at(arrival_ns(dev_a, start + vec.sfd_offset, rx_first_path_ns()));
      error    = time_diff(pkt.timestamp(), expected);
      if (error > worst || -error > worst) worst = error < 0 ? -error : error;
      cover_hit("rx_ts_clean_frame");
    end
    note($sformatf("clean timestamps: %0d frames, largest error %0d units", frames, worst));
  endtask

  // ===========================================================================
  // Weak first path at high SNR
  // ===========================================================================
  // A's frames reach B over two paths, the strongest at unit amplitude and a
  // random delay, and a first path 10 ns (9.98 samples) ahead of it and
  // +first_db dB under it, each with a random carrier phase. The channel's
  // noise is set by +snr_db against the strongest path's preamble power. B
  // runs in single mode with the reset AGC_CTRL and FP_CTRL, and is armed
  // about 1,500 clocks before each frame. +frames frames are sent at each
  // level. Every frame must be delivered whole, with the RX timestamp of the
  // first path.
  //
  // The timestamp limit is 8/64 sample (125 ps), the limit of the first-path
  // unit's own multipath tests, because the interface specification gives no
  // accuracy for a single timestamp. The first path lies 4 to 8 dB under the
  // noise per sample, 7 dB or more above the -15 dB per sample at which
  // target-ts measures about 47 ps RMS on one path, so its noise moves it by
  // at most about 1.4/64 sample RMS. A frame timed on the strongest path's
  // leading edge is 639/64 sample late.
  //
  // FP_OFFSET counts from the peak bin, which lies on the strongest path.
  // Under the pulse model of the first-path unit description (section 2) a
  // path's bins follow p(x + 0.5), which is largest at x = 0.5, so its
  // largest bin lies from its plateau point to one sample after it.
  // FP_OFFSET must therefore lie from the paths' separation to one sample
  // more, widened by the timestamp limit at both ends.
  localparam int          WEAK_TS_LIMIT  = 8;
  localparam real         WEAK_SPACING   = 10.0;
  localparam int          WEAK_RX_LEAD   = 1500;
  localparam logic [31:0] FP_CTRL_RESET  = 32'h0000_4040;
  localparam logic [31:0] AGC_CTRL_RESET = 32'h2020_8001;

  task automatic test_rx_weak_first();
    string        names[$];
    string        level_text[$];
    mub_tb_tx_vec vecs[$];
    real          levels[$];
    string        level_list;
    int           frames;
    int           count;
    longint       worst;
    vec_names(names);
    foreach (names[i]) vecs.push_back(load_vec(names[i]));
    if (!$value$plusargs("frames=%d", frames)) frames = 2;
    if (!$value$plusargs("first_db=%s", level_list)) level_list = "24,28";
    split_list(level_list, level_text);
    foreach (level_text[i]) levels.push_back(level_text[i].atoreal());
    if (levels.size() == 0) fail("weak first path test: no levels in +first_db");
    if (!channel[1].noise_on) fail("weak first path test: the channel to B carries no noise");
    note($sformatf("weak first path: %0d frames a level, %s dB under the strongest, %.1f dB SNR",
                   frames, level_list, channel[1].snr_db));

    rx_take_channel();
    rx_source.relay_on          = 1'b1;
    mac[1].shadow.rx_continuous = 1'b0;
    mac[1].shadow.n_cir         = 8;
    configure(1, 3, 0, 16);
    apb[1].read_expect(REG_FP_CTRL, FP_CTRL_RESET);
    apb[1].read_expect(REG_AGC_CTRL, AGC_CTRL_RESET);
    count = 0;
    worst = 0;

    foreach (levels[l]) begin
      for (int f = 0; f < frames; f++) begin
        mub_tb_tx_vec    vec;
        mub_tb_rx_pkt    pkt;
        mub_tb_dac_frame frame;
        string           label;
        real             first_ns;
        real             strong_ns;
        real             first_phase;
        real             strong_phase;
        real             separation;
        real             gap;
        int              first_log;
        longint          start;
        longint unsigned armed;
        logic [39:0]     expected;
        longint          error;
        logic [31:0]     ts_lo;
        logic [31:0]     ts_hi;
        vec   = vecs[count % vecs.size()];
        count++;
        label = $sformatf("frame %0d (-%0.0f dB)", count, levels[l]);

        // new paths while the channel is quiet
        first_ns     = 20.0 + 10.0 * rng.uniform();
        strong_ns    = first_ns + WEAK_SPACING;
        first_phase  = 2.0 * PI * rng.uniform();
        strong_phase = 2.0 * PI * rng.uniform();
        channel[1].clear_taps();
        channel[1].add_tap(first_ns, $pow(10.0, -levels[l] / 20.0), first_phase);
        channel[1].add_tap(strong_ns, 1.0, strong_phase);
        separation = 64.0 * WEAK_SPACING * 3.0 / dev_b.clk_period;

        // arm B, then start A's frame so that it arrives about WEAK_RX_LEAD later
        configure(0, vec.rate, vec.mhr_len, vec.n_rep);
        src[0].send_vec(vec);
        first_log = rx_source.starts.size();
        mac[1].rx_start();
        armed = dev_b.cycle;
        repeat (WEAK_RX_LEAD - TX_LATENCY - 4 - int'(first_ns / dev_a.clk_period))
          @(posedge dev_a.clk);
        mac[0].tx_start(vec.mhr_len + vec.payload_len);
        mon[0].wait_frame(frame_clocks(vec), frame);
        void'(compare_dac("A", frame, vec));
        mac[0].check_tx_status(frame, vec.sfd_offset);
        if (rx_source.starts.size() <= first_log) begin
          fail($sformatf("%s: the frame was not relayed", label));
          continue;
        end
        start = rx_source.starts[first_log];
        gap   = (arrival_ns(dev_a, start, first_ns) - dev_b.edge_time(armed)) / dev_b.clk_period;
        if (gap < real'(WEAK_RX_LEAD - 50) || gap > real'(WEAK_RX_LEAD + 50))
          fail($sformatf("%s: frame arrived %.0f clocks after RX_START", label, gap));

        wait_rx_packet(20000, pkt);
        if (pkt == null) begin
          fail($sformatf("%s: no packet from B", label));
          rx_wait_state(label, STATE_IDLE);
          continue;
        end
        rx_check_whole(label, pkt, vec, mac[1].generation, 16'h0);

        // timestamp against the first path's SFD reference
        expected = rx_map.time_at(arrival_ns(dev_a, start + vec.sfd_offset, rx_first_path_ns()));
        error    = time_diff(pkt.timestamp(), expected);
        if (error > worst || -error > worst) worst = error < 0 ? -error : error;
        note($sformatf({"%s: first path at %.4f ns, phase %.3f rad, strongest at %.4f ns, ",
                        "phase %.3f rad, armed %.0f clocks ahead, FP_OFFSET %0d, ",
                        "timestamp error %0d units"}, label, first_ns, first_phase, strong_ns,
                       strong_phase, gap, pkt.fp_offset(), error));
        if (error > WEAK_TS_LIMIT || error < -WEAK_TS_LIMIT)
          fail($sformatf("%s: RX timestamp %h, %0d units from the first path's SFD reference at %h",
                         label, pkt.timestamp(), error, expected));
        if (real'(pkt.fp_offset()) < separation - WEAK_TS_LIMIT
            || real'(pkt.fp_offset()) > separation + 64.0 + WEAK_TS_LIMIT)
          fail($sformatf("%s: FP_OFFSET %0d, a peak on the strongest path gives %.0f to %.0f",
                         label, pkt.fp_offset(), separation - WEAK_TS_LIMIT,
                         separation + 64.0 + WEAK_TS_LIMIT));

        // RX_TS registers hold the packet's timestamp and offset
        apb[1].read(REG_RX_TS_LO, ts_lo);
        apb[1].read(REG_RX_TS_HI, ts_hi);
        if ({ts_hi[7:0], ts_lo} !== pkt.timestamp() || int'(ts_hi[31:16]) != pkt.fp_offset()
            || ts_hi[8] !== 1'b0)
          fail($sformatf("%s: RX_TS_HI %h, RX_TS_LO %h for the packet's %h and FP_OFFSET %0d",
                         label, ts_hi, ts_lo, pkt.timestamp(), pkt.fp_offset()));
        if (rx_done_b.size() != 0) begin
          fail($sformatf("%s: %0d further packets from B", label, rx_done_b.size()));
          rx_done_b.delete();
        end
        cover_hit("rx_weak_first_frame");

        // single mode returns to IDLE at the end of the frame
        rx_wait_state(label, STATE_IDLE);
      end
    end
    note($sformatf("weak first path: %0d frames, largest timestamp error %0d units", count,
                   worst));
  endtask
