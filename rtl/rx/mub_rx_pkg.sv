// =============================================================================
// mub_rx_pkg.sv : receive back-end widths and types
// =============================================================================

package mub_rx_pkg;

  import mub_pkg::*;

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  localparam int SUM_W = SYM_W + 6;
  localparam int LLR_W = SUM_W + 2;
  localparam int LLR_MAG_W = LLR_W - 1;
  localparam int AMP_W = SYM_W;
  localparam int QSUM_W = 40;
  localparam int QDEN_W = 32;
  localparam int QUAL_W = 8;
  localparam int BLK_W = 10;
  localparam int BUF_DEPTH = 512;
  localparam int BUF_AW = 9;
  localparam int BUF_PTR_W = BUF_AW + 1;
  localparam int TRAILER_WORDS = 4;
  localparam int DESC_DEPTH = 8;
  localparam int DESC_AW = 3;
  localparam int GROUP_SYMBOLS = 8;
  localparam int GROUPS = CCDM_SYMBOLS / GROUP_SYMBOLS;
  localparam int GROUP_W = GROUP_SYMBOLS * 2 * SYM_W;
  localparam int HDR_BITS = 24;

  // Trailer flag bits
  localparam int FLAG_HCS_ERR = 0;
  localparam int FLAG_CRC_ERR = 1;
  localparam int FLAG_HDR_INVALID = 2;
  localparam int FLAG_CUT = 3;
  localparam int FLAG_ABORTED = 4;
  localparam int FLAG_SHORT_EST = 5;
  localparam int FLAG_TS_INVALID = 6;
  localparam int FLAG_STS_FAIL = 7;
  localparam int FLAG_AOA_INVALID = 8;

  // Demapper thresholds as amp * K >> S, with K the constellation midpoint
  // scaled by the CCDM gain of prespreading {1}
  localparam logic [31:0] QAM16_K = 32'd80;
  localparam int QAM16_S = 4;
  localparam logic [31:0] QAM64_K = 32'd79;
  localparam int QAM64_S_MID = 4;
  localparam int QAM64_S_HALF = 5;

  // Reciprocals of 3 and 9 for N_p = ceil((8 L + 32) / B)
  localparam logic [27:0] RECIP3 = 28'd21846;
  localparam logic [27:0] RECIP9 = 28'd7282;
  localparam int RECIP_SHIFT = 16;

  typedef enum logic [1:0] {
    MAP_BPSK  = 2'd0,
    MAP_QPSK  = 2'd1,
    MAP_QAM16 = 2'd2,
    MAP_QAM64 = 2'd3
  } map_e;

  // ---------------------------------------------------------------------------
  // Inter-module records
  // ---------------------------------------------------------------------------
  // One despread symbol with its demapping thresholds
  typedef struct packed {
    logic                    valid;
    logic                    last;
    map_e                    map;
    logic signed [SUM_W-1:0] re;
    logic signed [SUM_W-1:0] im;
    logic [AMP_W+6:0]        thr_mid;
    logic [AMP_W+6:0]        thr_half;
    logic [AMP_W-1:0]        amp;
  } dsym_s;

  // One decoded bit
  typedef struct packed {
    logic                 valid;
    logic                 bit_value;
    logic                 last;
    logic [LLR_MAG_W-1:0] llr_mag;
    logic [AMP_W-1:0]     amp;
  } dbit_s;

  // Frame context, latched at the frame start
  typedef struct packed {
    logic                         valid;
    logic [7:0]                   gen;
    logic                         ant_sel;
    logic                         est_seen;
    logic                         short_est;
    logic                         ts_seen;
    logic [TIME_W-1:0]            ts;
    logic                         ts_invalid;
    logic [15:0]                  fp_offset;
    logic                         sts;
    logic [STS_CTR_W-1:0]         sts_ctr;
    logic                         sts_seen;
    logic                         sts_fail;
    logic signed [STS_DIFF_W-1:0] sts_diff;
    logic [STS_QUAL_W-1:0]        sts_qual;
    mub_aoa_res_s                 aoa;
  } frame_ctx_s;

  // Packet descriptor
  typedef struct packed {
    logic [BUF_AW-1:0] data_words;
    logic [3:0]        last_keep;
    logic              user;
  } desc_s;

  // Trailer contents captured at the close of a packet. An STS frame's
  // quality replaces the link quality. The AoA fields beyond the angle and
  // the clip flag go only to the host.
  typedef struct packed {
    logic [TIME_W-1:0]     ts;
    logic [7:0]            gen;
    logic [2:0]            rate;
    logic                  ant_sel;
    logic [15:0]           flags;
    logic [4:0]            mhr_len;
    logic [13:0]           payload_len;
    logic [15:0]           fp_offset;
    logic                  sts;
    logic [STS_DIFF_W-1:0] sts_diff;
    logic [STS_QUAL_W-1:0] sts_qual;
    logic [STS_CTR_W-1:0]  sts_ctr;
    mub_aoa_res_s          aoa;
  } trailer_s;

endpackage
