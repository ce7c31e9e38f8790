// =============================================================================
// mub_acq_cordic.sv : iterative vectoring CORDIC for phase angles
// =============================================================================

module mub_acq_cordic
  import mub_acq_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_start,
    input  logic signed [  ACC_W-1:0] i_x,
    input  logic signed [  ACC_W-1:0] i_y,
    output logic                      o_done,
    output logic signed [ANGLE_W-1:0] o_angle
);

  localparam int CW = ACC_W + 2;
  localparam int ITERS = 14;

  // atan(2^-i) in 2^-16 cycle, padded to 16 entries
  localparam logic [ANGLE_W-1:0] ATAN[16] = '{
      16'd8192,
      16'd4836,
      16'd2555,
      16'd1297,
      16'd651,
      16'd326,
      16'd163,
      16'd81,
      16'd41,
      16'd20,
      16'd10,
      16'd5,
      16'd3,
      16'd1,
      16'd0,
      16'd0
  };

  logic                      busy_r;
  logic                      add_r;
  logic        [        3:0] iter_r;
  logic signed [     CW-1:0] x_r;
  logic signed [     CW-1:0] y_r;
  logic signed [     CW-1:0] x_shift_r;
  logic signed [     CW-1:0] y_shift_r;
  logic signed [ANGLE_W-1:0] angle_r;
  logic                      done_r;

  // Each iteration takes two clocks, the shift and then the add, so the
  // variable shift and the wide add never share a clock.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r    <= 1'b0;
      add_r     <= 1'b0;
      iter_r    <= '0;
      x_r       <= '0;
      y_r       <= '0;
      x_shift_r <= '0;
      y_shift_r <= '0;
      angle_r   <= '0;
      done_r    <= 1'b0;
    end else begin
      done_r <= 1'b0;

      if (i_start) begin
        // Left half plane: turn by half a cycle first
        busy_r <= 1'b1;
        add_r  <= 1'b0;
        iter_r <= '0;
        if (i_x < 0) begin
          x_r     <= -CW'(i_x);
          y_r     <= -CW'(i_y);
          angle_r <= 16'sh8000;
        end else begin
          x_r     <= CW'(i_x);
          y_r     <= CW'(i_y);
          angle_r <= '0;
        end
      end else if (busy_r && !add_r) begin
        x_shift_r <= x_r >>> iter_r;
        y_shift_r <= y_r >>> iter_r;
        add_r     <= 1'b1;
      end else if (busy_r) begin
        if (y_r >= 0) begin
          x_r     <= x_r + y_shift_r;
          y_r     <= y_r - x_shift_r;
          angle_r <= angle_r + ANGLE_W'(ATAN[iter_r]);
        end else begin
          x_r     <= x_r - y_shift_r;
          y_r     <= y_r + x_shift_r;
          angle_r <= angle_r - ANGLE_W'(ATAN[iter_r]);
        end
        add_r  <= 1'b0;
        iter_r <= iter_r + 4'd1;
        if (iter_r == 4'(ITERS - 1)) begin
          busy_r <= 1'b0;
          done_r <= 1'b1;
        end
      end
    end
  end

  assign o_done  = done_r;
  assign o_angle = angle_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  no_restart_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !busy_r);

endmodule
