// =============================================================================
// mub_rx_demap.sv : max-log soft demapper and bit serializer
// =============================================================================

module mub_rx_demap
  import mub_rx_pkg::*;
(
    input  logic  i_clk,
    input  logic  i_rst_n,
    input  logic  i_clear,
    input  dsym_s i_dsym,
    output dbit_s o_bit
);

  localparam int THR_W = AMP_W + 7;
  localparam int MAX_BITS = 6;

  // ===========================================================================
  // Rail magnitudes
  // ===========================================================================
  typedef struct packed {
    logic             valid;
    logic             last;
    map_e             map;
    logic [THR_W-1:0] thr_half;
    logic [AMP_W-1:0] amp;
  } ctl_s;

  ctl_s                    ctl1_r;
  ctl_s                    ctl2_r;
  ctl_s                    ctl3_r;
  ctl_s                    ctl4_r;
  logic signed [LLR_W-1:0] re1_r;
  logic signed [LLR_W-1:0] im1_r;
  logic signed [LLR_W-1:0] abs_re1_r;
  logic signed [LLR_W-1:0] abs_im1_r;
  logic signed [LLR_W-1:0] thr_mid1_r;

  always_ff @(posedge i_clk) begin
    re1_r      <= LLR_W'(i_dsym.re);
    im1_r      <= LLR_W'(i_dsym.im);
    abs_re1_r  <= i_dsym.re[SUM_W-1] ? -LLR_W'(i_dsym.re) : LLR_W'(i_dsym.re);
    abs_im1_r  <= i_dsym.im[SUM_W-1] ? -LLR_W'(i_dsym.im) : LLR_W'(i_dsym.im);
    thr_mid1_r <= signed'(LLR_W'(i_dsym.thr_mid));
  end

  // ===========================================================================
  // Distance to the middle threshold
  // ===========================================================================
  logic signed [LLR_W-1:0] re2_r;
  logic signed [LLR_W-1:0] im2_r;
  logic signed [LLR_W-1:0] mid_re2_r;
  logic signed [LLR_W-1:0] mid_im2_r;

  always_ff @(posedge i_clk) begin
    re2_r     <= re1_r;
    im2_r     <= im1_r;
    mid_re2_r <= thr_mid1_r - abs_re1_r;
    mid_im2_r <= thr_mid1_r - abs_im1_r;
  end

  // ===========================================================================
  // Magnitude of that distance
  // ===========================================================================
  logic signed [LLR_W-1:0] re3_r;
  logic signed [LLR_W-1:0] im3_r;
  logic signed [LLR_W-1:0] mid_re3_r;
  logic signed [LLR_W-1:0] mid_im3_r;
  logic signed [LLR_W-1:0] dist_re3_r;
  logic signed [LLR_W-1:0] dist_im3_r;

  always_ff @(posedge i_clk) begin
    re3_r      <= re2_r;
    im3_r      <= im2_r;
    mid_re3_r  <= mid_re2_r;
    mid_im3_r  <= mid_im2_r;
    dist_re3_r <= mid_re2_r[LLR_W-1] ? -mid_re2_r : mid_re2_r;
    dist_im3_r <= mid_im2_r[LLR_W-1] ? -mid_im2_r : mid_im2_r;
  end

  // ===========================================================================
  // LLRs in transmit order
  // ===========================================================================
  logic signed [LLR_W-1:0] llr4_r[MAX_BITS];
  logic signed [LLR_W-1:0] inner_re;
  logic signed [LLR_W-1:0] inner_im;

  assign inner_re = dist_re3_r - signed'(LLR_W'(ctl3_r.thr_half));
  assign inner_im = dist_im3_r - signed'(LLR_W'(ctl3_r.thr_half));

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < MAX_BITS; b++) begin
      llr4_r[b] <= '0;
    end
    case (ctl3_r.map)
      MAP_BPSK: begin
        llr4_r[0] <= re3_r;
      end
      MAP_QPSK: begin
        llr4_r[0] <= re3_r;
        llr4_r[1] <= im3_r;
      end
      MAP_QAM16: begin
        llr4_r[0] <= re3_r;
        llr4_r[1] <= mid_re3_r;
        llr4_r[2] <= im3_r;
        llr4_r[3] <= mid_im3_r;
      end
      MAP_QAM64: begin
        llr4_r[0] <= re3_r;
        llr4_r[1] <= mid_re3_r;
        llr4_r[2] <= inner_re;
        llr4_r[3] <= im3_r;
        llr4_r[4] <= mid_im3_r;
        llr4_r[5] <= inner_im;
      end
    endcase
  end

  // ===========================================================================
  // Bit decisions and LLR magnitudes
  // ===========================================================================
  logic [ MAX_BITS-1:0] bits5_r;
  logic [LLR_MAG_W-1:0] mag5_r  [MAX_BITS];

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < MAX_BITS; b++) begin
      bits5_r[b] <= llr4_r[b][LLR_W-1];
      mag5_r[b]  <= LLR_MAG_W'(unsigned'(llr4_r[b][LLR_W-1] ? -llr4_r[b] : llr4_r[b]));
    end
  end

  // ===========================================================================
  // Control pipeline
  // ===========================================================================
  ctl_s ctl_in;
  // Thresholds are spent before the last stage
  /* verilator lint_off UNUSEDSIGNAL */
  ctl_s ctl5_r;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    ctl_in          = '0;
    ctl_in.valid    = i_dsym.valid;
    ctl_in.last     = i_dsym.last;
    ctl_in.map      = i_dsym.map;
    ctl_in.thr_half = i_dsym.thr_half;
    ctl_in.amp      = i_dsym.amp;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      ctl1_r <= '0;
      ctl2_r <= '0;
      ctl3_r <= '0;
      ctl4_r <= '0;
      ctl5_r <= '0;
    end else begin
      ctl1_r <= ctl_in;
      ctl2_r <= ctl1_r;
      ctl3_r <= ctl2_r;
      ctl4_r <= ctl3_r;
      ctl5_r <= ctl4_r;
    end
  end

  // ===========================================================================
  // Serializer, one bit per clock
  // ===========================================================================
  logic [ MAX_BITS-1:0] ser_bits_r;
  logic [LLR_MAG_W-1:0] ser_mag_r  [MAX_BITS];
  logic [          2:0] ser_left_r;
  logic                 ser_last_r;
  logic [    AMP_W-1:0] ser_amp_r;
  logic [          2:0] nbits;

  always_comb begin
    case (ctl5_r.map)
      MAP_BPSK:  nbits = 3'd1;
      MAP_QPSK:  nbits = 3'd2;
      MAP_QAM16: nbits = 3'd4;
      MAP_QAM64: nbits = 3'd6;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      ser_left_r <= '0;
      ser_last_r <= 1'b0;
      ser_bits_r <= '0;
      ser_amp_r  <= '0;
      o_bit      <= '0;
    end else begin
      o_bit.valid <= 1'b0;
      if (ctl5_r.valid) begin
        ser_bits_r <= bits5_r;
        ser_left_r <= nbits;
        ser_last_r <= ctl5_r.last;
        ser_amp_r  <= ctl5_r.amp;
        for (int b = 0; b < MAX_BITS; b++) begin
          ser_mag_r[b] <= mag5_r[b];
        end
      end else if (ser_left_r != '0) begin
        o_bit.valid     <= 1'b1;
        o_bit.bit_value <= ser_bits_r[0];
        o_bit.llr_mag   <= ser_mag_r[0];
        o_bit.amp       <= ser_amp_r;
        o_bit.last      <= ser_last_r && (ser_left_r == 3'd1);
        ser_left_r      <= ser_left_r - 1'b1;
        ser_bits_r      <= ser_bits_r >> 1;
        for (int b = 0; b < MAX_BITS - 1; b++) begin
          ser_mag_r[b] <= ser_mag_r[b+1];
        end
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
  serializer_free_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    ctl5_r.valid |-> (ser_left_r == '0));

endmodule
