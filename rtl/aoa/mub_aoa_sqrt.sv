// =============================================================================
// mub_aoa_sqrt.sv : restoring square root, one bit per clock
// =============================================================================

module mub_aoa_sqrt #(
    parameter int RAD_W  = 32,
    parameter int ROOT_W = RAD_W / 2
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_clear,
    input  logic              i_start,
    input  logic [ RAD_W-1:0] i_rad,
    output logic              o_done,
    output logic [ROOT_W-1:0] o_root
);

  localparam int REM_W = ROOT_W + 2;
  localparam int ITER_W = $clog2(ROOT_W);

  logic              busy_r;
  logic [ITER_W-1:0] iter_r;
  logic [ RAD_W-1:0] rad_r;
  logic [ REM_W-1:0] rem_r;
  logic [ROOT_W-1:0] root_r;
  logic              done_r;

  // floor(sqrt(rad)): two radicand bits enter the remainder each clock
  logic [ REM_W+1:0] rem_in;
  logic [ REM_W+1:0] trial;
  logic [ REM_W+1:0] rem_left;
  logic              fits;

  // The remainder never exceeds twice the root, so the top two bits of the
  // next one are always zero and are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ REM_W+1:0] rem_next;
  /* verilator lint_on UNUSEDSIGNAL */

  assign rem_in   = {rem_r, rad_r[RAD_W-1-:2]};
  assign trial    = (REM_W + 2)'({root_r, 2'b01});
  assign rem_left = rem_in - trial;
  assign fits     = rem_in >= trial;
  assign rem_next = fits ? rem_left : rem_in;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      busy_r <= 1'b0;
      done_r <= 1'b0;
      iter_r <= '0;
    end else begin
      done_r <= 1'b0;
      if (i_start) begin
        busy_r <= 1'b1;
        iter_r <= '0;
      end else if (busy_r) begin
        iter_r <= iter_r + ITER_W'(1);
        if (iter_r == ITER_W'(ROOT_W - 1)) begin
          busy_r <= 1'b0;
          done_r <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rad_r  <= '0;
      rem_r  <= '0;
      root_r <= '0;
    end else if (i_start) begin
      rad_r  <= i_rad;
      rem_r  <= '0;
      root_r <= '0;
    end else if (busy_r) begin
      rad_r  <= rad_r << 2;
      rem_r  <= rem_next[REM_W-1:0];
      root_r <= {root_r[ROOT_W-2:0], fits};
    end
  end

  assign o_done = done_r;
  assign o_root = root_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  no_restart_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start && !i_clear |-> !busy_r);

  remainder_fits_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) busy_r |-> rem_next[REM_W+1:REM_W] == '0);

endmodule
