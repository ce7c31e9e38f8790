// =============================================================================
// mub_tx_fifo.sv : packet FIFO with length queue
// =============================================================================

module mub_tx_fifo
  import mub_pkg::*;
#(
    parameter int DEPTH     = 512,
    parameter int LEN_DEPTH = 512
) (
    input logic i_clk,
    input logic i_rst_n,

    // Write stream
    input  logic        i_tvalid,
    output logic        o_tready,
    input  logic [31:0] i_tdata,
    input  logic [ 3:0] i_tkeep,
    input  logic        i_tlast,

    // Oldest whole packet
    output logic        o_head_valid,
    output logic [10:0] o_head_octets,
    output logic        o_head_oversize,

    // Packet control
    input logic i_pop,
    input logic i_frame_begin,
    input logic i_frame_end,

    // Octet reader of the frame's packet
    output logic       o_octet_valid,
    output logic [7:0] o_octet,
    input  logic       i_octet_take
);

  // ===========================================================================
  // Widths and types
  // ===========================================================================
  localparam int ADDR_W = $clog2(DEPTH);
  localparam int PTR_W = ADDR_W + 1;
  localparam int LIDX_W = $clog2(LEN_DEPTH);
  localparam int LCNT_W = LIDX_W + 1;
  localparam int OCT_W = 11;

  localparam logic [OCT_W:0] PKT_LIMIT = 12'($unsigned(PACKET_MAX));

  typedef struct packed {
    logic             oversize;
    logic [OCT_W-1:0] octets;
    logic [PTR_W-1:0] words;
  } len_entry_t;

  // ===========================================================================
  // Occupancy
  // ===========================================================================
  logic              ready_r;
  logic [ PTR_W-1:0] wr_ptr_r;
  logic [ PTR_W-1:0] head_ptr_r;
  logic [ PTR_W-1:0] own_ptr_r;
  logic              own_r;
  logic [LCNT_W-1:0] len_count_r;
  logic              discard_r;
  logic [ PTR_W-1:0] rel_ptr;
  logic [ PTR_W-1:0] used;
  logic              full;
  logic              len_full;
  logic [ OCT_W-1:0] wr_count_r;
  logic              at_cut;

  // Words of the frame in progress stay held until the frame ends
  assign rel_ptr  = own_r ? own_ptr_r : head_ptr_r;
  assign used     = wr_ptr_r - rel_ptr;
  assign full     = used[PTR_W-1];
  assign len_full = len_count_r[LCNT_W-1];

  assign at_cut   = (wr_count_r == PKT_LIMIT[OCT_W-1:0]);

  // TREADY is gated by the reset input as well, so no beat is taken at an
  // edge where reset is sampled low. A packet at its cut length takes the
  // rest of its beats without a free word, or a full FIFO would block it for
  // good. The count stays at the cut length while the tail is discarded.
  assign o_tready = ready_r && i_rst_n && !len_full && (at_cut || !full);

  // ===========================================================================
  // Write side
  // ===========================================================================
  logic       [PTR_W-1:0] wr_words_r;
  logic                   beat;
  logic       [      2:0] beat_octets;
  logic       [  OCT_W:0] count_sum;
  logic                   over;
  logic                   wr_en;
  logic                   len_push;
  len_entry_t             len_new;

  assign beat = i_tvalid && o_tready;

  always_comb begin
    beat_octets = 3'd4;
    if (i_tlast) begin
      case (i_tkeep)
        4'b0000: beat_octets = 3'd0;
        4'b0001: beat_octets = 3'd1;
        4'b0011: beat_octets = 3'd2;
        4'b0111: beat_octets = 3'd3;
        default: beat_octets = 3'd4;
      endcase
    end
  end

  assign count_sum = {1'b0, wr_count_r} + {{(OCT_W - 2) {1'b0}}, beat_octets};
  assign over      = discard_r || (count_sum > PKT_LIMIT);
  assign wr_en     = beat && !over && (beat_octets != 3'd0);
  assign len_push  = beat && i_tlast;

  always_comb begin
    len_new.oversize = over;
    len_new.octets   = over ? wr_count_r : count_sum[OCT_W-1:0];
    len_new.words    = wr_words_r + PTR_W'(wr_en);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r    <= 1'b0;
      wr_ptr_r   <= '0;
      wr_count_r <= '0;
      wr_words_r <= '0;
      discard_r  <= 1'b0;
    end else begin
      ready_r <= 1'b1;
      if (wr_en) begin
        wr_ptr_r <= wr_ptr_r + 1'b1;
      end
      if (beat) begin
        if (i_tlast) begin
          wr_count_r <= '0;
          wr_words_r <= '0;
          discard_r  <= 1'b0;
        end else if (over) begin
          discard_r <= 1'b1;
        end else begin
          wr_count_r <= count_sum[OCT_W-1:0];
          wr_words_r <= wr_words_r + 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Length queue
  // ===========================================================================
  // Entries live in a RAM behind a two-entry look-ahead, so the oldest entry
  // is always in flops for the start checks. A push bypasses the RAM when the
  // RAM is empty and the look-ahead has room behind any read in flight. The
  // look-ahead then stays full whenever the RAM holds entries, which keeps the
  // head valid through a pop in every clock.
  localparam int LEN_W = $bits(len_entry_t);

  logic       [LIDX_W-1:0] len_wr_r;
  logic       [LIDX_W-1:0] len_fetch_r;
  logic       [LCNT_W-1:0] len_ram_count_r;
  logic                    len_in_flight_r;
  len_entry_t              look_r          [2];
  logic                    look_head_r;
  logic       [       1:0] look_count_r;
  logic       [ LEN_W-1:0] len_rd_data;
  logic                    len_bypass;
  logic                    len_ram_wr;
  logic                    len_fetch;
  logic       [       1:0] look_kept;
  logic                    look_tail;
  len_entry_t              head;

  assign look_kept = look_count_r - 2'(i_pop) + 2'(len_in_flight_r);
  assign len_bypass = len_push && (len_ram_count_r == '0) && (look_kept < 2'd2);
  assign len_ram_wr = len_push && !len_bypass;
  assign len_fetch = (len_ram_count_r != '0) && (look_kept < 2'd2);
  assign look_tail = look_head_r ^ look_count_r[0];

  assign head = look_r[look_head_r];
  assign o_head_valid = (look_count_r != '0);
  assign o_head_octets = head.octets;
  assign o_head_oversize = head.oversize;

  mub_ram_1r1w #(
      .DEPTH(LEN_DEPTH),
      .WIDTH(LEN_W)
  ) u_len_ram (
      .i_clk    (i_clk),
      .i_wr_en  (len_ram_wr && i_rst_n),
      .i_wr_addr(len_wr_r),
      .i_wr_data(LEN_W'(len_new)),
      .i_rd_en  (len_fetch && i_rst_n),
      .i_rd_addr(len_fetch_r),
      .o_rd_data(len_rd_data)
  );

  // The read in flight is older than a bypassed push, so it takes the first
  // free slot
  always_ff @(posedge i_clk) begin
    if (len_in_flight_r) begin
      look_r[look_tail] <= len_entry_t'(len_rd_data);
    end
    if (len_bypass) begin
      look_r[look_tail^len_in_flight_r] <= len_new;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      len_wr_r        <= '0;
      len_fetch_r     <= '0;
      len_ram_count_r <= '0;
      len_in_flight_r <= 1'b0;
      look_head_r     <= 1'b0;
      look_count_r    <= '0;
      len_count_r     <= '0;
    end else begin
      if (len_ram_wr) begin
        len_wr_r <= len_wr_r + 1'b1;
      end
      if (len_fetch) begin
        len_fetch_r <= len_fetch_r + 1'b1;
      end
      len_ram_count_r <= len_ram_count_r + LCNT_W'(len_ram_wr) - LCNT_W'(len_fetch);
      len_in_flight_r <= len_fetch;
      look_count_r    <= look_kept + 2'(len_bypass);
      if (i_pop) begin
        look_head_r <= !look_head_r;
      end
      len_count_r <= len_count_r + LCNT_W'(len_push) - LCNT_W'(i_pop);
    end
  end

  // ===========================================================================
  // Packet ownership
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_ptr_r <= '0;
      own_ptr_r  <= '0;
      own_r      <= 1'b0;
    end else begin
      if (i_pop) begin
        head_ptr_r <= head_ptr_r + head.words;
      end
      if (i_frame_begin) begin
        own_r     <= 1'b1;
        own_ptr_r <= head_ptr_r;
      end else if (i_frame_end) begin
        own_r <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Packet RAM
  // ===========================================================================
  logic             rd_en;
  logic [PTR_W-1:0] rd_ptr_r;
  logic [     31:0] rd_word;

  mub_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(32)
  ) u_ram (
      .i_clk    (i_clk),
      .i_wr_en  (wr_en && i_rst_n),
      .i_wr_addr(wr_ptr_r[ADDR_W-1:0]),
      .i_wr_data(i_tdata),
      .i_rd_en  (rd_en && i_rst_n),
      .i_rd_addr(rd_ptr_r[ADDR_W-1:0]),
      .o_rd_data(rd_word)
  );

  // ===========================================================================
  // Octet reader
  // ===========================================================================
  // Read words land in a two-entry queue, so the RAM output is registered
  // before any octet logic sees it.
  logic [PTR_W-1:0] rd_end_r;
  logic             reading_r;
  logic             in_flight_r;
  logic [     31:0] word_q_r       [2];
  logic             word_head_r;
  logic [      1:0] word_count_r;
  logic [      1:0] byte_idx_r;
  logic             word_done;
  logic [      1:0] word_count_nxt;

  assign o_octet_valid = (word_count_r != '0);
  assign o_octet = word_q_r[word_head_r][{byte_idx_r, 3'b000}+:8];
  assign word_done = o_octet_valid && i_octet_take && (byte_idx_r == 2'd3);
  assign rd_en = reading_r && (rd_ptr_r != rd_end_r) && ((word_count_r + 2'(in_flight_r)) < 2'd2);

  assign word_count_nxt = word_count_r + 2'(in_flight_r) - 2'(word_done);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_frame_end || i_frame_begin) begin
      reading_r    <= i_rst_n && i_frame_begin;
      rd_ptr_r     <= i_frame_begin ? head_ptr_r : '0;
      rd_end_r     <= i_frame_begin ? head_ptr_r + head.words : '0;
      in_flight_r  <= 1'b0;
      word_head_r  <= 1'b0;
      word_count_r <= '0;
      byte_idx_r   <= '0;
    end else begin
      in_flight_r  <= rd_en;
      word_count_r <= word_count_nxt;
      if (rd_en) begin
        rd_ptr_r <= rd_ptr_r + 1'b1;
      end
      if (in_flight_r) begin
        word_q_r[word_head_r^word_count_r[0]] <= rd_word;
      end
      if (o_octet_valid && i_octet_take) begin
        byte_idx_r <= byte_idx_r + 1'b1;
      end
      if (word_done) begin
        word_head_r <= !word_head_r;
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_no_ready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_tready);

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_en |-> !full);

  a_len_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) len_push |-> !len_full);

  a_len_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> o_head_valid);

  a_look_ahead_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (look_count_r <= 2'd2) && ((look_count_r + 2'(len_in_flight_r)) <= 2'd2));

  a_head_when_buffered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (len_count_r != '0) |-> o_head_valid);

  a_len_count_sum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    len_count_r == len_ram_count_r + LCNT_W'(len_in_flight_r) + LCNT_W'(look_count_r));

  a_read_inside_fifo :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_en |-> ((rd_ptr_r - rel_ptr) < used));

  a_word_queue_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) word_count_nxt <= 2'd2);

  a_take_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_octet_take |-> o_octet_valid);

  a_begin_with_pop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_frame_begin |-> i_pop);
`endif

endmodule
