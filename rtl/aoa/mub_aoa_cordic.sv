// =============================================================================
// mub_aoa_cordic.sv : iterative vectoring and rotation CORDIC
// =============================================================================

module mub_aoa_cordic
  import mub_pkg::*;
#(
    parameter int WIDTH = 33
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_clear,
    input  logic                          i_start,
    input  logic                          i_rotate,
    input  logic signed [      WIDTH-1:0] i_x,
    input  logic signed [      WIDTH-1:0] i_y,
    input  logic signed [AOA_ANGLE_W-1:0] i_angle,
    output logic                          o_done,
    output logic signed [      WIDTH-1:0] o_x,
    output logic signed [      WIDTH-1:0] o_y,
    output logic signed [AOA_ANGLE_W-1:0] o_angle
);

  localparam int ITERS = 16;
  localparam int ITER_W = 4;
  localparam logic signed [AOA_ANGLE_W-1:0] HALF_TURN = 16'sh8000;
  localparam logic signed [AOA_ANGLE_W-1:0] QUARTER_TURN = 16'sh4000;

  // round(2^16 atan(2^-i) / 2 pi)
  localparam logic [AOA_ANGLE_W-1:0] ATAN[ITERS] = '{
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
      16'd1,
      16'd0
  };

  logic                          busy_r;
  logic                          rotate_r;
  logic        [     ITER_W-1:0] iter_r;
  logic signed [      WIDTH-1:0] x_r;
  logic signed [      WIDTH-1:0] y_r;
  logic signed [AOA_ANGLE_W-1:0] angle_r;
  logic                          done_r;

  // Start: vectoring turns the left half plane by half a cycle, rotation
  // turns the start vector when the target lies beyond a quarter
  logic                          flip;

  always_comb begin
    if (i_rotate) begin
      flip = (i_angle > QUARTER_TURN) || (i_angle < -QUARTER_TURN);
    end else begin
      flip = i_x < 0;
    end
  end

  // Iteration
  logic signed [WIDTH-1:0] x_shift;
  logic signed [WIDTH-1:0] y_shift;
  logic                    down;

  assign x_shift = x_r >>> iter_r;
  assign y_shift = y_r >>> iter_r;
  assign down    = rotate_r ? angle_r < 0 : y_r >= 0;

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
        if (iter_r == ITER_W'(ITERS - 1)) begin
          busy_r <= 1'b0;
          done_r <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rotate_r <= 1'b0;
      x_r      <= '0;
      y_r      <= '0;
      angle_r  <= '0;
    end else if (i_start) begin
      rotate_r <= i_rotate;
      x_r      <= flip ? -i_x : i_x;
      y_r      <= flip ? -i_y : i_y;
      if (i_rotate) begin
        angle_r <= flip ? i_angle - HALF_TURN : i_angle;
      end else begin
        angle_r <= flip ? HALF_TURN : '0;
      end
    end else if (busy_r) begin
      if (down) begin
        x_r     <= x_r + y_shift;
        y_r     <= y_r - x_shift;
        angle_r <= angle_r + AOA_ANGLE_W'(ATAN[iter_r]);
      end else begin
        x_r     <= x_r - y_shift;
        y_r     <= y_r + x_shift;
        angle_r <= angle_r - AOA_ANGLE_W'(ATAN[iter_r]);
      end
    end
  end

  assign o_done  = done_r;
  assign o_x     = x_r;
  assign o_y     = y_r;
  assign o_angle = angle_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  no_restart_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start && !i_clear |-> !busy_r);

endmodule
