// =============================================================================
// mub_rx_parse.sv : descrambler, header checks, CRC-32 and octets
// =============================================================================

module mub_rx_parse
  import mub_pkg::*;
  import mub_rx_pkg::*;
(
    input logic               i_clk,
    input logic               i_rst_n,
    input logic               i_clear,
    input dbit_s              i_bit,
    input logic  [SIDX_W-1:0] i_sfd_idx,

    // Header fields
    output logic              o_phy_done,
    output logic              o_hdr_known,
    output logic [       2:0] o_n_h,
    output logic [       2:0] o_rate,
    output logic [       4:0] o_mhr_len,
    output logic [      13:0] o_payload_len,
    output logic [SIDX_W-1:0] o_end_idx,

    // Events and check results
    output logic o_hdr_ok,
    output logic o_hdr_err,
    output logic o_hdr_invalid,
    output logic o_hcs_err,
    output logic o_crc_err,
    output logic o_frame_end,

    // Octets for the packet, MAC header first
    output logic       o_oct_valid,
    output logic [7:0] o_oct,
    output logic       o_oct_idle,

    // Link-quality sums
    output logic [QSUM_W-1:0] o_qnum,
    output logic [QDEN_W-1:0] o_qden
);

  localparam int FIFO_DEPTH = 4;
  localparam int HDR_CNT_W = 8;
  localparam int PAY_CNT_W = 14;

  localparam logic [4:0] MHR_LIMIT = 5'(MHR_MAX);
  localparam logic [13:0] LEN_LIMIT = 14'(PAYLOAD_MAX);
  localparam logic [HDR_CNT_W-1:0] HCS_BITS = HDR_CNT_W'(16);
  localparam logic [PAY_CNT_W-1:0] CRC_BITS = PAY_CNT_W'(32);
  localparam logic [2:0] FIFO_SLOTS = 3'(FIFO_DEPTH);

  typedef enum logic [1:0] {
    SEC_PHY  = 2'd0,
    SEC_HDR  = 2'd1,
    SEC_PAY  = 2'd2,
    SEC_STOP = 2'd3
  } sec_e;

  // ===========================================================================
  // Registers
  // ===========================================================================
  sec_e                 sec_r;
  // Reserved header bit 0 is shifted through and ignored
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ HDR_BITS-1:0] phy_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                 phy_check_r;
  logic                 phy_done_r;
  logic                 hdr_known_r;
  logic [          2:0] n_h_r;
  logic [    BLK_W-1:0] blk_cnt_r;
  logic [         14:0] scr_r;
  logic [         15:0] crc16_r;
  logic [         14:0] hcs_rx_r;
  logic [         31:0] crc32_r;
  logic [         30:0] crc_rx_r;
  logic [HDR_CNT_W-1:0] hdr_n_r;
  logic [PAY_CNT_W-1:0] pay_n_r;
  logic [          6:0] oct_sr_r;
  logic [          7:0] mac_r         [MHR_MAX];
  logic                 hdr_invalid_r;
  logic                 hcs_err_r;
  logic                 crc_err_r;
  logic                 hdr_ok_r;
  logic                 hdr_err_r;
  logic                 frame_end_r;
  logic [   QSUM_W-1:0] qnum_r;
  logic [   QDEN_W-1:0] qden_r;

  // Field limits, in bits
  logic [HDR_CNT_W-1:0] lim_mhr_r;
  logic [HDR_CNT_W-1:0] lim_hcs_r;
  logic [PAY_CNT_W-1:0] lim_pay_r;
  logic [PAY_CNT_W-1:0] lim_crc_r;

  // ===========================================================================
  // Header fields
  // ===========================================================================
  logic [          2:0] f_rate;
  logic [          4:0] f_mhr;
  logic [         13:0] f_len;
  logic                 f_invalid;
  logic [          2:0] f_n_h;

  assign f_rate    = phy_r[4:2];
  assign f_mhr     = phy_r[9:5];
  assign f_len     = phy_r[23:10];
  assign f_invalid = (f_rate > 3'd5) || (f_mhr > MHR_LIMIT) || (f_len > LEN_LIMIT);

  // N_h = 1 + ceil((8 M + 16) / 24)
  always_comb begin
    if (f_mhr <= 5'd1) begin
      f_n_h = 3'd2;
    end else if (f_mhr <= 5'd4) begin
      f_n_h = 3'd3;
    end else if (f_mhr <= 5'd7) begin
      f_n_h = 3'd4;
    end else if (f_mhr <= 5'd10) begin
      f_n_h = 3'd5;
    end else if (f_mhr <= 5'd13) begin
      f_n_h = 3'd6;
    end else begin
      f_n_h = 3'd7;
    end
  end

  // ===========================================================================
  // Payload blocks and the frame's last sample
  // ===========================================================================
  // The three stages settle from the PHY header fields long before the HCS
  // closes the header, so end_idx is stable when rxhdr.valid is raised.
  logic [      11:0] np_v_r;
  logic [      10:0] np_w_r;
  logic [ BLK_W-1:0] n_p_r;
  logic [ BLK_W-1:0] blk_total_r;
  logic [SIDX_W-1:0] end_idx_r;
  logic [      11:0] np_u;
  logic [      11:0] np_div;
  logic [      27:0] np_prod;

  assign np_u   = 12'(f_len) + 12'd4;
  assign np_div = (f_rate == 3'd5) ? 12'd72 : (12'd3 << f_rate);

  always_ff @(posedge i_clk) begin
    np_v_r <= np_u + np_div - 12'd1;
    if (f_rate == 3'd5) begin
      np_w_r <= 11'(np_v_r >> 3);
    end else begin
      np_w_r <= 11'(np_v_r >> f_rate);
    end
    n_p_r       <= BLK_W'(np_prod >> RECIP_SHIFT);
    blk_total_r <= n_p_r + BLK_W'(n_h_r);
    end_idx_r   <= i_sfd_idx + SIDX_W'({blk_total_r - 1'b1, 12'hFFF});
  end

  assign np_prod = 28'(np_w_r) * ((f_rate == 3'd5) ? RECIP9 : RECIP3);

  // ===========================================================================
  // Bit step
  // ===========================================================================
  logic       take;
  logic       scr_bit;
  logic       d;
  logic       crc16_fb;
  logic       crc32_fb;
  logic       in_mhr;
  logic       in_hcs;
  logic       hcs_last;
  logic       in_pay;
  logic       in_crc;
  logic       crc_last;
  logic       pay_oct;
  logic       fifo_push;
  logic [7:0] oct_full;

  assign take      = i_bit.valid && (sec_r != SEC_STOP);
  assign scr_bit   = scr_r[0];
  assign d         = (sec_r == SEC_PHY) ? i_bit.bit_value : (i_bit.bit_value ^ scr_bit);
  assign crc16_fb  = d ^ crc16_r[15];
  assign crc32_fb  = d ^ crc32_r[0];
  assign oct_full  = {d, oct_sr_r};

  assign in_mhr    = (sec_r == SEC_HDR) && (hdr_n_r < lim_mhr_r);
  assign in_hcs    = (sec_r == SEC_HDR) && !in_mhr && (hdr_n_r < lim_hcs_r);
  assign hcs_last  = in_hcs && (hdr_n_r == lim_hcs_r - 1'b1);
  assign in_pay    = (sec_r == SEC_PAY) && (pay_n_r < lim_pay_r);
  assign in_crc    = (sec_r == SEC_PAY) && !in_pay && (pay_n_r < lim_crc_r);
  assign crc_last  = in_crc && (pay_n_r == lim_crc_r - 1'b1);
  assign pay_oct   = take && in_pay && (pay_n_r[2:0] == 3'd7);
  assign fifo_push = pay_oct;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      sec_r         <= SEC_PHY;
      phy_r         <= '0;
      phy_check_r   <= 1'b0;
      phy_done_r    <= 1'b0;
      hdr_known_r   <= 1'b0;
      n_h_r         <= 3'd2;
      blk_cnt_r     <= '0;
      scr_r         <= SCRAMBLER_INIT;
      crc16_r       <= 16'hFFFF;
      hcs_rx_r      <= '0;
      crc32_r       <= 32'hFFFF_FFFF;
      crc_rx_r      <= '0;
      hdr_n_r       <= '0;
      pay_n_r       <= '0;
      oct_sr_r      <= '0;
      hdr_invalid_r <= 1'b0;
      hcs_err_r     <= 1'b0;
      crc_err_r     <= 1'b0;
      hdr_ok_r      <= 1'b0;
      hdr_err_r     <= 1'b0;
      frame_end_r   <= 1'b0;
      qnum_r        <= '0;
      qden_r        <= '0;
      lim_mhr_r     <= '0;
      lim_hcs_r     <= '0;
      lim_pay_r     <= '0;
      lim_crc_r     <= '0;
    end else begin
      hdr_ok_r    <= 1'b0;
      hdr_err_r   <= 1'b0;
      frame_end_r <= 1'b0;
      phy_check_r <= 1'b0;

      if (take) begin
        qnum_r <= qnum_r + QSUM_W'(i_bit.llr_mag);
        qden_r <= qden_r + QDEN_W'(i_bit.amp);
        if (i_bit.last) begin
          blk_cnt_r <= blk_cnt_r + 1'b1;
        end
      end

      // PHY header, not scrambled
      if (take && (sec_r == SEC_PHY)) begin
        phy_r   <= {d, phy_r[HDR_BITS-1:1]};
        crc16_r <= {crc16_r[14:0], 1'b0} ^ (crc16_fb ? 16'h1021 : 16'h0000);
        if (i_bit.last) begin
          phy_check_r <= 1'b1;
        end
      end

      if (phy_check_r) begin
        phy_done_r <= 1'b1;
        lim_mhr_r  <= {f_mhr, 3'b000};
        lim_hcs_r  <= {f_mhr, 3'b000} + HCS_BITS;
        lim_pay_r  <= {f_len[PAY_CNT_W-4:0], 3'b000};
        lim_crc_r  <= {f_len[PAY_CNT_W-4:0], 3'b000} + CRC_BITS;
        n_h_r      <= f_n_h;
        if (f_invalid) begin
          hdr_invalid_r <= 1'b1;
          hdr_err_r     <= 1'b1;
          sec_r         <= SEC_STOP;
        end else begin
          hdr_known_r <= 1'b1;
          sec_r       <= SEC_HDR;
        end
      end

      // Scrambled sections
      if (take && (sec_r != SEC_PHY)) begin
        scr_r <= {scr_r[1] ^ scr_r[0], scr_r[14:1]};
      end

      if (take && (sec_r == SEC_HDR)) begin
        hdr_n_r <= hdr_n_r + 1'b1;
        if (in_mhr) begin
          crc16_r  <= {crc16_r[14:0], 1'b0} ^ (crc16_fb ? 16'h1021 : 16'h0000);
          oct_sr_r <= oct_full[7:1];
        end
        if (in_hcs) begin
          hcs_rx_r <= {hcs_rx_r[13:0], d};
        end
        if (hcs_last) begin
          if ((crc16_r ^ 16'hFFFF) == {hcs_rx_r, d}) begin
            hdr_ok_r <= 1'b1;
          end else begin
            hcs_err_r <= 1'b1;
            hdr_err_r <= 1'b1;
            sec_r     <= SEC_STOP;
          end
        end
        if (i_bit.last && !(hcs_last && ((crc16_r ^ 16'hFFFF) != {hcs_rx_r, d}))
            && ((blk_cnt_r + 1'b1) == BLK_W'(n_h_r))) begin
          sec_r <= SEC_PAY;
        end
      end

      if (take && (sec_r == SEC_PAY)) begin
        pay_n_r <= pay_n_r + 1'b1;
        if (in_pay) begin
          crc32_r  <= (crc32_r >> 1) ^ (crc32_fb ? 32'hEDB8_8320 : 32'h0000_0000);
          oct_sr_r <= oct_full[7:1];
        end
        if (in_crc) begin
          crc_rx_r <= {d, crc_rx_r[30:1]};
        end
        if (crc_last && ((crc32_r ^ 32'hFFFF_FFFF) != {d, crc_rx_r})) begin
          crc_err_r <= 1'b1;
        end
        if (i_bit.last && ((blk_cnt_r + 1'b1) == blk_total_r)) begin
          frame_end_r <= 1'b1;
          sec_r       <= SEC_STOP;
        end
      end
    end
  end

  // MAC header octets are held until the HCS passes
  always_ff @(posedge i_clk) begin
    if (take && in_mhr && (hdr_n_r[2:0] == 3'd7)) begin
      mac_r[hdr_n_r[6:3]] <= oct_full;
    end
  end

  // ===========================================================================
  // MAC header flush, then payload octets through a FIFO
  // ===========================================================================
  logic [7:0] fifo_r      [FIFO_DEPTH];
  logic [1:0] fifo_wr_r;
  logic [1:0] fifo_rd_r;
  logic [2:0] fifo_cnt_r;
  logic       flush_r;
  logic [4:0] flush_idx_r;
  logic       fifo_pop;
  logic       flush_emit;

  assign flush_emit = flush_r && (flush_idx_r < f_mhr);
  assign fifo_pop   = !flush_r && (fifo_cnt_r != '0);

  always_ff @(posedge i_clk) begin
    if (fifo_push) begin
      fifo_r[fifo_wr_r] <= oct_full;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      fifo_wr_r   <= '0;
      fifo_rd_r   <= '0;
      fifo_cnt_r  <= '0;
      flush_r     <= 1'b0;
      flush_idx_r <= '0;
      o_oct_valid <= 1'b0;
      o_oct       <= '0;
    end else begin
      o_oct_valid <= 1'b0;
      if (hdr_ok_r) begin
        flush_r     <= 1'b1;
        flush_idx_r <= '0;
      end else if (flush_r) begin
        if (flush_emit) begin
          o_oct_valid <= 1'b1;
          o_oct       <= mac_r[flush_idx_r[3:0]];
          flush_idx_r <= flush_idx_r + 1'b1;
        end else begin
          flush_r <= 1'b0;
        end
      end else if (fifo_pop) begin
        o_oct_valid <= 1'b1;
        o_oct       <= fifo_r[fifo_rd_r];
        fifo_rd_r   <= fifo_rd_r + 1'b1;
      end
      if (fifo_push) begin
        fifo_wr_r <= fifo_wr_r + 1'b1;
      end
      fifo_cnt_r <= fifo_cnt_r + 3'(fifo_push) - 3'(fifo_pop);
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  assign o_phy_done    = phy_done_r;
  assign o_hdr_known   = hdr_known_r;
  assign o_n_h         = n_h_r;
  assign o_rate        = phy_done_r ? f_rate : 3'd0;
  assign o_mhr_len     = phy_done_r ? f_mhr : 5'd0;
  assign o_payload_len = phy_done_r ? f_len : 14'd0;
  assign o_end_idx     = end_idx_r;
  assign o_hdr_ok      = hdr_ok_r;
  assign o_hdr_err     = hdr_err_r;
  assign o_hdr_invalid = hdr_invalid_r;
  assign o_hcs_err     = hcs_err_r;
  assign o_crc_err     = crc_err_r;
  assign o_frame_end   = frame_end_r;
  assign o_oct_idle    = !flush_r && !hdr_ok_r && (fifo_cnt_r == '0) && !o_oct_valid;
  assign o_qnum        = qnum_r;
  assign o_qden        = qden_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  fifo_no_overflow_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    fifo_push |-> (fifo_cnt_r < FIFO_SLOTS) || fifo_pop);

  no_bit_during_check_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) phy_check_r |-> !i_bit.valid);

  fields_settled_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) hdr_ok_r |-> $past(
      phy_done_r, 4
  ));

endmodule
