// =============================================================================
// mub_pkg.sv : shared constants, widths and inter-unit types
// =============================================================================

package mub_pkg;

  // ---------------------------------------------------------------------------
  // Clock, samples and time
  // ---------------------------------------------------------------------------
  localparam int LANES          = 3;
  localparam int TIME_W         = 40;
  localparam int SIDX_W         = 34;
  localparam int TIME_PER_SMP   = 64;
  localparam int TIME_PER_CLK   = 192;
  localparam int ADC_W          = 6;
  localparam int DAC_W          = 6;
  localparam int GAIN_W         = 6;
  localparam int FE_W           = 8;
  localparam int CORR_W         = 17;
  localparam int CIR_W          = 24;
  localparam int MAG_W          = 25;
  localparam int TAP_W          = 16;
  localparam int SYM_W          = 16;
  localparam int FREQ_W         = 24;
  localparam int DRIFT_W        = 24;
  localparam int PHASE_W        = 32;

  // ---------------------------------------------------------------------------
  // Frame structure
  // ---------------------------------------------------------------------------
  localparam int GOLAY_LEN      = 512;
  localparam int GOLAY_STAGES   = 9;
  localparam int SEG_SAMPLES    = 1024;
  localparam int PAIR_SAMPLES   = 2048;
  localparam int MCIDS_SYMBOLS  = 16;
  localparam int MCIDS_CHIPS    = 256;
  localparam int MCIDS_SAMPLES  = 512;
  localparam int CCDM_SYMBOLS   = 96;
  localparam int CCDM_OUTPUTS   = 12;
  localparam int CCDM_BLOCKS    = 8;
  localparam int CCDM_SAMPLES   = 4096;
  localparam int SFD_PAIRS      = 8;
  localparam int CIR_BINS       = 1024;
  localparam int CIR_PEAK_BIN   = 256;
  localparam int FP_WIN_BINS    = 128;
  localparam int FINGERS        = 16;

  localparam int NREP_MIN       = 16;
  localparam int NREP_MAX       = 128;
  localparam int NCIR_MIN       = 2;
  localparam int NCIR_MAX       = 64;
  localparam int NCIR_DEFAULT   = 8;
  localparam int MHR_MAX        = 16;
  localparam int PAYLOAD_MAX    = 1500;
  localparam int PACKET_MAX     = MHR_MAX + PAYLOAD_MAX;

  // Golay seed, stage t = 1..9 at index t-1
  localparam int GOLAY_DELAY [GOLAY_STAGES] = '{1, 8, 2, 32, 4, 64, 16, 128, 256};
  localparam logic [GOLAY_STAGES-1:0] GOLAY_WEIGHT_NEG = 9'b010010100;

  // SFD sign pattern, bit j set for a negative pair j
  localparam logic [SFD_PAIRS-1:0] SFD_NEG = 8'b1110_0101;

  // DAC levels
  localparam int PREAMBLE_AMP   = 10;
  localparam int PILOT_AMP      = 10;
  localparam int DAC_LIMIT      = 31;
  localparam int CCDM_GAIN_P1   = 40;
  localparam int CCDM_GAIN_P2   = 57;
  localparam int CCDM_GAIN_P4   = 80;
  localparam int CCDM_SHIFT     = 12;

  // Scrambler initial state x_0 .. x_14, x_0 at bit 0
  localparam logic [14:0] SCRAMBLER_INIT = 15'b001_1111_1111_1111;

  // ---------------------------------------------------------------------------
  // STS frames
  // ---------------------------------------------------------------------------
  localparam int AES_W           = 128;
  localparam int STS_CTR_W       = 32;
  localparam int STS_GAP_SAMPLES = 1024;
  localparam int STS_SEG_CHIPS   = 2048;
  localparam int STS_SEG_SAMPLES = 5120;
  localparam int STS_SEG_MAX     = 4;
  localparam int STS_BLOCK_CHIPS = 128;
  localparam int STS_SEG_BLOCKS  = 16;
  localparam int STS_AMP         = 10;

  // Receive check: lags -56 to +7 around sfd_idx
  localparam int STS_LAGS        = 64;
  localparam int STS_LAG_FIRST   = -56;
  localparam int STS_PAIR_W      = 9;
  localparam int STS_ACC_W       = 22;
  localparam int STS_POW_W       = 43;
  localparam int STS_ENERGY_W    = 30;
  localparam int STS_DIFF_W      = 12;
  localparam int STS_TOL_W       = 11;
  localparam int STS_QUAL_W      = 8;

  // Angle of arrival: phases and angles in 2^-16 cycle
  localparam int AOA_ANGLE_W     = 16;
  localparam int AOA_MAG_W       = 16;
  localparam int AOA_LOG2N_W     = 4;

  // ---------------------------------------------------------------------------
  // Pipeline contracts
  // ---------------------------------------------------------------------------
  // A tx start accepted in clock c puts the frame's first sample on the DAC
  // port in clock c + TX_LATENCY, on the lane given with the start.
  localparam int TX_LATENCY     = 12;

  // Receiver re-arm limit after an abort, in clocks
  localparam int REARM_CLOCKS   = 333;

  // ---------------------------------------------------------------------------
  // Rates
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    RATE_BPSK_P4 = 3'd0,
    RATE_BPSK_P2 = 3'd1,
    RATE_BPSK    = 3'd2,
    RATE_QPSK    = 3'd3,
    RATE_QAM16   = 3'd4,
    RATE_QAM64   = 3'd5
  } mub_rate_e;

  localparam int RATE_BITS [6] = '{24, 48, 96, 192, 384, 576};

  // ---------------------------------------------------------------------------
  // Sample types
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic signed [ADC_W-1:0] re;
    logic signed [ADC_W-1:0] im;
  } cplx6_t;

  typedef struct packed {
    logic signed [FE_W-1:0] re;
    logic signed [FE_W-1:0] im;
  } cplx8_t;

  typedef struct packed {
    logic signed [CORR_W-1:0] re;
    logic signed [CORR_W-1:0] im;
  } cplx17_t;

  typedef struct packed {
    logic signed [CIR_W-1:0] re;
    logic signed [CIR_W-1:0] im;
  } cplx24_t;

  typedef struct packed {
    logic signed [TAP_W-1:0] re;
    logic signed [TAP_W-1:0] im;
  } cplx16_t;

  typedef struct packed {
    logic signed [STS_ACC_W-1:0] re;
    logic signed [STS_ACC_W-1:0] im;
  } cplx22_t;

  // ---------------------------------------------------------------------------
  // Frame settings (one bank) and live settings
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [7:0]  gen;
    logic [2:0]  rate;
    logic [4:0]  mhr_len;
    logic [7:0]  n_rep;
    logic [6:0]  n_cir;
    logic        ant_sel;
    logic [15:0] ant_delay0;
    logic [15:0] ant_delay1;
    logic [31:0] listen_timeout;
    logic [4:0]  carrier_ratio2;
    logic        rx_continuous;
    logic        rx_rearm;
    logic        turnaround_en;
    logic [23:0] turnaround_delay;
    logic        sts_mode;
    logic [1:0]  sts_seg;
    logic        aoa_mode;
  } mub_cfg_s;

  typedef struct packed {
    logic [15:0] det_threshold;
    logic [7:0]  fp_factor;
    logic [6:0]  fp_window;
    logic        agc_enable;
    logic [7:0]  agc_target;
    logic [5:0]  agc_blank;
    logic [GAIN_W-1:0] gain_manual;
  } mub_live_s;

  // ---------------------------------------------------------------------------
  // Host and transmit path
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic       start;
    logic [1:0] lane;
    logic       drop;
    logic       abort;
  } mub_tx_cmd_s;

  typedef enum logic [1:0] {
    TXR_OK        = 2'd0,
    TXR_NO_PACKET = 2'd1,
    TXR_BAD_LEN   = 2'd2,
    TXR_DROPPED   = 2'd3
  } mub_tx_result_e;

  typedef struct packed {
    logic           pkt_ready;
    logic           busy;
    logic           result_valid;
    mub_tx_result_e result;
    logic [10:0]    octets;
    logic           done;
    logic           aborted;
  } mub_tx_stat_s;

  // ---------------------------------------------------------------------------
  // Host and receive path
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic arm;
    logic abort;
    logic restart;
  } mub_rx_cmd_s;

  typedef struct packed {
    logic acquired;
    logic sfd_found;
    logic sfd_timeout;
    logic released;
  } mub_acq_evt_s;

  typedef struct packed {
    logic        hdr_valid;
    logic        hdr_err;
    logic        frame_done;
    logic        dropped;
    logic        cut;
    logic [7:0]  gen;
  } mub_rx_evt_s;

  // ---------------------------------------------------------------------------
  // Receive streams
  // ---------------------------------------------------------------------------
  // Front-end output: idx is the ADC-port sample index of lane 0
  typedef struct packed {
    logic              valid;
    logic [SIDX_W-1:0] idx;
    cplx8_t [LANES-1:0] s;
  } mub_smp_s;

  typedef struct packed {
    logic                     nco_load;
    logic signed [FREQ_W-1:0] nco_freq;
    logic                     hold_dc;
    logic                     hold_agc;
  } mub_fectl_s;

  // Correlations ending at sample idx + lane
  typedef struct packed {
    logic               valid;
    logic [SIDX_W-1:0]  idx;
    cplx17_t [LANES-1:0] ca;
    cplx17_t [LANES-1:0] cb;
  } mub_corr_s;

  // Frame timeline broadcast by acquisition
  typedef struct packed {
    logic                      frame_start;
    logic                      pair;
    logic [7:0]                pair_num;
    logic [SIDX_W-1:0]         peak_idx;
    logic [5:0]                peak_frac;
    logic                      sign_valid;
    logic                      sign_neg;
    logic                      b_neg;
    logic                      est_start;
    logic signed [FREQ_W-1:0]  freq;
    logic signed [DRIFT_W-1:0] drift;
    logic                      sfd;
    logic [SIDX_W-1:0]         sfd_idx;
    logic                      release_fe;
    logic                      abort;
  } mub_tl_s;

  // Estimate summary, window stream and fingers from the channel estimate
  typedef struct packed {
    logic               valid;
    logic [9:0]         peak_bin;
    logic [MAG_W-1:0]   peak_mag;
    logic [MAG_W-1:0]   noise;
    logic [MAG_W-1:0]   spread;
    logic [MAG_W-1:0]   after_mag;
    logic [SIDX_W-1:0]  anchor;
    logic signed [7:0]  step_sum;
    logic signed [11:0] step_acc;
    logic [6:0]         pairs;
    logic               short_est;
    logic               empty;
  } mub_est_s;

  typedef struct packed {
    logic                          valid;
    logic                          first;
    logic [LANES-1:0][MAG_W-1:0]   mag;
  } mub_win_s;

  typedef struct packed {
    logic [9:0] bin;
    cplx16_t    tap;
  } mub_finger_s;

  typedef struct packed {
    logic                       valid;
    logic [FINGERS-1:0]         used;
    mub_finger_s [FINGERS-1:0]  f;
  } mub_fingers_s;

  typedef struct packed {
    logic              valid;
    logic [TIME_W-1:0] ts;
    logic              invalid;
    logic [15:0]       fp_offset;
  } mub_ts_s;

  // Pilot-corrected symbols, 12 per MCIDS block
  typedef struct packed {
    logic                    valid;
    logic                    first;
    logic signed [SYM_W-1:0] re;
    logic signed [SYM_W-1:0] im;
    logic [SYM_W-1:0]        amp;
  } mub_sym_s;

  // Header result from the back end
  typedef struct packed {
    logic              valid;
    logic [SIDX_W-1:0] end_idx;
    logic              stop;
  } mub_rxhdr_s;

  // ---------------------------------------------------------------------------
  // STS key, settings and results
  // ---------------------------------------------------------------------------
  // Active key and counter value for one generator, byte 0 in bits 127:120.
  // ok is STS_READY with room for the frame's blocks below the counter limit.
  typedef struct packed {
    logic             ok;
    logic [AES_W-1:0] key;
    logic [AES_W-1:0] v;
  } mub_sts_key_s;

  // STS_CTRL, retuned live
  typedef struct packed {
    logic [7:0]            thresh;
    logic [2:0]            floor_shift;
    logic [STS_TOL_W-1:0]  tol;
    logic [STS_QUAL_W-1:0] min_qual;
  } mub_sts_ctrl_s;

  // Check result of one receive frame, ctr is the V[31:0] it used
  typedef struct packed {
    logic                         valid;
    logic                         fail;
    logic signed [STS_DIFF_W-1:0] diff;
    logic [STS_QUAL_W-1:0]        quality;
    logic [STS_CTR_W-1:0]         ctr;
  } mub_sts_res_s;

  // Fields of an STS packet as written, valid with its rx_evt.frame_done
  typedef mub_sts_res_s mub_rx_sts_s;

  // ---------------------------------------------------------------------------
  // Angle of arrival
  // ---------------------------------------------------------------------------
  // STS lag values at the first path's peak on each port, with the STS
  // result. path is clear when no lag crossed the threshold, and other_ok is
  // set when the lag of the port that was not the frame's own passes the
  // threshold against its own energy reference.
  typedef struct packed {
    logic    valid;
    logic    path;
    logic    other_ok;
    cplx22_t port0;
    cplx22_t port1;
  } mub_aoa_lag_s;

  // AOA_CFG, AOA_CAL and AOA_CAL_CTRL; cal_start is a one-clock request
  typedef struct packed {
    logic        [    AOA_MAG_W-1:0] spacing;
    logic signed [  AOA_ANGLE_W-1:0] cal_phase;
    logic                            cal_start;
    logic                            cal_load;
    logic        [  AOA_LOG2N_W-1:0] cal_log2n;
  } mub_aoa_ctrl_s;

  // Calibration state; done is a one-clock event, load is set with done
  // when the run was started with LOAD
  typedef struct packed {
    logic                           busy;
    logic                           done;
    logic                           load;
    logic signed [ AOA_ANGLE_W-1:0] mean;
    logic        [             7:0] coherence;
  } mub_aoa_cal_s;

  // AoA fields of an STS result and packet. frame marks an AoA frame.
  typedef struct packed {
    logic                           frame;
    logic                           invalid;
    logic                           clip;
    logic signed [ AOA_ANGLE_W-1:0] pdoa;
    logic signed [ AOA_ANGLE_W-1:0] angle;
    logic        [   AOA_MAG_W-1:0] mag0;
    logic        [   AOA_MAG_W-1:0] mag1;
  } mub_aoa_res_s;

  // ---------------------------------------------------------------------------
  // Channel estimate readout
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic       valid;
    logic [9:0] bin;
  } mub_cir_req_s;

  // readable is CIR_INFO.VALID, valid marks the bin of one request
  typedef struct packed {
    logic       readable;
    logic [6:0] pairs;
    logic [9:0] peak_bin;
    logic       valid;
    cplx24_t    value;
  } mub_cir_rsp_s;

endpackage
