// =============================================================================
// mub_rx_ccdm.sv : symbol double buffer and CCDM transpose product
// =============================================================================

module mub_rx_ccdm
  import mub_pkg::*;
  import mub_rx_pkg::*;
(
    input  logic           i_clk,
    input  logic           i_rst_n,
    input  logic           i_clear,
    input  logic           i_active,
    input  mub_sym_s       i_sym,
    input  logic           i_hdr_known,
    input  logic     [2:0] i_n_h,
    input  logic     [2:0] i_rate,
    output dsym_s          o_dsym,
    output logic           o_overrun
);

  localparam int SYM_PAIR_W = 2 * SYM_W;
  localparam int SYM_CNT_W = 7;
  localparam int MCIDS_DATA = 12;
  localparam int RAM_DEPTH = 32;
  localparam int RAM_AW = 5;
  localparam int THR_W = AMP_W + 7;
  localparam int PIPE = 5;

  localparam logic [SYM_CNT_W-1:0] LAST_SYM = SYM_CNT_W'(CCDM_SYMBOLS - 1);
  localparam logic [3:0] LAST_GROUP = 4'(GROUPS - 1);
  localparam logic [4:0] GROUPS_5 = 5'(GROUPS);
  localparam logic [3:0] LAST_POS = 4'(MCIDS_DATA - 1);
  localparam logic [BLK_W-1:0] HDR_FIXED = BLK_W'(2);

  // ===========================================================================
  // Collection of 96 symbols into groups of eight
  // ===========================================================================
  logic                  started_r;
  logic [ SYM_CNT_W-1:0] sym_cnt_r;
  logic [           3:0] mcids_pos_r;
  logic [SYM_PAIR_W-1:0] asm_r       [GROUP_SYMBOLS-1];
  logic                  wbuf_r;
  logic [           1:0] full_r;
  logic [     AMP_W-1:0] amp_r       [              2];
  logic [     BLK_W-1:0] blk_r       [              2];
  logic [     BLK_W-1:0] blk_wr_r;

  logic                  take;
  logic                  grp_done;
  logic                  blk_done;
  logic                  wr_en;
  logic [    RAM_AW-1:0] wr_addr;
  logic [   GROUP_W-1:0] wr_data;

  assign take     = i_active && i_sym.valid && (started_r || i_sym.first);
  assign grp_done = take && (sym_cnt_r[2:0] == 3'd7);
  assign blk_done = take && (sym_cnt_r == LAST_SYM);
  assign wr_en    = grp_done;
  assign wr_addr  = {wbuf_r, sym_cnt_r[6:3]};

  always_comb begin
    wr_data = '0;
    for (int j = 0; j < GROUP_SYMBOLS - 1; j++) begin
      wr_data[j*SYM_PAIR_W+:SYM_PAIR_W] = asm_r[j];
    end
    wr_data[(GROUP_SYMBOLS-1)*SYM_PAIR_W+:SYM_PAIR_W] = {i_sym.re, i_sym.im};
  end

  always_ff @(posedge i_clk) begin
    if (take && !grp_done) begin
      asm_r[sym_cnt_r[2:0]] <= {i_sym.re, i_sym.im};
    end
  end

  // ===========================================================================
  // Transpose engine state
  // ===========================================================================
  logic                     busy_r;
  logic                     rbuf_r;
  logic [              3:0] a_r;
  logic [              2:0] m_r;
  logic [              2:0] r_r;
  logic [              1:0] p_log2_r;
  map_e                     map_r;
  logic [        THR_W-1:0] thr_mid_r;
  logic [        THR_W-1:0] thr_half_r;
  logic [        AMP_W-1:0] eng_amp_r;

  logic                     start;
  logic                     hdr_block;
  logic [              1:0] p_log2_nxt;
  map_e                     map_nxt;
  logic [              3:0] p_step;
  logic                     m_last;
  logic                     out_last;
  logic                     eng_done;
  logic [              4:0] grp_sum;
  logic [              3:0] grp;
  logic [       RAM_AW-1:0] rd_addr;
  logic [      GROUP_W-1:0] rd_data;
  logic [GROUP_SYMBOLS-1:0] neg;
  logic [        AMP_W-1:0] start_amp;
  logic [        THR_W-1:0] thr_mid_nxt;
  logic [        THR_W-1:0] thr_half_nxt;

  assign start = !busy_r && full_r[rbuf_r] && ((blk_r[rbuf_r] < HDR_FIXED) || i_hdr_known);

  // Header blocks use quarter-rate BPSK until the PHY header says otherwise
  assign hdr_block = !i_hdr_known || (blk_r[rbuf_r] < BLK_W'(i_n_h));

  always_comb begin
    p_log2_nxt = 2'd2;
    map_nxt    = MAP_BPSK;
    if (!hdr_block) begin
      case (i_rate)
        3'd0:    p_log2_nxt = 2'd2;
        3'd1:    p_log2_nxt = 2'd1;
        default: p_log2_nxt = 2'd0;
      endcase
      case (i_rate)
        3'd3:    map_nxt = MAP_QPSK;
        3'd4:    map_nxt = MAP_QAM16;
        3'd5:    map_nxt = MAP_QAM64;
        default: map_nxt = MAP_BPSK;
      endcase
    end
  end

  // Demapper thresholds for the block
  assign start_amp = amp_r[rbuf_r];

  always_comb begin
    thr_mid_nxt  = '0;
    thr_half_nxt = '0;
    if (map_nxt == MAP_QAM16) begin
      thr_mid_nxt = THR_W'((32'(start_amp) * QAM16_K) >> QAM16_S);
    end else if (map_nxt == MAP_QAM64) begin
      thr_mid_nxt  = THR_W'((32'(start_amp) * QAM64_K) >> QAM64_S_MID);
      thr_half_nxt = THR_W'((32'(start_amp) * QAM64_K) >> QAM64_S_HALF);
    end
  end

  // Output group a, column m in steps of P, term group r
  assign p_step   = 4'd1 << p_log2_r;
  assign m_last   = (4'(m_r) + p_step) >= 4'd8;
  assign out_last = (a_r == LAST_GROUP) && m_last;
  assign eng_done = busy_r && (r_r == 3'd7) && out_last;

  assign grp_sum  = 5'(a_r) + 5'(r_r);
  assign grp      = (grp_sum >= GROUPS_5) ? 4'(grp_sum - GROUPS_5) : grp_sum[3:0];
  assign rd_addr  = {rbuf_r, grp};

  // Sign of term j is the Hadamard entry H[r][rev3(m xor j)]
  always_comb begin
    logic [2:0] k;
    for (int unsigned j = 0; j < 8; j++) begin
      k      = m_r ^ j[2:0];
      neg[j] = ^(r_r &{k[0], k[1], k[2]});
    end
  end

  // ===========================================================================
  // Collection and loop registers
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      started_r   <= 1'b0;
      sym_cnt_r   <= '0;
      mcids_pos_r <= '0;
      wbuf_r      <= 1'b0;
      full_r      <= '0;
      blk_wr_r    <= '0;
      busy_r      <= 1'b0;
      rbuf_r      <= 1'b0;
      a_r         <= '0;
      m_r         <= '0;
      r_r         <= '0;
      p_log2_r    <= 2'd2;
      map_r       <= MAP_BPSK;
      thr_mid_r   <= '0;
      thr_half_r  <= '0;
      eng_amp_r   <= '0;
      amp_r[0]    <= '0;
      amp_r[1]    <= '0;
      blk_r[0]    <= '0;
      blk_r[1]    <= '0;
    end else begin
      if (take) begin
        started_r   <= 1'b1;
        sym_cnt_r   <= blk_done ? '0 : sym_cnt_r + 1'b1;
        mcids_pos_r <= (mcids_pos_r == LAST_POS) ? '0 : mcids_pos_r + 1'b1;
      end
      if (blk_done) begin
        full_r[wbuf_r] <= 1'b1;
        amp_r[wbuf_r]  <= i_sym.amp;
        blk_r[wbuf_r]  <= blk_wr_r;
        blk_wr_r       <= blk_wr_r + 1'b1;
        wbuf_r         <= !wbuf_r;
      end

      if (start) begin
        busy_r     <= 1'b1;
        a_r        <= '0;
        m_r        <= '0;
        r_r        <= '0;
        p_log2_r   <= p_log2_nxt;
        map_r      <= map_nxt;
        thr_mid_r  <= thr_mid_nxt;
        thr_half_r <= thr_half_nxt;
        eng_amp_r  <= start_amp;
      end else if (busy_r) begin
        r_r <= r_r + 1'b1;
        if (r_r == 3'd7) begin
          m_r <= m_last ? '0 : 3'(4'(m_r) + p_step);
          if (m_last) begin
            a_r <= a_r + 1'b1;
          end
        end
        if (eng_done) begin
          busy_r         <= 1'b0;
          full_r[rbuf_r] <= 1'b0;
          rbuf_r         <= !rbuf_r;
        end
      end
    end
  end

  // ===========================================================================
  // Buffer RAM, two blocks of twelve groups
  // ===========================================================================
  mub_ram_1r1w #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(GROUP_W)
  ) u_buf (
      .i_clk    (i_clk),
      .i_wr_en  (wr_en && i_rst_n),
      .i_wr_addr(wr_addr),
      .i_wr_data(wr_data),
      .i_rd_en  (busy_r && i_rst_n),
      .i_rd_addr(rd_addr),
      .o_rd_data(rd_data)
  );

  // ===========================================================================
  // Term pipeline
  // ===========================================================================
  typedef struct packed {
    logic             valid;
    logic             first;
    logic             last;
    logic             blk_last;
    logic [3:0]       sub1;
    logic [1:0]       sub2;
    logic             sub3;
    logic             neg_all;
    map_e             map;
    logic [THR_W-1:0] thr_mid;
    logic [THR_W-1:0] thr_half;
    logic [AMP_W-1:0] amp;
  } tag_s;

  tag_s tag_r  [PIPE];
  tag_s tag_in;

  always_comb begin
    tag_in          = '0;
    tag_in.valid    = busy_r;
    tag_in.first    = (r_r == 3'd0);
    tag_in.last     = (r_r == 3'd7);
    tag_in.blk_last = (r_r == 3'd7) && out_last;
    for (int k = 0; k < 4; k++) begin
      tag_in.sub1[k] = neg[2*k] ^ neg[2*k+1];
    end
    tag_in.sub2[0]  = neg[0] ^ neg[2];
    tag_in.sub2[1]  = neg[4] ^ neg[6];
    tag_in.sub3     = neg[0] ^ neg[4];
    tag_in.neg_all  = neg[0];
    tag_in.map      = map_r;
    tag_in.thr_mid  = thr_mid_r;
    tag_in.thr_half = thr_half_r;
    tag_in.amp      = eng_amp_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      for (int s = 0; s < PIPE; s++) begin
        tag_r[s] <= '0;
      end
    end else begin
      tag_r[0] <= tag_in;
      for (int s = 1; s < PIPE; s++) begin
        tag_r[s] <= tag_r[s-1];
      end
    end
  end

  // RAM output register
  logic signed [SYM_W-1:0] y_re_r     [GROUP_SYMBOLS];
  logic signed [SYM_W-1:0] y_im_r     [GROUP_SYMBOLS];
  logic signed [  SYM_W:0] t_re_r     [            4];
  logic signed [  SYM_W:0] t_im_r     [            4];
  logic signed [SYM_W+1:0] u_re_r     [            2];
  logic signed [SYM_W+1:0] u_im_r     [            2];
  logic signed [SYM_W+2:0] w_re_r;
  logic signed [SYM_W+2:0] w_im_r;
  logic signed [SUM_W-1:0] acc_re_r;
  logic signed [SUM_W-1:0] acc_im_r;
  logic signed [SUM_W-1:0] acc_re_nxt;
  logic signed [SUM_W-1:0] acc_im_nxt;

  always_ff @(posedge i_clk) begin
    for (int j = 0; j < GROUP_SYMBOLS; j++) begin
      y_re_r[j] <= signed'(rd_data[j*SYM_PAIR_W+SYM_W+:SYM_W]);
      y_im_r[j] <= signed'(rd_data[j*SYM_PAIR_W+:SYM_W]);
    end
  end

  // Each level adds or subtracts and carries the sign of its left operand
  always_ff @(posedge i_clk) begin
    for (int k = 0; k < 4; k++) begin
      if (tag_r[1].sub1[k]) begin
        t_re_r[k] <= (SYM_W + 1)'(y_re_r[2*k]) - (SYM_W + 1)'(y_re_r[2*k+1]);
        t_im_r[k] <= (SYM_W + 1)'(y_im_r[2*k]) - (SYM_W + 1)'(y_im_r[2*k+1]);
      end else begin
        t_re_r[k] <= (SYM_W + 1)'(y_re_r[2*k]) + (SYM_W + 1)'(y_re_r[2*k+1]);
        t_im_r[k] <= (SYM_W + 1)'(y_im_r[2*k]) + (SYM_W + 1)'(y_im_r[2*k+1]);
      end
    end
    for (int k = 0; k < 2; k++) begin
      if (tag_r[2].sub2[k]) begin
        u_re_r[k] <= (SYM_W + 2)'(t_re_r[2*k]) - (SYM_W + 2)'(t_re_r[2*k+1]);
        u_im_r[k] <= (SYM_W + 2)'(t_im_r[2*k]) - (SYM_W + 2)'(t_im_r[2*k+1]);
      end else begin
        u_re_r[k] <= (SYM_W + 2)'(t_re_r[2*k]) + (SYM_W + 2)'(t_re_r[2*k+1]);
        u_im_r[k] <= (SYM_W + 2)'(t_im_r[2*k]) + (SYM_W + 2)'(t_im_r[2*k+1]);
      end
    end
    if (tag_r[3].sub3) begin
      w_re_r <= (SYM_W + 3)'(u_re_r[0]) - (SYM_W + 3)'(u_re_r[1]);
      w_im_r <= (SYM_W + 3)'(u_im_r[0]) - (SYM_W + 3)'(u_im_r[1]);
    end else begin
      w_re_r <= (SYM_W + 3)'(u_re_r[0]) + (SYM_W + 3)'(u_re_r[1]);
      w_im_r <= (SYM_W + 3)'(u_im_r[0]) + (SYM_W + 3)'(u_im_r[1]);
    end
  end

  always_comb begin
    logic signed [SUM_W-1:0] base_re;
    logic signed [SUM_W-1:0] base_im;
    base_re = tag_r[4].first ? SUM_W'(signed'(0)) : acc_re_r;
    base_im = tag_r[4].first ? SUM_W'(signed'(0)) : acc_im_r;
    if (tag_r[4].neg_all) begin
      acc_re_nxt = base_re - SUM_W'(w_re_r);
      acc_im_nxt = base_im - SUM_W'(w_im_r);
    end else begin
      acc_re_nxt = base_re + SUM_W'(w_re_r);
      acc_im_nxt = base_im + SUM_W'(w_im_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (tag_r[4].valid) begin
      acc_re_r <= acc_re_nxt;
      acc_im_r <= acc_im_nxt;
    end
  end

  // ===========================================================================
  // Output
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      o_dsym <= '0;
    end else begin
      o_dsym.valid <= tag_r[4].valid && tag_r[4].last;
      if (tag_r[4].valid && tag_r[4].last) begin
        o_dsym.last     <= tag_r[4].blk_last;
        o_dsym.map      <= tag_r[4].map;
        o_dsym.re       <= acc_re_nxt;
        o_dsym.im       <= acc_im_nxt;
        o_dsym.thr_mid  <= tag_r[4].thr_mid;
        o_dsym.thr_half <= tag_r[4].thr_half;
        o_dsym.amp      <= tag_r[4].amp;
      end
    end
  end

  // A group written into a buffer that the engine has not released
  assign o_overrun = wr_en && full_r[wbuf_r];

  // ===========================================================================
  // Assertions
  // ===========================================================================
  no_overrun_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(wr_en && full_r[wbuf_r]));

  first_aligned_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    (take && started_r) |-> (i_sym.first == (mcids_pos_r == 4'd0)));

  no_read_write_clash_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(wr_en && busy_r && (wr_addr == rd_addr)));

endmodule
