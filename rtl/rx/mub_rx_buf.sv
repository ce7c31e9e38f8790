// =============================================================================
// mub_rx_buf.sv : RX buffer, trailer reserve and AXI4-Stream output
// =============================================================================

module mub_rx_buf
  import mub_rx_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Packet control
    input  logic                  i_reserve,
    output logic                  o_can_reserve,
    input  logic                  i_oct_valid,
    input  logic     [       7:0] i_oct,
    input  logic                  i_close,
    input  trailer_s              i_trailer,
    input  logic     [QSUM_W-1:0] i_qnum,
    input  logic     [QDEN_W-1:0] i_qden,
    output logic                  o_close_ready,
    output logic                  o_cut,
    output logic                  o_frame_done,
    output logic     [       7:0] o_done_gen,
    output trailer_s              o_done_tr,

    // Receive stream
    output logic        o_rx_tvalid,
    input  logic        i_rx_tready,
    output logic [31:0] o_rx_tdata,
    output logic [ 3:0] o_rx_tkeep,
    output logic        o_rx_tlast,
    output logic        o_rx_tuser
);

  localparam int DIV_W = QSUM_W + 8;
  localparam int DIV_HALF = DIV_W / 2;
  localparam int OUT_DEPTH = 2;
  // The rate code is zero in an STS frame, so its bit 0 carries AOA_CLIP
  localparam int TR_AOA_CLIP_BIT = 16;

  localparam logic [BUF_PTR_W-1:0] BUF_WORDS = BUF_PTR_W'(BUF_DEPTH);
  localparam logic [BUF_PTR_W-1:0] RESV_WORDS = BUF_PTR_W'(TRAILER_WORDS);
  localparam logic [DESC_AW:0] DESC_SLOTS = (DESC_AW + 1)'(DESC_DEPTH);
  localparam logic [2:0] OUT_SLOTS = 3'(OUT_DEPTH);
  localparam logic [BUF_AW-1:0] ONE_WORD = BUF_AW'(1);

  typedef enum logic [2:0] {
    C_IDLE  = 3'd0,
    C_FLUSH = 3'd1,
    C_DIV   = 3'd2,
    C_T0    = 3'd3,
    C_T1    = 3'd4,
    C_T2    = 3'd5,
    C_T3    = 3'd6
  } close_e;

  // ===========================================================================
  // Space accounting
  // ===========================================================================
  logic [BUF_PTR_W-1:0] wr_ptr_r;
  logic [BUF_PTR_W-1:0] rd_ptr_r;
  logic [          3:0] resv_words_r;
  logic [          1:0] resv_pkts_r;
  logic [    DESC_AW:0] desc_cnt_r;
  logic [BUF_PTR_W-1:0] used;
  logic [BUF_PTR_W-1:0] free_words;
  logic                 room;

  assign used = wr_ptr_r - rd_ptr_r;
  assign free_words = BUF_WORDS - used;
  assign room = free_words > BUF_PTR_W'(resv_words_r);

  // ===========================================================================
  // Packer, four octets to a word
  // ===========================================================================
  logic [      31:0] word_r;
  logic [       1:0] lanes_r;
  logic [BUF_AW-1:0] words_r;
  logic [       3:0] last_keep_r;
  logic              cut_r;
  logic [      31:0] word_nxt;
  logic              pack_full;
  logic              pack_wr;
  logic              pack_cut;

  always_comb begin
    word_nxt = word_r;
    word_nxt[{lanes_r, 3'b000}+:8] = i_oct;
  end

  assign pack_full = i_oct_valid && (lanes_r == 2'd3);
  assign pack_wr   = pack_full && !cut_r && room;
  assign pack_cut  = pack_full && !cut_r && !room;

  // ===========================================================================
  // Closer with partial word, link quality and trailer
  // ===========================================================================
  close_e                  state_r;
  trailer_s                tr_r;
  logic     [        31:0] snap_word_r;
  logic     [         1:0] snap_lanes_r;
  logic     [  BUF_AW-1:0] snap_words_r;
  logic     [         3:0] snap_keep_r;
  logic                    snap_cut_r;
  logic     [   DIV_W-1:0] rem_r;
  logic     [   DIV_W-1:0] den_sh_r;
  logic     [         3:0] div_k_r;
  logic     [  QUAL_W-1:0] qual_r;
  logic                    den_zero_r;
  logic     [   DIV_W-1:0] div_diff;
  logic                    div_fits;
  logic                    div_half_r;
  logic     [DIV_HALF-1:0] lo_diff_r;
  logic                    lo_borrow_r;
  logic     [  DIV_HALF:0] lo_sub;
  logic     [  DIV_HALF:0] hi_sub;
  logic                    accept;
  logic                    flush_wr;
  logic                    flush_cut;
  logic                    tr_wr;
  logic     [        31:0] tr_data;
  logic     [         3:0] part_keep;
  logic     [        15:0] flags_out;

  assign accept = i_close && (state_r == C_IDLE);
  assign o_close_ready = (state_r == C_IDLE);
  // The 48-bit trial subtraction is split over two clocks, low half first
  assign lo_sub = {1'b0, rem_r[DIV_HALF-1:0]} - {1'b0, den_sh_r[DIV_HALF-1:0]};
  assign hi_sub   = {1'b0, rem_r[DIV_W-1:DIV_HALF]} - {1'b0, den_sh_r[DIV_W-1:DIV_HALF]}
                  - (DIV_HALF + 1)'(lo_borrow_r);
  assign div_fits = !hi_sub[DIV_HALF];
  assign div_diff = {hi_sub[DIV_HALF-1:0], lo_diff_r};
  assign part_keep = 4'((5'd1 << snap_lanes_r) - 5'd1);
  assign flush_wr = (state_r == C_FLUSH) && (snap_lanes_r != '0) && !snap_cut_r && room;
  assign flush_cut = (state_r == C_FLUSH) && (snap_lanes_r != '0) && !snap_cut_r && !room;

  // A reservation in the flush clock must leave room for the partial word written in that clock
  assign o_can_reserve = (free_words >= BUF_PTR_W'(resv_words_r) + RESV_WORDS + BUF_PTR_W'(flush_wr))
                       && ((desc_cnt_r + (DESC_AW + 1)'(resv_pkts_r)) < DESC_SLOTS);
  assign tr_wr = (state_r == C_T0) || (state_r == C_T1) || (state_r == C_T2) || (state_r == C_T3);
  assign flags_out = tr_r.flags | (16'(snap_cut_r) << FLAG_CUT);

  always_comb begin
    tr_data = '0;
    case (state_r)
      C_T0:    tr_data = tr_r.ts[31:0];
      C_T1: begin
        tr_data = {tr_r.sts_diff, tr_r.ant_sel, tr_r.rate, tr_r.gen, tr_r.ts[39:32]};
        tr_data[TR_AOA_CLIP_BIT] = tr_r.rate[0] || tr_r.aoa.clip;
      end
      C_T2:    tr_data = {3'b0, tr_r.mhr_len, qual_r, flags_out};
      C_T3:    tr_data = {tr_r.fp_offset, tr_r.sts ? tr_r.aoa.angle : {2'b0, tr_r.payload_len}};
      default: ;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r      <= C_IDLE;
      tr_r         <= '0;
      snap_word_r  <= '0;
      snap_lanes_r <= '0;
      snap_words_r <= '0;
      snap_keep_r  <= '0;
      snap_cut_r   <= 1'b0;
      rem_r        <= '0;
      den_sh_r     <= '0;
      div_k_r      <= '0;
      qual_r       <= '0;
      den_zero_r   <= 1'b0;
      div_half_r   <= 1'b0;
      lo_diff_r    <= '0;
      lo_borrow_r  <= 1'b0;
    end else begin
      unique case (state_r)
        C_IDLE: begin
          if (accept) begin
            state_r      <= C_FLUSH;
            tr_r         <= i_trailer;
            snap_word_r  <= pack_full ? word_nxt : word_r;
            snap_lanes_r <= i_oct_valid ? lanes_r + 1'b1 : lanes_r;
            snap_words_r <= pack_wr ? words_r + 1'b1 : words_r;
            snap_keep_r  <= pack_wr ? 4'hF : last_keep_r;
            snap_cut_r   <= cut_r || pack_cut;
            rem_r        <= DIV_W'(i_qnum) << 3;
            den_sh_r     <= DIV_W'(i_qden) << 8;
            den_zero_r   <= (i_qden == '0);
            div_k_r      <= 4'd8;
            div_half_r   <= 1'b0;
            qual_r       <= i_trailer.sts ? i_trailer.sts_qual : '0;
          end
        end
        // An STS frame has no link quality, so its own quality is kept
        C_FLUSH: begin
          state_r <= tr_r.sts ? C_T0 : C_DIV;
          if (flush_wr) begin
            snap_words_r <= snap_words_r + 1'b1;
            snap_keep_r  <= part_keep;
          end
          if (flush_cut) begin
            snap_cut_r <= 1'b1;
          end
        end
        C_DIV: begin
          // Restoring division for min(255, 8 * qnum / qden)
          div_half_r <= !div_half_r;
          if (!div_half_r) begin
            lo_diff_r   <= lo_sub[DIV_HALF-1:0];
            lo_borrow_r <= lo_sub[DIV_HALF];
          end else begin
            if (div_k_r == 4'd8) begin
              if (div_fits || den_zero_r) begin
                qual_r  <= den_zero_r ? '0 : '1;
                state_r <= C_T0;
              end
            end else if (div_fits) begin
              rem_r                <= div_diff;
              qual_r[div_k_r[2:0]] <= 1'b1;
            end
            den_sh_r <= den_sh_r >> 1;
            div_k_r  <= div_k_r - 1'b1;
            if (div_k_r == 4'd0) begin
              state_r <= C_T0;
            end
          end
        end
        C_T0: state_r <= C_T1;
        C_T1: state_r <= C_T2;
        C_T2: state_r <= C_T3;
        C_T3: state_r <= C_IDLE;
      endcase
    end
  end

  // Packer registers restart at every reservation and at every close
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_reserve || accept) begin
      word_r      <= '0;
      lanes_r     <= '0;
      words_r     <= '0;
      last_keep_r <= '0;
      cut_r       <= 1'b0;
    end else if (i_oct_valid) begin
      word_r  <= pack_full ? '0 : word_nxt;
      lanes_r <= lanes_r + 1'b1;
      if (pack_wr) begin
        words_r     <= words_r + 1'b1;
        last_keep_r <= 4'hF;
      end
      if (pack_cut) begin
        cut_r <= 1'b1;
      end
    end
  end

  assign o_cut = pack_cut || flush_cut;

  // ===========================================================================
  // Buffer RAM
  // ===========================================================================
  logic        wr_en;
  logic [31:0] wr_data;
  logic        rd_en;
  logic [31:0] rd_data;

  assign wr_en   = pack_wr || flush_wr || tr_wr;
  assign wr_data = pack_wr ? word_nxt : (flush_wr ? snap_word_r : tr_data);

  mub_ram_1r1w #(
      .DEPTH(BUF_DEPTH),
      .WIDTH(32)
  ) u_ram (
      .i_clk    (i_clk),
      .i_wr_en  (wr_en && i_rst_n),
      .i_wr_addr(wr_ptr_r[BUF_AW-1:0]),
      .i_wr_data(wr_data),
      .i_rd_en  (rd_en && i_rst_n),
      .i_rd_addr(rd_ptr_r[BUF_AW-1:0]),
      .o_rd_data(rd_data)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r     <= '0;
      resv_words_r <= '0;
      resv_pkts_r  <= '0;
    end else begin
      if (wr_en) begin
        wr_ptr_r <= wr_ptr_r + 1'b1;
      end
      resv_words_r <= resv_words_r + (i_reserve ? 4'(TRAILER_WORDS) : 4'd0) - 4'(tr_wr);
      resv_pkts_r  <= resv_pkts_r + 2'(i_reserve) - 2'(state_r == C_T3);
    end
  end

  // ===========================================================================
  // Packet descriptors
  // ===========================================================================
  desc_s               desc_r    [DESC_DEPTH];
  logic  [DESC_AW-1:0] desc_wr_r;
  logic  [DESC_AW-1:0] desc_rd_r;
  logic                desc_push;
  logic                desc_pop;
  desc_s               desc_in;

  assign desc_push = (state_r == C_T3);

  always_comb begin
    desc_in            = '0;
    desc_in.data_words = snap_words_r;
    desc_in.last_keep  = snap_keep_r;
    desc_in.user       = (flags_out != '0);
  end

  always_ff @(posedge i_clk) begin
    if (desc_push) begin
      desc_r[desc_wr_r] <= desc_in;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      desc_wr_r  <= '0;
      desc_rd_r  <= '0;
      desc_cnt_r <= '0;
    end else begin
      if (desc_push) begin
        desc_wr_r <= desc_wr_r + 1'b1;
      end
      if (desc_pop) begin
        desc_rd_r <= desc_rd_r + 1'b1;
      end
      desc_cnt_r <= desc_cnt_r + (DESC_AW + 1)'(desc_push) - (DESC_AW + 1)'(desc_pop);
    end
  end

  assign o_frame_done = desc_push;
  assign o_done_gen   = tr_r.gen;
  assign o_done_tr    = tr_r;

  // ===========================================================================
  // Reader with a two-beat output stage
  // ===========================================================================
  typedef struct packed {
    logic [31:0] data;
    logic [3:0]  keep;
    logic        last;
    logic        user;
  } beat_s;

  logic               rd_active_r;
  logic  [BUF_AW-1:0] data_left_r;
  logic  [       2:0] tr_left_r;
  logic  [       3:0] rd_keep_r;
  logic               rd_user_r;
  logic               pend_r;
  beat_s              pend_meta_r;
  beat_s              out_r       [OUT_DEPTH];
  logic               out_rd_r;
  logic               out_wr_r;
  logic  [       1:0] out_cnt_r;
  logic               pop;
  beat_s              meta;
  beat_s              beat_in;
  desc_s              head;

  assign head     = desc_r[desc_rd_r];
  assign desc_pop = !rd_active_r && (desc_cnt_r != '0);
  assign pop      = o_rx_tvalid && i_rx_tready;
  assign rd_en    = rd_active_r && ((3'(out_cnt_r) + 3'(pend_r) - 3'(pop)) < OUT_SLOTS);

  always_comb begin
    meta      = '0;
    meta.keep = (data_left_r == ONE_WORD) ? rd_keep_r : 4'hF;
    meta.last = (data_left_r == '0) && (tr_left_r == 3'd1);
    meta.user = meta.last && rd_user_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_ptr_r    <= '0;
      rd_active_r <= 1'b0;
      data_left_r <= '0;
      tr_left_r   <= '0;
      rd_keep_r   <= '0;
      rd_user_r   <= 1'b0;
      pend_r      <= 1'b0;
      pend_meta_r <= '0;
    end else begin
      pend_r <= rd_en;
      if (rd_en) begin
        pend_meta_r <= meta;
        rd_ptr_r    <= rd_ptr_r + 1'b1;
        if (data_left_r != '0) begin
          data_left_r <= data_left_r - 1'b1;
        end else begin
          tr_left_r <= tr_left_r - 1'b1;
          if (tr_left_r == 3'd1) begin
            rd_active_r <= 1'b0;
          end
        end
      end
      if (desc_pop) begin
        rd_active_r <= 1'b1;
        data_left_r <= head.data_words;
        tr_left_r   <= 3'(TRAILER_WORDS);
        rd_keep_r   <= head.last_keep;
        rd_user_r   <= head.user;
      end
    end
  end

  always_comb begin
    beat_in      = pend_meta_r;
    beat_in.data = rd_data;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_r[0]  <= '0;
      out_r[1]  <= '0;
      out_rd_r  <= 1'b0;
      out_wr_r  <= 1'b0;
      out_cnt_r <= '0;
    end else begin
      if (pend_r) begin
        out_r[out_wr_r] <= beat_in;
        out_wr_r        <= !out_wr_r;
      end
      if (pop) begin
        out_rd_r <= !out_rd_r;
      end
      out_cnt_r <= out_cnt_r + 2'(pend_r) - 2'(pop);
    end
  end

  // Gated by the reset itself so that no beat is offered in its first clock
  assign o_rx_tvalid = i_rst_n && (out_cnt_r != '0);
  assign o_rx_tdata  = out_r[out_rd_r].data;
  assign o_rx_tkeep  = out_r[out_rd_r].keep;
  assign o_rx_tlast  = out_r[out_rd_r].last;
  assign o_rx_tuser  = out_r[out_rd_r].user;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  stable_while_stalled_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_rx_tvalid && !i_rx_tready) |=> (o_rx_tvalid && $stable(
      o_rx_tdata
  ) && $stable(
      o_rx_tkeep
  ) && $stable(
      o_rx_tlast
  ) && $stable(
      o_rx_tuser
  )));

  no_buffer_overflow_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_en |-> (used < BUF_WORDS));

  out_queue_bound_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 3'(out_cnt_r) <= OUT_SLOTS);

  desc_bound_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    desc_push |-> (desc_cnt_r < DESC_SLOTS) || desc_pop);

  reserve_granted_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_reserve |-> o_can_reserve);

  single_writer_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0({pack_wr, flush_wr, tr_wr}));

  trailer_reserved_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tr_wr |-> (resv_words_r != '0));

  tvalid_low_in_reset_a :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_rx_tvalid);

endmodule
