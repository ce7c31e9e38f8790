// =============================================================================
// mub_acq_pkg.sv : acquisition widths, constants and types
// =============================================================================

package mub_acq_pkg;

  import mub_pkg::*;

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  localparam int HALF_W = CORR_W - 1;
  localparam int MAG2_W = 2 * CORR_W;
  localparam int METRIC_W = MAG2_W + 1;
  localparam int METRIC3_W = METRIC_W + 2;
  localparam int WIN_W = 25;
  localparam int WIN_SHIFT = 10;
  localparam int WIN_SLOTS = 8;
  localparam int FRAC_W = 16;
  localparam int POS_W = SIDX_W + FRAC_W;
  localparam int ANGLE_W = 16;
  localparam int ACC_W = 40;
  localparam int REF_W = CORR_W + 1;
  localparam int ENERGY_W = 17;
  localparam int THR_W = METRIC3_W;

  // ---------------------------------------------------------------------------
  // Timing constants
  // ---------------------------------------------------------------------------
  localparam int B_DELAY = SEG_SAMPLES;
  localparam int REFILL_CLOCKS = 342;

  // The front end's output is known from this clock after reset on. It is
  // the LATENCY of mub_fe, whose samples acquisition reads without a valid.
  localparam int FE_LATENCY = 7;

  // Register stages of the correlator and of the detection metric
  localparam int GOLAY_LATENCY = GOLAY_STAGES;
  localparam int METRIC_LATENCY = 6;

  // Samples spanned by one correlation and by one detection metric
  localparam int CORR_SPAN = 2 * (GOLAY_LEN - 1);
  localparam int METRIC_SPAN = CORR_SPAN + B_DELAY;
  localparam int SFD_OFFSET = 1026;
  localparam int EST_PAIR = 4;
  // The candidate is the largest detected metric over 670 clocks (2,010
  // samples) from the first crossing, so a strong preamble's correlation
  // sidelobes, or the b segment at a large carrier offset, cannot win over
  // the a peak. The window stops 38 samples short of a pair, so that the
  // confirmation capture at the candidate plus 2,045 is still ahead.
  localparam int CAND_CLOCKS = 670;
  localparam int CAND_W = $clog2(CAND_CLOCKS + 1);
  localparam int SFD_MIN_AGREE = 7;

  // Energy window of 2^ENERGY_LOG2 clocks
  localparam int ENERGY_LOG2 = 8;

  // Coarse step limit, 560 kHz as 2^-16 cycle per 512 samples
  localparam int COARSE_LIMIT = 18821;

  // ---------------------------------------------------------------------------
  // Types
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic signed [HALF_W-1:0] re;
    logic signed [HALF_W-1:0] im;
  } half_t;

  typedef struct packed {
    logic signed [REF_W-1:0] re;
    logic signed [REF_W-1:0] im;
  } ref_t;

  // Correlations of one pair at its capture sample
  typedef struct packed {
    cplx17_t ca;
    cplx17_t cb;
    half_t   h1a;
    half_t   h2a;
    half_t   h1b;
    half_t   h2b;
  } pair_vals_s;

  // Detection stream, one lane. high and big mark a metric over 4 and over
  // 32 times the detection threshold.
  typedef struct packed {
    logic [WIN_W-1:0] m;
    logic             det;
    logic             high;
    logic             big;
    pair_vals_s       v;
  } metric_lane_s;

  // Detection stream, indexed by the a-peak sample of lane 0
  typedef struct packed {
    logic                     valid;
    logic [SIDX_W-1:0]        idx;
    metric_lane_s [LANES-1:0] lane;
  } metric_s;

  // Mean of two samples, field by field
  function automatic half_t half_mean(half_t a, half_t b);
    logic signed [HALF_W:0] re;
    logic signed [HALF_W:0] im;
    re = (HALF_W + 1)'(a.re) + (HALF_W + 1)'(b.re);
    im = (HALF_W + 1)'(a.im) + (HALF_W + 1)'(b.im);
    half_mean.re = HALF_W'(re >>> 1);
    half_mean.im = HALF_W'(im >>> 1);
  endfunction

  function automatic cplx17_t corr_mean(cplx17_t a, cplx17_t b);
    logic signed [CORR_W:0] re;
    logic signed [CORR_W:0] im;
    re = (CORR_W + 1)'(a.re) + (CORR_W + 1)'(b.re);
    im = (CORR_W + 1)'(a.im) + (CORR_W + 1)'(b.im);
    corr_mean.re = CORR_W'(re >>> 1);
    corr_mean.im = CORR_W'(im >>> 1);
  endfunction

  function automatic pair_vals_s vals_mean(pair_vals_s a, pair_vals_s b);
    vals_mean.ca  = corr_mean(a.ca, b.ca);
    vals_mean.cb  = corr_mean(a.cb, b.cb);
    vals_mean.h1a = half_mean(a.h1a, b.h1a);
    vals_mean.h2a = half_mean(a.h2a, b.h2a);
    vals_mean.h1b = half_mean(a.h1b, b.h1b);
    vals_mean.h2b = half_mean(a.h2b, b.h2b);
  endfunction

  typedef enum logic [2:0] {
    FQ_FIRST  = 3'd0,
    FQ_ACQ    = 3'd1,
    FQ_LAST   = 3'd2,
    FQ_STORE  = 3'd3,
    FQ_REFINE = 3'd4
  } freq_mode_e;

endpackage
