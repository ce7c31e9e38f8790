// =============================================================================
// mub_tb_pkg.sv : testbench utilities, stimulus, monitors and models
// =============================================================================

package mub_tb_pkg;

  import mub_tb_regs_pkg::*;

  // ===========================================================================
  // Constants
  // ===========================================================================
  localparam real    CLOCK_PERIOD_NS  = 3.0048;
  localparam real    SAMPLE_PERIOD_NS = CLOCK_PERIOD_NS / 3.0;
  localparam int     LANES            = 3;
  localparam int     TIME_W           = 40;
  localparam longint TIME_MOD         = 64'd1 << TIME_W;
  localparam real    PI               = 3.14159265358979323846;
  localparam int     TX_LATENCY       = 12;

  // receive trailer flags
  localparam int     FLAG_HCS_ERR     = 0;
  localparam int     FLAG_CRC_ERR     = 1;
  localparam int     FLAG_HDR_INVALID = 2;
  localparam int     FLAG_CUT         = 3;
  localparam int     FLAG_ABORTED     = 4;
  localparam int     FLAG_SHORT_EST   = 5;
  localparam int     FLAG_TS_INVALID  = 6;
  localparam int     FLAG_STS_FAIL    = 7;
  localparam int     FLAG_AOA_INVALID = 8;

  // ===========================================================================
  // Error count and reporting
  // ===========================================================================
  int unsigned error_count = 0;
  int unsigned error_limit = 20;

  function automatic void fail(string msg);
    error_count++;
    $display("%0t ERROR %s", $time, msg);
    if (error_count >= error_limit) begin
      $display("too many errors, stopping");
      $display("TEST FAILED");
      $fatal(1, "error limit reached");
    end
  endfunction

  function automatic void note(string msg);
    $display("%0t %s", $time, msg);
  endfunction

  // ===========================================================================
  // Cover points
  // ===========================================================================
  int unsigned cover_hits[string];

  function automatic void cover_hit(string name);
    if (cover_hits.exists(name)) cover_hits[name]++;
    else cover_hits[name] = 1;
  endfunction

  // every listed point must have been hit
  function automatic void check_cover(string list);
    int start;
    start = 0;
    for (int i = 0; i <= list.len(); i++) begin
      if (i == list.len() || list[i] == ",") begin
        if (i > start && !cover_hits.exists(list.substr(start, i - 1)))
          fail($sformatf("cover point %s not hit", list.substr(start, i - 1)));
        start = i + 1;
      end
    end
  endfunction

  function automatic void report_cover();
    foreach (cover_hits[name]) $display("cover %s %0d", name, cover_hits[name]);
  endfunction

  // ===========================================================================
  // Random numbers
  // ===========================================================================
  // splitmix64, so every simulator draws the same sequence from one seed
  class mub_tb_rng;
    longint unsigned state;
    bit              have_spare;
    real             spare;

    function new(longint unsigned seed);
      state      = seed ^ 64'h9E37_79B9_7F4A_7C15;
      have_spare = 1'b0;
    endfunction

    function longint unsigned next();
      longint unsigned z;
      state = state + 64'h9E37_79B9_7F4A_7C15;
      z     = state;
      z     = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
      z     = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
      return z ^ (z >> 31);
    endfunction

    // uniform in [0, 1)
    function real uniform();
      return real'(next() >> 11) / 9007199254740992.0;
    endfunction

    // uniform integer in [lo, hi]
    function int range(int lo, int hi);
      longint unsigned span;
      span = longint'(hi) - longint'(lo) + 1;
      return lo + int'(next() % span);
    endfunction

    function bit chance(real p);
      return uniform() < p;
    endfunction

    // standard normal, Box-Muller
    function real normal();
      real u1, u2, radius;
      if (have_spare) begin
        have_spare = 1'b0;
        return spare;
      end
      u1 = uniform();
      if (u1 < 1.0e-300) u1 = 1.0e-300;
      u2         = uniform();
      radius     = $sqrt(-2.0 * $ln(u1));
      spare      = radius * $sin(2.0 * PI * u2);
      have_spare = 1'b1;
      return radius * $cos(2.0 * PI * u2);
    endfunction
  endclass

  // ===========================================================================
  // Checks and text helpers
  // ===========================================================================
  function automatic logic [31:0] crc32(byte unsigned data[$]);
    logic [31:0] crc;
    crc = 32'hFFFF_FFFF;
    foreach (data[i]) begin
      crc = crc ^ 32'(data[i]);
      for (int b = 0; b < 8; b++) begin
        if (crc[0]) crc = (crc >> 1) ^ 32'hEDB8_8320;
        else crc = crc >> 1;
      end
    end
    return ~crc;
  endfunction

  function automatic void split_list(string text, ref string items[$]);
    int start;
    items.delete();
    start = 0;
    for (int i = 0; i <= text.len(); i++) begin
      if (i == text.len() || text[i] == ",") begin
        if (i > start) items.push_back(text.substr(start, i - 1));
        start = i + 1;
      end
    end
  endfunction

  function automatic string trim(string text);
    int first, last;
    first = 0;
    last  = text.len() - 1;
    while (first <= last && (text[first] == " " || text[first] == "\t")) first++;
    while (last >= first && (text[last] == " " || text[last] == "\t" || text[last] == "\n"
                             || text[last] == 8'd13))
      last--;
    if (last < first) return "";
    return text.substr(first, last);
  endfunction

  // decimal or 0x-prefixed hexadecimal
  function automatic longint unsigned parse_number(string text);
    longint unsigned value;
    value = 0;
    if (text.len() > 2 && text[0] == "0" && (text[1] == "x" || text[1] == "X")) begin
      void'($sscanf(text.substr(2, text.len() - 1), "%h", value));
    end else begin
      void'($sscanf(text, "%d", value));
    end
    return value;
  endfunction

  // signed difference a - b of two device times, modulo 2^40
  function automatic longint time_diff(logic [TIME_W-1:0] a, logic [TIME_W-1:0] b);
    logic [TIME_W-1:0] d;
    d = a - b;
    if (d[TIME_W-1]) return longint'(d) - TIME_MOD;
    return longint'(d);
  endfunction

  // ===========================================================================
  // Transmit vectors of the reference model
  // ===========================================================================
  class mub_tb_tx_vec;
    string            dir;
    logic [31:0]      beat_data[$];
    logic [3:0]       beat_keep[$];
    bit               beat_last[$];
    byte unsigned     octets[$];
    int               dac_re[$];
    int               dac_im[$];
    int               rate;
    int               mhr_len;
    int               payload_len;
    int               n_rep;
    int               lane;
    int               samples;
    int               sfd_offset;
    logic [15:0]      hcs;
    logic [31:0]      crc;
    int               model_decode;

    function new(string dir);
      this.dir     = dir;
      model_decode = -1;
    endfunction

    function bit load();
      int    fd;
      int    count;
      string line;
      logic [31:0] data;
      logic [3:0]  keep;
      int    last, re, im;
      bit    seen[string];

      fd = $fopen({dir, "/packet.txt"}, "r");
      if (fd == 0) begin
        fail($sformatf("cannot open %s/packet.txt", dir));
        return 0;
      end
      while ($fgets(line, fd) > 0) begin
        if (trim(line) == "") continue;
        count = $sscanf(line, "%h %h %d", data, keep, last);
        if (count != 3) begin
          fail($sformatf("%s/packet.txt: unparsed line '%s'", dir, trim(line)));
          $fclose(fd);
          return 0;
        end
        beat_data.push_back(data);
        beat_keep.push_back(keep);
        beat_last.push_back(last != 0);
        for (int k = 0; k < 4; k++) if (keep[k]) octets.push_back(data[8*k+:8]);
      end
      $fclose(fd);

      fd = $fopen({dir, "/dac.txt"}, "r");
      if (fd == 0) begin
        fail($sformatf("cannot open %s/dac.txt", dir));
        return 0;
      end
      while ($fgets(line, fd) > 0) begin
        if (trim(line) == "") continue;
        count = $sscanf(line, "%d %d", re, im);
        if (count != 2) begin
          fail($sformatf("%s/dac.txt: unparsed line '%s'", dir, trim(line)));
          $fclose(fd);
          return 0;
        end
        dac_re.push_back(re);
        dac_im.push_back(im);
      end
      $fclose(fd);

      fd = $fopen({dir, "/frame.txt"}, "r");
      if (fd == 0) begin
        fail($sformatf("cannot open %s/frame.txt", dir));
        return 0;
      end
      while ($fgets(line, fd) > 0) begin
        int    eq;
        string key, value;
        longint unsigned number;
        line = trim(line);
        if (line == "") continue;
        eq = -1;
        for (int i = 0; i < line.len(); i++) if (line[i] == "=" && eq < 0) eq = i;
        if (eq <= 0 || eq == line.len() - 1) begin
          fail($sformatf("%s/frame.txt: unparsed line '%s'", dir, line));
          $fclose(fd);
          return 0;
        end
        key    = trim(line.substr(0, eq - 1));
        value  = trim(line.substr(eq + 1, line.len() - 1));
        number = parse_number(value);
        seen[key] = 1'b1;
        case (key)
          "rate":        rate        = int'(number);
          "mhr_len":     mhr_len     = int'(number);
          "payload_len": payload_len = int'(number);
          "n_rep":       n_rep       = int'(number);
          "lane":        lane        = int'(number);
          "samples":     samples     = int'(number);
          "sfd_offset":  sfd_offset  = int'(number);
          "hcs":         hcs         = 16'(number);
          "crc32":       crc         = 32'(number);
          "model_decode": model_decode = int'(number);
          default: ;
        endcase
      end
      $fclose(fd);

      if (!seen.exists("rate") || !seen.exists("mhr_len") || !seen.exists("payload_len")
          || !seen.exists("n_rep") || !seen.exists("samples") || !seen.exists("sfd_offset")
          || !seen.exists("crc32")) begin
        fail($sformatf("%s/frame.txt: a required key is missing", dir));
        return 0;
      end
      if (octets.size() != mhr_len + payload_len) begin
        fail($sformatf("%s: packet holds %0d octets, frame.txt says %0d + %0d", dir,
                       octets.size(), mhr_len, payload_len));
        return 0;
      end
      if (dac_re.size() < samples) begin
        fail($sformatf("%s: dac.txt holds %0d samples, frame.txt says %0d", dir, dac_re.size(),
                       samples));
        return 0;
      end
      return 1;
    endfunction

    // payload octets only, for the CRC-32 and the receive comparison
    function void payload(ref byte unsigned data[$]);
      data.delete();
      for (int i = mhr_len; i < octets.size(); i++) data.push_back(octets[i]);
    endfunction
  endclass

  // ===========================================================================
  // APB4 master
  // ===========================================================================
  class mub_tb_apb;
    virtual mub_tb_dev_if vif;
    mub_tb_rng            rng;
    string                name;
    bit                   lock;
    int                   idle_max;
    int                   wait_limit;
    logic [39:0]          access_time;
    int                   last_waits;

    function new(string name, virtual mub_tb_dev_if vif, mub_tb_rng rng);
      this.name  = name;
      this.vif   = vif;
      this.rng   = rng;
      lock       = 1'b0;
      idle_max   = 3;
      wait_limit = 64;
    endfunction

    task automatic idle_bus();
      vif.psel    <= 1'b0;
      vif.penable <= 1'b0;
      vif.pwrite  <= 1'b0;
      vif.paddr   <= '0;
      vif.pwdata  <= '0;
      vif.pstrb   <= '0;
      vif.pprot   <= '0;
    endtask

    // one transfer, with random idle clocks ahead of the setup phase
    task automatic access(bit write, logic [11:0] addr, logic [31:0] wdata, logic [3:0] strb,
                          output logic [31:0] rdata, output bit slverr, input bit no_idle = 0);
      int idle;
      int waits;
      while (lock) @(posedge vif.clk);
      lock = 1'b1;
      idle = no_idle ? 0 : rng.range(0, idle_max);
      repeat (idle) @(posedge vif.clk);

      vif.psel    <= 1'b1;
      vif.penable <= 1'b0;
      vif.pwrite  <= write;
      vif.paddr   <= addr;
      vif.pwdata  <= write ? wdata : 32'(rng.next());
      vif.pstrb   <= write ? strb : 4'h0;
      vif.pprot   <= 3'(rng.next());
      @(posedge vif.clk);
      vif.penable <= 1'b1;

      waits = 0;
      do begin
        @(posedge vif.clk);
        waits++;
        if (!vif.rst_n) break;
        if (waits > wait_limit) begin
          fail($sformatf("%s APB: no PREADY within %0d clocks at 0x%03h", name, wait_limit, addr));
          break;
        end
      end while (vif.pready !== 1'b1);
      rdata       = vif.prdata;
      slverr      = vif.pslverr;
      access_time = vif.dev_time;
      last_waits  = waits - 1;
      idle_bus();
      lock = 1'b0;
    endtask

    task automatic write(logic [11:0] addr, logic [31:0] data, bit expect_err = 0);
      logic [31:0] rdata;
      bit          err;
      access(1'b1, addr, data, 4'hF, rdata, err);
      if (err !== expect_err)
        fail($sformatf("%s APB write 0x%03h: PSLVERR %0b, expected %0b", name, addr, err,
                       expect_err));
    endtask

    task automatic read(logic [11:0] addr, output logic [31:0] data, input bit expect_err = 0);
      bit err;
      access(1'b0, addr, '0, 4'h0, data, err);
      if (err !== expect_err)
        fail($sformatf("%s APB read 0x%03h: PSLVERR %0b, expected %0b", name, addr, err,
                       expect_err));
      if (!expect_err && $isunknown(data))
        fail($sformatf("%s APB read 0x%03h: unknown data %h", name, addr, data));
    endtask

    task automatic read_expect(logic [11:0] addr, logic [31:0] expected,
                               logic [31:0] mask = 32'hFFFF_FFFF);
      logic [31:0] data;
      read(addr, data);
      if ((data & mask) !== (expected & mask))
        fail($sformatf("%s APB read 0x%03h: %h, expected %h under mask %h", name, addr, data,
                       expected, mask));
    endtask
  endclass

  // ===========================================================================
  // AXI4-Stream source for transmit packets
  // ===========================================================================
  class mub_tb_axis_src;
    virtual mub_tb_dev_if vif;
    mub_tb_rng            rng;
    string                name;
    real                  gap_chance;
    real                  long_gap_chance;
    int                   long_gap_max;
    int                   stall_limit;
    int                   stall_clocks;

    function new(string name, virtual mub_tb_dev_if vif, mub_tb_rng rng);
      this.name       = name;
      this.vif        = vif;
      this.rng        = rng;
      gap_chance      = 0.2;
      long_gap_chance = 0.01;
      long_gap_max    = 300;
      stall_limit     = 100000;
      stall_clocks    = 0;
    endfunction

    task automatic idle_bus();
      vif.tx_tvalid <= 1'b0;
      vif.tx_tdata  <= '0;
      vif.tx_tkeep  <= '0;
      vif.tx_tlast  <= 1'b0;
    endtask

    // one beat, held until accepted
    task automatic beat(logic [31:0] data, logic [3:0] keep, bit last, bit no_gap = 0,
                        output bit accepted);
      int stall;
      if (!no_gap) begin
        if (rng.chance(long_gap_chance)) begin
          cover_hit("tx_stream_long_gap");
          repeat (rng.range(30, long_gap_max)) @(posedge vif.clk);
        end else if (rng.chance(gap_chance)) begin
          repeat (rng.range(1, 4)) @(posedge vif.clk);
        end
      end
      vif.tx_tvalid <= 1'b1;
      vif.tx_tdata  <= data;
      vif.tx_tkeep  <= keep;
      vif.tx_tlast  <= last;
      stall    = 0;
      accepted = 1'b0;
      forever begin
        @(posedge vif.clk);
        if (!vif.rst_n) break;
        if (vif.tx_tready === 1'b1) begin
          accepted = 1'b1;
          break;
        end
        stall++;
        stall_clocks++;
        if (stall == 1) cover_hit("tx_stream_stalled");
        if (stall > stall_limit) begin
          fail($sformatf("%s TX stream: beat not accepted within %0d clocks", name, stall_limit));
          break;
        end
      end
      vif.tx_tvalid <= 1'b0;
      vif.tx_tdata  <= 32'(rng.next());
      vif.tx_tkeep  <= 4'(rng.next());
      vif.tx_tlast  <= 1'(rng.next());
    endtask

    task automatic send_vec(mub_tb_tx_vec vec);
      bit accepted;
      foreach (vec.beat_data[i]) begin
        beat(vec.beat_data[i], vec.beat_keep[i], vec.beat_last[i], 1'b0, accepted);
        if (!accepted) return;
      end
    endtask

    // packet from octets, packed from octet 0 of the first beat
    task automatic send_octets(byte unsigned data[$]);
      bit accepted;
      int count;
      count = data.size();
      if (count == 0) begin
        // a zero-octet packet is one beat with no octet enabled
        beat(32'(rng.next()), 4'h0, 1'b1, 1'b0, accepted);
        return;
      end
      for (int i = 0; i < count; i += 4) begin
        logic [31:0] word;
        logic [3:0]  keep;
        word = 32'(rng.next());
        keep = '0;
        for (int k = 0; k < 4; k++) begin
          if (i + k < count) begin
            word[8*k+:8] = data[i+k];
            keep[k]      = 1'b1;
          end
        end
        beat(word, keep, i + 4 >= count, 1'b0, accepted);
        if (!accepted) return;
      end
    endtask
  endclass

  // ===========================================================================
  // Receive packets and the AXI4-Stream sink
  // ===========================================================================
  class mub_tb_rx_pkt;
    byte unsigned     octets[$];
    logic [31:0]      trailer[4];
    bit               tuser;
    bit               keep_ok;
    longint unsigned  end_cycle;

    function logic [39:0] timestamp();
      return {trailer[1][7:0], trailer[0]};
    endfunction
    function int generation();
      return int'(trailer[1][15:8]);
    endfunction
    function int rate();
      return int'(trailer[1][18:16]);
    endfunction
    function int antenna();
      return int'(trailer[1][19]);
    endfunction
    function logic [15:0] flags();
      return trailer[2][15:0];
    endfunction
    function int quality();
      return int'(trailer[2][23:16]);
    endfunction
    function int mhr_len();
      return int'(trailer[2][28:24]);
    endfunction
    function int payload_len();
      return int'(trailer[3][13:0]);
    endfunction
    function int fp_offset();
      return int'(trailer[3][31:16]);
    endfunction
    function int sts_diff();
      return int'($signed(trailer[1][31:20]));
    endfunction
    function int angle();
      return int'($signed(trailer[3][15:0]));
    endfunction
    function bit aoa_clip();
      return trailer[1][16];
    endfunction
  endclass

  // An unflagged packet holds exactly the octets its header announces.
  function automatic void check_whole_or_flagged(string name, mub_tb_rx_pkt pkt);
    if (pkt.flags() != 0) return;
    if (pkt.rate() > 5 || pkt.mhr_len() > 16 || pkt.payload_len() > 1500)
      fail($sformatf("%s RX packet: unflagged trailer with invalid header fields", name));
    if (pkt.octets.size() != pkt.mhr_len() + pkt.payload_len())
      fail($sformatf("%s RX packet: %0d octets, header says %0d + %0d, no flag", name,
                     pkt.octets.size(), pkt.mhr_len(), pkt.payload_len()));
  endfunction

  // Stream format and trailer of a receive packet. With sts_frames set, a
  // trailer-only packet may be an STS frame's and carry STS_DIFF. With
  // aoa_frames set as well, such a packet may also carry ANGLE in the
  // payload length's place, AOA_CLIP in rate bit 0 and AOA_INVALID.
  function automatic void check_rx_format(string name, mub_tb_rx_pkt pkt, bit sts_frames = 0,
                                          bit aoa_frames = 0);
    bit sts_packet;
    bit aoa_packet;
    sts_packet = sts_frames && pkt.octets.size() == 0 && pkt.rate() == 0 && pkt.mhr_len() == 0
                 && pkt.payload_len() == 0;
    aoa_packet = sts_frames && aoa_frames && pkt.octets.size() == 0
                 && pkt.trailer[1][18:17] == 0 && pkt.mhr_len() == 0;
    sts_packet |= aoa_packet;
    if (!pkt.keep_ok)
      fail($sformatf("%s RX packet: TKEEP or TUSER pattern breaks the packet format", name));
    if (pkt.tuser != (pkt.flags() != 0))
      fail($sformatf("%s RX packet: TUSER %0b with flags %h", name, pkt.tuser, pkt.flags()));
    if ((pkt.trailer[1][31:20] != 0 && !sts_packet) || pkt.trailer[2][31:29] != 0
        || (pkt.trailer[3][15:14] != 0 && !aoa_packet) || pkt.flags()[15:9] != 0)
      fail($sformatf("%s RX packet: unlisted trailer bits set", name));
    if (pkt.flags()[FLAG_STS_FAIL] && !sts_packet)
      fail($sformatf("%s RX packet: STS_FAIL on a packet that is not an STS frame's", name));
    if (pkt.flags()[FLAG_AOA_INVALID] && !aoa_packet)
      fail($sformatf("%s RX packet: AOA_INVALID on a packet that is not an AoA frame's", name));
    if (aoa_packet) begin
      if (pkt.flags()[FLAG_AOA_INVALID] && (pkt.angle() != 0 || pkt.aoa_clip()))
        fail($sformatf("%s RX packet: AOA_INVALID with ANGLE %0d and AOA_CLIP %0b", name,
                       pkt.angle(), pkt.aoa_clip()));
      if (pkt.angle() > 16384 || pkt.angle() < -16384)
        fail($sformatf("%s RX packet: ANGLE %0d beyond 90 degrees", name, pkt.angle()));
    end else begin
      check_whole_or_flagged(name, pkt);
    end
  endfunction

  class mub_tb_axis_sink;
    virtual mub_tb_dev_if vif;
    mub_tb_rng            rng;
    string                name;
    real                  ready_chance;
    real                  long_stall_chance;
    int                   long_stall_max;
    mub_tb_rx_pkt         packets[$];
    int                   packet_count;

    logic [31:0]          beat_data[$];
    logic [3:0]           beat_keep[$];
    bit                   beat_user[$];
    int                   stall_left;
    bit                   held_valid;
    logic [37:0]          held_beat;

    function new(string name, virtual mub_tb_dev_if vif, mub_tb_rng rng);
      this.name         = name;
      this.vif          = vif;
      this.rng          = rng;
      ready_chance      = 0.7;
      long_stall_chance = 0.002;
      long_stall_max    = 500;
      packet_count      = 0;
      stall_left        = 0;
      held_valid        = 1'b0;
    endfunction

    task automatic run();
      vif.rx_tready <= 1'b0;
      forever begin
        @(posedge vif.clk);
        sample();
        drive_ready();
      end
    endtask

    function void drive_ready();
      if (stall_left > 0) begin
        stall_left--;
        vif.rx_tready <= 1'b0;
      end else if (rng.chance(long_stall_chance)) begin
        stall_left = rng.range(50, long_stall_max);
        vif.rx_tready <= 1'b0;
        cover_hit("rx_stream_long_stall");
      end else begin
        vif.rx_tready <= rng.chance(ready_chance);
      end
    endfunction

    function void sample();
      logic [37:0] beat;
      if (!vif.rst_n) begin
        beat_data.delete();
        beat_keep.delete();
        beat_user.delete();
        held_valid = 1'b0;
        return;
      end
      beat = {vif.rx_tuser, vif.rx_tlast, vif.rx_tkeep, vif.rx_tdata};

      // a held beat must not change before it is taken
      if (held_valid && (vif.rx_tvalid !== 1'b1 || beat !== held_beat))
        fail($sformatf("%s RX stream: beat changed or withdrawn while stalled", name));
      held_valid = 1'b0;

      if (vif.rx_tvalid === 1'b1 && vif.rx_tready === 1'b1) begin
        if ($isunknown(beat)) fail($sformatf("%s RX stream: unknown beat %h", name, beat));
        beat_data.push_back(vif.rx_tdata);
        beat_keep.push_back(vif.rx_tkeep);
        beat_user.push_back(vif.rx_tuser);
        if (vif.rx_tlast === 1'b1) close_packet();
      end else if (vif.rx_tvalid === 1'b1) begin
        cover_hit("rx_stream_held");
        held_valid = 1'b1;
        held_beat  = beat;
      end else if (vif.rx_tvalid !== 1'b0) begin
        fail($sformatf("%s RX stream: TVALID unknown", name));
      end
    endfunction

    // split data beats from the four trailer words
    function void close_packet();
      mub_tb_rx_pkt pkt;
      int           data_beats;
      pkt           = new;
      pkt.end_cycle = vif.cycle;
      pkt.keep_ok   = 1'b1;
      pkt.tuser     = beat_user[$];
      packet_count++;
      if (beat_data.size() < 4) begin
        fail($sformatf("%s RX packet %0d: %0d beats, shorter than the trailer", name,
                       packet_count, beat_data.size()));
        pkt.keep_ok = 1'b0;
      end else begin
        data_beats = beat_data.size() - 4;
        for (int w = 0; w < 4; w++) begin
          pkt.trailer[w] = beat_data[data_beats+w];
          if (beat_keep[data_beats+w] !== 4'hF) pkt.keep_ok = 1'b0;
        end
        for (int i = 0; i < data_beats; i++) begin
          logic [3:0] keep;
          keep = beat_keep[i];
          if (i < data_beats - 1 && keep !== 4'hF) pkt.keep_ok = 1'b0;
          if (i == data_beats - 1 && !(keep inside {4'h1, 4'h3, 4'h7, 4'hF})) pkt.keep_ok = 1'b0;
          for (int k = 0; k < 4; k++) if (keep[k]) pkt.octets.push_back(beat_data[i][8*k+:8]);
        end
        for (int i = 0; i < beat_user.size() - 1; i++)
          if (beat_user[i] === 1'b1) pkt.keep_ok = 1'b0;
      end
      beat_data.delete();
      beat_keep.delete();
      beat_user.delete();
      packets.push_back(pkt);
    endfunction
  endclass

  // ===========================================================================
  // DAC monitor
  // ===========================================================================
  class mub_tb_dac_frame;
    int                re[$];
    int                im[$];
    logic [TIME_W-1:0] start_time;
    int                first_lane;
    longint unsigned   start_cycle;
    longint unsigned   end_cycle;
    bit                cut_by_reset;
    logic              ant_sel;
    int                rf_low_clocks;
    longint unsigned   rf_low_first;

    // DAC-port time of sample n of the frame
    function logic [TIME_W-1:0] sample_time(int n);
      return start_time + TIME_W'(64 * longint'(n));
    endfunction
  endclass

  class mub_tb_dac_mon;
    virtual mub_tb_dev_if vif;
    string                name;
    localparam longint    RING = 16384;

    // every port sample since time zero, for the channel
    real                  ring_re[RING];
    real                  ring_im[RING];
    longint               samples_seen;
    longint               last_active;

    mub_tb_dac_frame      frames[$];
    mub_tb_dac_frame      current;
    int                   frame_count;
    bit                   rst_prev;

    function new(string name, virtual mub_tb_dev_if vif);
      this.name    = name;
      this.vif     = vif;
      samples_seen = 0;
      last_active  = -1;
      frame_count  = 0;
      current      = null;
      rst_prev     = 1'b1;
      foreach (ring_re[i]) begin
        ring_re[i] = 0.0;
        ring_im[i] = 0.0;
      end
    endfunction

    function int to_int(logic [5:0] value);
      return int'($signed(value));
    endfunction

    task automatic run();
      forever begin
        @(posedge vif.clk);
        sample();
      end
    endtask

    function void sample();
      logic [2:0]  valid;
      longint      base;
      bit          in_reset;
      valid    = vif.dac_valid;
      base     = 3 * (longint'(vif.cycle) - 1);
      // the first clock of a synchronous reset still shows the old state
      in_reset = !rst_prev;
      rst_prev = vif.rst_n;

      // samples on the port during the clock that ended at this edge
      for (int k = 0; k < LANES; k++) begin
        longint s;
        real    re, im;
        s  = base + longint'(k);
        re = 0.0;
        im = 0.0;
        if (!$isunknown({vif.dac_re[k], vif.dac_im[k]})) begin
          re = real'(to_int(vif.dac_re[k]));
          im = real'(to_int(vif.dac_im[k]));
        end
        if (s >= 0) begin
          ring_re[int'(s % RING)] = re;
          ring_im[int'(s % RING)] = im;
          if (re != 0.0 || im != 0.0) last_active = s;
          samples_seen = s + 1;
        end
      end

      if ($isunknown({valid, vif.dac_re, vif.dac_im})) begin
        if (vif.rst_n === 1'b1 && !in_reset)
          fail($sformatf("%s DAC: unknown value valid=%b", name, valid));
        return;
      end
      for (int k = 0; k < LANES; k++)
        if (!valid[k] && (vif.dac_re[k] != 0 || vif.dac_im[k] != 0))
          fail($sformatf("%s DAC: lane %0d invalid with a non-zero sample", name, k));
      if (in_reset && valid != 0)
        fail($sformatf("%s DAC: valid %b in reset or in the clock it ends", name, valid));

      if (valid == 0) begin
        if (current != null) close_frame(!vif.rst_n);
        return;
      end

      // lanes fill in order with no gap inside a frame
      if (current == null) begin
        if (!(valid inside {3'b100, 3'b110, 3'b111}))
          fail($sformatf("%s DAC: frame opens with lanes %b", name, valid));
        current             = new;
        current.first_lane  = valid[0] ? 0 : (valid[1] ? 1 : 2);
        current.start_time  = vif.dev_time + TIME_W'(64 * current.first_lane);
        current.start_cycle = vif.cycle;
        current.cut_by_reset = 1'b0;
        current.ant_sel      = vif.ant_sel;
        current.rf_low_clocks = 0;
      end else if (current.re.size() > 0 && valid != 3'b111) begin
        if (!(valid inside {3'b001, 3'b011}))
          fail($sformatf("%s DAC: gap in lanes %b inside a frame", name, valid));
      end
      if (vif.ant_sel !== current.ant_sel)
        fail($sformatf("%s: antenna select changed during a frame", name));
      if (vif.rf_tx_en !== 1'b1) begin
        if (current.rf_low_clocks == 0) current.rf_low_first = vif.cycle;
        current.rf_low_clocks++;
      end
      for (int k = 0; k < LANES; k++) begin
        if (valid[k]) begin
          current.re.push_back(to_int(vif.dac_re[k]));
          current.im.push_back(to_int(vif.dac_im[k]));
        end
      end
      if (valid != 3'b111 && !(valid inside {3'b100, 3'b110} && current.re.size() <= 2))
        close_frame(1'b0);
    endfunction

    function void close_frame(bit by_reset);
      current.end_cycle    = vif.cycle;
      current.cut_by_reset = by_reset;
      frames.push_back(current);
      frame_count++;
      current = null;
    endfunction

    // wait for the next closed frame, or give up after a number of clocks
    task automatic wait_frame(int limit, output mub_tb_dac_frame frame);
      int count;
      count = 0;
      frame = null;
      while (frames.size() == 0 && count < limit) begin
        @(posedge vif.clk);
        count++;
      end
      if (frames.size() > 0) frame = frames.pop_front();
    endtask
  endclass

  // ===========================================================================
  // Channel from one DAC to the other ADC
  // ===========================================================================
  // The DAC is a zero-order hold, and the analog path is a Gaussian low-pass
  // filter with a -3 dB frequency of 250 MHz (500 MHz RF bandwidth). Their
  // combined pulse is tabulated at 1/256 sample and interpolated linearly at
  // each receive instant, so a sub-sample delay change moves the ADC samples.
  //
  // With two_ports set the receiver has a second antenna port at d = spacing
  // wavelengths on the +x side of port 0. A tap from angle theta reaches
  // port 1 earlier by spacing sin(theta) / f_c, which turns its baseband
  // phase by +2 pi spacing sin(theta), and each port adds its own RF phase
  // and gain. With two_ports clear both ports carry exactly the signal of
  // port 0.
  class mub_tb_channel;
    localparam int  TABLE_STEPS = 256;
    localparam real PULSE_LEFT  = 3.0;
    localparam real PULSE_RIGHT = 4.0;

    mub_tb_dac_mon  source;
    mub_tb_rng      rng;
    real            src_t0;
    real            src_period;
    real            pulse[];
    real            f3db_ghz;

    real            tap_delay[$];
    real            tap_re[$];
    real            tap_im[$];
    real            tap_angle[$];
    real            cfo_ghz;
    real            phase0;
    real            snr_db;
    bit             noise_on;
    real            noise_sigma;
    real            min_delay_ns;

    bit             two_ports;
    real            spacing;
    real            carrier_ghz;
    real            port_phase[2];
    real            port_gain[2];

    function new(mub_tb_dac_mon source, real src_t0, real src_period, mub_tb_rng rng);
      this.source     = source;
      this.src_t0     = src_t0;
      this.src_period = src_period;
      this.rng        = rng;
      f3db_ghz        = 0.25;
      cfo_ghz         = 0.0;
      phase0          = 0.0;
      noise_on        = 1'b0;
      noise_sigma     = 0.0;
      min_delay_ns    = 15.0;
      two_ports       = 1'b0;
      spacing         = 0.5;
      carrier_ghz     = 8.0 * 0.9984;
      port_phase      = '{0.0, 0.0};
      port_gain       = '{1.0, 1.0};
      build_pulse();
    endfunction

    // Abramowitz and Stegun 7.1.26, error below 1.5e-7
    function real erf(real x);
      real t, y, sign;
      sign = x < 0.0 ? -1.0 : 1.0;
      x    = x < 0.0 ? -x : x;
      t    = 1.0 / (1.0 + 0.3275911 * x);
      y    = 1.0 - (((((1.061405429 * t - 1.453152027) * t) + 1.421413741) * t
                    - 0.284496736) * t + 0.254829592) * t * $exp(-x * x);
      return sign * y;
    endfunction

    // pulse(tau) is the response at tau samples after the start of a held sample
    function void build_pulse();
      real sigma, ts, tau;
      int  count;
      ts    = SAMPLE_PERIOD_NS;
      sigma = $sqrt($ln(2.0)) / (2.0 * PI * f3db_ghz);
      count = int'((PULSE_LEFT + PULSE_RIGHT) * TABLE_STEPS) + 2;
      pulse = new[count];
      for (int i = 0; i < count; i++) begin
        tau      = (real'(i) / TABLE_STEPS - PULSE_LEFT) * ts;
        pulse[i] = 0.5 * (erf(tau / (sigma * $sqrt(2.0))) - erf((tau - ts) / (sigma * $sqrt(2.0))));
      end
    endfunction

    function real pulse_at(real tau);
      real pos, frac;
      int  index;
      pos = (tau + PULSE_LEFT) * TABLE_STEPS;
      if (pos < 0.0 || pos >= real'(pulse.size() - 1)) return 0.0;
      index = int'($floor(pos));
      frac  = pos - real'(index);
      return pulse[index] + frac * (pulse[index+1] - pulse[index]);
    endfunction

    function void clear_taps();
      tap_delay.delete();
      tap_re.delete();
      tap_im.delete();
      tap_angle.delete();
    endfunction

    // angle in radians from broadside toward port 1, used with two_ports only
    function void add_tap(real delay_ns, real amplitude, real phase, real angle = 0.0);
      if (delay_ns < min_delay_ns)
        fail($sformatf("channel tap at %f ns is inside the model's %f ns causality margin",
                       delay_ns, min_delay_ns));
      tap_delay.push_back(delay_ns);
      tap_re.push_back(amplitude * $cos(phase));
      tap_im.push_back(amplitude * $sin(phase));
      tap_angle.push_back(angle);
    endfunction

    // ---------------------------------------------------------------------------
    // Second antenna port
    // ---------------------------------------------------------------------------
    function void set_ports(real spacing, real carrier_ghz, real phase_0, real phase_1);
      this.two_ports     = 1'b1;
      this.spacing       = spacing;
      this.carrier_ghz   = carrier_ghz;
      this.port_phase[0] = phase_0;
      this.port_phase[1] = phase_1;
    endfunction

    function void set_angle(real angle);
      foreach (tap_angle[l]) tap_angle[l] = angle;
    endfunction

    // how much earlier tap l reaches port 1 than port 0
    function real port_lead_ns(int l);
      return spacing * $sin(tap_angle[l]) / carrier_ghz;
    endfunction

    // phase of port 1 less that of port 0 on tap l, RF offsets included
    function real port_phase_diff(int l);
      return 2.0 * PI * spacing * $sin(tap_angle[l]) + port_phase[1] - port_phase[0];
    endfunction

    // scale the taps to unit total power
    function void normalise();
      real power, scale;
      power = 0.0;
      foreach (tap_re[i]) power += tap_re[i] * tap_re[i] + tap_im[i] * tap_im[i];
      if (power <= 0.0) return;
      scale = 1.0 / $sqrt(power);
      foreach (tap_re[i]) begin
        tap_re[i] *= scale;
        tap_im[i] *= scale;
      end
    endfunction

    // exponential power-delay profile with random tap phases and spacing
    function void exponential(int taps, real first_ns, real spacing_ns, real decay_ns);
      real delay;
      clear_taps();
      delay = first_ns;
      for (int i = 0; i < taps; i++) begin
        add_tap(delay, $exp(-(delay - first_ns) / (2.0 * decay_ns)) * $sqrt(-$ln(rng.uniform()
                + 1.0e-12)), 2.0 * PI * rng.uniform());
        delay += spacing_ns * (0.5 + rng.uniform());
      end
      normalise();
    endfunction

    // SNR per sample against the preamble's DAC power of 100
    function void set_snr(real snr_db);
      this.snr_db = snr_db;
      noise_on    = 1'b1;
      noise_sigma = $sqrt(100.0 / $pow(10.0, snr_db / 10.0) / 2.0);
    endfunction

    function void set_offsets(real carrier_ghz, real ppm_tx, real ppm_rx);
      cfo_ghz = carrier_ghz * (ppm_tx - ppm_rx) * 1.0e-6;
      phase0  = 2.0 * PI * rng.uniform();
    endfunction

    // received complex value at instant t (ns), before the amplifier
    function void sample_at(real t, output real re, output real im);
      sample_ports(t, 0.0, re, im);
    endfunction

    // The same with the two ports mixed as the RF switch passes them, port 1
    // with weight w1 and port 0 with 1 - w1. Without two_ports w1 is unused.
    function void sample_ports(real t, real w1, output real re, output real im);
      real sig_re, sig_im, rot;
      if (!two_ports) begin
        port_sum(t, 0, sig_re, sig_im);
      end else begin
        real port_re[2], port_im[2], weight[2];
        weight = '{1.0 - w1, w1};
        sig_re = 0.0;
        sig_im = 0.0;
        for (int p = 0; p < 2; p++) begin
          if (weight[p] == 0.0) continue;
          port_sum(t, p, port_re[p], port_im[p]);
          sig_re += weight[p] * port_re[p];
          sig_im += weight[p] * port_im[p];
        end
      end
      rot = phase0 + 2.0 * PI * cfo_ghz * t;
      re  = sig_re * $cos(rot) - sig_im * $sin(rot);
      im  = sig_re * $sin(rot) + sig_im * $cos(rot);
      if (noise_on) begin
        re += noise_sigma * rng.normal();
        im += noise_sigma * rng.normal();
      end
    endfunction

    // Sum of the taps at one port. Port 0 without two_ports is the channel
    // of a single antenna, computed exactly as before the second port.
    function void port_sum(real t, int port, output real sig_re, output real sig_im);
      real    pos, tau, weight, ts;
      longint first, last;
      ts     = src_period / 3.0;
      sig_re = 0.0;
      sig_im = 0.0;
      foreach (tap_delay[l]) begin
        real acc_re, acc_im, delay;
        acc_re = 0.0;
        acc_im = 0.0;
        delay  = tap_delay[l];
        if (two_ports && port == 1) delay -= port_lead_ns(l);
        pos    = (t - delay - src_t0) / ts;
        first  = longint'($floor(pos - PULSE_RIGHT));
        last   = longint'($floor(pos + PULSE_LEFT));
        if (first < 0) first = 0;
        if (last >= source.samples_seen) begin
          if (source.last_active >= first)
            fail($sformatf("channel: sample %0d needed before the DAC produced it", last));
          last = source.samples_seen - 1;
        end
        if (source.last_active < first) continue;
        if (first < source.samples_seen - source.RING + 16)
          fail("channel: source ring too short for the tap delays");
        for (longint i = first; i <= last; i++) begin
          tau    = pos - real'(i);
          weight = pulse_at(tau);
          acc_re += weight * source.ring_re[int'(i % source.RING)];
          acc_im += weight * source.ring_im[int'(i % source.RING)];
        end
        if (two_ports) begin
          real turn, gain_re, gain_im, rot_re, rot_im;
          turn    = port_phase[port] + (port == 1 ? 2.0 * PI * spacing * $sin(tap_angle[l]) : 0.0);
          rot_re  = port_gain[port] * $cos(turn);
          rot_im  = port_gain[port] * $sin(turn);
          gain_re = tap_re[l] * rot_re - tap_im[l] * rot_im;
          gain_im = tap_re[l] * rot_im + tap_im[l] * rot_re;
          sig_re += gain_re * acc_re - gain_im * acc_im;
          sig_im += gain_re * acc_im + gain_im * acc_re;
        end else begin
          sig_re += tap_re[l] * acc_re - tap_im[l] * acc_im;
          sig_im += tap_re[l] * acc_im + tap_im[l] * acc_re;
        end
      end
    endfunction
  endclass

  // ===========================================================================
  // Gain amplifier and ADC of the receiving device
  // ===========================================================================
  // Gain is gain_db_at_zero + gain_db_step * word in dB. After a change of the
  // gain word the gain moves linearly in dB to its new value over settle_ns.
  // The RF switch of a two-port channel follows o_ant_sel in the same way,
  // fading linearly from one port to the other over switch_ns. Both changes
  // start at the edge that ends the clock in which the port shows them.
  class mub_tb_rx_front;
    virtual mub_tb_dev_if vif;
    mub_tb_channel        channel;
    string                name;
    real                  gain_db_at_zero;
    real                  gain_db_step;
    real                  settle_ns;
    real                  gain_from_db;
    real                  gain_to_db;
    real                  change_time;
    logic [5:0]           gain_word;
    bit                   gain_known;
    int                   clip_count;
    int                   dump_fd;
    real                  switch_ns;
    real                  port_from;
    real                  port_to;
    real                  switch_time;
    bit                   port_known;
    logic                 port_sel;

    function new(string name, virtual mub_tb_dev_if vif, mub_tb_channel channel);
      this.name       = name;
      this.vif        = vif;
      this.channel    = channel;
      gain_db_at_zero = -30.0;
      gain_db_step    = 1.0;
      settle_ns       = 40.0;
      gain_known      = 1'b0;
      clip_count      = 0;
      dump_fd         = 0;
      switch_ns       = 50.0;
      port_known      = 1'b0;
    endfunction

    // write every ADC sample with its device time, for offline analysis
    function void dump_to(string path);
      dump_fd = $fopen(path, "w");
      if (dump_fd == 0) fail($sformatf("%s: cannot write %s", name, path));
    endfunction

    function real gain_db_now(real t);
      real progress;
      if (t >= change_time + settle_ns) return gain_to_db;
      progress = (t - change_time) / settle_ns;
      return gain_from_db + progress * (gain_to_db - gain_from_db);
    endfunction

    // weight of port 1 at the ADC at instant t
    function real port_weight(real t);
      if (t >= switch_time + switch_ns) return port_to;
      return port_from + (t - switch_time) / switch_ns * (port_to - port_from);
    endfunction

    function void follow_switch(real t_edge);
      logic sel;
      sel = vif.ant_sel;
      if ($isunknown(sel)) sel = 1'b0;
      if (!port_known) begin
        port_known  = 1'b1;
        port_sel    = sel;
        port_from   = real'(sel);
        port_to     = port_from;
        switch_time = t_edge;
      end else if (sel != port_sel) begin
        port_from   = port_weight(t_edge);
        port_to     = real'(sel);
        switch_time = t_edge;
        port_sel    = sel;
      end
    endfunction

    function logic [5:0] quantise(real value);
      real rounded;
      rounded = $floor(value + 0.5);
      if (rounded > 31.0) begin
        clip_count++;
        return 6'sd31;
      end
      if (rounded < -32.0) begin
        clip_count++;
        return 6'b10_0000;
      end
      return 6'(int'(rounded));
    endfunction

    task automatic run();
      vif.adc_re <= '0;
      vif.adc_im <= '0;
      forever begin
        @(posedge vif.clk);
        step();
      end
    endtask

    // samples of the next clock, taken from this edge on
    function void step();
      real        t_edge, t, re, im, gain;
      logic [5:0] word;
      logic [2:0][5:0] adc_re, adc_im;
      t_edge = vif.edge_time(vif.cycle);
      word   = vif.gain;
      if ($isunknown(word)) word = '0;
      if (!gain_known) begin
        gain_known   = 1'b1;
        gain_word    = word;
        gain_from_db = gain_db_at_zero + gain_db_step * real'(word);
        gain_to_db   = gain_from_db;
        change_time  = t_edge;
      end else if (word != gain_word) begin
        gain_from_db = gain_db_now(t_edge);
        gain_to_db   = gain_db_at_zero + gain_db_step * real'(word);
        change_time  = t_edge;
        gain_word    = word;
      end
      follow_switch(t_edge);
      for (int k = 0; k < LANES; k++) begin
        t = t_edge + real'(k) * vif.clk_period / 3.0;
        if (channel != null) channel.sample_ports(t, port_weight(t), re, im);
        else begin
          re = 0.0;
          im = 0.0;
        end
        gain      = $pow(10.0, gain_db_now(t) / 20.0);
        adc_re[k] = quantise(gain * re);
        adc_im[k] = quantise(gain * im);
        if (dump_fd != 0)
          $fwrite(dump_fd, "%0d %0d %0d\n", vif.dev_time + 40'(192 + 64 * k),
                  $signed(adc_re[k]), $signed(adc_im[k]));
      end
      vif.adc_re <= adc_re;
      vif.adc_im <= adc_im;
    endfunction
  endclass

  // ===========================================================================
  // MAC host: register operations and the configuration model
  // ===========================================================================
  typedef struct {
    int                result;
    int                antenna;
    int                octets;
    int                generation;
    int                count;
    logic [TIME_W-1:0] dac_time;
    logic [TIME_W-1:0] ant_time;
  } mub_tb_tx_status_t;

  typedef struct {
    bit                delayed;
    bit                check_time;
    logic [TIME_W-1:0] time_value;
    int                generation;
    int                antenna;
    logic [15:0]       ant_delay;
    int                expect_result;
    int                octets;
  } mub_tb_tx_expect_t;

  typedef struct {
    int                rate;
    int                mhr_len;
    int                n_rep;
    int                n_cir;
    int                antenna;
    int                carrier_halves;
    bit                rx_continuous;
    bit                rx_rearm;
    bit                turnaround_en;
    logic [15:0]       ant_delay[2];
    logic [31:0]       listen_timeout;
    logic [23:0]       turnaround;
    bit                sts_mode;
    int                sts_seg;
    bit                aoa_mode;
  } mub_tb_bank_t;

  // STS key and counter values of one bank, each with its written flag
  typedef struct {
    logic [127:0] key;
    logic [127:0] tx_v;
    logic [127:0] rx_v;
    bit           key_written;
    bit           tx_written;
    bit           rx_written;
  } mub_tb_sts_bank_t;

  function automatic logic [31:0] frame_cfg_word(mub_tb_bank_t bank);
    logic [31:0] word;
    word = '0;
    word[FRAME_RATE_LSB+:3] = 3'(bank.rate);
    word[FRAME_MHR_LSB+:5]  = 5'(bank.mhr_len);
    word[FRAME_NREP_LSB+:8] = 8'(bank.n_rep);
    word[FRAME_NCIR_LSB+:7] = 7'(bank.n_cir);
    word[FRAME_STS_MODE]    = bank.sts_mode;
    word[FRAME_STS_SEG+:2]  = 2'(bank.sts_seg);
    word[FRAME_AOA_MODE]    = bank.aoa_mode;
    return word;
  endfunction

  function automatic logic [31:0] rf_cfg_word(mub_tb_bank_t bank);
    logic [31:0] word;
    word = '0;
    word[RF_ANT_SEL]          = 1'(bank.antenna);
    word[RF_CARRIER_LSB+:5]   = 5'(bank.carrier_halves);
    word[RF_CONTINUOUS]       = bank.rx_continuous;
    word[RF_REARM]            = bank.rx_rearm;
    word[RF_TURNAROUND_EN]    = bank.turnaround_en;
    return word;
  endfunction

  class mub_tb_mac;
    mub_tb_apb            apb;
    virtual mub_tb_dev_if vif;
    string                name;

    mub_tb_bank_t         shadow;
    mub_tb_bank_t         pending;
    mub_tb_bank_t         active;
    bit                   commit_pending;
    int                   generation;
    bit                   tx_busy;
    mub_tb_tx_expect_t    expected[$];
    int                   status_limit;
    longint unsigned      applied_cycle[$];
    int                   applied_gen[$];

    // STS values: the active counters advance as the frames use them
    mub_tb_sts_bank_t     sts_shadow;
    mub_tb_sts_bank_t     sts_pending;
    mub_tb_sts_bank_t     sts_active;
    bit                   sts_key_loaded;
    bit                   sts_tx_loaded;
    bit                   sts_rx_loaded;
    bit                   sts_used;
    bit                   aoa_used;

    function new(string name, virtual mub_tb_dev_if vif, mub_tb_apb apb);
      this.name    = name;
      this.vif     = vif;
      this.apb     = apb;
      status_limit = 4000;
      reset_model();
    endfunction

    // reset values of the register map
    function void reset_model();
      shadow.rate           = 3;
      shadow.mhr_len        = 0;
      shadow.n_rep          = 16;
      shadow.n_cir          = 8;
      shadow.antenna        = 0;
      shadow.carrier_halves = 13;
      shadow.rx_continuous  = 1'b0;
      shadow.rx_rearm       = 1'b0;
      shadow.turnaround_en  = 1'b0;
      shadow.ant_delay[0]   = '0;
      shadow.ant_delay[1]   = '0;
      shadow.listen_timeout = '0;
      shadow.turnaround     = '0;
      shadow.sts_mode       = 1'b0;
      shadow.sts_seg        = 0;
      shadow.aoa_mode       = 1'b0;
      sts_shadow            = '{default: '0};
      sts_pending           = sts_shadow;
      sts_active            = sts_shadow;
      sts_key_loaded        = 1'b0;
      sts_tx_loaded         = 1'b0;
      sts_rx_loaded         = 1'b0;
      active                = shadow;
      pending               = shadow;
      commit_pending        = 1'b0;
      generation            = GENERATION_RESET;
      tx_busy               = 1'b0;
      expected.delete();
      applied_cycle.delete();
      applied_gen.delete();
      applied_cycle.push_back(vif.cycle);
      applied_gen.push_back(generation);
    endfunction

    // whether generation g was in force at some clock from first to last
    function bit generation_in_force(int g, longint unsigned first, longint unsigned last);
      foreach (applied_gen[i]) begin
        longint unsigned last_clock;
        last_clock = i + 1 < applied_cycle.size() ? applied_cycle[i+1] : last;
        if (applied_gen[i] == g && applied_cycle[i] <= last && last_clock >= first) return 1;
      end
      return 0;
    endfunction

    task automatic command(int bit_index);
      apb.write(REG_CMD, 32'(1) << bit_index);
    endtask

    // ---------------------------------------------------------------------------
    // Shadow bank and commit
    // ---------------------------------------------------------------------------
    task automatic write_shadow();
      apb.write(REG_FRAME_CFG, frame_cfg_word(shadow));
      apb.write(REG_RF_CFG, rf_cfg_word(shadow));
      apb.write(REG_ANT_DELAY, {shadow.ant_delay[1], shadow.ant_delay[0]});
      apb.write(REG_LISTEN_TIMEOUT, shadow.listen_timeout);
      apb.write(REG_TURNAROUND, 32'(shadow.turnaround));
    endtask

    // A boundary commit while idle applies in the next clock. One requested
    // during a transmit frame applies when the DAC monitor sees that frame end.
    task automatic commit(bit wait_applied = 1);
      pending        = shadow;
      commit_pending = 1'b1;
      request_sts();
      command(CMD_COMMIT);
      if (!tx_busy) apply_pending();
      if (wait_applied) wait_commit_applied();
    endtask

    // The application clock of a timed commit is left to the test.
    task automatic commit_at(logic [TIME_W-1:0] when);
      pending        = shadow;
      commit_pending = 1'b1;
      request_sts();
      apb.write(REG_COMMIT_TIME_LO, when[31:0]);
      apb.write(REG_COMMIT_TIME_HI, 32'(when[TIME_W-1:32]));
      command(CMD_COMMIT_AT);
    endtask

    function void apply_pending();
      if (!commit_pending) return;
      active         = pending;
      commit_pending = 1'b0;
      apply_sts();
      if (active.sts_mode) sts_used = 1'b1;
      if (active.sts_mode && active.aoa_mode) aoa_used = 1'b1;
      generation     = (generation + 1) % 256;
      applied_cycle.push_back(vif.cycle);
      applied_gen.push_back(generation);
    endfunction

    // poll until nothing is pending, then compare the generation and bank
    task automatic wait_commit_applied();
      logic [31:0] status;
      int          polls;
      polls = 0;
      do begin
        apb.read(REG_STATUS, status);
        polls++;
        if (status[STATUS_PENDING]) repeat (20) @(posedge vif.clk);
      end while (status[STATUS_PENDING] && polls < status_limit);
      if (status[STATUS_PENDING]) begin
        fail($sformatf("%s: commit still pending after %0d polls", name, polls));
        return;
      end
      if (int'(status[STATUS_GEN_LSB+:8]) != generation)
        fail($sformatf("%s: STATUS.GEN %0d after the commit, expected %0d", name,
                       status[STATUS_GEN_LSB+:8], generation));
      apb.read_expect(REG_ACT_FRAME_CFG, frame_cfg_word(active));
      apb.read_expect(REG_ACT_RF_CFG, rf_cfg_word(active));
      apb.read_expect(REG_ACT_ANT_DELAY, {active.ant_delay[1], active.ant_delay[0]});
    endtask

    // ---------------------------------------------------------------------------
    // Commands
    // ---------------------------------------------------------------------------
    function void expect_record(bit delayed, logic [TIME_W-1:0] when, int octets,
                                int expect_result);
      mub_tb_tx_expect_t item;
      item.delayed       = delayed;
      item.check_time    = delayed;
      item.time_value    = {when[TIME_W-1:6], 6'd0};
      item.generation    = generation;
      item.antenna       = active.antenna;
      item.ant_delay     = active.ant_delay[active.antenna];
      item.expect_result = expect_result;
      item.octets        = octets;
      expected.push_back(item);
      if (expect_result == TXR_SENT) tx_busy = 1'b1;
    endfunction

    // octets below zero leave the count unchecked
    // The SFD time of an immediate start follows from the access clock a,
    // since the start is given in clock a + 1 with lane zero.
    task automatic tx_start(int octets, int expect_result = TXR_SENT);
      longint samples;
      expect_record(1'b0, '0, octets, expect_result);
      command(CMD_TX_START);
      samples = 3 + 3 * TX_LATENCY + 2048 * (longint'(active.n_rep) + 8);
      expected[$].time_value = apb.access_time + TIME_W'(64 * samples);
      expected[$].check_time = 1'b1;
    endtask

    task automatic tx_start_at(logic [TIME_W-1:0] when, int octets,
                               int expect_result = TXR_SENT);
      apb.write(REG_TX_TIME_LO, when[31:0]);
      apb.write(REG_TX_TIME_HI, 32'(when[TIME_W-1:32]));
      expect_record(1'b1, when, octets, expect_result);
      command(CMD_TX_START_AT);
    endtask

    task automatic abort();
      command(CMD_ABORT);
    endtask

    task automatic rx_start();
      command(CMD_RX_START);
    endtask

    task automatic load_time(logic [TIME_W-1:0] value);
      apb.write(REG_TIME_LOAD_LO, value[31:0]);
      apb.write(REG_TIME_LOAD_HI, 32'(value[TIME_W-1:32]));
      command(CMD_TIME_LOAD);
    endtask

    // ---------------------------------------------------------------------------
    // TX status record
    // ---------------------------------------------------------------------------
    task automatic read_tx_status(output mub_tb_tx_status_t rec, output bit ok);
      logic [31:0] info, time_lo, time_hi, ant_lo, ant_hi;
      int          polls;
      polls = 0;
      ok    = 1'b0;
      do begin
        apb.read(REG_TXS_INFO, info);
        polls++;
        if (!info[TXS_VALID]) repeat (50) @(posedge vif.clk);
      end while (!info[TXS_VALID] && polls < status_limit);
      if (!info[TXS_VALID]) begin
        fail($sformatf("%s: no TX status record after %0d polls", name, polls));
        return;
      end
      apb.read(REG_TXS_TIME_LO, time_lo);
      apb.read(REG_TXS_TIME_HI, time_hi);
      apb.read(REG_TXS_ANT_TIME_LO, ant_lo);
      apb.read(REG_TXS_ANT_TIME_HI, ant_hi);
      apb.write(REG_TXS_POP, 32'h0);
      rec.result     = int'(info[TXS_RESULT_LSB+:3]);
      rec.antenna    = int'(info[TXS_ANT]);
      rec.generation = int'(info[TXS_GEN_LSB+:8]);
      rec.octets     = int'(info[TXS_OCTETS_LSB+:11]);
      rec.count      = int'(info[TXS_COUNT_LSB+:4]);
      rec.dac_time   = {time_hi[7:0], time_lo};
      rec.ant_time   = {ant_hi[7:0], ant_lo};
      if (time_hi[31:8] != 0 || ant_hi[31:8] != 0)
        fail($sformatf("%s TX status: unlisted time bits set", name));
      ok             = 1'b1;
    endtask

    // Pop the next record and compare it with the oldest command. For a sent
    // frame, frame is the DAC capture and sfd_offset its SFD reference sample.
    task automatic check_tx_status(mub_tb_dac_frame frame, int sfd_offset);
      mub_tb_tx_status_t rec;
      mub_tb_tx_expect_t item;
      bit                ok;
      logic [TIME_W-1:0] sfd_time;
      read_tx_status(rec, ok);
      if (!ok) return;
      if (expected.size() == 0) begin
        fail($sformatf("%s: TX status record with no command outstanding", name));
        return;
      end
      item = expected.pop_front();
      cover_hit($sformatf("txs_result_%0d", rec.result));
      cover_hit($sformatf("txs_antenna_%0d", rec.antenna));
      if (item.delayed) cover_hit("txs_delayed");
      if (rec.result != item.expect_result)
        fail($sformatf("%s TX status: result %0d, expected %0d", name, rec.result,
                       item.expect_result));
      if (item.octets >= 0 && rec.octets != item.octets)
        fail($sformatf("%s TX status: %0d octets, expected %0d", name, rec.octets, item.octets));
      if (rec.generation != item.generation)
        fail($sformatf("%s TX status: generation %0d, expected %0d", name, rec.generation,
                       item.generation));
      if (rec.antenna != item.antenna)
        fail($sformatf("%s TX status: antenna %0d, expected %0d", name, rec.antenna,
                       item.antenna));
      if (item.check_time && rec.dac_time !== item.time_value)
        fail($sformatf("%s TX status: time %h, expected %h", name, rec.dac_time,
                       item.time_value));
      if (rec.ant_time !== rec.dac_time + TIME_W'(item.ant_delay))
        fail($sformatf("%s TX status: antenna time %h, expected %h + %h", name, rec.ant_time,
                       rec.dac_time, item.ant_delay));
      if (frame != null && item.expect_result == TXR_SENT) begin
        sfd_time = frame.sample_time(sfd_offset);
        if (rec.dac_time !== sfd_time)
          fail($sformatf("%s TX status: time %h, SFD reference seen at the DAC at %h", name,
                         rec.dac_time, sfd_time));
      end
    endtask

    // frame end seen at the DAC: a commit requested during it applies now
    function void frame_ended();
      tx_busy = 1'b0;
      apply_pending();
    endfunction

    // ---------------------------------------------------------------------------
    // STS key and counters
    // ---------------------------------------------------------------------------
    task automatic write_sts_words(logic [11:0] base, logic [127:0] value);
      for (int i = 0; i < 4; i++) apb.write(base + 12'(4 * i), value[127 - 32 * i -: 32]);
    endtask

    task automatic write_sts_key(logic [127:0] key);
      write_sts_words(REG_STS_KEY0, key);
      sts_shadow.key         = key;
      sts_shadow.key_written = 1'b1;
    endtask

    task automatic write_sts_tx_v(logic [127:0] v);
      write_sts_words(REG_STS_TX_V0, v);
      sts_shadow.tx_v       = v;
      sts_shadow.tx_written = 1'b1;
    endtask

    task automatic write_sts_rx_v(logic [127:0] v);
      write_sts_words(REG_STS_RX_V0, v);
      sts_shadow.rx_v       = v;
      sts_shadow.rx_written = 1'b1;
    endtask

    // a request ORs the written flags into the pending bank
    function void request_sts();
      if (sts_shadow.key_written) sts_pending.key = sts_shadow.key;
      if (sts_shadow.tx_written) sts_pending.tx_v = sts_shadow.tx_v;
      if (sts_shadow.rx_written) sts_pending.rx_v = sts_shadow.rx_v;
      sts_pending.key_written |= sts_shadow.key_written;
      sts_pending.tx_written  |= sts_shadow.tx_written;
      sts_pending.rx_written  |= sts_shadow.rx_written;
      sts_shadow.key_written = 1'b0;
      sts_shadow.tx_written  = 1'b0;
      sts_shadow.rx_written  = 1'b0;
    endfunction

    function void apply_sts();
      if (sts_pending.key_written) begin
        sts_active.key = sts_pending.key;
        sts_key_loaded = 1'b1;
        sts_tx_loaded  = 1'b0;
        sts_rx_loaded  = 1'b0;
      end
      if (sts_pending.tx_written) begin
        sts_active.tx_v = sts_pending.tx_v;
        sts_tx_loaded   = 1'b1;
      end
      if (sts_pending.rx_written) begin
        sts_active.rx_v = sts_pending.rx_v;
        sts_rx_loaded   = 1'b1;
      end
      sts_pending.key_written = 1'b0;
      sts_pending.tx_written  = 1'b0;
      sts_pending.rx_written  = 1'b0;
    endfunction

    function bit sts_ready();
      return sts_key_loaded && sts_tx_loaded && sts_rx_loaded;
    endfunction

    // V[31:0] + 16 N_seg, not wrapped, must stay at most FFFFFFFF
    function bit sts_fits(logic [127:0] v, int n_seg);
      return 33'(v[31:0]) + 33'(16 * n_seg) <= 33'hFFFF_FFFF;
    endfunction

    function void advance_sts_tx(int n_seg);
      sts_active.tx_v[31:0] += 32'(16 * n_seg);
    endfunction

    function void advance_sts_rx(int n_seg);
      sts_active.rx_v[31:0] += 32'(16 * n_seg);
    endfunction

    // active counters and STS_READY against the model
    task automatic check_sts_state(string what);
      logic [31:0] status;
      apb.read_expect(REG_ACT_STS_TX_CTR, sts_active.tx_v[31:0]);
      apb.read_expect(REG_ACT_STS_RX_CTR, sts_active.rx_v[31:0]);
      apb.read(REG_STATUS, status);
      if (status[STATUS_STS_READY] !== sts_ready())
        fail($sformatf("%s %s: STATUS.STS_READY %b, expected %b", name, what,
                       status[STATUS_STS_READY], sts_ready()));
    endtask
  endclass

  // ===========================================================================
  // Channel estimate readout and sidelobe check
  // ===========================================================================
  typedef struct {
    logic [31:0] word;
    bit          valid;
    int          peak_bin;
    int          pairs;
  } mub_tb_cir_info_t;

  // Bins outside the main lobe of a single path against the quantization
  // and noise bound
  class mub_tb_cir;
    localparam int  BINS          = 1024;
    localparam int  ANCHOR_BIN    = 256;
    localparam int  ANCHOR_SLACK  = 4;
    localparam int  MAIN_LOBE     = 5;
    localparam int  RE_WAIT_MAX   = 8;
    localparam real FE_SCALE      = 4.0;
    localparam real CHIP_LEVEL    = 10.0;
    localparam real PAIR_CHIPS    = 1024.0;
    localparam real K_SIGMA       = 6.0;
    localparam real PEAK_MARGIN   = 0.85;
    localparam real CLEAR_FACTOR  = 2.0;
    localparam logic [31:0] INFO_FIELDS = 32'h017F_03FF;

    mub_tb_apb        apb;
    mub_tb_rng        rng;
    string            name;
    int               span;
    int               far_bins;
    int               next_bin;
    int               re   [BINS];
    int               im   [BINS];
    bit               have [BINS];
    real              chip_peak;
    int               calls;
    int               frames_checked;
    int               frames_overtaken;
    real              last_bound;
    real              last_peak;
    real              last_worst;
    int               last_worst_bin;
    mub_tb_cir_info_t last_info;

    function new(string name, mub_tb_apb apb, mub_tb_rng rng);
      this.name        = name;
      this.apb         = apb;
      this.rng         = rng;
      span             = 24;
      far_bins         = 48;
      next_bin         = 0;
      chip_peak        = 0.0;
      calls            = 0;
      frames_checked   = 0;
      frames_overtaken = 0;
    endfunction

    function int distance(int a, int b);
      int d;
      d = ((a - b) % BINS + BINS) % BINS;
      return d < BINS - d ? d : BINS - d;
    endfunction

    function real magnitude(int bin);
      return $sqrt(real'(re[bin]) * real'(re[bin]) + real'(im[bin]) * real'(im[bin]));
    endfunction

    // Smallest peak sample of one chip (two held samples through the
    // channel's pulse) over every sub-sample delay.
    function real chip_peak_min(mub_tb_channel channel);
      real lowest, best, level, tau;
      lowest = 2.0;
      for (int f = 0; f < 64; f++) begin
        best = 0.0;
        for (int k = -4; k <= 6; k++) begin
          tau   = real'(k) + real'(f) / 64.0;
          level = channel.pulse_at(tau) + channel.pulse_at(tau - 1.0);
          if (level > best) best = level;
        end
        if (best < lowest) lowest = best;
      end
      return lowest;
    endfunction

    // Quantization term, estimate units per rail. On a clean channel the
    // rounding error is a fixed function of the neighbouring chips, not
    // noise, so every sample is taken at its largest error.
    function real quant_bound(int pairs);
      return K_SIGMA * (FE_SCALE / $sqrt(2.0) + 0.5) * $sqrt(PAIR_CHIPS) * real'(pairs);
    endfunction

    // Noise term at the channel's set SNR. The gain from the DAC step to the
    // estimate unit is taken from the path's peak, so the amplifier setting
    // need not be known.
    function real noise_bound(mub_tb_channel channel, int pairs, real peak);
      real scale;
      if (channel == null || !channel.noise_on || pairs <= 0) return 0.0;
      if (chip_peak == 0.0) chip_peak = chip_peak_min(channel);
      scale = peak / (CHIP_LEVEL * PAIR_CHIPS * real'(pairs) * chip_peak);
      return K_SIGMA * channel.noise_sigma * scale * $sqrt(PAIR_CHIPS * real'(pairs));
    endfunction

    // the two terms are independent, so they add in power
    function real total_bound(mub_tb_channel channel, int pairs, real peak);
      real quant, noise;
      quant = quant_bound(pairs);
      noise = noise_bound(channel, pairs, peak);
      return $sqrt(quant * quant + noise * noise);
    endfunction

    // ---------------------------------------------------------------------------
    // Register reads
    // ---------------------------------------------------------------------------
    task automatic read_info(output mub_tb_cir_info_t info);
      logic [31:0] word;
      apb.read(REG_CIR_INFO, word);
      info.word     = word;
      info.peak_bin = int'(word[CIR_PEAK_LSB+:10]);
      info.pairs    = int'(word[CIR_PAIRS_LSB+:7]);
      info.valid    = word[CIR_VALID];
      if ((word & ~INFO_FIELDS) != 0)
        fail($sformatf("%s CIR_INFO %h: unlisted bits set", name, word));
    endtask

    task automatic seek(int bin);
      bin = ((bin % BINS) + BINS) % BINS;
      apb.write(REG_CIR_CTRL, 32'(bin));
      next_bin = bin;
    endtask

    // One bin through CIR_RE then CIR_IM. ok is clear after an error
    // response to CIR_RE, which the caller sorts out.
    task automatic read_bin(output bit ok);
      logic [31:0] data_re, data_im;
      bit          err;
      int          bin;
      bin = next_bin;
      ok  = 1'b0;
      apb.access(1'b0, REG_CIR_RE, '0, 4'h0, data_re, err);
      if (err) return;
      if (apb.last_waits > RE_WAIT_MAX)
        fail($sformatf("%s CIR_RE of bin %0d took %0d wait states", name, bin, apb.last_waits));
      apb.access(1'b0, REG_CIR_IM, '0, 4'h0, data_im, err);
      if (err) fail($sformatf("%s CIR_IM of bin %0d: PSLVERR", name, bin));
      if (apb.last_waits != 0)
        fail($sformatf("%s CIR_IM of bin %0d took %0d wait states", name, bin, apb.last_waits));
      next_bin = (next_bin + 1) % BINS;
      if ($isunknown({data_re, data_im})) begin
        fail($sformatf("%s bin %0d: unknown data %h %h", name, bin, data_re, data_im));
        return;
      end
      if (data_re[31:24] != {8{data_re[23]}} || data_im[31:24] != {8{data_im[23]}})
        fail($sformatf("%s bin %0d: %h %h not sign-extended from 24 bits", name, bin, data_re,
                       data_im));
      re[bin]   = int'($signed(data_re));
      im[bin]   = int'($signed(data_im));
      have[bin] = 1'b1;
      ok        = 1'b1;
    endtask

    // count bins from first, then CIR_CTRL must show the bin after the last
    task automatic read_run(int first, int count, output bit ok);
      logic [31:0] ctrl;
      ok = 1'b1;
      seek(first);
      for (int i = 0; i < count && ok; i++) read_bin(ok);
      if (!ok) return;
      apb.read(REG_CIR_CTRL, ctrl);
      if (ctrl !== 32'(next_bin))
        fail($sformatf("%s CIR_CTRL %h after %0d bins from bin %0d, expected %0d", name, ctrl,
                       count, ((first % BINS) + BINS) % BINS, next_bin));
    endtask

    // An error response to CIR_RE is right only when a receive frame has
    // started since, which clears VALID.
    task automatic sort_out_error(string what);
      mub_tb_cir_info_t info;
      logic [31:0]      status;
      read_info(info);
      apb.read(REG_STATUS, status);
      if (!info.valid && int'(status[STATUS_STATE_LSB+:3]) == STATE_RX_FRAME) begin
        frames_overtaken++;
        note($sformatf("%s %s: the next receive frame started during the readout", name, what));
      end else begin
        fail($sformatf("%s %s: PSLVERR on CIR_RE of bin %0d (CIR_INFO %h, STATUS %h)", name,
                       what, next_bin, info.word, status));
      end
    endtask

    function void clear_bins();
      foreach (have[b]) have[b] = 1'b0;
    endfunction

    // read every bin from a random start, or a span about the peak and a
    // sample of far bins
    task automatic read_estimate(mub_tb_cir_info_t info, bit full, output bit ok);
      clear_bins();
      if (full) begin
        read_run(rng.range(0, BINS - 1), BINS, ok);
        return;
      end
      read_run(info.peak_bin - span, 2 * span + 1, ok);
      for (int i = 0; i < far_bins && ok; i++) begin
        int bin;
        do bin = rng.range(0, BINS - 1); while (distance(bin, info.peak_bin) <= span || have[bin]);
        seek(bin);
        read_bin(ok);
      end
    endtask

    // ---------------------------------------------------------------------------
    // Checks
    // ---------------------------------------------------------------------------
    // PEAK_BIN holds the largest magnitude read, and a single path sits at
    // the anchor bin.
    function real check_peak(string what, mub_tb_cir_info_t info);
      real peak, largest;
      int  largest_bin;
      if (!have[info.peak_bin]) begin
        fail($sformatf("%s %s: peak bin %0d was not read", name, what, info.peak_bin));
        return 0.0;
      end
      peak        = magnitude(info.peak_bin);
      largest     = 0.0;
      largest_bin = info.peak_bin;
      foreach (have[b])
        if (have[b] && magnitude(b) > largest) begin
          largest     = magnitude(b);
          largest_bin = b;
        end
      if (peak < PEAK_MARGIN * largest)
        fail($sformatf("%s %s: PEAK_BIN %0d has magnitude %.0f, bin %0d has %.0f", name, what,
                       info.peak_bin, peak, largest_bin, largest));
      if (distance(info.peak_bin, ANCHOR_BIN) > ANCHOR_SLACK)
        fail($sformatf("%s %s: single path at bin %0d, expected within %0d of bin %0d", name,
                       what, info.peak_bin, ANCHOR_SLACK, ANCHOR_BIN));
      return peak;
    endfunction

    // bins read, for offline analysis (+cir_dump=FILE)
    function void dump(string what, mub_tb_cir_info_t info);
      string path;
      int    fd;
      if (!$value$plusargs("cir_dump=%s", path)) return;
      fd = $fopen(path, "a");
      if (fd == 0) begin
        fail($sformatf("%s: cannot write %s", name, path));
        return;
      end
      foreach (have[b])
        if (have[b]) $fwrite(fd, "%s|%0d|%0d|%0d|%0d|%0d\n", what, info.pairs, info.peak_bin, b, re[b], im[b]);
      $fclose(fd);
    endfunction

    function void check_sidelobes(string what, mub_tb_cir_info_t info, mub_tb_channel channel);
      real level, worst, bound, peak;
      int  worst_bin, count, over;
      peak  = check_peak(what, info);
      bound = total_bound(channel, info.pairs, peak);
      if (peak < CLEAR_FACTOR * bound)
        fail($sformatf("%s %s: peak magnitude %.0f is not clear of the sidelobe bound %.0f",
                       name, what, peak, bound));
      worst     = 0.0;
      worst_bin = -1;
      count     = 0;
      over      = 0;
      foreach (have[b]) begin
        if (!have[b] || distance(b, info.peak_bin) <= MAIN_LOBE) continue;
        count++;
        level = real'(re[b] < 0 ? -re[b] : re[b]);
        if (im[b] > level || -im[b] > level) level = real'(im[b] < 0 ? -im[b] : im[b]);
        if (level > worst) begin
          worst     = level;
          worst_bin = b;
        end
        if (level > bound) begin
          over++;
          if (over <= 4)
            fail($sformatf("%s %s: sidelobe (%0d, %0d) at bin %0d, %0d from the peak, bound %.0f",
                           name, what, re[b], im[b], b, b - info.peak_bin, bound));
        end
      end
      if (over > 4) fail($sformatf("%s %s: %0d bins over the sidelobe bound", name, what, over));
      if (count == 0) fail($sformatf("%s %s: no bin outside the main lobe was read", name, what));
      dump(what, info);
      last_bound     = bound;
      last_peak      = peak;
      last_worst     = worst;
      last_worst_bin = worst_bin;
      note($sformatf("%s %s: %0d pairs, peak %.0f at bin %0d, %0d far bins, worst %.0f at bin %0d, bound %.0f (%.1f dB under the peak)",
                     name, what, info.pairs, peak, info.peak_bin, count, worst, worst_bin, bound,
                     20.0 * $log10(peak / bound)));
      cover_hit("cir_sidelobe_check");
    endfunction

    // After a good frame on a single path: a valid main-bank estimate of
    // pairs_expected pairs (any count when negative) with no sidelobe.
    task automatic check_single_path(string what, mub_tb_channel channel, int pairs_expected,
                                     bit full = 0);
      mub_tb_cir_info_t info, after;
      bit               ok;
      calls++;
      read_info(info);
      last_info = info;
      if (!info.valid) begin
        fail($sformatf("%s %s: CIR_INFO %h, no valid estimate after the frame", name, what,
                       info.word));
        return;
      end
      if (info.pairs == 0) fail($sformatf("%s %s: VALID with no pairs", name, what));
      if (pairs_expected >= 0 && info.pairs != pairs_expected)
        fail($sformatf("%s %s: CIR_INFO.PAIRS %0d, expected %0d", name, what, info.pairs,
                       pairs_expected));
      read_estimate(info, full, ok);
      if (!ok) begin
        sort_out_error(what);
        return;
      end
      read_info(after);
      if (after.valid && after.word !== info.word)
        fail($sformatf("%s %s: CIR_INFO changed from %h to %h during the readout", name, what,
                       info.word, after.word));
      check_sidelobes(what, info, channel);
      frames_checked++;
      if (full) cover_hit("cir_full_read");
    endtask

    // at the end of a test: some estimate must have been checked
    function void report();
      note($sformatf("%s: %0d estimates checked, %0d overtaken by the next frame", name,
                     frames_checked, frames_overtaken));
      if (calls > 0 && frames_checked == 0)
        fail($sformatf("%s: no channel estimate was checked", name));
    endfunction
  endclass

  // One checker per register port. The first cir_full estimates of each
  // device are read whole (+cir_full=N, default 1), the others in part.
  mub_tb_cir cir_checkers[string];

  function automatic mub_tb_cir cir_checker(mub_tb_apb apb);
    longint unsigned seed;
    mub_tb_rng       draw;
    if (!cir_checkers.exists(apb.name)) begin
      if (!$value$plusargs("seed=%d", seed)) seed = 1;
      draw                   = new(seed ^ 64'hC14E_57A7_E000_0000 ^ longint'(apb.name.len()));
      cir_checkers[apb.name] = new({apb.name, " estimate"}, apb, draw);
    end
    return cir_checkers[apb.name];
  endfunction

  // after a good frame on a channel that the test declares single-path
  task automatic check_estimate(mub_tb_apb apb, mub_tb_channel channel, string what,
                                int pairs_expected);
    mub_tb_cir estimate;
    int        full_reads;
    if (!$value$plusargs("cir_full=%d", full_reads)) full_reads = 1;
    estimate = cir_checker(apb);
    estimate.check_single_path(what, channel, pairs_expected, estimate.calls < full_reads);
  endtask

  function automatic void report_estimates();
    foreach (cir_checkers[name]) cir_checkers[name].report();
  endfunction

  // ===========================================================================
  // Frame comparison
  // ===========================================================================
  function automatic bit compare_dac(string name, mub_tb_dac_frame frame, mub_tb_tx_vec vec);
    int skip, mismatches;
    if (frame == null) begin
      fail($sformatf("%s: no frame at the DAC for %s", name, vec.dir));
      return 0;
    end
    skip = vec.dac_re.size() - vec.samples;
    for (int i = 0; i < skip; i++)
      if (vec.dac_re[i] != 0 || vec.dac_im[i] != 0) begin
        fail($sformatf("%s: dac.txt holds non-zero samples ahead of the frame", vec.dir));
        return 0;
      end
    if (frame.re.size() != vec.samples)
      fail($sformatf("%s: frame of %0d samples at the DAC, expected %0d (%s)", name,
                     frame.re.size(), vec.samples, vec.dir));
    mismatches = 0;
    for (int i = 0; i < vec.samples && i < frame.re.size(); i++) begin
      if (frame.re[i] != vec.dac_re[skip+i] || frame.im[i] != vec.dac_im[skip+i]) begin
        if (mismatches < 8)
          fail($sformatf("%s: DAC sample %0d is (%0d, %0d), expected (%0d, %0d) (%s)", name, i,
                         frame.re[i], frame.im[i], vec.dac_re[skip+i], vec.dac_im[skip+i],
                         vec.dir));
        mismatches++;
      end
    end
    if (mismatches > 0) begin
      note($sformatf("%s: %0d of %0d DAC samples differ (%s)", name, mismatches, vec.samples,
                     vec.dir));
      return 0;
    end
    if (frame.re.size() != vec.samples) return 0;
    if (frame.rf_low_clocks > 0)
      fail($sformatf("%s: RF transmit enable low in %0d clocks of a frame", name,
                     frame.rf_low_clocks));
    cover_hit($sformatf("tx_rate_%0d", vec.rate));
    cover_hit($sformatf("tx_nrep_%0d", vec.n_rep));
    cover_hit($sformatf("tx_mhr_%0d", vec.mhr_len));
    if (vec.payload_len inside {0, 1, 1500}) cover_hit($sformatf("tx_len_%0d", vec.payload_len));
    cover_hit($sformatf("tx_lane_%0d", frame.first_lane));
    return 1;
  endfunction

endpackage
