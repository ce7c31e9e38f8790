// =============================================================================
// mub_cir_read.sv : host read port of the estimate bins
// =============================================================================

module mub_cir_read
  import mub_pkg::*;
  import mub_cir_pkg::*;
(
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    input  logic                                  i_frame_start,
    input  logic                                  i_abort,
    input  logic                                  i_done,
    input  logic         [BIN_W-1:0]              i_peak_bin,
    input  logic         [      6:0]              i_pairs,
    input  mub_cir_req_s                          i_req,
    output logic         [BANKS-1:0]              o_rd_en,
    output logic         [BANKS-1:0][BANK_AW-1:0] o_rd_addr,
    input  cplx24_t      [BANKS-1:0]              i_rd_data,
    output mub_cir_rsp_s                          o_rsp
);

  logic                readable_r;
  logic    [      6:0] pairs_r;
  logic    [BIN_W-1:0] peak_bin_r;

  logic                s1_valid_r;
  logic    [BIN_W-1:0] s1_bin_r;
  logic                s2_valid_r;
  logic    [      1:0] s2_bank_r;
  logic                s3_valid_r;
  logic    [      1:0] s3_bank_r;
  cplx24_t [BANKS-1:0] s3_data_r;
  logic                rsp_valid_r;
  cplx24_t             rsp_value_r;

  // ===========================================================================
  // Readable estimate
  // ===========================================================================
  // The summary is taken once the fingers have gone out, and the flag drops
  // with the next frame's start, before any of its pairs reach the banks.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      readable_r <= 1'b0;
      pairs_r    <= '0;
      peak_bin_r <= '0;
    end else if (i_frame_start) begin
      readable_r <= 1'b0;
    end else if (i_done && !i_abort && (i_pairs != '0)) begin
      readable_r <= 1'b1;
      pairs_r    <= i_pairs;
      peak_bin_r <= i_peak_bin;
    end
  end

  // ===========================================================================
  // Read pipeline
  // ===========================================================================
  // A request taken while readable completes even if a frame starts behind
  // it, so the valid stages are cleared by reset alone.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r  <= 1'b0;
      s2_valid_r  <= 1'b0;
      s3_valid_r  <= 1'b0;
      rsp_valid_r <= 1'b0;
    end else begin
      s1_valid_r  <= i_req.valid && readable_r;
      s2_valid_r  <= s1_valid_r;
      s3_valid_r  <= s2_valid_r;
      rsp_valid_r <= s3_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_bin_r  <= i_req.bin;
    s2_bank_r <= s1_bin_r[1:0];
    s3_bank_r <= s2_bank_r;
  end

  // Bank RAM read
  always_comb begin
    o_rd_en = '0;
    o_rd_en[s1_bin_r[1:0]] = s1_valid_r;
    for (int bank = 0; bank < BANKS; bank++) begin
      o_rd_addr[bank] = s1_bin_r[BIN_W-1:2];
    end
  end

  // Read data and bank select
  always_ff @(posedge i_clk) begin
    if (s2_valid_r) begin
      s3_data_r <= i_rd_data;
    end
    if (s3_valid_r) begin
      rsp_value_r <= s3_data_r[s3_bank_r];
    end
  end

  always_comb begin
    o_rsp          = '0;
    o_rsp.readable = readable_r;
    o_rsp.pairs    = pairs_r;
    o_rsp.peak_bin = peak_bin_r;
    o_rsp.valid    = rsp_valid_r;
    o_rsp.value    = rsp_value_r;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
  response_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_req.valid && readable_r |-> ##4 o_rsp.valid);

endmodule
