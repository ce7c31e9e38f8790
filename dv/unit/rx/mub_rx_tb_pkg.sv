// =============================================================================
// mub_rx_tb_pkg.sv : frame builder and expected packets for mub_rx
// =============================================================================

package mub_rx_tb_pkg;

  // ===========================================================================
  // Air interface constants
  // ===========================================================================
  localparam int SYMBOLS = 96;
  localparam int HDR_BITS = 24;
  localparam int BITS_PER_BLK[6] = '{24, 48, 96, 192, 384, 576};
  localparam int PRESPREAD[6] = '{4, 2, 1, 1, 1, 1};
  localparam int BITS_PER_SYM[6] = '{1, 1, 1, 2, 4, 6};
  localparam int GAIN[6] = '{80, 57, 40, 40, 40, 40};
  localparam int DAC_LIMIT = 31;
  localparam int PILOT_AMP = 10;

  // Trailer flags
  localparam int F_HCS = 0;
  localparam int F_CRC = 1;
  localparam int F_INVALID = 2;
  localparam int F_CUT = 3;
  localparam int F_ABORTED = 4;
  localparam int F_SHORT = 5;
  localparam int F_TS_INV = 6;
  localparam int F_STS_FAIL = 7;
  localparam int F_AOA_INVALID = 8;

  typedef int unsigned uint_q[$];
  typedef byte unsigned octet_q[$];

  // ===========================================================================
  // Codeset matrix from its closed form
  // ===========================================================================
  int ccdm_c[SYMBOLS][SYMBOLS];

  function automatic int popcount3(int v);
    return (v & 1) + ((v >> 1) & 1) + ((v >> 2) & 1);
  endfunction

  function automatic int rev3(int v);
    return ((v & 1) << 2) | (v & 2) | ((v >> 2) & 1);
  endfunction

  function automatic void build_codeset();
    int s[8][SYMBOLS];
    for (int m = 0; m < 8; m++) begin
      for (int t = 0; t < SYMBOLS; t++) begin
        s[m][t] = 0;
      end
      for (int r = 0; r < 8; r++) begin
        for (int j = 0; j < 8; j++) begin
          s[m][8*r+j] = (popcount3(r & rev3(m ^ j)) % 2) ? -1 : 1;
        end
      end
    end
    for (int n = 0; n < SYMBOLS; n++) begin
      for (int i = 0; i < SYMBOLS; i++) begin
        ccdm_c[n][i] = s[i%8][(n-8*(i/8)+SYMBOLS)%SYMBOLS];
      end
    end
  endfunction

  // C^T C must be 64 I
  function automatic int codeset_errors();
    int errors = 0;
    for (int a = 0; a < SYMBOLS; a++) begin
      for (int b = 0; b < SYMBOLS; b++) begin
        int dot = 0;
        for (int n = 0; n < SYMBOLS; n++) begin
          dot += ccdm_c[n][a] * ccdm_c[n][b];
        end
        if (dot != ((a == b) ? 64 : 0)) begin
          errors++;
        end
      end
    end
    return errors;
  endfunction

  // ===========================================================================
  // Checks and scrambler
  // ===========================================================================
  function automatic int unsigned hcs_of(uint_q bits);
    int unsigned r = 16'hFFFF;
    foreach (bits[k]) begin
      int unsigned f = bits[k] ^ ((r >> 15) & 1);
      r = (r << 1) & 16'hFFFF;
      if (f != 0) begin
        r ^= 16'h1021;
      end
    end
    return r ^ 16'hFFFF;
  endfunction

  function automatic int unsigned crc32_of(octet_q data);
    int unsigned c = 32'hFFFF_FFFF;
    foreach (data[k]) begin
      c ^= data[k];
      for (int b = 0; b < 8; b++) begin
        c = (c & 1) ? ((c >> 1) ^ 32'hEDB8_8320) : (c >> 1);
      end
    end
    return ~c;
  endfunction

  function automatic uint_q scrambler_seq(int length);
    uint_q x;
    for (int n = 0; n < length; n++) begin
      if (n < 13) begin
        x.push_back(1);
      end else if (n < 15) begin
        x.push_back(0);
      end else begin
        x.push_back(x[n-14] ^ x[n-15]);
      end
    end
    return x;
  endfunction

  function automatic int ceil_div(int a, int b);
    return (a + b - 1) / b;
  endfunction

  // ===========================================================================
  // Symbol mapping with the Gray maps
  // ===========================================================================
  function automatic int rail_value(int bps, uint_q bits, int first);
    int mag;
    int sign = (bits[first] != 0) ? -1 : 1;
    unique case (bps)
      1: mag = 128;
      2: mag = 91;
      4: mag = (bits[first+1] != 0) ? 121 : 40;
      default: begin
        int code = 2 * bits[first+1] + bits[first+2];
        unique case (code)
          0: mag = 20;
          1: mag = 59;
          3: mag = 99;
          default: mag = 138;
        endcase
      end
    endcase
    return sign * mag;
  endfunction

  // ===========================================================================
  // One frame
  // ===========================================================================
  class rx_frame;
    int     rate;
    int     mhr_len;
    int     payload_len;
    int     hdr_rate;
    int     hdr_mhr;
    int     hdr_len;
    bit     hcs_bad;
    bit     crc_bad;
    bit     invalid;
    octet_q mac;
    octet_q payload;
    int     n_h;
    int     n_p;
    int     blocks;
    int     amp;
    int     noise;
    int     noise_seed;
    int     sym_re       [$];
    int     sym_im       [$];
    real    quality;

    // Outcome of the testbench's own receiver on the noisy symbols
    octet_q rx_data;
    int     rx_flags;
    int     rx_quality;
    bit     rx_header_ok;

    function new(int rate, int mhr_len, int payload_len);
      this.rate        = rate;
      this.mhr_len     = mhr_len;
      this.payload_len = payload_len;
      this.hdr_rate    = rate;
      this.hdr_mhr     = mhr_len;
      this.hdr_len     = payload_len;
      this.amp         = 1024;
      this.noise       = 4;
      this.noise_seed  = 1;
    endfunction

    function automatic void fill_random();
      mac.delete();
      payload.delete();
      for (int k = 0; k < mhr_len; k++) begin
        mac.push_back(8'($urandom));
      end
      for (int k = 0; k < payload_len; k++) begin
        payload.push_back(8'($urandom));
      end
    endfunction

    // Octets that the packet must carry, MAC header first
    function automatic octet_q data();
      octet_q d;
      if (hcs_bad || invalid) begin
        return d;
      end
      foreach (mac[k]) d.push_back(mac[k]);
      foreach (payload[k]) d.push_back(payload[k]);
      return d;
    endfunction

    function automatic void build();
      uint_q       phy_bits;
      uint_q       hdr_bits;
      uint_q       pay_bits;
      uint_q       stream;
      uint_q       x;
      uint_q       hcs_in;
      int unsigned hcs;
      int unsigned crc;
      int unsigned phy;
      int          hdr_total;
      int          pay_total;
      real         llr_sum;
      real         amp_sum;

      phy = ((hdr_rate & 7) << 2) | ((hdr_mhr & 31) << 5) | ((hdr_len & 14'h3FFF) << 10);
      invalid = (hdr_rate > 5) || (hdr_mhr > 16) || (hdr_len > 1500);
      for (int k = 0; k < HDR_BITS; k++) begin
        phy_bits.push_back((phy >> k) & 1);
      end

      // Header section
      n_h = 1 + ceil_div(8 * mhr_len + 16, 24);
      hcs_in = phy_bits;
      foreach (mac[k]) begin
        for (int b = 0; b < 8; b++) begin
          hdr_bits.push_back((mac[k] >> b) & 1);
        end
      end
      foreach (hdr_bits[k]) hcs_in.push_back(hdr_bits[k]);
      hcs = hcs_of(hcs_in);
      if (hcs_bad) begin
        hcs ^= 16'h0100;
      end
      for (int b = 15; b >= 0; b--) begin
        hdr_bits.push_back((hcs >> b) & 1);
      end
      hdr_total = 24 * (n_h - 1);
      while (hdr_bits.size() < hdr_total) hdr_bits.push_back(0);

      // Payload section
      n_p = ceil_div(8 * payload_len + 32, BITS_PER_BLK[rate]);
      crc = crc32_of(payload);
      if (crc_bad) begin
        crc ^= 32'h0001_0000;
      end
      foreach (payload[k]) begin
        for (int b = 0; b < 8; b++) begin
          pay_bits.push_back((payload[k] >> b) & 1);
        end
      end
      for (int b = 0; b < 32; b++) begin
        pay_bits.push_back((crc >> b) & 1);
      end
      pay_total = n_p * BITS_PER_BLK[rate];
      while (pay_bits.size() < pay_total) pay_bits.push_back(0);

      foreach (hdr_bits[k]) stream.push_back(hdr_bits[k]);
      foreach (pay_bits[k]) stream.push_back(pay_bits[k]);
      x = scrambler_seq(stream.size());
      foreach (stream[k]) stream[k] ^= x[k];

      blocks = n_h + n_p;
      sym_re.delete();
      sym_im.delete();
      llr_sum = 0.0;
      amp_sum = 0.0;
      for (int blk = 0; blk < blocks; blk++) begin
        int    r;
        uint_q bits;
        int    first;
        if (blk == 0) begin
          r = 0;
          bits = phy_bits;
        end else if (blk < n_h) begin
          r = 0;
          first = 24 * (blk - 1);
          for (int k = 0; k < 24; k++) bits.push_back(stream[first+k]);
        end else begin
          r = rate;
          first = hdr_total + BITS_PER_BLK[rate] * (blk - n_h);
          for (int k = 0; k < BITS_PER_BLK[rate]; k++) bits.push_back(stream[first+k]);
        end
        add_block(r, bits, llr_sum, amp_sum);
      end
      quality = (amp_sum > 0.0) ? 8.0 * llr_sum / amp_sum : 0.0;
      receive();
    endfunction

    // Map, prespread, CCDM, DAC scaling, then the rake output model
    function automatic void add_block(int r, uint_q bits, inout real llr_sum, inout real amp_sum);
      int p_re[SYMBOLS];
      int p_im[SYMBOLS];
      int bps = BITS_PER_SYM[r];
      int pp = PRESPREAD[r];
      int nsym = SYMBOLS / pp;
      real scale;
      foreach (p_re[k]) begin
        p_re[k] = 0;
        p_im[k] = 0;
      end
      scale = real'(amp) * GAIN[r] / 640.0;
      for (int i = 0; i < nsym; i++) begin
        int k0 = i * bps;
        if (bps == 1) begin
          p_re[pp*i] = rail_value(1, bits, k0);
        end else begin
          p_re[pp*i] = rail_value(bps, bits, k0);
          p_im[pp*i] = rail_value(bps, bits, k0 + bps / 2);
        end
        ideal_llr(bps, scale * p_re[pp*i], scale * p_im[pp*i], llr_sum);
        amp_sum += real'(amp) * bps;
      end
      for (int n = 0; n < SYMBOLS; n++) begin
        int y_re = 0;
        int y_im = 0;
        int v_re;
        int v_im;
        for (int i = 0; i < SYMBOLS; i += pp) begin
          y_re += ccdm_c[n][i] * p_re[i];
          y_im += ccdm_c[n][i] * p_im[i];
        end
        v_re = dac(y_re, GAIN[r]);
        v_im = dac(y_im, GAIN[r]);
        sym_re.push_back(rake_out(v_re));
        sym_im.push_back(rake_out(v_im));
      end
    endfunction

    function automatic int dac(int y, int g);
      int v = (y * g + 2048) >>> 12;
      if (v > DAC_LIMIT) v = DAC_LIMIT;
      if (v < -DAC_LIMIT) v = -DAC_LIMIT;
      return v;
    endfunction

    function automatic int rake_out(int v);
      real s = real'(v) * amp / PILOT_AMP;
      int  n = (noise > 0) ? $dist_normal(noise_seed, 0, noise) : 0;
      return $rtoi(s + ((s < 0) ? -0.5 : 0.5)) + n;
    endfunction

    // Expected mean LLR magnitude of noise-free symbols, as the unit defines it
    function automatic void ideal_llr(int bps, real xi, real xq, inout real sum);
      real t_mid;
      real t_half;
      t_mid  = (bps == 4) ? amp * 5.0 : amp * 79.0 / 16.0;
      t_half = amp * 79.0 / 32.0;
      sum += (xi < 0) ? -xi : xi;
      if (bps >= 2) begin
        sum += (xq < 0) ? -xq : xq;
      end
      if (bps >= 4) begin
        sum += abs_r(t_mid - abs_r(xi)) + abs_r(t_mid - abs_r(xq));
      end
      if (bps == 6) begin
        sum += abs_r(abs_r(abs_r(xi) - t_mid) - t_half);
        sum += abs_r(abs_r(abs_r(xq) - t_mid) - t_half);
      end
    endfunction

    function automatic real abs_r(real v);
      return (v < 0) ? -v : v;
    endfunction

    // Transpose product, demapping and checks on the driven symbols, from the
    // specification and the unit description, to predict the packet exactly
    function automatic void receive();
      uint_q       bits;
      uint_q       x;
      int          phy = 0;
      int          r_rate;
      int          r_mhr;
      int          r_len;
      int          pos;
      uint_q       hcs_in;
      int unsigned hcs_rx = 0;
      int unsigned crc_rx = 0;
      octet_q      mac_rx;
      octet_q      pay_rx;
      int          counted;
      for (int blk = 0; blk < blocks; blk++) begin
        int r = (blk < n_h) ? 0 : rate;
        int pp = PRESPREAD[r];
        int bps = BITS_PER_SYM[r];
        int t_mid = (bps == 4) ? (amp * 80) >>> 4 : (amp * 79) >>> 4;
        int t_half = (amp * 79) >>> 5;
        for (int i = 0; i < SYMBOLS; i += pp) begin
          longint xr = 0;
          longint xi = 0;
          longint l[6];
          int nl = 0;
          for (int n = 0; n < SYMBOLS; n++) begin
            xr += ccdm_c[n][i] * sym_re[SYMBOLS*blk+n];
            xi += ccdm_c[n][i] * sym_im[SYMBOLS*blk+n];
          end
          l[nl++] = xr;
          if (bps == 4 || bps == 6) l[nl++] = t_mid - abs_l(xr);
          if (bps == 6) l[nl++] = abs_l(abs_l(xr) - t_mid) - t_half;
          if (bps >= 2) l[nl++] = xi;
          if (bps == 4 || bps == 6) l[nl++] = t_mid - abs_l(xi);
          if (bps == 6) l[nl++] = abs_l(abs_l(xi) - t_mid) - t_half;
          for (int b = 0; b < nl; b++) begin
            bits.push_back((l[b] < 0) ? 1 : 0);
          end
        end
      end

      // PHY header
      for (int k = 0; k < HDR_BITS; k++) phy |= bits[k] << k;
      r_rate = (phy >> 2) & 7;
      r_mhr = (phy >> 5) & 31;
      r_len = (phy >> 10) & 14'h3FFF;
      rx_header_ok = (r_rate == (hdr_rate & 7)) && (r_mhr == (hdr_mhr & 31))
          && (r_len == (hdr_len & 14'h3FFF));
      rx_flags = 0;
      rx_data.delete();
      counted = bits.size();
      if (r_rate > 5 || r_mhr > 16 || r_len > 1500) begin
        rx_flags = 1 << F_INVALID;
        counted  = HDR_BITS;
      end else begin
        x = scrambler_seq(bits.size() - HDR_BITS);
        for (int k = 0; k < HDR_BITS; k++) hcs_in.push_back(bits[k]);
        for (int n = 0; n < 8 * r_mhr + 16; n++) begin
          int d = bits[HDR_BITS+n] ^ x[n];
          if (n < 8 * r_mhr) begin
            hcs_in.push_back(d);
            if (n % 8 == 0) mac_rx.push_back(0);
            mac_rx[n/8] |= d << (n % 8);
          end else begin
            hcs_rx = (hcs_rx << 1) | d;
          end
        end
        if (hcs_of(hcs_in) != hcs_rx) begin
          rx_flags = 1 << F_HCS;
          counted  = HDR_BITS + 8 * r_mhr + 16;
        end else begin
          pos = 24 * (n_h - 1);
          for (int n = 0; n < 8 * r_len + 32; n++) begin
            int d = bits[HDR_BITS+pos+n] ^ x[pos+n];
            if (n < 8 * r_len) begin
              if (n % 8 == 0) pay_rx.push_back(0);
              pay_rx[n/8] |= d << (n % 8);
            end else begin
              crc_rx |= d << (n - 8 * r_len);
            end
          end
          if (crc32_of(pay_rx) != crc_rx) rx_flags = 1 << F_CRC;
          foreach (mac_rx[k]) rx_data.push_back(mac_rx[k]);
          foreach (pay_rx[k]) rx_data.push_back(pay_rx[k]);
        end
      end

      // Link quality over the bits demapped up to the point where decoding stops
      quality_over(counted);
    endfunction

    // Q = min(255, floor(8 sum |LLR| / sum amp)) over the first n bits
    function automatic void quality_over(longint n);
      longint llr_sum = 0;
      longint amp_sum = 0;
      longint seen = 0;
      for (int blk = 0; blk < blocks && seen < n; blk++) begin
        int r = (blk < n_h) ? 0 : rate;
        int pp = PRESPREAD[r];
        int bps = BITS_PER_SYM[r];
        int t_mid = (bps == 4) ? (amp * 80) >>> 4 : (amp * 79) >>> 4;
        int t_half = (amp * 79) >>> 5;
        for (int i = 0; i < SYMBOLS && seen < n; i += pp) begin
          longint xr = 0;
          longint xi = 0;
          longint l[6];
          int nl = 0;
          for (int k = 0; k < SYMBOLS; k++) begin
            xr += ccdm_c[k][i] * sym_re[SYMBOLS*blk+k];
            xi += ccdm_c[k][i] * sym_im[SYMBOLS*blk+k];
          end
          l[nl++] = xr;
          if (bps >= 4) l[nl++] = t_mid - abs_l(xr);
          if (bps == 6) l[nl++] = abs_l(abs_l(xr) - t_mid) - t_half;
          if (bps >= 2) l[nl++] = xi;
          if (bps >= 4) l[nl++] = t_mid - abs_l(xi);
          if (bps == 6) l[nl++] = abs_l(abs_l(xi) - t_mid) - t_half;
          for (int b = 0; b < nl && seen < n; b++) begin
            llr_sum += abs_l(l[b]);
            amp_sum += amp;
            seen++;
          end
        end
      end
      rx_quality = (amp_sum == 0) ? 0 : int'((8 * llr_sum) / amp_sum);
      if (rx_quality > 255) rx_quality = 255;
    endfunction

    function automatic longint abs_l(longint v);
      return (v < 0) ? -v : v;
    endfunction

  endclass

endpackage
