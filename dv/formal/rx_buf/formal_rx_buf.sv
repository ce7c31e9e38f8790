// =============================================================================
// formal_rx_buf.sv : RX buffer reserve, order and stream proof
// =============================================================================

module formal_rx_buf
  import mub_rx_pkg::*;
(
    input logic                  i_clk,
    input logic                  reserve,
    input logic                  oct_valid,
    input logic     [       7:0] oct,
    input logic                  close,
    input trailer_s              trailer,
    input logic     [QSUM_W-1:0] qnum,
    input logic     [QDEN_W-1:0] qden,
    input logic                  tready
);

  localparam int CLOSE_BOUND = 24;

  // ===========================================================================
  // Reset
  // ===========================================================================
  logic init_r = 1'b1;
  logic rst_n;

  always_ff @(posedge i_clk) init_r <= 1'b0;

  assign rst_n = !init_r;

  logic        can_reserve;
  logic        close_ready;
  logic        cut;
  logic        frame_done;
  logic [ 7:0] done_gen;
  trailer_s    done_tr;
  logic        tvalid;
  logic [31:0] tdata;
  logic [ 3:0] tkeep;
  logic        tlast;
  logic        tuser;

  mub_rx_buf dut (
      .i_clk        (i_clk),
      .i_rst_n      (rst_n),
      .i_reserve    (reserve),
      .o_can_reserve(can_reserve),
      .i_oct_valid  (oct_valid),
      .i_oct        (oct),
      .i_close      (close),
      .i_trailer    (trailer),
      .i_qnum       (qnum),
      .i_qden       (qden),
      .o_close_ready(close_ready),
      .o_cut        (cut),
      .o_frame_done (frame_done),
      .o_done_gen   (done_gen),
      .o_done_tr    (done_tr),
      .o_rx_tvalid  (tvalid),
      .i_rx_tready  (tready),
      .o_rx_tdata   (tdata),
      .o_rx_tkeep   (tkeep),
      .o_rx_tlast   (tlast),
      .o_rx_tuser   (tuser)
  );

  // ===========================================================================
  // Frame side model
  // ===========================================================================
  logic        open_r;
  logic        pending_r;
  logic [31:0] in_frame_r;
  logic [13:0] in_octets_r;
  logic [31:0] queued_r;
  logic [ 5:0] close_age_r;
  logic        accept;

  assign accept = close && close_ready;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      open_r      <= 1'b0;
      pending_r   <= 1'b0;
      in_frame_r  <= '0;
      in_octets_r <= '0;
      queued_r    <= '0;
      close_age_r <= '0;
    end else begin
      if (reserve) begin
        open_r      <= 1'b1;
        in_octets_r <= '0;
      end
      if (oct_valid) begin
        in_octets_r <= in_octets_r + 1'b1;
      end
      if (close && !pending_r) begin
        open_r <= 1'b0;
      end
      pending_r <= close && !accept;
      if (accept) begin
        in_frame_r <= in_frame_r + 1'b1;
      end
      if (frame_done) begin
        queued_r <= queued_r + 1'b1;
      end
      if (accept) begin
        close_age_r <= 6'd1;
      end else if (close_age_r != '0) begin
        close_age_r <= frame_done ? '0 : close_age_r + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Assumptions from the decoder
  // ===========================================================================
  // Octets carry the low bits of their frame number and octet index, and the
  // trailer carries the frame number and octet count, so the stream shows
  // which frame each beat belongs to. An STS frame's angle takes the place
  // of the payload length in word 3, so it carries the count too. Outside the close proof a zero quality
  // denominator takes the divider's short exit, which keeps the bounded search
  // deep enough for two packets. The closer must be idle when an octet
  // arrives, because a payload word and a trailer word share the write port.
  // The decoder keeps to this, as a frame's first octet follows its
  // reservation by at least one CCDM block.
  always_comb begin
    if (!rst_n) assume (!reserve && !oct_valid && !close);
    if (reserve) assume (!open_r && !pending_r && !close && can_reserve);
    if (oct_valid) assume (open_r && !reserve && !close && close_ready);
    if (oct_valid) assume (oct == {in_frame_r[3:0], in_octets_r[3:0]});
    if (pending_r) assume (close);
    if (close) begin
      assume (open_r || pending_r);
`ifndef FORMAL_CLOSE
      assume (qden == '0);
`endif
      assume (trailer.ts[31:0] == in_frame_r);
      assume (trailer.payload_len == in_octets_r);
      assume (!trailer.sts || trailer.aoa.angle == 16'(in_octets_r));
      assume (trailer.fp_offset == ~in_frame_r[15:0]);
      assume (trailer.flags[FLAG_CUT] == 1'b0);
    end
  end

  // ===========================================================================
  // Stream side model
  // ===========================================================================
  logic [31:0]       out_pkt_r;
  logic [13:0]       out_octets_r;
  logic [ 2:0]       held_r;
  logic [ 3:0][31:0] hist_data_r;
  logic [ 3:0][ 3:0] hist_keep_r;
  logic              stall_r;
  logic [31:0]       stall_data_r;
  logic [ 3:0]       stall_keep_r;
  logic              stall_last_r;
  logic              stall_user_r;
  logic              beat;
  logic              retire;
  logic [31:0]       old_data;
  logic [ 3:0]       old_keep;
  logic [ 2:0]       old_count;
  logic              old_keep_ok;
  logic              old_bytes_ok;
  logic [ 2:0]       stall_clocks_r;

  assign beat = tvalid && tready;
  // The oldest of four held beats is known to be data once a fifth arrives
  assign retire = beat && !tlast && (held_r == 3'd4);
  assign old_data = hist_data_r[3];
  assign old_keep = hist_keep_r[3];

  always_comb begin
    old_count   = 3'd4;
    old_keep_ok = 1'b1;
    case (old_keep)
      4'b0001: old_count = 3'd1;
      4'b0011: old_count = 3'd2;
      4'b0111: old_count = 3'd3;
      4'b1111: old_count = 3'd4;
      default: old_keep_ok = 1'b0;
    endcase
    old_bytes_ok = 1'b1;
    for (int b = 0; b < 4; b++) begin
      if (b < int'(old_count)) begin
        if (old_data[8*b+:8] != {out_pkt_r[3:0], 4'(out_octets_r + 14'(b))}) old_bytes_ok = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      out_pkt_r      <= '0;
      out_octets_r   <= '0;
      held_r         <= '0;
      stall_r        <= 1'b0;
      stall_clocks_r <= '0;
    end else begin
      stall_r      <= tvalid && !tready;
      stall_data_r <= tdata;
      stall_keep_r <= tkeep;
      stall_last_r <= tlast;
      stall_user_r <= tuser;
      if (beat) begin
        hist_data_r[0] <= tdata;
        hist_keep_r[0] <= tkeep;
        for (int i = 1; i < 4; i++) begin
          hist_data_r[i] <= hist_data_r[i-1];
          hist_keep_r[i] <= hist_keep_r[i-1];
        end
        if (tlast) begin
          out_pkt_r    <= out_pkt_r + 1'b1;
          out_octets_r <= '0;
          held_r       <= '0;
        end else begin
          if (held_r != 3'd4) held_r <= held_r + 1'b1;
          if (retire) out_octets_r <= out_octets_r + 14'(old_count);
        end
      end
      // Cycles with a queued packet, TREADY high and nothing offered
      if (tready && !tvalid && (dut.desc_cnt_r != '0 || dut.rd_active_r)) begin
        stall_clocks_r <= stall_clocks_r + 1'b1;
      end else begin
        stall_clocks_r <= '0;
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
`ifdef FORMAL_SPACE
  // Unbounded proof of the trailer reserve. The words between the read and
  // write pointers are laid out as the reader's packet, the queued packets in
  // descriptor order, the closer's packet and the packer's words. Each queued
  // packet's end pointer is kept in the harness so that every invariant
  // compares neighbours only, because a sum over the queue window does not
  // close in reasonable time.
  localparam int PTR_W = BUF_PTR_W;

  logic [PTR_W-1:0] end_r           [DESC_DEPTH];
  logic [      3:0] trailer_written;
  logic [PTR_W-1:0] closer_words;
  logic [PTR_W-1:0] reader_words;
  logic [PTR_W-1:0] reader_end;
  logic [PTR_W-1:0] closer_start;
  logic [PTR_W-1:0] last_end;
  logic [      2:0] slot_rank       [DESC_DEPTH];
  logic             slot_queued     [DESC_DEPTH];
  logic [PTR_W-1:0] slot_start      [DESC_DEPTH];

  function automatic logic [PTR_W-1:0] ahead(input logic [PTR_W-1:0] pointer);
    return pointer - dut.rd_ptr_r;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      for (int j = 0; j < DESC_DEPTH; j++) end_r[j] <= '0;
    end else if (dut.desc_push) begin
      end_r[dut.desc_wr_r] <= dut.wr_ptr_r + 1'b1;
    end
  end

  always_comb begin
    case (dut.state_r)
      3'd4:    trailer_written = 4'd1;
      3'd5:    trailer_written = 4'd2;
      3'd6:    trailer_written = 4'd3;
      default: trailer_written = 4'd0;
    endcase
  end

  // Packet boundaries
  always_comb begin
    closer_words = (dut.state_r == 3'd0) ? '0 : PTR_W'(dut.snap_words_r) + PTR_W'(trailer_written);
    reader_words = PTR_W'(dut.data_left_r) + PTR_W'(dut.tr_left_r);
    reader_end   = dut.rd_ptr_r + reader_words;
    last_end     = '0;
    for (int j = 0; j < DESC_DEPTH; j++) begin
      if (3'(j) == dut.desc_wr_r - 1'b1) last_end = end_r[j];
    end
    closer_start = (dut.desc_cnt_r == '0) ? reader_end : last_end;
    for (int j = 0; j < DESC_DEPTH; j++) begin
      slot_rank[j]   = 3'(j) - dut.desc_rd_r;
      slot_queued[j] = 4'(slot_rank[j]) < dut.desc_cnt_r;
      slot_start[j]  = (slot_rank[j] == '0) ? reader_end : end_r[(j+DESC_DEPTH-1)%DESC_DEPTH];
    end
  end

  // Each invariant carries the name of its part. A full run asserts them all,
  // and the solver does not finish that. The proof script runs one part at a
  // time instead, asserting its own invariants and assuming those of the other
  // parts one clock late, that is, in the clock before the step. Every part
  // passing makes the whole set inductive, because a first violation would be
  // a step that one part's run covers.
  always_comb begin
    if (rst_n) begin
      // Reserve, packer and closer
      (* space_part = "reserve" *) assert (11'(dut.used) + 11'(dut.resv_words_r) <= 11'(BUF_DEPTH));
      (* space_part = "reserve" *) assert (2'(open_r) + 2'(pending_r) + 2'(dut.state_r != 3'd0) == dut.resv_pkts_r);
      (* space_part = "reserve" *) assert (dut.resv_words_r == {dut.resv_pkts_r, 2'b00} - trailer_written);
      (* space_part = "reserve" *) assert (dut.state_r <= 3'd6);
      (* space_part = "reserve" *) assert (!(open_r && pending_r));
      (* space_part = "reserve" *) assert (open_r || pending_r || dut.words_r == '0);
      (* space_part = "reserve" *) assert (dut.state_r == 3'd0 || dut.words_r == '0);
      (* space_part = "reserve" *) assert (dut.wr_ptr_r - closer_start == closer_words + PTR_W'(dut.words_r));
      (* space_part = "reserve" *) assert (ahead(closer_start) <= dut.used);
      (* space_part = "reserve" *) assert (5'(dut.desc_cnt_r) + 5'(dut.resv_pkts_r) <= 5'(DESC_DEPTH));
      (* space_part = "reserve" *) assert (dut.desc_wr_r == dut.desc_rd_r + dut.desc_cnt_r[2:0]);

      // Reader
      (* space_part = "reader" *) assert (ahead(reader_end) == reader_words);
      (* space_part = "reader" *) assert (reader_words <= ahead(closer_start));
      if (dut.rd_active_r) begin
        (* space_part = "reader" *) assert (dut.tr_left_r != '0 && dut.tr_left_r <= 3'(TRAILER_WORDS));
        if (dut.data_left_r != '0)
          (* space_part = "reader" *) assert (dut.tr_left_r == 3'(TRAILER_WORDS));
      end else begin
        (* space_part = "reader" *) assert (dut.data_left_r == '0 && dut.tr_left_r == '0);
      end
      if (dut.wr_en && dut.rd_en) begin
        (* space_part = "reader" *) assert (dut.wr_ptr_r[BUF_AW-1:0] != dut.rd_ptr_r[BUF_AW-1:0]);
      end

      // Queued packets, each between its neighbours
      for (int j = 0; j < DESC_DEPTH; j++) begin
        if (slot_queued[j]) begin
          (* space_part = "slot_length" *)
          assert (end_r[j] - slot_start[j] == PTR_W'(dut.desc_r[j].data_words) + PTR_W'(TRAILER_WORDS));
          (* space_part = "slot_order" *) assert (ahead(slot_start[j]) < ahead(end_r[j]));
          (* space_part = "slot_reader" *) assert (ahead(reader_end) < ahead(end_r[j]));
          (* space_part = "slot_closer" *) assert (ahead(end_r[j]) <= ahead(closer_start));
        end
      end
    end
  end
`elsif FORMAL_CLOSE
  // A close leaves its packet queued within the closer's fixed length, with
  // the full quality division
  always_comb begin
    if (rst_n) assert (close_age_r < 6'(CLOSE_BOUND));
  end
`elsif FORMAL_STREAM
  // Unbounded proof of the output stage
  always_comb begin
    if (rst_n) begin
      assert (3'(dut.out_cnt_r) + 3'(dut.pend_r) <= 3'd2);
      assert (dut.out_wr_r == (dut.out_rd_r ^ dut.out_cnt_r[0]));
      if (stall_r) begin
        assert (tvalid);
        assert (tdata == stall_data_r && tkeep == stall_keep_r);
        assert (tlast == stall_last_r && tuser == stall_user_r);
      end
    end
  end
`else
  always_comb begin
    if (rst_n) begin
      // Trailer reserve is never taken by payload
      assert (11'(dut.used) + 11'(dut.resv_words_r) <= 11'(BUF_DEPTH));

      // AXI4-Stream: a stalled beat stays offered and unchanged
      if (stall_r) begin
        assert (tvalid);
        assert (tdata == stall_data_r && tkeep == stall_keep_r);
        assert (tlast == stall_last_r && tuser == stall_user_r);
      end

      // Data beats: whole words of this frame's octets, in order
      if (retire) begin
        assert (old_keep == 4'hF);
        assert (old_bytes_ok);
      end

      // Last beat: the four trailer words of the expected frame
      if (beat && tlast) begin
        assert (held_r >= 3'd3);
        assert (hist_data_r[2] == out_pkt_r);
        assert (tdata[31:16] == ~out_pkt_r[15:0]);
        assert (tuser == (hist_data_r[0][15:0] != '0));
        if (held_r == 3'd4) begin
          assert (old_keep_ok);
          assert (old_bytes_ok);
        end
        if (hist_data_r[0][FLAG_CUT]) begin
          assert (out_octets_r + (held_r == 3'd4 ? 14'(old_count) : 14'd0) <= tdata[13:0]);
        end else begin
          assert (out_octets_r + (held_r == 3'd4 ? 14'(old_count) : 14'd0) == tdata[13:0]);
        end
        assert (out_pkt_r < queued_r);
      end

      // Nothing leaves before its frame is queued
      assert (out_pkt_r <= queued_r);
      assert (queued_r <= in_frame_r);

      // Progress: a close is queued, and a queued packet is offered, in bound
      assert (close_age_r < 6'(CLOSE_BOUND));
      assert (stall_clocks_r < 3'd4);
    end
  end

`endif

endmodule
