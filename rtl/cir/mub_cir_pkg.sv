// =============================================================================
// mub_cir_pkg.sv : channel estimate private types
// =============================================================================

package mub_cir_pkg;

  import mub_pkg::*;

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int BANKS = 4;
  localparam int BANK_DEPTH = CIR_BINS / BANKS;
  localparam int BANK_AW = 8;
  localparam int BIN_W = 10;
  localparam int VAL_W = CORR_W + 1;
  localparam int SIGN_DELAY = 136;
  localparam int NOISE_BINS = 128;
  localparam int WIN_BEATS = 43;
  localparam int TAP_NORM_MSB = 14;

  // ---------------------------------------------------------------------------
  // Bank operations
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    OP_NONE  = 2'd0,
    OP_WRITE = 2'd1,
    OP_ADD   = 2'd2
  } mub_cir_op_e;

  typedef struct packed {
    logic signed [VAL_W-1:0] re;
    logic signed [VAL_W-1:0] im;
  } cplx18_t;

  // One bin update for one bank
  typedef struct packed {
    logic               valid;
    logic [BANK_AW-1:0] addr;
    mub_cir_op_e        group_op;
    mub_cir_op_e        main_op;
    cplx18_t            value;
  } mub_cir_item_s;

  // One pair of the estimate as placed in the bins
  typedef struct packed {
    logic              valid;
    logic [SIDX_W-1:0] base;
    logic [SIDX_W-1:0] last;
    mub_cir_op_e       a_group;
    mub_cir_op_e       a_main;
    mub_cir_op_e       b_group;
    logic              b_neg;
  } mub_cir_slot_s;

  // Sorter entry
  typedef struct packed {
    logic             valid;
    logic [MAG_W-1:0] mag;
    logic [BIN_W-1:0] bin;
  } mub_cir_tap_s;

endpackage
