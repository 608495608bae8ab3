// Shared types, widths and the build configuration of the receiver
package ajr_pkg;

  // Build configuration
  typedef struct packed {
    int unsigned NUM_LANES;      // logical lanes, 1 to 8
    int unsigned P;              // symbols per lane per beat, multiple of 16
    int unsigned NUM_TAPS;       // FFE taps, 8 to 16
    int unsigned NUM_PRE;        // pre-cursor taps
    int unsigned K;              // phase-detector positions per beat
    int unsigned MLSE_BLOCK;     // decided symbols per trellis block
    int unsigned MLSE_OVERLAP;   // overlap on each side of a block
    int unsigned ACS_PER_STAGE;  // add-compare-select steps per pipeline stage
    int unsigned MARKER_PERIOD;  // beats between markers
    int unsigned SKEW_BEATS;     // largest lane-to-lane skew
    int unsigned SKEW_MARGIN;    // extra window for acquisition drift
    int unsigned DMIN;           // smallest deskew delay in beats
    int unsigned DESKEW_DEPTH;   // deskew buffer depth in beats
  } ajr_cfg_t;

  localparam ajr_cfg_t AJR_CFG_DEFAULT = '{
      NUM_LANES: 8,
      P: 160,
      NUM_TAPS: 12,
      NUM_PRE: 3,
      K: 32,
      MLSE_BLOCK: 16,
      MLSE_OVERLAP: 8,
      ACS_PER_STAGE: 1,
      MARKER_PERIOD: 4096,
      SKEW_BEATS: 64,
      SKEW_MARGIN: 8,
      DMIN: 16,
      DESKEW_DEPTH: 256
  };

  // Small builds keep every timing figure of the default and set the lane
  // count, beat width and taps, with NUM_PRE and K derived from them.
  function automatic ajr_cfg_t ajr_cfg_small(int unsigned num_lanes, int unsigned p,
                                             int unsigned num_taps);
    ajr_cfg_t cfg;
    cfg = AJR_CFG_DEFAULT;
    cfg.NUM_LANES = num_lanes;
    cfg.P = p;
    cfg.NUM_TAPS = num_taps;
    cfg.NUM_PRE = (num_taps >= 12) ? 3 : 2;
    // As many positions as keep them at least four symbols apart, a power of two
    cfg.K = (p >= 128 && p % 32 == 0) ? 32 : ((p >= 64) ? 16 : p / 4);
    return cfg;
  endfunction

  function automatic int unsigned ajr_num_phys(ajr_cfg_t cfg);
    return cfg.NUM_LANES + 1;
  endfunction

  function automatic int unsigned ajr_window_half(ajr_cfg_t cfg);
    return cfg.SKEW_BEATS + cfg.SKEW_MARGIN;
  endfunction

  // Pipeline latencies in beats
  localparam int unsigned FFE_LATENCY = 2;
  localparam int unsigned SLICER_LATENCY = 3;

  function automatic int unsigned ajr_mlse_latency(ajr_cfg_t cfg);
    int unsigned steps;
    steps = cfg.MLSE_BLOCK + 2 * cfg.MLSE_OVERLAP;
    return (steps + cfg.ACS_PER_STAGE - 1) / cfg.ACS_PER_STAGE + 4;
  endfunction

  // Beats from one bank swap to the next, so that no beat of the bank before
  // last is still in flight
  function automatic int unsigned ajr_swap_guard(ajr_cfg_t cfg);
    return FFE_LATENCY + ajr_mlse_latency(cfg) + 2;
  endfunction

  // Fixed widths
  localparam int unsigned ADC_W = 7;
  localparam int unsigned PI_W = 6;
  localparam int unsigned FE_W = 8;
  localparam int unsigned OFFSET_W = 8;
  localparam int unsigned TRIM_W = 8;
  localparam int unsigned TRIM_FRAC = 7;
  localparam int unsigned GAIN_W = 10;
  localparam int unsigned GAIN_FRAC = 7;
  localparam int unsigned TAP_W = 8;
  localparam int unsigned TAP_FRAC = 6;
  localparam int unsigned EQ_W = 8;
  localparam int unsigned LEVEL_W = 8;
  localparam int unsigned ALPHA_W = 8;
  localparam int unsigned EXP_W = 9;
  localparam int unsigned ERR_W = 8;
  localparam int unsigned SYM_W = 2;
  localparam int unsigned MAX_TAPS = 16;
  localparam int unsigned NUM_LEVELS = 4;
  localparam int unsigned NUM_EXPECTED = 16;
  localparam int unsigned MAX_PHYS = 9;
  localparam int unsigned LOGICAL_W = 3;
  localparam int unsigned PHYS_W = 4;
  localparam int unsigned LANE_ID_W = 4;
  localparam int unsigned SEQ_W = 8;
  localparam int unsigned CRC_W = 8;
  localparam int unsigned MARKER_PHASE_W = 12;
  localparam int unsigned STEP_FRAC = 16;
  localparam int unsigned STEP_W = PI_W + STEP_FRAC;
  localparam int unsigned INTEG_W = 24;
  localparam int unsigned CNT_W = 16;
  localparam int unsigned MSE_W = 16;
  localparam int unsigned EYE_BINS = 64;
  localparam int unsigned EYE_CNT_W = 16;

  // Marker block header, one bit per symbol on the outer levels
  localparam int unsigned MARKER_SYNC_W = 12;
  localparam logic [MARKER_SYNC_W-1:0] MARKER_SYNC = 12'hF9A;
  localparam int unsigned MARKER_ID_POS = 12;
  localparam int unsigned MARKER_SEQ_POS = 16;
  localparam int unsigned MARKER_CRC_POS = 24;
  localparam int unsigned MARKER_HEADER_SYMBOLS = 32;
  localparam logic [CRC_W-1:0] MARKER_CRC_POLY = 8'h07;
  localparam logic [CRC_W-1:0] MARKER_CRC_INIT = 8'hFF;

  // Gray-coded symbol bits of the PAM4 levels -3, -1, +1, +3
  localparam logic [SYM_W-1:0] SYM_M3 = 2'b00;
  localparam logic [SYM_W-1:0] SYM_M1 = 2'b01;
  localparam logic [SYM_W-1:0] SYM_P1 = 2'b11;
  localparam logic [SYM_W-1:0] SYM_P3 = 2'b10;

  // Default coefficients
  localparam logic signed [TAP_W-1:0] TAP_ONE = TAP_W'(1 << TAP_FRAC);
  localparam logic [ALPHA_W-1:0] ALPHA_DEFAULT = 8'd154;
  localparam logic signed [LEVEL_W-1:0] LEVEL_DEFAULT[NUM_LEVELS] = '{
      -8'sd48,
      -8'sd16,
      8'sd16,
      8'sd48
  };

  // Lane supervision. A tracking lane whose phase against the common phase
  // moves more than PHASE_ALARM_CODES from its value at the last good marker
  // has slipped.
  localparam int unsigned PHASE_ALARM_CODES = 32;

  // Register reset values that the owning units tune
  localparam logic [MSE_W-1:0] MSE_THRESH_DEFAULT = 16'h0400;
  localparam logic [3:0] MSE_WINDOW_LOG2_DEFAULT = 4'd8;
  localparam logic [3:0] BURST_THRESH_DEFAULT = 4'd4;
  localparam logic [3:0] BAD_MARKER_THRESH_DEFAULT = 4'd4;
  localparam logic [7:0] CLOSED_THRESH_DEFAULT = 8'd20;
  localparam logic [7:0] ENERGY_LIMIT_DEFAULT = 8'd48;
  localparam logic [7:0] EXCURSION_LIMIT_DEFAULT = 8'd192;
  localparam logic [15:0] REPAIR_HOLDOFF_DEFAULT = 16'd1024;
  localparam logic [15:0] ACQ_TIMEOUT_DEFAULT = 16'd30000;
  localparam logic [15:0] QUALITY_LIMIT_DEFAULT = 16'd12288;

  // The phase-excursion check resets on only where a beat holds 32 detector positions. The
  // smaller builds' detector sums over 128 positions reach the limit in normal traffic, and
  // their sampling phase moves too slowly under a frequency step to need the check.
  function automatic logic [7:0] ajr_excursion_limit_reset(ajr_cfg_t cfg);
    return (cfg.K >= 32) ? EXCURSION_LIMIT_DEFAULT : 8'd0;
  endfunction

  // APB4
  localparam int unsigned APB_ADDR_W = 16;
  localparam int unsigned APB_DATA_W = 32;

  typedef struct packed {
    logic                    psel;
    logic                    penable;
    logic                    pwrite;
    logic [APB_ADDR_W-1:0]   paddr;
    logic [APB_DATA_W-1:0]   pwdata;
    logic [APB_DATA_W/8-1:0] pstrb;
    logic [2:0]              pprot;
  } ajr_apb_req_t;

  typedef struct packed {
    logic                  pready;
    logic [APB_DATA_W-1:0] prdata;
    logic                  pslverr;
  } ajr_apb_rsp_t;

  // Link-manager port
  typedef struct packed {
    logic                 signal_detect;
    logic                 cdr_lock;
    logic                 marker_lock;
    logic [LANE_ID_W-1:0] marker_id;
    logic                 aligned;
    logic                 failed;
    logic                 master;
  } ajr_lane_status_t;

  typedef struct packed {
    logic                 tag;
    logic [LOGICAL_W-1:0] logical;
    logic [PHYS_W-1:0]    failed_phys;
    logic [PHYS_W-1:0]    spare_phys;
  } ajr_remap_req_t;

  typedef struct packed {
    logic                 tag;
    logic                 accept;
    logic [LOGICAL_W-1:0] logical;
    logic [PHYS_W-1:0]    failed_phys;
    logic [PHYS_W-1:0]    spare_phys;
  } ajr_remap_rsp_t;

  localparam logic [PHYS_W-1:0] PHYS_NONE = '1;

  // Coefficient bank
  typedef struct packed {
    logic signed [MAX_TAPS-1:0][TAP_W-1:0]     taps;
    logic [ALPHA_W-1:0]                        alpha;
    logic signed [NUM_LEVELS-1:0][LEVEL_W-1:0] levels;
    logic signed [NUM_EXPECTED-1:0][EXP_W-1:0] expected;
  } ajr_bank_t;

  // Software write into the shadow bank
  typedef enum logic [1:0] {
    BANK_WR_TAP    = 2'd0,
    BANK_WR_ALPHA  = 2'd1,
    BANK_WR_LEVELS = 2'd2
  } ajr_bank_wr_kind_e;

  typedef struct packed {
    logic              valid;
    ajr_bank_wr_kind_e kind;
    logic [3:0]        index;
    logic [31:0]       data;
  } ajr_bank_wr_t;

  // Timing-branch output at one phase-detector position
  typedef struct packed {
    logic [1:0]              level;
    logic [1:0]              level_prev;
    logic signed [ERR_W-1:0] err;
    logic signed [ERR_W-1:0] err_prev;
    logic signed [EQ_W-1:0]  value;
    logic [MAX_TAPS-1:0]     x_sign;
  } ajr_pd_pos_t;

  // Training states
  typedef enum logic [2:0] {
    TRAIN_IDLE   = 3'd0,
    TRAIN_AGC    = 3'd1,
    TRAIN_TIMING = 3'd2,
    TRAIN_ADAPT  = 3'd3,
    TRAIN_TRACK  = 3'd4
  } ajr_train_e;

  // Per-lane configuration from the register block
  typedef struct packed {
    logic                       soft_reset;
    logic                       agc_en;
    logic                       cdr_en;
    logic                       lms_en;
    logic                       level_adapt_en;
    logic                       train_en;
    logic signed [OFFSET_W-1:0] fe_offset;
    logic [TRIM_W-1:0]          fe_gain_trim;
    logic [7:0]                 agc_target;
    logic [3:0]                 agc_shift;
    logic [3:0]                 cdr_kp_shift;
    logic [3:0]                 cdr_ki_shift;
    logic [7:0]                 cdr_lock_thresh;
    logic [3:0]                 lms_shift;
    logic [15:0]                swap_interval;
    logic                       bank_sw_own;
    logic                       bank_commit;
    ajr_bank_wr_t               bank_wr;
    logic                       cnt_clear;
  } ajr_lane_cfg_t;

  // Per-lane status to the register block
  typedef struct packed {
    logic                      signal_detect;
    logic                      cdr_lock;
    logic                      marker_lock;
    logic [LANE_ID_W-1:0]      marker_id;
    logic                      aligned;
    logic                      failed;
    logic                      master;
    logic                      good;
    logic                      skew_error;
    logic                      reserved;
    ajr_train_e                train_state;
    logic [GAIN_W-1:0]         agc_gain;
    logic [PI_W-1:0]           pi_code;
    logic signed [INTEG_W-1:0] integrator;
    logic                      active_sel;
    logic                      swap_pending;
    ajr_bank_t                 shadow;
    ajr_bank_t                 active;
    logic [MSE_W-1:0]          mse;
    logic [7:0]                deskew_delay;
    logic [LANE_ID_W-1:0]      hunt_id;
    logic                      hunt_id_valid;
    logic                      phase_alarm;
    logic                      quality_alarm;
    logic                      acq_failed;
    logic                      quality_timeout;
  } ajr_lane_stat_t;

  // Per-lane counted events, one pulse per event
  typedef struct packed {
    logic bad_marker;
    logic crc_error;
    logic lock_loss;
    logic align_error;
    logic erased_beat;
    logic repair;
  } ajr_lane_event_t;

  // Global configuration from the register block
  typedef struct packed {
    logic                   bond_en;
    logic                   repair_en;
    logic                   freq_share_en;
    logic [7:0][PHYS_W-1:0] map_shadow;
    logic [3:0]             lanes_shadow;
    logic                   commit;
    logic [PHYS_W-1:0]      pref_master;
    logic [3:0]             transfer_shift;
    logic [15:0]            repair_timeout;
    logic                   repair_release;
    logic [MSE_W-1:0]       mse_thresh;
    logic [3:0]             mse_window_log2;
    logic [7:0]             burst_err_thresh;
    logic [3:0]             bad_marker_thresh;
    logic [7:0]             closed_thresh;
    logic [7:0]             energy_limit;
    logic [7:0]             excursion_limit;
    logic [15:0]            repair_holdoff;
    logic [15:0]            acq_timeout;
    logic [15:0]            quality_limit;
    logic                   eye_start;
    logic [PHYS_W-1:0]      eye_lane;
    logic [15:0]            eye_window;
  } ajr_glob_cfg_t;

  typedef enum logic [2:0] {
    COMMIT_OK           = 3'd0,
    COMMIT_NOT_ONE2ONE  = 3'd1,
    COMMIT_MISSING_LANE = 3'd2,
    COMMIT_RESERVED     = 3'd3,
    COMMIT_DUP_ID       = 3'd4,
    COMMIT_BAD_COUNT    = 3'd5
  } ajr_commit_result_e;

  // Global status to the register block
  typedef struct packed {
    logic [7:0][PHYS_W-1:0]             map_active;
    logic [3:0]                         lanes_active;
    logic                               commit_pending;
    ajr_commit_result_e                 commit_result;
    logic                               group_up;
    logic [MARKER_PHASE_W-1:0]          read_phase;
    logic [SEQ_W-1:0]                   expected_seq;
    logic signed [STEP_W-1:0]           freq;
    logic                               freq_valid;
    logic [PHYS_W-1:0]                  master;
    logic                               master_valid;
    logic                               repair_outstanding;
    logic                               repair_pending;
    ajr_remap_req_t                     repair_req;
    logic [CNT_W-1:0]                   rsp_dropped;
    logic                               eye_busy;
    logic                               eye_done;
    logic [EYE_BINS-1:0][EYE_CNT_W-1:0] eye_bins;
  } ajr_glob_stat_t;

  // Interrupt causes
  typedef enum int unsigned {
    IRQ_COMMIT_DONE     = 0,
    IRQ_COMMIT_ERR      = 1,
    IRQ_REPAIR_DONE     = 2,
    IRQ_REPAIR_REFUSED  = 3,
    IRQ_REPAIR_TIMEOUT  = 4,
    IRQ_REPAIR_NO_SPARE = 5,
    IRQ_LANE_FAILED     = 6,
    IRQ_SKEW_ERR        = 7,
    IRQ_ALIGN_DROP      = 8,
    IRQ_DUP_ID          = 9,
    IRQ_LOCK_LOSS       = 10,
    IRQ_EYE_DONE        = 11,
    IRQ_GROUP_DOWN      = 12,
    IRQ_RSP_DROPPED     = 13,
    IRQ_MASTER_CHANGE   = 14
  } ajr_irq_e;

  localparam int unsigned NUM_IRQ = 15;

endpackage
