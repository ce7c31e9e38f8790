// =============================================================================
// mub_tx.sv : transmit path from packet FIFO to DAC lanes
// =============================================================================

module mub_tx
  import mub_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Settings and commands
    // Only rate, MAC header length, N_rep and the STS settings of the bank are
    // used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  mub_cfg_s     i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  mub_sts_key_s i_sts,
    input  mub_tx_cmd_s  i_cmd,
    output mub_tx_stat_s o_stat,

    // Packet stream
    input  logic        i_tx_tvalid,
    output logic        o_tx_tready,
    input  logic [31:0] i_tx_tdata,
    input  logic [ 3:0] i_tx_tkeep,
    input  logic        i_tx_tlast,

    // DAC port
    output logic [LANES-1:0]            o_dac_valid,
    output logic [LANES-1:0][DAC_W-1:0] o_dac_re,
    output logic [LANES-1:0][DAC_W-1:0] o_dac_im
);

  // ===========================================================================
  // Constants
  // ===========================================================================
  localparam int FIFO_WORDS = 512;
  localparam int LEN_DEPTH = 512;

  localparam logic [10:0] PAYLOAD_LIMIT = 11'($unsigned(PAYLOAD_MAX));

  // ===========================================================================
  // Unit signals
  // ===========================================================================
  logic                               head_valid;
  logic        [     10:0]            head_octets;
  logic                               head_oversize;
  logic                               fifo_pop;
  logic                               frame_begin;
  logic                               frame_end;
  logic                               octet_valid;
  logic        [      7:0]            octet;
  logic                               octet_take;

  logic                               blk_hdr;
  logic                               blk_final;
  logic                               sym_valid;
  logic        [      6:0]            sym_idx;
  logic                               sym_last;
  logic signed [      8:0]            sym_re;
  logic signed [      8:0]            sym_im;

  logic                               v_we;
  logic        [      2:0]            v_g;
  logic        [      1:0]            v_pos;
  logic        [      1:0]            v_sub;
  logic signed [      5:0]            v_re;
  logic signed [      5:0]            v_im;
  logic                               ccdm_done;

  logic                               read_data_a;
  logic        [      9:0]            read_blk_a;
  logic                               read_data_b;
  logic        [      9:0]            read_blk_b;
  logic                               spread_done;
  logic        [      1:0]            sts_valid;
  logic        [      1:0]            sts_chip;
  logic        [      1:0]            sts_take;
  logic                               sts_underrun;
  logic                               sts_busy;
  logic        [LANES-1:0]            dac_valid;
  logic        [LANES-1:0][DAC_W-1:0] dac_re;
  logic        [LANES-1:0][DAC_W-1:0] dac_im;

  // ===========================================================================
  // Command decode
  // ===========================================================================
  logic                               busy_r;
  logic                               can_start;
  logic                               start_cmd;
  logic                               drop_cmd;
  logic        [     10:0]            pay_octets;
  logic                               too_short;
  logic                               too_long;
  logic                               bad_len;
  logic                               start_ok;
  logic                               sts_start;
  logic                               data_start;
  logic                               abort_now;

  // An STS frame carries no packet, so it never reads, pops or frees an entry
  assign can_start  = !busy_r || spread_done;
  assign start_cmd  = i_cmd.start && !i_cmd.abort && can_start;
  assign drop_cmd   = i_cmd.drop && !i_cmd.start && !i_cmd.abort;
  assign sts_start  = start_cmd && i_cfg.sts_mode;
  assign data_start = start_cmd && !i_cfg.sts_mode;
  assign pay_octets = head_octets - 11'(i_cfg.mhr_len);
  assign too_short  = head_octets < 11'(i_cfg.mhr_len);
  assign too_long   = pay_octets > PAYLOAD_LIMIT;
  assign bad_len    = head_oversize || too_short || too_long;
  assign start_ok   = (data_start && head_valid && !bad_len) || (sts_start && i_sts.ok);
  assign abort_now  = i_cmd.abort && busy_r && !spread_done;

  assign fifo_pop    = head_valid && (data_start || drop_cmd);
  assign frame_begin = start_ok && !i_cfg.sts_mode;
  assign frame_end   = abort_now || spread_done;

  // ===========================================================================
  // Status
  // ===========================================================================
  logic                  result_valid_r;
  mub_tx_result_e        result_r;
  logic           [10:0] octets_r;
  logic                  aborted_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      result_valid_r <= 1'b0;
      result_r       <= TXR_OK;
      octets_r       <= '0;
      aborted_r      <= 1'b0;
      busy_r         <= 1'b0;
    end else begin
      result_valid_r <= start_cmd || drop_cmd;
      aborted_r      <= abort_now;
      if (sts_start) begin
        octets_r <= '0;
        result_r <= i_sts.ok ? TXR_OK : TXR_BAD_LEN;
      end else if (start_cmd || drop_cmd) begin
        octets_r <= head_valid ? head_octets : '0;
        if (!head_valid) begin
          result_r <= TXR_NO_PACKET;
        end else if (drop_cmd) begin
          result_r <= TXR_DROPPED;
        end else if (bad_len) begin
          result_r <= TXR_BAD_LEN;
        end else begin
          result_r <= TXR_OK;
        end
      end
      if (start_ok) begin
        busy_r <= 1'b1;
      end else if (frame_end) begin
        busy_r <= 1'b0;
      end
    end
  end

  always_comb begin
    o_stat              = '0;
    o_stat.pkt_ready    = head_valid;
    o_stat.busy         = busy_r;
    o_stat.result_valid = result_valid_r;
    o_stat.result       = result_r;
    o_stat.octets       = octets_r;
    o_stat.done         = spread_done;
    o_stat.aborted      = aborted_r;
  end

  // ===========================================================================
  // Frame settings
  // ===========================================================================
  logic             launch_r;
  logic             sts_r;
  logic      [ 1:0] sts_seg_r;
  mub_rate_e        rate_r;
  logic      [ 4:0] mhr_r;
  logic      [10:0] pay_r;
  logic      [ 7:0] nrep_r;
  logic      [ 1:0] lane_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      launch_r  <= 1'b0;
      sts_r     <= 1'b0;
      sts_seg_r <= '0;
      rate_r    <= RATE_BPSK_P4;
      mhr_r     <= '0;
      pay_r     <= '0;
      nrep_r    <= '0;
      lane_r    <= '0;
    end else begin
      launch_r <= start_ok;
      if (start_ok) begin
        sts_r     <= i_cfg.sts_mode;
        sts_seg_r <= i_cfg.sts_seg;
        rate_r    <= mub_rate_e'(i_cfg.rate);
        mhr_r     <= i_cfg.mhr_len;
        pay_r     <= pay_octets;
        nrep_r    <= i_cfg.n_rep;
        lane_r    <= i_cmd.lane;
      end
    end
  end

  // ===========================================================================
  // Block scheduling
  // ===========================================================================
  logic       build_run_r;
  logic       building_r;
  logic       build_final_r;
  logic       build_buf_r;
  logic [9:0] blk_cnt_r;
  logic [9:0] ready_cnt_r;
  logic       buffer_free;
  logic       go;
  logic       launch_data;

  assign launch_data = launch_r && !sts_r;

  assign buffer_free = (blk_cnt_r < 10'd2) || (read_data_a && (read_blk_a >= blk_cnt_r - 10'd1));
  assign go = build_run_r && !building_r && !build_final_r && !launch_r && buffer_free;

  // Every launch clears the block state, or an STS frame started in the
  // clock of a data frame's done would take that frame's length
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || abort_now) begin
      build_run_r   <= 1'b0;
      building_r    <= 1'b0;
      build_final_r <= 1'b0;
      build_buf_r   <= 1'b0;
      blk_cnt_r     <= '0;
      ready_cnt_r   <= '0;
    end else if (launch_r) begin
      build_run_r   <= !sts_r;
      building_r    <= 1'b0;
      build_final_r <= 1'b0;
      build_buf_r   <= 1'b0;
      blk_cnt_r     <= '0;
      ready_cnt_r   <= '0;
    end else begin
      if (spread_done) begin
        build_run_r <= 1'b0;
      end
      if (go) begin
        building_r  <= 1'b1;
        build_buf_r <= blk_cnt_r[0];
        blk_cnt_r   <= blk_cnt_r + 1'b1;
      end
      if (ccdm_done) begin
        building_r  <= 1'b0;
        ready_cnt_r <= ready_cnt_r + 1'b1;
        if (blk_final) begin
          build_final_r <= 1'b1;
        end
      end
    end
  end

  // Block prespreading and gain
  logic [1:0] p_shift;
  logic [6:0] gain;

  always_comb begin
    p_shift = 2'd2;
    gain    = 7'(CCDM_GAIN_P4);
    if (!blk_hdr) begin
      case (rate_r)
        RATE_BPSK_P4: begin
          p_shift = 2'd2;
          gain    = 7'(CCDM_GAIN_P4);
        end
        RATE_BPSK_P2: begin
          p_shift = 2'd1;
          gain    = 7'(CCDM_GAIN_P2);
        end
        RATE_BPSK, RATE_QPSK, RATE_QAM16, RATE_QAM64: begin
          p_shift = 2'd0;
          gain    = 7'(CCDM_GAIN_P1);
        end
        default: begin
          p_shift = 2'd2;
          gain    = 7'(CCDM_GAIN_P4);
        end
      endcase
    end
  end

  // ===========================================================================
  // Units
  // ===========================================================================
  mub_tx_fifo #(
      .DEPTH    (FIFO_WORDS),
      .LEN_DEPTH(LEN_DEPTH)
  ) u_fifo (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_tvalid       (i_tx_tvalid),
      .o_tready       (o_tx_tready),
      .i_tdata        (i_tx_tdata),
      .i_tkeep        (i_tx_tkeep),
      .i_tlast        (i_tx_tlast),
      .o_head_valid   (head_valid),
      .o_head_octets  (head_octets),
      .o_head_oversize(head_oversize),
      .i_pop          (fifo_pop),
      .i_frame_begin  (frame_begin),
      .i_frame_end    (frame_end),
      .o_octet_valid  (octet_valid),
      .o_octet        (octet),
      .i_octet_take   (octet_take)
  );

  mub_tx_bits u_bits (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_flush      (abort_now),
      .i_frame_start(launch_data),
      .i_rate       (rate_r),
      .i_mhr_len    (mhr_r),
      .i_pay_len    (pay_r),
      .i_go         (go),
      .o_blk_hdr    (blk_hdr),
      .o_final      (blk_final),
      .i_octet_valid(octet_valid),
      .i_octet      (octet),
      .o_octet_take (octet_take),
      .o_sym_valid  (sym_valid),
      .o_sym_idx    (sym_idx),
      .o_sym_last   (sym_last),
      .o_sym_re     (sym_re),
      .o_sym_im     (sym_im)
  );

  mub_tx_ccdm u_ccdm (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_flush    (abort_now),
      .i_sym_valid(sym_valid),
      .i_sym_idx  (sym_idx),
      .i_sym_last (sym_last),
      .i_sym_re   (sym_re),
      .i_sym_im   (sym_im),
      .i_p_shift  (p_shift),
      .i_gain     (gain),
      .o_v_we     (v_we),
      .o_v_g      (v_g),
      .o_v_pos    (v_pos),
      .o_v_sub    (v_sub),
      .o_v_re     (v_re),
      .o_v_im     (v_im),
      .o_done     (ccdm_done)
  );

  mub_tx_spread u_spread (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_abort       (abort_now),
      .i_launch      (launch_r),
      .i_lane        (lane_r),
      .i_nrep        (nrep_r),
      .i_blocks_valid(build_final_r),
      .i_blocks      (blk_cnt_r),
      .i_sts         (sts_r),
      .i_sts_seg     (sts_seg_r),
      .i_sts_valid   (sts_valid),
      .i_sts_chip    (sts_chip),
      .o_sts_take    (sts_take),
      .i_v_we        (v_we),
      .i_v_buf       (build_buf_r),
      .i_v_g         (v_g),
      .i_v_pos       (v_pos),
      .i_v_sub       (v_sub),
      .i_v_re        (v_re),
      .i_v_im        (v_im),
      .o_read_data_a (read_data_a),
      .o_read_blk_a  (read_blk_a),
      .o_read_data_b (read_data_b),
      .o_read_blk_b  (read_blk_b),
      .o_dac_valid   (dac_valid),
      .o_dac_re      (dac_re),
      .o_dac_im      (dac_im),
      .o_done        (spread_done)
  );

  // The key and V are read in the clock of the start command
  mub_sts_gen u_sts_gen (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_start   (sts_start && i_sts.ok),
      .i_stop    (abort_now),
      .i_sts     (i_sts),
      .i_seg     (i_cfg.sts_seg),
      .o_valid   (sts_valid),
      .o_chip    (sts_chip),
      .i_take    (sts_take),
      .o_underrun(sts_underrun),
      .o_busy    (sts_busy)
  );

  // The DAC bus is gated by the reset input, so it is idle from the clock in
  // which reset falls and not only from the next edge.
  always_comb begin
    o_dac_valid = dac_valid;
    o_dac_re    = dac_re;
    o_dac_im    = dac_im;
    if (!i_rst_n) begin
      o_dac_valid = '0;
      o_dac_re    = '0;
      o_dac_im    = '0;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_no_ready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_tx_tready);

  a_block_built_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    read_data_a |-> (read_blk_a < ready_cnt_r));

  a_block_built_b :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    read_data_b |-> (read_blk_b < ready_cnt_r));

  a_start_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cmd.start |-> can_start);

  a_done_ends_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) spread_done |-> busy_r);

  a_one_ending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_stat.done && o_stat.aborted));

  a_dac_idle_when_not_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !busy_r |-> (o_dac_valid == '0));

  a_sts_no_blocks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    sts_r && !launch_r |-> !build_run_r && !build_final_r && !building_r);

  a_sts_no_underrun :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !sts_underrun);

  a_sts_idle_after_abort :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) aborted_r |-> !sts_busy);

  a_sts_ends_with_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) spread_done && sts_r |-> !sts_busy);

  a_dac_idle_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> (o_dac_valid == '0));
`endif

endmodule
