// Sundowner-AOA shared definitions

package sdw_pkg;

  // Array
  localparam int unsigned N_ELEM = 16;
  localparam int unsigned N_HALF = N_ELEM / 2;
  localparam int unsigned ELEM_W = $clog2(N_ELEM);
  localparam int unsigned N_UPPER = N_ELEM * (N_ELEM + 1) / 2;
  localparam int unsigned MAT_LANES = 8;
  localparam int unsigned MAT_BEATS = N_UPPER / MAT_LANES;
  localparam int unsigned MAT_BEAT_W = $clog2(MAT_BEATS);

  // Smoothing subarrays, 3x3 elements at row and column offsets 0 and 1
  localparam int unsigned SUB_N = 9;
  localparam int unsigned SUB_HALF = 4;
  localparam int unsigned SUB_CENTRE = 4;
  localparam int unsigned N_SUBARRAYS = 4;

  // Dual-polarized banks: two feeds an element, reached as 32 ports
  localparam int unsigned N_POL = 2;
  localparam int unsigned N_PORT = N_POL * N_ELEM;
  localparam int unsigned PORT_W = $clog2(N_PORT);
  localparam int unsigned SWEEP_SINGLE = N_ELEM;
  localparam int unsigned SWEEP_DUAL = N_PORT;

  // IQ stream
  localparam int unsigned IQ_W = 16;
  localparam int unsigned TDATA_W = 2 * IQ_W;
  localparam int unsigned TUSER_W = 8;
  localparam int unsigned ANT_W = 5;
  localparam int unsigned N_ANT = 1 << ANT_W;
  localparam int unsigned TUSER_ANT_LSB = 0;
  localparam int unsigned TUSER_REF_BIT = 5;
  localparam int unsigned TUSER_SW_BIT = 6;
  localparam int unsigned TUSER_HDR_BIT = 7;

  // Header
  localparam int unsigned DEV_ADDR_W = 48;
  localparam int unsigned CHAN_W = 6;
  localparam int unsigned N_CHAN = 1 << CHAN_W;
  localparam int unsigned CTE_LEN_W = 5;
  localparam int unsigned CTE_LEN_MIN = 2;
  localparam int unsigned CTE_LEN_MAX = 20;
  localparam int unsigned TS_W = 32;
  localparam int unsigned N_REF = 8;
  localparam int unsigned N_SW_MAX = 74;
  localparam int unsigned SW_IDX_W = 7;
  localparam int unsigned SNAP_MAX = 4;
  localparam int unsigned SNAP_W = 3;

  // Header beat 1 fields
  localparam int unsigned HDR1_ADDR_HI_LSB = 0;
  localparam int unsigned HDR1_CHAN_LSB = 16;
  localparam int unsigned HDR1_LEN_LSB = 22;
  localparam int unsigned HDR1_SLOT_BIT = 27;

  // Jobs, banks and epochs
  localparam int unsigned N_JOBS = 4;
  localparam int unsigned JOB_W = $clog2(N_JOBS);
  localparam int unsigned SEQ_W = 16;
  localparam int unsigned SEQ_TAG_W = 4;
  localparam int unsigned N_BANKS = 2;
  localparam int unsigned EPOCH_W = 16;

  // Context store
  localparam int unsigned CTX_SETS = 64;
  localparam int unsigned CTX_SET_W = $clog2(CTX_SETS);
  localparam int unsigned CTX_WAYS = 4;
  localparam int unsigned CTX_WAY_W = $clog2(CTX_WAYS);
  localparam int unsigned COUNT_W = 16;
  localparam int unsigned COUNT_FRAC = 8;
  localparam int unsigned AGE_W = 30;
  localparam int unsigned FORGET_W = 4;
  localparam int unsigned CTX_INDEX_W = CTX_SET_W + CTX_WAY_W;
  localparam int unsigned CTX_GROUPS = 14;
  localparam int unsigned CTX_GROUP_ENTRIES = 10;
  localparam int unsigned CTX_GUARD = 4;
  localparam int unsigned CTX_ZSUM_W = 44;
  localparam int unsigned CTX_TICK_CYCLES = 400;
  localparam int unsigned CTX_SWEEP_LOG2 = 30;

  // Covariance and real matrix
  localparam int unsigned COV_ACC_W = 40;
  localparam int unsigned MANT_W = 24;
  localparam int unsigned MANT_LEAD_BIT = 21;
  localparam int unsigned EXP_W = 8;

  // Tables
  localparam int unsigned POS_W = 16;
  localparam int unsigned POS_FRAC = 12;
  localparam int unsigned SCALE_W = 16;
  localparam int unsigned SCALE_FRAC = 14;
  localparam int unsigned CAL_W = 16;
  localparam int unsigned CAL_FRAC = 14;
  localparam int unsigned CAL_POL_ENTRIES = N_CHAN * N_ELEM;
  localparam int unsigned CAL_ENTRIES = N_POL * CAL_POL_ENTRIES;
  localparam int unsigned CAL_ADDR_W = $clog2(CAL_ENTRIES);
  localparam int unsigned CAL_RD_LAT = 2;
  localparam int unsigned SWEEP_W = 4;
  localparam int unsigned SWEEP_MIN = 4;
  localparam int unsigned SWEEP_MAX = 8;
  localparam int unsigned EL_STEP_W = 5;

  // Drift
  localparam int unsigned PHASE_W = 16;
  localparam int unsigned POWER_W = 32;
  localparam int unsigned RATIO_W = 16;

  // Jacobi outputs
  localparam int unsigned JAC_N = N_ELEM;
  localparam int unsigned EIGVAL_W = 32;
  localparam int unsigned EIGVEC_W = 24;

  // Order and search
  localparam int unsigned MAX_SRC = 3;
  localparam int unsigned SRC_W = 2;
  localparam int unsigned SUBVEC_W = 18;
  localparam int unsigned LOG2_W = 16;
  localparam int unsigned AZ_W = 12;
  localparam int unsigned EL_W = 10;
  localparam int unsigned COST_W = 32;

  // Bus widths
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;
  localparam int unsigned AXI_ADDR_W = 40;
  localparam int unsigned AXI_DATA_W = 64;
  localparam int unsigned AXI_ID_W = 4;
  localparam int unsigned AXI_LEN_W = 8;
  localparam int unsigned RING_W = 32;
  localparam int unsigned RING_LOG2_MAX = 20;
  localparam int unsigned RECORD_BEATS = 8;

  // Record status codes
  typedef enum logic [7:0] {
    ST_OK          = 8'h00,
    ST_NO_SOURCE   = 8'h01,
    ST_ACCUMULATED = 8'h02,
    ST_ABORTED     = 8'h03,
    ST_ERR_HEADER  = 8'h10,
    ST_ERR_LENGTH  = 8'h11,
    ST_ERR_TRUNC   = 8'h12,
    ST_ERR_ANTENNA = 8'h13,
    ST_ERR_SAT     = 8'h20,
    ST_ERR_POWER   = 8'h21,
    ST_ERR_OFFSET  = 8'h22,
    ST_ERR_COHERE  = 8'h23
  } sdw_status_e;

  // Bank states
  typedef enum logic [2:0] {
    BANK_FREE     = 3'd0,
    BANK_LOADING  = 3'd1,
    BANK_READY    = 3'd2,
    BANK_ACTIVE   = 3'd3,
    BANK_DRAINING = 3'd4
  } sdw_bank_state_e;

  // Register offsets
  localparam logic [APB_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] REG_VERSION = 12'h004;
  localparam logic [APB_ADDR_W-1:0] REG_CTRL = 12'h008;
  localparam logic [APB_ADDR_W-1:0] REG_ABORT = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] REG_STATUS = 12'h010;
  localparam logic [APB_ADDR_W-1:0] REG_EPOCH = 12'h014;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_STATUS = 12'h018;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_ENABLE = 12'h01C;
  localparam logic [APB_ADDR_W-1:0] REG_LOAD_ADDR_LO = 12'h020;
  localparam logic [APB_ADDR_W-1:0] REG_LOAD_ADDR_HI = 12'h024;
  localparam logic [APB_ADDR_W-1:0] REG_LOAD_CTRL = 12'h028;
  localparam logic [APB_ADDR_W-1:0] REG_COMMIT = 12'h02C;
  localparam logic [APB_ADDR_W-1:0] REG_RING_BASE_LO = 12'h030;
  localparam logic [APB_ADDR_W-1:0] REG_RING_BASE_HI = 12'h034;
  localparam logic [APB_ADDR_W-1:0] REG_RING_SIZE = 12'h038;
  localparam logic [APB_ADDR_W-1:0] REG_RING_HEAD = 12'h03C;
  localparam logic [APB_ADDR_W-1:0] REG_RING_TAIL = 12'h040;
  localparam logic [APB_ADDR_W-1:0] REG_RING_WATERMARK = 12'h044;
  localparam logic [APB_ADDR_W-1:0] REG_RING_FULL_EVENTS = 12'h048;
  localparam logic [APB_ADDR_W-1:0] REG_RING_STALL_CYCLES = 12'h04C;
  localparam logic [APB_ADDR_W-1:0] REG_RING_DROPS = 12'h050;
  localparam logic [APB_ADDR_W-1:0] REG_BANK_STATUS = 12'h054;
  localparam logic [APB_ADDR_W-1:0] REG_FORGET_SHIFT = 12'h060;
  localparam logic [APB_ADDR_W-1:0] REG_MIN_COUNT = 12'h064;
  localparam logic [APB_ADDR_W-1:0] REG_AGE_LIMIT = 12'h068;
  localparam logic [APB_ADDR_W-1:0] REG_THRESHOLD = 12'h06C;
  localparam logic [APB_ADDR_W-1:0] REG_POWER_MIN = 12'h070;
  localparam logic [APB_ADDR_W-1:0] REG_OFFSET_MAX = 12'h074;
  localparam logic [APB_ADDR_W-1:0] REG_COHERENCE_MIN = 12'h078;
  localparam logic [APB_ADDR_W-1:0] REG_SPREAD_GAIN = 12'h07C;
  localparam logic [APB_ADDR_W-1:0] REG_PKT_COUNT = 12'h080;
  localparam logic [APB_ADDR_W-1:0] REG_REC_COUNT = 12'h084;
  localparam logic [APB_ADDR_W-1:0] REG_ERR_COUNT = 12'h088;
  localparam logic [APB_ADDR_W-1:0] REG_TRACK_CTRL = 12'h090;
  localparam logic [APB_ADDR_W-1:0] REG_TRACK_GATE = 12'h094;
  localparam logic [APB_ADDR_W-1:0] REG_TRACK_MISSES = 12'h098;
  localparam logic [APB_ADDR_W-1:0] REG_TRACK_TIMEOUT = 12'h09C;
  localparam logic [APB_ADDR_W-1:0] REG_TRACK_DT_MIN = 12'h0A0;
  localparam logic [APB_ADDR_W-1:0] REG_TRACK_HORIZON = 12'h0A4;

  // Bank image byte offsets
  localparam int unsigned IMG_CTRL_OFS = 'h000;
  localparam int unsigned IMG_GEOM_OFS = 'h008;
  localparam int unsigned IMG_SUB_OFS = 'h028;
  localparam int unsigned IMG_SCALE_OFS = 'h040;
  localparam int unsigned IMG_MAP_OFS = 'h0C0;
  localparam int unsigned IMG_CAL_OFS = 'h100;
  localparam int unsigned IMG_BYTES = 'h1100;
  localparam int unsigned IMG_BEATS = IMG_BYTES / (AXI_DATA_W / 8);
  localparam int unsigned IMG_CAL1_OFS = 'h1100;
  localparam int unsigned IMG_DUAL_BYTES = 'h2100;
  localparam int unsigned IMG_DUAL_BEATS = IMG_DUAL_BYTES / (AXI_DATA_W / 8);
  localparam int unsigned IMG_SMOOTH_BIT = 24;
  localparam int unsigned IMG_DUAL_BIT = 25;
  localparam int unsigned IMG_MAP_POL_BIT = 4;

  // Register values
  localparam logic [APB_DATA_W-1:0] SDW_ID = 32'h5344_5741;
  localparam logic [APB_DATA_W-1:0] SDW_VERSION = 32'h0001_0002;

  // Record beat 0 flags
  localparam int unsigned REC_CTX_RESTART_BIT = 29;
  localparam int unsigned REC_CTX_WRITTEN_BIT = 30;
  localparam int unsigned REC_CTX_LOOKUP_BIT = 60;
  localparam int unsigned REC_DUAL_BIT = 61;
  localparam int unsigned REC_REF_OUTSIDE_BIT = 62;

  // Job identity carried beside every payload
  typedef struct packed {
    logic [JOB_W-1:0]     slot;
    logic [SEQ_TAG_W-1:0] seq;
  } sdw_job_tag_t;

  // Packet header
  typedef struct packed {
    logic [DEV_ADDR_W-1:0] dev_addr;
    logic [CHAN_W-1:0]     channel;
    logic [CTE_LEN_W-1:0]  cte_len;
    logic                  slot_2us;
    logic [TS_W-1:0]       timestamp;
  } sdw_hdr_t;

  // Register parameters captured at allocation
  typedef struct packed {
    logic [FORGET_W-1:0] forget_shift;
    logic [COUNT_W-1:0]  min_count;
    logic [AGE_W-1:0]    age_limit;
    logic                force_acc;
    logic                src_threshold;
    logic [LOG2_W-1:0]   threshold;
    logic [LOG2_W-1:0]   spread_gain;
    logic [POWER_W-1:0]  power_min;
    logic [PHASE_W-1:0]  offset_max;
    logic [RATIO_W-1:0]  coherence_min;
  } sdw_job_param_t;

  // Job table entry, fixed at allocation and header parse
  typedef struct packed {
    logic [SEQ_W-1:0]   seq;
    logic               bank;
    logic [EPOCH_W-1:0] epoch;
    sdw_job_param_t     param;
    sdw_hdr_t           hdr;
  } sdw_job_desc_t;

  typedef enum logic [2:0] {
    JOB_FREE  = 3'd0,
    JOB_OPEN  = 3'd1,
    JOB_RUN   = 3'd2,
    JOB_SOLVE = 3'd3,
    JOB_FINAL = 3'd4
  } sdw_job_state_e;

  // Job table status, updated by unit events
  typedef struct packed {
    sdw_job_state_e            state;
    sdw_status_e               status;
    logic                      ctx_restart;
    logic                      ctx_written;
    logic                      ctx_lookup;
    logic [SNAP_W-1:0]         n_snap;
    logic [COUNT_W-1:0]        count;
    logic signed [PHASE_W-1:0] offset_step;
    logic                      dual;
    logic                      ref_outside;
  } sdw_job_stat_t;

  // Switching map entry
  typedef struct packed {
    logic              valid;
    logic [ELEM_W-1:0] elem;
  } sdw_map_entry_t;

  // Per-bank tables held in flops
  typedef struct packed {
    logic [SWEEP_W-1:0]             sweeps;
    logic [EL_STEP_W-1:0]           el_steps;
    logic                           smooth;
    logic [ANT_W-1:0]               ref_ant;
    sdw_map_entry_t [N_ANT-1:0]     map;
    logic [N_HALF-1:0][POS_W-1:0]   pos_x;
    logic [N_HALF-1:0][POS_W-1:0]   pos_y;
    logic [SUB_HALF-1:0][POS_W-1:0] sub_x;
    logic [SUB_HALF-1:0][POS_W-1:0] sub_y;
    logic [N_CHAN-1:0][SCALE_W-1:0] scale;
  } sdw_bank_tab_t;

  // Per-bank polarization tables, seen only by the units that handle ports
  typedef struct packed {
    logic             dual;
    logic [N_ANT-1:0] pol;
  } sdw_bank_dual_t;

  // Ingest to drift: one sample or an end-of-packet marker
  typedef struct packed {
    sdw_job_tag_t           tag;
    logic                   eop;
    sdw_status_e            err;
    logic [SNAP_W-1:0]      n_snap;
    logic                   ref_smp;
    logic [SW_IDX_W-1:0]    index;
    logic                   pol;
    logic [ELEM_W-1:0]      elem;
    logic signed [IQ_W-1:0] q;
    logic signed [IQ_W-1:0] i;
  } sdw_ing_smp_t;

  // Drift to cov: one calibrated switched sample or an end-of-packet marker
  typedef struct packed {
    sdw_job_tag_t           tag;
    logic                   eop;
    sdw_status_e            err;
    logic [SNAP_W-1:0]      n_snap;
    logic                   pol;
    logic [ELEM_W-1:0]      elem;
    logic signed [IQ_W-1:0] q;
    logic signed [IQ_W-1:0] i;
  } sdw_cal_smp_t;

  // Cov to rvt: eight complex upper-triangle entries a beat
  typedef struct packed {
    sdw_job_tag_t                     tag;
    logic [MAT_BEAT_W-1:0]            beat;
    logic                             last;
    logic signed [EXP_W-1:0]          exponent;
    logic [SNAP_W-1:0]                n_snap;
    logic [MAT_LANES-1:0][MANT_W-1:0] im;
    logic [MAT_LANES-1:0][MANT_W-1:0] re;
  } sdw_cov_beat_t;

  // Rvt to ctx: eight real upper-triangle entries a beat
  typedef struct packed {
    sdw_job_tag_t                     tag;
    logic [MAT_BEAT_W-1:0]            beat;
    logic                             last;
    logic signed [EXP_W-1:0]          exponent;
    logic [SNAP_W-1:0]                n_snap;
    logic [MAT_LANES-1:0][MANT_W-1:0] val;
  } sdw_mat_beat_t;

  // Ctx to jac: merged matrix of a solve job
  typedef struct packed {
    sdw_job_tag_t                     tag;
    logic [MAT_BEAT_W-1:0]            beat;
    logic                             last;
    logic signed [EXP_W-1:0]          exponent;
    logic [COUNT_W-1:0]               count;
    logic [SCALE_W-1:0]               scale;
    logic [SCALE_W-1:0]               spread;
    logic [MAT_LANES-1:0][MANT_W-1:0] val;
  } sdw_jac_in_t;

  // Jac to order: one eigenpair a beat
  typedef struct packed {
    sdw_job_tag_t                    tag;
    logic [ELEM_W-1:0]               col;
    logic                            last;
    logic [SWEEP_W-1:0]              sweeps;
    logic                            smooth;
    logic [COUNT_W-1:0]              count;
    logic [SCALE_W-1:0]              scale;
    logic [SCALE_W-1:0]              spread;
    logic signed [EIGVAL_W-1:0]      eigval;
    logic [N_ELEM-1:0][EIGVEC_W-1:0] vec;
  } sdw_eig_beat_t;

  // Quality metrics, log2 values signed with eight fraction bits
  typedef struct packed {
    logic [LOG2_W-1:0] log2_lmax;
    logic [LOG2_W-1:0] log2_lnext;
    logic [LOG2_W-1:0] log2_noise;
    logic [LOG2_W-1:0] mdl_margin;
  } sdw_quality_t;

  // Order to search: signal subspace of a solve job
  typedef struct packed {
    sdw_job_tag_t                                 tag;
    logic [SRC_W-1:0]                             n_src;
    logic                                         smooth;
    logic [SCALE_W-1:0]                           scale;
    sdw_quality_t                                 quality;
    logic [MAX_SRC-1:0][N_ELEM-1:0][SUBVEC_W-1:0] vec;
  } sdw_subspace_t;

  // One ranked peak
  typedef struct packed {
    logic [COST_W-1:0] cost;
    logic [EL_W-1:0]   el;
    logic [AZ_W-1:0]   az;
  } sdw_peak_t;

  // Search to wr: result of a solve job
  typedef struct packed {
    sdw_job_tag_t            tag;
    logic [SRC_W-1:0]        n_src;
    sdw_quality_t            quality;
    sdw_peak_t [MAX_SRC-1:0] peak;
  } sdw_result_t;

  // Steering vectors between search and steer
  localparam int unsigned STEER_W = 19;
  localparam int unsigned STEER_FRAC = 17;
  localparam int unsigned STEER_LANES = 1;
  localparam int unsigned STEER_INFO_W = 12;

  // Search limits
  localparam int unsigned SEARCH_CYCLES_MAX = 2600;
  localparam int unsigned SEARCH_WALK_1 = 2;
  localparam int unsigned SEARCH_WALK_2 = 1;
  localparam int unsigned SEARCH_WALK_W = 2;
  localparam int unsigned SEARCH_SEP = 50;
  localparam int unsigned SEARCH_PLACE_W = 3;

  // Zoom 1 elevation factor of smoothing jobs, 2 ** scale
  localparam int unsigned SEARCH_SCALE_W = 2;
  localparam int unsigned SEARCH_SCALE_MAX = 2;
  localparam int unsigned SEARCH_SCALE_EL_2 = 600;
  localparam int unsigned SEARCH_SCALE_EL_4 = 750;

  // Centre elevation limits: zoom 1 at every scale, then zoom 2
  localparam int unsigned SEARCH_LIMITS = SEARCH_SCALE_MAX + 2;
  localparam int unsigned SEARCH_LIMIT_FINE = SEARCH_SCALE_MAX + 1;

  // Search request kinds
  typedef enum logic [1:0] {
    SEARCH_ZENITH = 2'd0,
    SEARCH_ROW    = 2'd1,
    SEARCH_ZOOM1  = 2'd2,
    SEARCH_ZOOM2  = 2'd3
  } sdw_search_kind_e;

  // Search to steer: job load
  typedef struct packed {
    logic [JOB_W-1:0]   slot;
    logic [SCALE_W-1:0] scale;
  } sdw_steer_job_t;

  // Search to steer: one grid point a lane
  typedef struct packed {
    logic [STEER_INFO_W-1:0] info;
    logic [EL_W-1:0]         el;
    logic [AZ_W-1:0]         az;
  } sdw_steer_req_t;

  // Steer to search: real steering vector of one point, request echoed
  typedef struct packed {
    sdw_steer_req_t                 point;
    logic [N_HALF-1:0][STEER_W-1:0] sin_psi;
    logic [N_HALF-1:0][STEER_W-1:0] cos_psi;
  } sdw_steer_vec_t;

  // Calibration read port
  typedef struct packed {
    logic                  bank;
    logic [CAL_ADDR_W-1:0] addr;
  } sdw_cal_req_t;

  typedef struct packed {
    logic signed [CAL_W-1:0] q;
    logic signed [CAL_W-1:0] i;
  } sdw_cal_coef_t;

  // Unit events to the job table
  typedef struct packed {
    logic [JOB_W-1:0] slot;
    sdw_hdr_t         hdr;
  } sdw_hdr_evt_t;

  typedef struct packed {
    logic [JOB_W-1:0]          slot;
    logic signed [PHASE_W-1:0] offset_step;
    logic                      ref_outside;
  } sdw_drift_evt_t;

  typedef struct packed {
    logic [JOB_W-1:0]  slot;
    sdw_status_e       status;
    logic [SNAP_W-1:0] n_snap;
  } sdw_end_evt_t;

  typedef enum logic [1:0] {
    CTX_EVT_LOOKUP  = 2'd0,
    CTX_EVT_WRITTEN = 2'd1
  } sdw_ctx_evt_kind_e;

  typedef struct packed {
    logic [JOB_W-1:0]       slot;
    sdw_ctx_evt_kind_e      kind;
    logic                   restart;
    logic                   solve_job;
    logic [COUNT_W-1:0]     count;
    logic [CTX_INDEX_W-1:0] index;
  } sdw_ctx_evt_t;

  // Ring writer settings and state
  typedef struct packed {
    logic [AXI_ADDR_W-1:0] base;
    logic [4:0]            size_log2;
    logic [RING_W-1:0]     tail;
    logic [RING_W-1:0]     watermark;
    logic                  drop_mode;
  } sdw_ring_cfg_t;

  typedef struct packed {
    logic [RING_W-1:0] head;
    logic [RING_W-1:0] full_events;
    logic [RING_W-1:0] stall_cycles;
    logic [RING_W-1:0] drops;
    logic              write_err;
  } sdw_ring_stat_t;

  // Per-tag tracks, one per context slot
  localparam int unsigned N_TRACKS = CTX_SETS * CTX_WAYS;
  localparam int unsigned TRACK_INDEX_W = CTX_INDEX_W;
  localparam int unsigned TRACK_AXES = 3;
  localparam int unsigned TRACK_VEC_W = 18;
  localparam int unsigned TRACK_VEC_FRAC = 16;
  localparam int unsigned TRACK_RATE_W = 18;
  localparam int unsigned TRACK_RATE_FRAC = 32;
  localparam int unsigned TRACK_COEF_W = 8;
  localparam int unsigned TRACK_GATE_W = 16;
  localparam int unsigned TRACK_MISSES_W = 4;
  localparam int unsigned TRACK_UPDATES_W = 8;
  localparam int unsigned TRACK_RESIDUAL_W = 16;
  localparam int unsigned TRACK_HORIZON_W = 24;
  localparam int unsigned TRACK_DT_MIN_W = 24;
  localparam int unsigned TRACK_DIST_W = 21;

  // Track CORDIC: 16 iterations, vectors with 20 fraction bits, angles in 0.1 degree with 10
  localparam int unsigned TRACK_CORDIC_ITERS = 16;
  localparam int unsigned TRACK_CORDIC_W = 26;
  localparam int unsigned TRACK_CORDIC_FRAC = 20;
  localparam int unsigned TRACK_ANGLE_W = 24;
  localparam int unsigned TRACK_ANGLE_FRAC = 10;

  // Track reciprocal of dt: 64-entry seed table and one Newton step
  localparam int unsigned TRACK_RECIP_INDEX_W = 6;
  localparam int unsigned TRACK_RECIP_W = 17;

  // Track register fields
  localparam int unsigned TRACK_CTRL_ENABLE_BIT = 0;
  localparam int unsigned TRACK_CTRL_ALPHA_LSB = 8;
  localparam int unsigned TRACK_CTRL_BETA_LSB = 16;

  typedef enum logic [1:0] {
    TRACK_NONE    = 2'd0,
    TRACK_NEW     = 2'd1,
    TRACK_UPDATED = 2'd2,
    TRACK_COASTED = 2'd3
  } sdw_track_state_e;

  // Tracking parameters captured at the grant
  typedef struct packed {
    logic                       enable;
    logic [TRACK_COEF_W-1:0]    alpha;
    logic [TRACK_COEF_W-1:0]    beta;
    logic [TRACK_GATE_W-1:0]    gate;
    logic [TRACK_MISSES_W-1:0]  misses;
    logic [TS_W-1:0]            timeout;
    logic [TRACK_DT_MIN_W-1:0]  dt_min;
    logic [TRACK_HORIZON_W-1:0] horizon;
  } sdw_track_param_t;

  // Record beat 7
  typedef struct packed {
    logic [TRACK_RESIDUAL_W-1:0] residual;
    logic [TRACK_UPDATES_W-1:0]  updates;
    logic [SRC_W-1:0]            peak;
    sdw_track_state_e            state;
    logic [EL_W-1:0]             el;
    logic [AZ_W-1:0]             az;
  } sdw_track_fields_t;

  localparam int unsigned REC7_AZ_LSB = 0;
  localparam int unsigned REC7_EL_LSB = 16;
  localparam int unsigned REC7_STATE_LSB = 26;
  localparam int unsigned REC7_PEAK_LSB = 28;
  localparam int unsigned REC7_UPDATES_LSB = 32;
  localparam int unsigned REC7_RESIDUAL_LSB = 48;

  // Job table view for track: parameters from the grant, context slot from the lookup
  typedef struct packed {
    sdw_track_param_t         param;
    logic [TRACK_INDEX_W-1:0] index;
  } sdw_track_job_t;

  // Track valid bits to clear after an abort, one request per table entry
  typedef struct packed {
    logic [N_JOBS-1:0]                    valid;
    logic [N_JOBS-1:0][TRACK_INDEX_W-1:0] index;
  } sdw_track_clear_t;

  // Track to wr: search result with the track fields of record beat 7
  typedef struct packed {
    sdw_track_fields_t fields;
    sdw_result_t       result;
  } sdw_track_result_t;

  // Track store word, one per context slot
  typedef struct packed {
    logic [TRACK_MISSES_W-1:0]               misses;
    logic [TRACK_UPDATES_W-1:0]              updates;
    logic [TRACK_AXES-1:0][TRACK_RATE_W-1:0] rate;
    logic [TRACK_AXES-1:0][TRACK_VEC_W-1:0]  dir;
    logic [TS_W-1:0]                         stamp;
    logic [EPOCH_W-1:0]                      epoch;
    logic [DEV_ADDR_W-1:0]                   dev_addr;
  } sdw_track_word_t;

  // Control from the register file to the job table
  typedef struct packed {
    logic               enable;
    logic               drain;
    logic               abort_pulse;
    logic               hold;
    logic               bank_valid;
    logic               bank;
    logic               dual;
    logic [EPOCH_W-1:0] epoch;
    sdw_job_param_t     param;
    sdw_track_param_t   track;
  } sdw_ctrl_t;

  // Job table state reported to the register file
  typedef struct packed {
    logic               accepting;
    logic               drained;
    logic               stopped;
    logic               pkt_open;
    logic [JOB_W:0]     jobs;
    logic [N_BANKS-1:0] bank_busy;
    logic               granted;
    logic               retired;
    logic               retired_err;
  } sdw_sched_stat_t;

endpackage
