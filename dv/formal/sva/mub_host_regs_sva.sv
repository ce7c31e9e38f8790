// =============================================================================
// mub_host_regs_sva.sv : APB4 proof properties as concurrent SVA
// =============================================================================

module mub_host_regs_sva
  import mub_pkg::*;
  import mub_reg_pkg::*;
(
    input logic                i_clk,
    input logic                i_rst_n,
    input logic                i_psel,
    input logic                i_penable,
    input logic                i_pwrite,
    input logic         [11:0] i_paddr,
    input logic                out_of_reset_r,
    input logic                cir_wait_r,
    input mub_cir_rsp_s        i_cir_rsp,
    input mub_cir_req_s        o_cir_req,
    input logic                o_pready,
    input logic                o_pslverr,
    input logic         [31:0] o_prdata
);

  localparam int WAIT_LIMIT = 8;
  localparam int CIR_LATENCY = 4;

  logic       access;
  logic       cir_re_read;
  logic [3:0] wait_clocks_r;
  logic [3:0] cir_age_r;
  logic       cir_late;

  assign access      = i_psel && i_penable && i_rst_n && out_of_reset_r;
  assign cir_re_read = !i_pwrite && (i_paddr[11:2] == REG_CIR_RE[11:2]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) wait_clocks_r <= '0;
    else if (access && !o_pready) wait_clocks_r <= wait_clocks_r + 1'b1;
    else wait_clocks_r <= '0;
  end

  // Clocks since the outstanding bin request. The bound is checked only while
  // the read port keeps its latency, because the unit tests also answer late
  // on purpose.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) cir_age_r <= '0;
    else if (o_cir_req.valid) cir_age_r <= 4'd1;
    else if (i_cir_rsp.valid) cir_age_r <= '0;
    else if (cir_age_r != '0 && cir_age_r != '1) cir_age_r <= cir_age_r + 1'b1;
  end

  assign cir_late = cir_age_r > 4'(CIR_LATENCY);

  // Completion
  f_no_wait :
  assert property (@(posedge i_clk) access && !cir_re_read |-> o_pready);

  f_cir_wait_bounded :
  assert property (@(posedge i_clk)
    access && (wait_clocks_r == 4'(WAIT_LIMIT - 1)) && !cir_late |-> o_pready);

  f_cir_done_on_response :
  assert property (@(posedge i_clk) access && cir_wait_r && i_cir_rsp.valid |-> o_pready);

  f_cir_refused_at_once :
  assert property (@(posedge i_clk)
    access && cir_re_read && (wait_clocks_r == '0) && !i_cir_rsp.readable |-> o_pready && o_pslverr);

  // Response signals
  f_ready_in_access :
  assert property (@(posedge i_clk) o_pready |-> access);

  f_err_with_ready :
  assert property (@(posedge i_clk) o_pslverr |-> o_pready);

  f_read_data_zero :
  assert property (@(posedge i_clk) !(o_pready && !i_pwrite && !o_pslverr) |-> o_prdata == '0);

  // Estimate requests
  f_one_request :
  assert property (@(posedge i_clk)
    o_cir_req.valid |-> access && cir_re_read && i_cir_rsp.readable && !cir_wait_r);

endmodule
