// =============================================================================
// mub_rake_cordic.sv : iterative CORDIC for pilot angle and rotation
// =============================================================================

module mub_rake_cordic
  import mub_pkg::*;
  import mub_rake_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_start,
    input  logic                       i_rotate,
    input  logic signed [CORDIC_W-1:0] i_x,
    input  logic signed [CORDIC_W-1:0] i_y,
    input  logic        [ ANGLE_W-1:0] i_angle,
    output logic                       o_done,
    output logic signed [CORDIC_W-1:0] o_x,
    output logic signed [CORDIC_W-1:0] o_y,
    output logic        [ ANGLE_W-1:0] o_angle
);

  localparam int ITER_W = $clog2(CORDIC_ITER + 1);
  localparam logic [ANGLE_W-1:0] HALF_TURN = ANGLE_W'(1) << (ANGLE_W - 1);

  logic                       busy_r;
  logic                       rotate_r;
  logic        [  ITER_W-1:0] iter_r;
  logic signed [CORDIC_W-1:0] x_r;
  logic signed [CORDIC_W-1:0] y_r;
  logic        [ ANGLE_W-1:0] z_r;

  // ---------------------------------------------------------------------------
  // Micro-rotation
  // ---------------------------------------------------------------------------
  // Vectoring drives y to zero and collects the angle in z. Rotation drives
  // z to zero and turns (x, y) by the starting z.
  logic                       turn_down;
  logic signed [CORDIC_W-1:0] x_shift;
  logic signed [CORDIC_W-1:0] y_shift;
  logic        [ ANGLE_W-1:0] step;

  assign turn_down = rotate_r ? z_r[ANGLE_W-1] : !y_r[CORDIC_W-1];
  assign x_shift   = x_r >>> iter_r;
  assign y_shift   = y_r >>> iter_r;
  assign step      = ATAN_TABLE[iter_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r   <= 1'b0;
      rotate_r <= 1'b0;
      iter_r   <= '0;
      o_done   <= 1'b0;
    end else begin
      o_done <= 1'b0;
      if (i_start) begin
        busy_r   <= 1'b1;
        rotate_r <= i_rotate;
        iter_r   <= '0;
      end else if (busy_r) begin
        iter_r <= iter_r + 1'b1;
        if (iter_r == ITER_W'(CORDIC_ITER - 1)) begin
          busy_r <= 1'b0;
          o_done <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      // Start in the right half plane
      if (i_rotate) begin
        if (i_angle[ANGLE_W-1] != i_angle[ANGLE_W-2]) begin
          x_r <= -i_x;
          y_r <= -i_y;
          z_r <= i_angle + HALF_TURN;
        end else begin
          x_r <= i_x;
          y_r <= i_y;
          z_r <= i_angle;
        end
      end else if (i_x < 0) begin
        x_r <= -i_x;
        y_r <= -i_y;
        z_r <= HALF_TURN;
      end else begin
        x_r <= i_x;
        y_r <= i_y;
        z_r <= '0;
      end
    end else if (busy_r) begin
      if (turn_down) begin
        x_r <= x_r + y_shift;
        y_r <= y_r - x_shift;
        z_r <= z_r + step;
      end else begin
        x_r <= x_r - y_shift;
        y_r <= y_r + x_shift;
        z_r <= z_r - step;
      end
    end
  end

  assign o_x     = x_r;
  assign o_y     = y_r;
  assign o_angle = z_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !busy_r);

endmodule
