// Foligno-RX shared types

package fol_pkg;

  // Channels and slot schedule
  localparam int NUM_CH = 128;
  localparam int CH_W = 7;
  localparam int SLOT_CYCLES = 20;
  localparam int SLOT_CNT_W = 5;

  // Sample and soft-value widths
  localparam int SAMPLE_W = 12;
  localparam int IQ_W = 16;
  localparam int LLR_W = 6;
  localparam int EXT_W = 6;

  // Burst limits
  localparam int NUM_PROFILES = 8;
  localparam int PROF_W = 3;
  localparam int MIN_K = 64;
  localparam int MAX_K = 1024;
  localparam int K_W = 11;
  localparam int PAYLOAD_ADDR_W = $clog2(MAX_K / 8);
  localparam int CRC_BITS = 16;
  localparam int TAIL_BITS = 4;
  localparam int MAX_CODED = 2 * (MAX_K + CRC_BITS + TAIL_BITS);
  localparam int CODED_W = 12;
  localparam int MAX_SYMS = 2352;
  localparam int SYM_W = 12;
  localparam int LEAD_MAX = 32;
  localparam int PILOT_MAX = 16;
  localparam int SEQ_W = 16;
  localparam int ITER_W = 4;
  localparam int QPP_W = 12;
  localparam int GEN_W = 5;
  localparam int OUTER_STATES = 16;

  // Front-end tables
  localparam int ACQ_HIST = 64;
  localparam int ACQ_REF_W = 4;
  localparam int MF_TAPS = 16;
  localparam int COEF_W = 12;
  localparam int MAXSTAR_ENTRIES = 8;
  localparam int MAXSTAR_W = 4;

  // Decoder engine
  localparam int WIN = 32;
  localparam int JOBQ_DEPTH = 64;
  localparam int ISI_W = 8;

  // AXI manager
  localparam int AXI_ADDR_W = 40;
  localparam int AXI_DATA_W = 64;
  localparam int AXI_STRB_W = AXI_DATA_W / 8;
  localparam int AXI_ID_W = 2;
  localparam int AXI_LEN_W = 8;
  localparam logic [AXI_ID_W-1:0] AXI_ID_SPILL = 2'd0;
  localparam logic [AXI_ID_W-1:0] AXI_ID_OUT = 2'd1;
  localparam logic [AXI_ID_W-1:0] AXI_ID_FETCH = 2'd0;

  // APB subordinate
  localparam int APB_ADDR_W = 12;
  localparam int APB_DATA_W = 32;

  // Memory layout
  localparam int RING_UNIT_BYTES = 32;
  localparam int RING_OFF_W = 16;
  localparam int RING_SIZE_W = 9;
  localparam int RSV_W = 7;
  localparam int HDR_BYTES = 32;
  localparam int COMP_IDX_W = 16;
  localparam int COMP_LOG2_W = 4;

  // Context record
  localparam int REC_W = 512;
  localparam int COMMON_W = 96;
  localparam int VIEW_W = REC_W - COMMON_W;
  localparam int SYNC_STATE_W = 160;
  localparam int FADE_STATE_W = 64;
  localparam int MF_STATE_W = VIEW_W - SYNC_STATE_W - FADE_STATE_W;

  // ---------------------------------------------------------------------------
  // Channel context record
  // ---------------------------------------------------------------------------

  typedef enum logic [1:0] {
    MODE_SEARCH = 2'd0,
    MODE_VERIFY = 2'd1,
    MODE_TRACK  = 2'd2,
    MODE_LEAD   = 2'd3
  } ch_mode_e;

  typedef struct packed {
    ch_mode_e           mode;
    logic               hold;
    logic [PROF_W-1:0]  prof_idx;
    logic               prof_copy;
    logic [SEQ_W-1:0]   seq;
    logic [SYM_W-1:0]   sym_cnt;
    logic [11:0]        level;
    logic [15:0]        noise;
    logic signed [9:0]  err_carrier;
    logic signed [9:0]  err_timing;
    logic               err_valid;
    logic signed [11:0] vfy;
  } ctx_common_t;

  // The search view belongs to fol_acq and the track view is split between
  // fol_sync, fol_fade and fol_mf. Each unit casts its slice to a struct of
  // its own package, so the slices stay opaque here.
  typedef struct packed {logic [VIEW_W-1:0] acq;} search_view_t;

  typedef struct packed {
    logic [SYNC_STATE_W-1:0] sync;
    logic [FADE_STATE_W-1:0] fade;
    logic [MF_STATE_W-1:0]   mf;
  } track_view_t;

  typedef union packed {
    search_view_t search;
    track_view_t  track;
  } ctx_view_u;

  typedef struct packed {
    ctx_common_t common;
    ctx_view_u   view;
  } ctx_rec_t;

  // ---------------------------------------------------------------------------
  // Front-end slot token
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic signed [SAMPLE_W-1:0] re;
    logic signed [SAMPLE_W-1:0] im;
  } sample_t;

  typedef struct packed {
    logic signed [IQ_W-1:0] re;
    logic signed [IQ_W-1:0] im;
  } iq_t;

  typedef struct packed {
    logic                    valid;
    logic                    is_reset;
    logic                    reset_ahead;
    logic [CH_W-1:0]         ch;
    logic [PROF_W-1:0]       prof_sel;
    sample_t sample;
    logic [1:0]              interp_cnt;
    logic [1:0]              interp_strobe;
    iq_t [1:0]               interp;
    logic signed [15:0]      freq_est;
    logic signed [15:0]      timing_est;
    logic                    sym_valid;
    logic signed [LLR_W-1:0] llr;
    logic [SYM_W-1:0]        sym_idx;
    logic                    sym_last;
    logic                    verify_pass;
    logic                    verify_fail;
    logic [15:0]             snr_est;
    logic [ISI_W-1:0]        isi_w;
    logic [7:0]              llr_scale;
    logic                    hold_in;
    logic [PROF_W-1:0]       hold_in_prof;
    logic                    hold_in_copy;
    ctx_rec_t                rec;
  } fe_tok_t;

  // ---------------------------------------------------------------------------
  // Profiles and configuration
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic [K_W-1:0]       k;
    logic [7:0]           d;
    logic [4:0]           p;
    logic [5:0]           lead_len;
    logic [LEAD_MAX-1:0]  lead_pat;
    logic [PILOT_MAX-1:0] pilot_pat;
    logic [GEN_W-1:0]     gen0;
    logic [GEN_W-1:0]     gen1;
    logic [QPP_W-1:0]     f1;
    logic [QPP_W-1:0]     f2;
    logic [ITER_W-1:0]    iter_limit;
    logic [15:0]          verify_thr;
  } prof_t;

  typedef struct packed {
    logic                                      enable;
    logic                                      quiesce;
    logic [NUM_CH-1:0]                         ch_enable;
    logic [NUM_CH-1:0][PROF_W-1:0]             ch_profile;
    logic [ACQ_HIST-1:0][1:0][ACQ_REF_W-1:0]   acq_ref;
    logic [15:0]                               acq_thr;
    logic [3:0]                                noise_shift;
    logic [MF_TAPS-1:0][COEF_W-1:0]            mf_coef;
    logic [MAXSTAR_ENTRIES-1:0][MAXSTAR_W-1:0] maxstar;
    logic [3:0]                                carrier_kp;
    logic [3:0]                                carrier_ki;
    logic [3:0]                                carrier_kr;
    logic [3:0]                                timing_kp;
    logic [3:0]                                timing_ki;
    logic [15:0]                               doppler_rate_max;
    logic [3:0]                                fade_shift;
    logic [15:0]                               fade_slope_max;
    logic [3:0]                                snr_shift;
    logic [7:0]                                llr_scale_max;
    logic [AXI_ADDR_W-1:0]                     ring_base;
    logic [RING_SIZE_W-1:0]                    ring_size;
    logic [AXI_ADDR_W-1:0]                     payload_base;
    logic [AXI_ADDR_W-1:0]                     status_base;
    logic [AXI_ADDR_W-1:0]                     comp_base;
    logic [COMP_LOG2_W-1:0]                    comp_log2;
    logic [COMP_IDX_W-1:0]                     comp_tail;
    prof_t [NUM_PROFILES-1:0][1:0]             prof;
    logic [NUM_PROFILES-1:0]                   prof_cur;
  } cfg_t;

  // ---------------------------------------------------------------------------
  // Jobs and results
  // ---------------------------------------------------------------------------

  typedef enum logic [3:0] {
    STATUS_OK          = 4'd0,
    STATUS_CRC_FAIL    = 4'd1,
    STATUS_SPILL_ERROR = 4'd2,
    STATUS_ABORTED     = 4'd3,
    STATUS_FETCH_ERROR = 4'd4
  } status_e;

  typedef struct packed {
    logic [CH_W-1:0]       ch;
    logic [SEQ_W-1:0]      seq;
    logic [RING_OFF_W-1:0] hdr_off;
    logic [RSV_W-1:0]      size;
    logic                  err;
    logic                  aborted;
  } job_entry_t;

  typedef struct packed {
    logic [CH_W-1:0]  ch;
    logic [RSV_W-1:0] size;
  } ring_free_t;

  typedef struct packed {
    logic [K_W-1:0]       k;
    logic [SYM_W-1:0]     num_syms;
    logic [7:0]           d;
    logic [4:0]           p;
    logic [PILOT_MAX-1:0] pilot_pat;
    logic [1:0]           start_state;
    logic [GEN_W-1:0]     gen0;
    logic [GEN_W-1:0]     gen1;
    logic [QPP_W-1:0]     f1;
    logic [QPP_W-1:0]     f2;
    logic [ITER_W-1:0]    iter_limit;
    logic [ISI_W-1:0]     isi_w;
  } dec_job_t;

  typedef struct packed {
    logic [CH_W-1:0]   ch;
    logic [SEQ_W-1:0]  seq;
    status_e           status;
    logic [ITER_W-1:0] iterations;
    logic              crc_ok;
    logic              early_stop;
    logic              decoded;
    logic [K_W-1:0]    k;
    logic [SYM_W-1:0]  num_syms;
    logic [15:0]       snr;
    logic [15:0]       freq;
    logic [15:0]       timing;
  } res_t;

  // ---------------------------------------------------------------------------
  // Memory records, least significant byte first in memory
  // ---------------------------------------------------------------------------

  localparam int HDR_FLAG_SPILL_ERR = 0;

  typedef struct packed {
    logic [31:0] reserved;
    logic [15:0] timing;
    logic [15:0] freq;
    logic [7:0]  llr_scale;
    logic [7:0]  isi_w;
    logic [15:0] snr;
    logic [15:0] pilot_pat;
    logic [15:0] f2;
    logic [15:0] f1;
    logic [7:0]  gen1;
    logic [7:0]  gen0;
    logic [7:0]  iter_state;
    logic [7:0]  lead_len;
    logic [7:0]  p;
    logic [7:0]  d;
    logic [15:0] k;
    logic [15:0] num_syms;
    logic [15:0] seq;
    logic [7:0]  ch;
    logic [7:0]  flags;
  } hdr_t;

  localparam int STS_FLAG_CRC_OK = 0;
  localparam int STS_FLAG_EARLY_STOP = 1;

  typedef struct packed {
    logic [127:0] reserved;
    logic [15:0]  num_syms;
    logic [15:0]  timing;
    logic [15:0]  freq;
    logic [15:0]  snr;
    logic [15:0]  k;
    logic [7:0]   flags;
    logic [7:0]   iterations;
    logic [15:0]  seq;
    logic [7:0]   ch;
    logic [7:0]   status;
  } status_rec_t;

  typedef struct packed {
    logic [15:0] reserved;
    logic [15:0] slot;
    logic [15:0] seq;
    logic [7:0]  ch;
    logic        phase;
    logic [2:0]  reserved_flags;
    logic [3:0]  status;
  } comp_entry_t;

  // ---------------------------------------------------------------------------
  // Internal AXI channels
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic [AXI_ADDR_W-1:0] addr;
    logic [AXI_LEN_W-1:0]  len;
  } axi_a_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic                  last;
  } axi_w_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [1:0]            resp;
    logic                  last;
  } axi_r_t;

  // ---------------------------------------------------------------------------
  // Counted events, one pulse per occurrence
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic overflow;
    logic detect;
    logic false_alarm;
    logic ring_full;
    logic pend_drop;
    logic spill_err;
    logic job_created;
    logic job_aborted;
    logic fetch_err;
    logic job_done;
    logic out_err;
    logic early_stop;
    logic crc_fail;
  } evt_t;

endpackage
