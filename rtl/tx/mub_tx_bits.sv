// =============================================================================
// mub_tx_bits.sv : frame bit stream, checks, scrambler and mapper
// =============================================================================

module mub_tx_bits
  import mub_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,

    // Frame settings, held for the frame
    input logic        i_frame_start,
    input logic [ 2:0] i_rate,
    input logic [ 4:0] i_mhr_len,
    input logic [10:0] i_pay_len,

    // Block request
    input  logic i_go,
    output logic o_blk_hdr,
    output logic o_final,

    // Packet octets
    input  logic       i_octet_valid,
    input  logic [7:0] i_octet,
    output logic       o_octet_take,

    // Mapped symbols
    output logic              o_sym_valid,
    output logic        [6:0] o_sym_idx,
    output logic              o_sym_last,
    output logic signed [8:0] o_sym_re,
    output logic signed [8:0] o_sym_im
);

  // ===========================================================================
  // Sections of the octet stream
  // ===========================================================================
  typedef enum logic [2:0] {
    SEC_PHY  = 3'd0,
    SEC_MHR  = 3'd1,
    SEC_HCS  = 3'd2,
    SEC_HPAD = 3'd3,
    SEC_PAY  = 3'd4,
    SEC_CRC  = 3'd5,
    SEC_PPAD = 3'd6
  } sec_e;

  localparam logic [15:0] HCS_POLY = 16'h1021;
  localparam logic [31:0] CRC_POLY = 32'hEDB8_8320;
  localparam int HDR_OCTETS = 3;
  localparam int HDR_SYMBOLS = 24;

  // ===========================================================================
  // Check and scrambler steps
  // ===========================================================================
  function automatic logic [15:0] hcs_step(input logic [15:0] crc, input logic [7:0] octet);
    logic [15:0] r;
    logic        f;
    r = crc;
    for (int b = 0; b < 8; b++) begin
      f = octet[b] ^ r[15];
      r = {r[14:0], 1'b0};
      if (f) r = r ^ HCS_POLY;
    end
    return r;
  endfunction

  function automatic logic [31:0] crc_step(input logic [31:0] crc, input logic [7:0] octet);
    logic [31:0] c;
    c = crc ^ {24'd0, octet};
    for (int b = 0; b < 8; b++) begin
      c = c[0] ? ((c >> 1) ^ CRC_POLY) : (c >> 1);
    end
    return c;
  endfunction

  function automatic logic [7:0] reverse8(input logic [7:0] x);
    logic [7:0] y;
    for (int b = 0; b < 8; b++) y[b] = x[7-b];
    return y;
  endfunction

  // Window x_n .. x_(n+14) with x_n at bit 0, stepped by one octet
  function automatic logic [14:0] scr_step(input logic [14:0] x);
    logic [7:0] fresh;
    for (int k = 0; k < 8; k++) fresh[k] = x[k] ^ x[k+1];
    return {fresh, x[14:8]};
  endfunction

  // ===========================================================================
  // Frame state
  // ===========================================================================
  sec_e             sec_r;
  logic      [10:0] sec_left_r;
  logic      [23:0] phy_r;
  logic      [15:0] hcs_r;
  logic      [31:0] crc_r;
  logic      [14:0] scr_r;
  logic             final_r;
  mub_rate_e        rate_r;
  logic      [ 4:0] mhr_r;
  logic      [10:0] pay_r;

  // Block state
  logic             blk_hdr_r;
  logic      [ 6:0] oct_left_r;
  logic      [ 6:0] sym_left_r;
  logic      [ 6:0] sym_idx_r;
  logic      [ 2:0] bits_per_sym_r;

  // Bit buffer, oldest bit at bit 0
  logic      [15:0] bit_buf_r;
  logic      [ 4:0] bit_cnt_r;

  // ===========================================================================
  // Block sizes
  // ===========================================================================
  logic      [ 6:0] go_octets;
  logic      [ 6:0] go_symbols;
  logic      [ 2:0] go_bits;
  logic             go_hdr;

  assign go_hdr = (sec_r == SEC_PHY) || (sec_r == SEC_MHR) || (sec_r == SEC_HCS) ||
                  (sec_r == SEC_HPAD);

  always_comb begin
    go_octets  = 7'(HDR_OCTETS);
    go_symbols = 7'(HDR_SYMBOLS);
    go_bits    = 3'd1;
    if (!go_hdr) begin
      case (rate_r)
        RATE_BPSK_P4: begin
          go_octets  = 7'd3;
          go_symbols = 7'd24;
          go_bits    = 3'd1;
        end
        RATE_BPSK_P2: begin
          go_octets  = 7'd6;
          go_symbols = 7'd48;
          go_bits    = 3'd1;
        end
        RATE_BPSK: begin
          go_octets  = 7'd12;
          go_symbols = 7'd96;
          go_bits    = 3'd1;
        end
        RATE_QPSK: begin
          go_octets  = 7'd24;
          go_symbols = 7'd96;
          go_bits    = 3'd2;
        end
        RATE_QAM16: begin
          go_octets  = 7'd48;
          go_symbols = 7'd96;
          go_bits    = 3'd4;
        end
        RATE_QAM64: begin
          go_octets  = 7'd72;
          go_symbols = 7'd96;
          go_bits    = 3'd6;
        end
        default: begin
          go_octets  = 7'(HDR_OCTETS);
          go_symbols = 7'(HDR_SYMBOLS);
          go_bits    = 3'd1;
        end
      endcase
    end
  end

  // ===========================================================================
  // Symbol pop and octet push
  // ===========================================================================
  logic       pop;
  logic [4:0] cnt_after_pop;
  logic       fifo_sec;
  logic       push;

  assign pop = (sym_left_r != '0) && (bit_cnt_r >= {2'b00, bits_per_sym_r});
  assign cnt_after_pop = pop ? (bit_cnt_r - {2'b00, bits_per_sym_r}) : bit_cnt_r;
  assign fifo_sec = (sec_r == SEC_MHR) || (sec_r == SEC_PAY);
  assign push = (oct_left_r != '0) && (cnt_after_pop <= 5'd8) && (!fifo_sec || i_octet_valid);
  assign o_octet_take = push && fifo_sec;

  logic [2:0] pop_shift;

  assign pop_shift = pop ? bits_per_sym_r : 3'd0;

  // ===========================================================================
  // Octet source
  // ===========================================================================
  logic [7:0] raw_octet;
  logic [7:0] air_octet;
  logic [1:0] crc_sel;

  assign crc_sel = 2'(3'd4 - sec_left_r[2:0]);

  always_comb begin
    raw_octet = 8'h00;
    if (sec_r == SEC_PHY) begin
      raw_octet = phy_r[7:0];
    end else if (fifo_sec) begin
      raw_octet = i_octet;
    end else if (sec_r == SEC_HCS) begin
      // The HCS leaves from bit 15 down, so each of its octets is reversed
      raw_octet = (sec_left_r[1:0] == 2'd2) ? reverse8(~hcs_r[15:8]) : reverse8(~hcs_r[7:0]);
    end else if (sec_r == SEC_CRC) begin
      raw_octet = ~crc_r[{crc_sel, 3'b000}+:8];
    end
  end

  assign air_octet = (sec_r == SEC_PHY) ? raw_octet : (raw_octet ^ scr_r[7:0]);

  // ===========================================================================
  // Section sequencing
  // ===========================================================================
  sec_e        sec_step;
  logic [10:0] left_step;
  logic        blk_end;

  assign blk_end = push && (oct_left_r == 7'd1);

  always_comb begin
    sec_step  = sec_r;
    left_step = sec_left_r - 1'b1;
    // Padding sections keep a zero count and end only with their block
    if (sec_r == SEC_HPAD || sec_r == SEC_PPAD) begin
      left_step = sec_left_r;
    end else if (sec_left_r == 11'd1) begin
      if (sec_r == SEC_PHY) begin
        sec_step  = (mhr_r != '0) ? SEC_MHR : SEC_HCS;
        left_step = (mhr_r != '0) ? 11'(mhr_r) : 11'd2;
      end else if (sec_r == SEC_MHR) begin
        sec_step  = SEC_HCS;
        left_step = 11'd2;
      end else if (sec_r == SEC_HCS) begin
        sec_step = SEC_HPAD;
      end else if (sec_r == SEC_PAY) begin
        sec_step  = SEC_CRC;
        left_step = 11'd4;
      end else begin
        sec_step = SEC_PPAD;
      end
    end

    // Header padding ends with its block
    if (blk_end && sec_step == SEC_HPAD) begin
      sec_step  = (pay_r != '0) ? SEC_PAY : SEC_CRC;
      left_step = (pay_r != '0) ? pay_r : 11'd4;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      sec_r      <= SEC_PHY;
      sec_left_r <= '0;
      phy_r      <= '0;
      hcs_r      <= '1;
      crc_r      <= '1;
      scr_r      <= SCRAMBLER_INIT;
      final_r    <= 1'b0;
      rate_r     <= RATE_BPSK_P4;
      mhr_r      <= '0;
      pay_r      <= '0;
    end else if (i_frame_start) begin
      sec_r      <= SEC_PHY;
      sec_left_r <= 11'(HDR_OCTETS);
      phy_r      <= {3'b000, i_pay_len, i_mhr_len, i_rate, 2'b00};
      hcs_r      <= '1;
      crc_r      <= '1;
      scr_r      <= SCRAMBLER_INIT;
      final_r    <= 1'b0;
      rate_r     <= mub_rate_e'(i_rate);
      mhr_r      <= i_mhr_len;
      pay_r      <= i_pay_len;
    end else if (push) begin
      sec_r      <= sec_step;
      sec_left_r <= left_step;
      if (sec_r == SEC_PHY) begin
        phy_r <= {8'h00, phy_r[23:8]};
      end else begin
        scr_r <= scr_step(scr_r);
      end
      if (sec_r == SEC_PHY || sec_r == SEC_MHR) begin
        hcs_r <= hcs_step(hcs_r, raw_octet);
      end
      if (sec_r == SEC_PAY) begin
        crc_r <= crc_step(crc_r, raw_octet);
      end
      if (blk_end && sec_step == SEC_PPAD) begin
        final_r <= 1'b1;
      end
    end
  end

  assign o_final = final_r;

  // ===========================================================================
  // Block counters and bit buffer
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      blk_hdr_r      <= 1'b0;
      oct_left_r     <= '0;
      sym_left_r     <= '0;
      sym_idx_r      <= '0;
      bits_per_sym_r <= 3'd1;
      bit_buf_r      <= '0;
      bit_cnt_r      <= '0;
    end else if (i_go) begin
      blk_hdr_r      <= go_hdr;
      oct_left_r     <= go_octets;
      sym_left_r     <= go_symbols;
      sym_idx_r      <= '0;
      bits_per_sym_r <= go_bits;
      bit_buf_r      <= '0;
      bit_cnt_r      <= '0;
    end else begin
      if (push) begin
        oct_left_r <= oct_left_r - 1'b1;
      end
      if (pop) begin
        sym_left_r <= sym_left_r - 1'b1;
        sym_idx_r  <= sym_idx_r + 1'b1;
      end
      bit_cnt_r <= cnt_after_pop + (push ? 5'd8 : 5'd0);
      bit_buf_r <= (bit_buf_r >> pop_shift) | (push ? (16'(air_octet) << cnt_after_pop) : 16'h0000);
    end
  end

  assign o_blk_hdr = blk_hdr_r;

  // ===========================================================================
  // Mapper
  // ===========================================================================
  localparam logic signed [8:0] LVL_BPSK = 9'sd128;
  localparam logic signed [8:0] LVL_QPSK = 9'sd91;
  localparam logic signed [8:0] LVL_Q16_1 = 9'sd40;
  localparam logic signed [8:0] LVL_Q16_3 = 9'sd121;
  localparam logic signed [8:0] LVL_Q64_1 = 9'sd20;
  localparam logic signed [8:0] LVL_Q64_3 = 9'sd59;
  localparam logic signed [8:0] LVL_Q64_5 = 9'sd99;
  localparam logic signed [8:0] LVL_Q64_7 = 9'sd138;

  function automatic logic signed [8:0] apply_sign(input logic neg, input logic signed [8:0] mag);
    return neg ? -mag : mag;
  endfunction

  function automatic logic signed [8:0] q64_level(input logic [1:0] bits);
    case (bits)
      2'b00:   return LVL_Q64_1;
      2'b01:   return LVL_Q64_3;
      2'b11:   return LVL_Q64_5;
      default: return LVL_Q64_7;
    endcase
  endfunction

  logic signed [8:0] map_re;
  logic signed [8:0] map_im;
  logic        [5:0] sym_bits;

  assign sym_bits = bit_buf_r[5:0];

  // Symbol bits b0 .. b5 sit at sym_bits[0] .. sym_bits[5]
  always_comb begin
    case (bits_per_sym_r)
      3'd2: begin
        map_re = apply_sign(sym_bits[0], LVL_QPSK);
        map_im = apply_sign(sym_bits[1], LVL_QPSK);
      end
      3'd4: begin
        map_re = apply_sign(sym_bits[0], sym_bits[1] ? LVL_Q16_3 : LVL_Q16_1);
        map_im = apply_sign(sym_bits[2], sym_bits[3] ? LVL_Q16_3 : LVL_Q16_1);
      end
      3'd6: begin
        map_re = apply_sign(sym_bits[0], q64_level({sym_bits[1], sym_bits[2]}));
        map_im = apply_sign(sym_bits[3], q64_level({sym_bits[4], sym_bits[5]}));
      end
      default: begin
        map_re = apply_sign(sym_bits[0], LVL_BPSK);
        map_im = '0;
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      o_sym_valid <= 1'b0;
      o_sym_idx   <= '0;
      o_sym_last  <= 1'b0;
      o_sym_re    <= '0;
      o_sym_im    <= '0;
    end else begin
      o_sym_valid <= pop && !i_go;
      o_sym_idx   <= sym_idx_r;
      o_sym_last  <= pop && !i_go && (sym_left_r == 7'd1);
      o_sym_re    <= map_re;
      o_sym_im    <= map_im;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_buffer_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bit_cnt_r <= 5'd16);

  a_go_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_go |-> (oct_left_r == '0) && (sym_left_r == '0));

  a_octets_before_symbols :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (sym_left_r == '0) |-> (oct_left_r == '0));
`endif

endmodule
