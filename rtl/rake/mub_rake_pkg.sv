// =============================================================================
// mub_rake_pkg.sv : RAKE constants and private types
// =============================================================================

package mub_rake_pkg;

  import mub_pkg::*;

  // ---------------------------------------------------------------------------
  // Sample store
  // ---------------------------------------------------------------------------
  localparam int STORE_DELAY = 2048;
  localparam int STORE_DEPTH = 682;
  localparam int STORE_AW = $clog2(STORE_DEPTH);
  localparam int STORE_W = 1 + LANES * 2 * FE_W;

  // ---------------------------------------------------------------------------
  // Fingers and combining
  // ---------------------------------------------------------------------------
  localparam int FINGER_IW = $clog2(FINGERS);
  localparam int SYM_IW = $clog2(MCIDS_SYMBOLS);
  localparam int CHIP_IW = $clog2(MCIDS_CHIPS);
  localparam int DESP_W = FE_W + 5;
  localparam int OFFSET_W = 14;
  localparam int BLOCK_W = 13;
  localparam int PROD_W = DESP_W + TAP_W;
  localparam int PROD_SHIFT = 8;
  localparam int WPROD_W = PROD_W + 1 - PROD_SHIFT;
  localparam int COMB_W = WPROD_W + FINGER_IW;
  localparam int ENERGY_W = 2 * TAP_W + FINGER_IW;
  localparam int SLOTS = 3;

  // Path placed at the SFD reference
  localparam int TRACKED_BIN = CIR_PEAK_BIN;

  // Unit tap, the scale of the strongest estimate tap
  localparam int UNIT_TAP = 2 ** 14;

  // Bin 0's lag at the header's first chip, seen from the word three clocks
  // after the arming clock: 256 + 3 * 3. A finger at bin b takes each chip
  // at lag b, where the estimate measured its tap. A two-sample chip shows
  // equal taps on two adjacent bins, and each of them then carries signal.
  localparam logic [SIDX_W-1:0] SFD_TO_BASE = SIDX_W'(265);
  // The SFD reference less half a block, less one, so that a frame's last
  // sample rounds to whole blocks
  localparam logic [SIDX_W-1:0] END_ROUND = SIDX_W'(257);

  // ---------------------------------------------------------------------------
  // Pilot tracking
  // ---------------------------------------------------------------------------
  localparam int ANGLE_W = 16;
  localparam int FRQ_W = 24;
  localparam int FRQ_FRAC = FRQ_W - ANGLE_W;
  localparam int KP_SHIFT = 2;
  localparam int KI_LSHIFT = 3;
  localparam int KP_SHIFT_ACQ = 1;
  localparam int KI_LSHIFT_ACQ = 5;
  localparam int ACQ_BLOCKS = 16;
  localparam int AMP_FRAC = 2;
  localparam int AMP_SHIFT = 2;
  localparam int CORDIC_W = COMB_W + 4;
  localparam int CORDIC_ITER = 15;
  localparam int TRIG_W = 16;
  localparam int TRIG_FRAC = 14;
  localparam int OUT_SHIFT = 5;
  localparam int ROT_IN_W = 17;

  // 2^14 / CORDIC gain, the start vector that yields 2^14 cos and sin
  localparam int CORDIC_X0 = 9949;
  // 2^17 / (3 x CORDIC gain), to take the gain and the three pilots off the
  // magnitude of the pilot sum
  localparam int PILOT_INV = 26531;
  localparam int PILOT_INV_FRAC = 17;

  // atan(2^-i) in 2^-16 cycles, padded to a power of two
  localparam logic [ANGLE_W-1:0] ATAN_TABLE[16] = '{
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

  // Pilot positions of an MCIDS block and the data positions in output order
  localparam int DATA_POS[CCDM_OUTPUTS] = '{1, 2, 3, 5, 6, 7, 9, 10, 11, 13, 14, 15};

  // ---------------------------------------------------------------------------
  // Sampling drift
  // ---------------------------------------------------------------------------
  // Drift rates are held in 2^-30 samples per sample, and the accumulator
  // wraps at plus or minus half a sample.
  localparam int RATE_W = 26;
  localparam int RATE_SHIFT = 6;
  localparam int DACC_W = 30;
  localparam int ACC_W = DACC_W + 2;
  localparam int BLOCK_SAMPLES = 512;
  localparam int BLOCK_LEFT_W = 11;
  localparam int SLIP_ID_W = 2;
  localparam int SLIP_BLOCKS = 2 ** SLIP_ID_W;
  localparam int SLIP_QUEUE = 3;

  // Path offset per block for the weights, 2^-8 sample, held within one
  // sample either way
  localparam int DELTA_W = 10;
  localparam int DELTA_FRAC = 8;
  localparam int DELTA_ABS_W = DELTA_FRAC + 1;
  localparam int DIFF_W = TAP_W + 2;
  localparam int PART_W = DIFF_W + DELTA_ABS_W;

  // Mean position of the path over the estimate, 1/64 sample
  localparam int CENTER_W = 8;
  localparam int MOVED_W = CENTER_W + 2;
  localparam int RECIP_W = 15;
  localparam int RECIP_SHIFT = 18;

  // ---------------------------------------------------------------------------
  // Types
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic signed [DESP_W-1:0] re;
    logic signed [DESP_W-1:0] im;
  } desp_t;

  typedef struct packed {
    logic signed [COMB_W-1:0] re;
    logic signed [COMB_W-1:0] im;
  } comb_t;

  typedef struct packed {
    logic signed [DIFF_W-1:0] re;
    logic signed [DIFF_W-1:0] im;
  } tap_diff_t;

  typedef logic signed [DELTA_W-1:0] delta_t;

  typedef desp_t [MCIDS_SYMBOLS-1:0] desp_block_t;
  typedef comb_t [MCIDS_SYMBOLS-1:0] comb_block_t;

  // Stand-in for an estimate with no pair: one finger on the second sample
  // of the tracked path's chips, the lag with half a sample of margin
  function automatic mub_fingers_s single_finger();
    mub_fingers_s fingers;
    fingers             = '0;
    fingers.valid       = 1'b1;
    fingers.used[0]     = 1'b1;
    fingers.f[0].bin    = 10'(TRACKED_BIN + 1);
    fingers.f[0].tap.re = TAP_W'(UNIT_TAP);
    return fingers;
  endfunction

  // Reciprocal of the carrier ratio setting, round(2^16 / ratio2)
  function automatic logic [RECIP_W-1:0] ratio_recip(input logic [4:0] ratio2);
    unique case (ratio2)
      5'd7:    return 15'd9362;
      5'd8:    return 15'd8192;
      5'd9:    return 15'd7282;
      5'd10:   return 15'd6554;
      5'd11:   return 15'd5958;
      5'd12:   return 15'd5461;
      5'd13:   return 15'd5041;
      5'd14:   return 15'd4681;
      5'd15:   return 15'd4369;
      5'd16:   return 15'd4096;
      default: return (ratio2 > 5'd16) ? 15'd4096 : 15'd10923;
    endcase
  endfunction

endpackage
