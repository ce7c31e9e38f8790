// =============================================================================
// mub_acq_golay.sv : nine-stage Golay correlator on three lanes
// =============================================================================

module mub_acq_golay
  import mub_pkg::*;
  import mub_acq_pkg::*;
(
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic    [SIDX_W-1:0] i_idx,
    input  cplx8_t  [ LANES-1:0] i_smp,
    output logic    [SIDX_W-1:0] o_idx,
    output half_t   [ LANES-1:0] o_h1,
    output half_t   [ LANES-1:0] o_h2,
    output cplx17_t [ LANES-1:0] o_ca,
    output cplx17_t [ LANES-1:0] o_cb
);

  // Stages with delay lines of 32 clocks or more keep them in RAM
  localparam int RAM_MIN_CLOCKS = 32;
  localparam int LATENCY = GOLAY_LATENCY;

  // ===========================================================================
  // Delay-and-add stages
  // ===========================================================================
  // Each stage delays the a branch by twice the chip delay of its seed stage
  // and forms the sum and difference with the b branch, one bit wider.
  for (genvar t = 0; t < GOLAY_STAGES; t++) begin : g_stage

    localparam int W = FE_W + t;
    localparam int DELAY = 2 * GOLAY_DELAY[t];
    localparam bit NEG = GOLAY_WEIGHT_NEG[t];
    localparam bit RAM = (DELAY / LANES) >= RAM_MIN_CLOCKS;

    logic [    LANES*2*W-1:0] p_in;
    logic [    LANES*2*W-1:0] q_in;
    logic [    LANES*2*W-1:0] p_del;
    logic [LANES*2*(W+1)-1:0] p_r;
    logic [LANES*2*(W+1)-1:0] q_r;

    if (t == 0) begin : g_first
      assign p_in = i_smp;
      assign q_in = i_smp;
    end else begin : g_next
      assign p_in = g_stage[t-1].p_r;
      assign q_in = g_stage[t-1].q_r;
    end

    mub_acq_lane_delay #(
        .SAMPLES(DELAY),
        .WIDTH  (2 * W),
        .USE_RAM(RAM)
    ) u_delay (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_data (p_in),
        .o_data (p_del)
    );

    always_ff @(posedge i_clk) begin
      for (int k = 0; k < 2 * LANES; k++) begin
        logic signed [W:0] a;
        logic signed [W:0] b;
        a = (W + 1)'(signed'(p_del[k*W+:W]));
        b = (W + 1)'(signed'(q_in[k*W+:W]));
        if (NEG) begin
          b = -b;
        end
        p_r[k*(W+1)+:(W+1)] <= a + b;
        q_r[k*(W+1)+:(W+1)] <= a - b;
      end
    end

    // The last stage also exposes the two 256-chip half correlations
    if (t == GOLAY_STAGES - 1) begin : g_halves
      always_ff @(posedge i_clk) begin
        o_h1 <= p_del;
        o_h2 <= q_in;
      end
    end

  end

  // ===========================================================================
  // Outputs and index
  // ===========================================================================
  logic [SIDX_W-1:0] idx_r[LATENCY];

  always_ff @(posedge i_clk) begin
    idx_r[0] <= i_idx;
    for (int i = 1; i < LATENCY; i++) begin
      idx_r[i] <= idx_r[i-1];
    end
  end

  assign o_idx = idx_r[LATENCY-1];
  assign o_ca  = g_stage[GOLAY_STAGES-1].p_r;
  assign o_cb  = g_stage[GOLAY_STAGES-1].q_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  index_step_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_idx == $past(
      i_idx
  ) + SIDX_W'(LANES)) [* LATENCY + 1] |-> o_idx == $past(
      o_idx
  ) + SIDX_W'(LANES));

endmodule
