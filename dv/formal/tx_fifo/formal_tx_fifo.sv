// =============================================================================
// formal_tx_fifo.sv : packet FIFO order, ownership and space proof
// =============================================================================

module formal_tx_fifo (
    input logic        i_clk,
    input logic        tvalid,
    input logic [ 3:0] tkeep,
    input logic        tlast,
    input logic [31:0] tdata,
    input logic        pop,
    input logic        frame_begin,
    input logic        frame_end,
    input logic        octet_take
);

  localparam int DEPTH = 4;
  localparam int LEN_DEPTH = 2;
  localparam int PTR_W = $clog2(DEPTH) + 1;
  localparam int SLOTS = 8;
  localparam int SLOT_W = $clog2(SLOTS);

  // ===========================================================================
  // Reset
  // ===========================================================================
  logic init_r = 1'b1;
  logic up_r = 1'b0;
  logic rst_n;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
    up_r   <= !init_r;
  end

  assign rst_n = !init_r;

  logic        tready;
  logic        head_valid;
  logic [10:0] head_octets;
  logic        head_oversize;
  logic        octet_valid;
  logic [ 7:0] octet;

  mub_tx_fifo #(
      .DEPTH    (DEPTH),
      .LEN_DEPTH(LEN_DEPTH)
  ) dut (
      .i_clk          (i_clk),
      .i_rst_n        (rst_n),
      .i_tvalid       (tvalid),
      .o_tready       (tready),
      .i_tdata        (tdata),
      .i_tkeep        (tkeep),
      .i_tlast        (tlast),
      .o_head_valid   (head_valid),
      .o_head_octets  (head_octets),
      .o_head_oversize(head_oversize),
      .i_pop          (pop),
      .i_frame_begin  (frame_begin),
      .i_frame_end    (frame_end),
      .o_octet_valid  (octet_valid),
      .o_octet        (octet),
      .i_octet_take   (octet_take)
  );

  // ===========================================================================
  // Reference model
  // ===========================================================================
  logic [      7:0]            wr_pkt_r;
  logic [      7:0]            wr_beat_r;
  logic [PTR_W-1:0]            wr_words_r;
  logic [     10:0]            wr_octets_r;
  logic [SLOTS-1:0][PTR_W-1:0] words_of_r;
  logic [SLOTS-1:0][     10:0] octets_of_r;
  logic [      7:0]            pop_pkt_r;
  logic [PTR_W-1:0]            queued_words_r;
  logic [PTR_W-1:0]            frame_words_r;
  logic                        own_open_r;
  logic [      7:0]            own_pkt_r;
  logic [PTR_W-1:0]            own_words_r;
  logic [PTR_W-1:0]            rd_word_r;
  logic [      1:0]            rd_byte_r;
  logic [      2:0]            wait_r;

  logic                        beat;
  logic [      2:0]            beat_octets;
  logic                        word_written;
  logic [PTR_W-1:0]            head_words;
  logic [PTR_W-1:0]            held;
  logic [      7:0]            queued_pkts;
  logic [      7:0]            expected_octet;

  assign beat = tvalid && tready;

  always_comb begin
    beat_octets = 3'd4;
    if (tlast) begin
      case (tkeep)
        4'b0000: beat_octets = 3'd0;
        4'b0001: beat_octets = 3'd1;
        4'b0011: beat_octets = 3'd2;
        4'b0111: beat_octets = 3'd3;
        default: beat_octets = 3'd4;
      endcase
    end
  end

  assign word_written = beat && (beat_octets != 3'd0);
  assign head_words = words_of_r[pop_pkt_r[SLOT_W-1:0]];
  assign held = queued_words_r + (own_open_r ? frame_words_r : '0);
  assign queued_pkts = wr_pkt_r - pop_pkt_r;

  // Byte b of beat w of packet p, so that every octet names its packet and place
  always_comb begin
    case (rd_byte_r)
      2'd0: expected_octet = own_pkt_r;
      2'd1: expected_octet = 8'(rd_word_r);
      2'd2: expected_octet = ~own_pkt_r;
      default: expected_octet = 8'(rd_word_r) ^ 8'h5A;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      wr_pkt_r       <= '0;
      wr_beat_r      <= '0;
      wr_words_r     <= '0;
      wr_octets_r    <= '0;
      pop_pkt_r      <= '0;
      queued_words_r <= '0;
      frame_words_r  <= '0;
      own_open_r     <= 1'b0;
      own_pkt_r      <= '0;
      own_words_r    <= '0;
      rd_word_r      <= '0;
      rd_byte_r      <= '0;
      wait_r         <= '0;
    end else begin
      // Write side
      if (beat) begin
        if (tlast) begin
          wr_pkt_r                          <= wr_pkt_r + 1'b1;
          wr_beat_r                         <= '0;
          wr_words_r                        <= '0;
          wr_octets_r                       <= '0;
          words_of_r[wr_pkt_r[SLOT_W-1:0]]  <= wr_words_r + PTR_W'(word_written);
          octets_of_r[wr_pkt_r[SLOT_W-1:0]] <= wr_octets_r + 11'(beat_octets);
        end else begin
          wr_beat_r   <= wr_beat_r + 1'b1;
          wr_words_r  <= wr_words_r + 1'b1;
          wr_octets_r <= wr_octets_r + 11'(beat_octets);
        end
      end

      // Held words: queued packets plus the frame's own and later dropped ones
      queued_words_r <= queued_words_r + PTR_W'(word_written) - (pop ? head_words : '0);
      if (frame_begin) begin
        frame_words_r <= head_words;
      end else if (own_open_r && !frame_end && pop) begin
        frame_words_r <= frame_words_r + head_words;
      end

      if (pop) begin
        pop_pkt_r <= pop_pkt_r + 1'b1;
      end

      // Frame reader
      if (frame_begin) begin
        own_open_r  <= 1'b1;
        own_pkt_r   <= pop_pkt_r;
        own_words_r <= head_words;
        rd_word_r   <= '0;
        rd_byte_r   <= '0;
      end else begin
        if (frame_end) begin
          own_open_r <= 1'b0;
        end
        if (octet_take) begin
          rd_byte_r <= rd_byte_r + 1'b1;
          if (rd_byte_r == 2'd3) begin
            rd_word_r <= rd_word_r + 1'b1;
          end
        end
      end

      if (own_open_r && !frame_end && !frame_begin && (rd_word_r < own_words_r) && !octet_valid) begin
        wait_r <= wait_r + 1'b1;
      end else begin
        wait_r <= '0;
      end
    end
  end

  // ===========================================================================
  // Assumptions from the transmit path
  // ===========================================================================
  always_comb begin
    if (tvalid) begin
      assume (tdata == {wr_beat_r ^ 8'h5A, ~wr_pkt_r, wr_beat_r, wr_pkt_r});
      if (tlast) begin
        assume (tkeep == 4'b0000 || tkeep == 4'b0001 || tkeep == 4'b0011 || tkeep == 4'b0111
                || tkeep == 4'b1111);
      end else begin
        assume (tkeep == 4'b1111);
      end
    end
    if (!rst_n) begin
      assume (!pop && !frame_begin && !frame_end && !octet_take);
    end
    if (pop) assume (head_valid);
    if (frame_begin) assume (pop && !head_oversize && (!own_open_r || frame_end));
    if (frame_end) assume (own_open_r);
    if (octet_take) assume (octet_valid && own_open_r && !frame_end);
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  always_comb begin
    if (rst_n) begin
      // Length queue: one entry per written packet, oldest first
      assert (queued_pkts <= 8'(LEN_DEPTH));
      assert (head_valid == (queued_pkts != '0));
      if (head_valid) begin
        assert (head_octets == octets_of_r[pop_pkt_r[SLOT_W-1:0]]);
        assert (!head_oversize);
      end

      // Octets only inside a frame, of the owned packet, in order
      if (!own_open_r) assert (!octet_valid);
      if (own_open_r && octet_valid) begin
        assert (rd_word_r < own_words_r);
        assert (octet == expected_octet);
      end

      // The next word is offered within three clocks
      assert (wait_r < 3'd3);
    end
  end

`ifdef FORMAL_SPACE
  // The space checks slow every step of the search, so they run as a
  // separate, shallower proof
  always_comb begin
    if (rst_n) begin
      // The model holds what the FIFO holds, and no word is written over a
      // held one
      assert (dut.used == held);
      assert (held <= PTR_W'(DEPTH));
      assert (PTR_W'(dut.wr_ptr_r - dut.head_ptr_r) == queued_words_r);
      if (word_written) assert (held < PTR_W'(DEPTH));

      // TREADY is low only while full
      if (up_r) assert (tready == ((held < PTR_W'(DEPTH)) && (queued_pkts < 8'(LEN_DEPTH))));
    end
  end
`endif

endmodule
