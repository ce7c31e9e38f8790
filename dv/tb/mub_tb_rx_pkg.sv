// =============================================================================
// mub_tb_rx_pkg.sv : receive-test sources and helpers
// =============================================================================

package mub_tb_rx_pkg;

  import mub_tb_regs_pkg::*;
  import mub_tb_pkg::*;

  // ===========================================================================
  // Receive counters and buffers
  // ===========================================================================
  localparam int COUNT_DELIVERED  = 0;
  localparam int COUNT_HDR_ERR    = 1;
  localparam int COUNT_FALSE      = 2;
  localparam int COUNT_DROPPED    = 3;

  localparam int BUFFER_WORDS     = 512;
  localparam int TRAILER_WORDS    = 4;
  localparam int WAITING_PACKETS  = 8;
  localparam int OUTPUT_WORDS     = 2;

  function automatic int count_field(logic [31:0] counts, int field);
    return int'(counts[8*field+:8]);
  endfunction

  // ===========================================================================
  // Extra keys of a vector's frame.txt
  // ===========================================================================
  function automatic bit read_frame_keys(string dir, ref longint keys[string]);
    int    fd;
    string line;
    string key;
    string value;
    fd = $fopen({dir, "/frame.txt"}, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open %s/frame.txt", dir));
      return 0;
    end
    while ($fgets(line, fd) > 0) begin
      int eq;
      line = trim(line);
      if (line == "") continue;
      eq = -1;
      for (int i = 0; i < line.len(); i++) if (line[i] == "=" && eq < 0) eq = i;
      if (eq <= 0 || eq == line.len() - 1) begin
        fail($sformatf("%s/frame.txt: unparsed line '%s'", dir, line));
        $fclose(fd);
        return 0;
      end
      key       = trim(line.substr(0, eq - 1));
      value     = trim(line.substr(eq + 1, line.len() - 1));
      keys[key] = longint'(parse_number(value));
    end
    $fclose(fd);
    return 1;
  endfunction

  // ===========================================================================
  // Channel source: device A's DAC scaled per frame, or sample files
  // ===========================================================================
  // Takes the place of the DAC monitor as the channel's source and fills the
  // same sample ring in step with device A's clock. Relayed frames take the
  // next level of relay_levels, played files their own level. Every frame
  // start is logged as a sample index for the timestamp checks.
  class mub_tb_rx_source extends mub_tb_dac_mon;
    bit     relay_on;
    real    relay_levels[$];
    real    relay_level;
    bit     relay_active;

    int     play_re[$];
    int     play_im[$];
    real    play_level[$];
    bit     play_first[$];

    longint starts[$];
    int     played_frames;

    function new(string name, virtual mub_tb_dev_if vif);
      super.new(name, vif);
      relay_on      = 1'b0;
      relay_level   = 1.0;
      relay_active  = 1'b0;
      played_frames = 0;
    endfunction

    // queue a frame's samples after anything still playing
    function void play(mub_tb_tx_vec vec, real level);
      int skip;
      skip = vec.dac_re.size() - vec.samples;
      for (int i = 0; i < vec.samples; i++) begin
        play_re.push_back(vec.dac_re[skip+i]);
        play_im.push_back(vec.dac_im[skip+i]);
        play_level.push_back(level);
        play_first.push_back(i == 0);
      end
    endfunction

    // queue a gap of silence
    function void pause(int samples);
      for (int i = 0; i < samples; i++) begin
        play_re.push_back(0);
        play_im.push_back(0);
        play_level.push_back(0.0);
        play_first.push_back(1'b0);
      end
    endfunction

    function bit idle();
      return play_re.size() == 0;
    endfunction

    task automatic run_source();
      forever begin
        @(posedge vif.clk);
        step_source();
      end
    endtask

    // samples of the clock that ended at this edge, as the monitor takes them
    function void step_source();
      longint base;
      bit     any_valid;
      base      = 3 * (longint'(vif.cycle) - 1);
      any_valid = relay_on && vif.rst_n === 1'b1 && vif.dac_valid !== 3'b000
                  && !$isunknown(vif.dac_valid);
      if (any_valid && !relay_active) begin
        relay_level = relay_levels.size() > 0 ? relay_levels.pop_front() : 1.0;
        starts.push_back(base + (vif.dac_valid[0] ? 0 : (vif.dac_valid[1] ? 1 : 2)));
      end
      relay_active = any_valid;

      for (int k = 0; k < LANES; k++) begin
        longint s;
        real    re, im;
        s  = base + longint'(k);
        re = 0.0;
        im = 0.0;
        if (any_valid && vif.dac_valid[k] && !$isunknown({vif.dac_re[k], vif.dac_im[k]})) begin
          re = relay_level * real'(to_int(vif.dac_re[k]));
          im = relay_level * real'(to_int(vif.dac_im[k]));
        end
        if (play_re.size() > 0) begin
          if (play_first[0]) begin
            starts.push_back(s);
            played_frames++;
          end
          re += play_level[0] * real'(play_re[0]);
          im += play_level[0] * real'(play_im[0]);
          void'(play_re.pop_front());
          void'(play_im.pop_front());
          void'(play_level.pop_front());
          void'(play_first.pop_front());
        end
        if (s >= 0) begin
          ring_re[int'(s % RING)] = re;
          ring_im[int'(s % RING)] = im;
          if (re != 0.0 || im != 0.0) last_active = s;
          samples_seen = s + 1;
        end
      end
    endfunction
  endclass

  // ===========================================================================
  // Expected RX timestamps
  // ===========================================================================
  // One edge of the receiving device pins its device time to real time: a
  // process woken by edge n reads the time of the clock that started at edge
  // n - 1, which is the device time of that instant at the ADC port.
  class mub_tb_rx_clock_map;
    virtual mub_tb_dev_if vif;
    longint unsigned      ref_cycle;
    logic [39:0]          ref_time;

    function new(virtual mub_tb_dev_if vif);
      this.vif = vif;
    endfunction

    task automatic capture();
      @(posedge vif.clk);
      ref_cycle = vif.cycle;
      ref_time  = vif.dev_time;
    endtask

    function logic [39:0] time_at(real t_ns);
      real units;
      units = 192.0 * (t_ns - vif.edge_time(ref_cycle - 1)) / vif.clk_period;
      return ref_time + 40'(longint'($floor(units + 0.5)));
    endfunction
  endclass

  // arrival at the receiver of source sample s over a path of the given delay
  function automatic real arrival_ns(virtual mub_tb_dev_if src, longint s, real delay_ns);
    return src.clk_t0 + real'(s) * src.clk_period / 3.0 + delay_ns;
  endfunction

endpackage
