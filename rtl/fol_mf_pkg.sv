// Matched-filter record slice and constants

package fol_mf_pkg;

  import fol_pkg::*;

  // Window and history
  localparam int MF_HIST = MF_TAPS - 1;
  localparam int MF_W_W = 5;
  localparam int MF_W_MAX = 15;
  localparam int MF_IN_SHIFT = 8;

  // Filter output
  localparam int MF_Z_W = 21;
  localparam int MF_Y_W = 10;
  localparam int MF_Y_SHIFT = 9;

  // SNR statistics and scale
  localparam int MF_AMP_W = 12;
  localparam int MF_POW_W = 18;
  localparam int MF_VAR_W = 22;
  localparam int MF_SCALE_W = 16;
  localparam int MF_SCALE_FRAC = 12;
  localparam int MF_INV_SHIFT = 20;
  localparam int MF_M1_SHIFT = 17;
  localparam int MF_SNR_SHIFT = 9;
  localparam int MF_CAP_SHIFT = 8;
  localparam int MF_CAP_DEFAULT = 255;
  localparam int MF_LLR_MAX = 31;

  // ISI weight: round(0.057 * llr_scale / 4) as (llr_scale * 29 + 1024) >> 11
  localparam int MF_ISI_MUL = 29;
  localparam int MF_ISI_SHIFT = 11;

  // Error-term constants
  localparam int MF_R1_MUL = 131;
  localparam int MF_R1_SHIFT = 10;
  localparam int MF_KC = 652;
  localparam int MF_KT = 1459;
  localparam int MF_ERR_SHIFT = 20;
  localparam int MF_ERR_W = 10;

  // Cycles of the slot after the token is captured
  localparam logic [SLOT_CNT_W-1:0] MF_CYC_LOAD = SLOT_CNT_W'(0);
  localparam logic [SLOT_CNT_W-1:0] MF_CYC_MAC_FIRST = SLOT_CNT_W'(1);
  localparam logic [SLOT_CNT_W-1:0] MF_CYC_MAC_LAST = SLOT_CNT_W'(4);
  localparam logic [SLOT_CNT_W-1:0] MF_CYC_ROTATE = SLOT_CNT_W'(5);
  localparam logic [SLOT_CNT_W-1:0] MF_CYC_SQUARE = SLOT_CNT_W'(6);
  localparam logic [SLOT_CNT_W-1:0] MF_CYC_CLASS = SLOT_CNT_W'(7);
  localparam logic [SLOT_CNT_W-1:0] MF_CYC_STATS = SLOT_CNT_W'(8);
  localparam logic [SLOT_CNT_W-1:0] MF_CYC_INV = SLOT_CNT_W'(9);
  localparam logic [SLOT_CNT_W-1:0] MF_CYC_SCALE = SLOT_CNT_W'(10);
  localparam logic [SLOT_CNT_W-1:0] MF_CYC_LLR = SLOT_CNT_W'(11);
  localparam logic [SLOT_CNT_W-1:0] MF_CYC_ISI = SLOT_CNT_W'(12);
  localparam logic [SLOT_CNT_W-1:0] MF_CYC_OUT = SLOT_CNT_W'(13);

  // Strobe schedule after detection
  localparam int MF_FIRST_OUT = 6;
  localparam int MF_FIRST_ERR = 8;
  localparam int MF_LEAD_BACK = 14;
  localparam int MF_VFY_W = 12;

  typedef struct packed {
    logic signed [MF_W_W-1:0] re;
    logic signed [MF_W_W-1:0] im;
  } mf_w_t;

  typedef struct packed {
    mf_w_t [MF_HIST-1:0]        hist;
    logic signed [MF_AMP_W-1:0] amp;
    logic [MF_POW_W-1:0]        pow;
    logic signed [MF_Y_W-1:0]   q_prev;
    logic                       d_prev;
    logic                       d_prev2;
  } mf_state_t;

  // Configuration fields read by fol_mf
  typedef struct packed {
    logic [K_W-1:0]       k;
    logic [7:0]           d;
    logic [4:0]           p;
    logic [5:0]           lead_len;
    logic [LEAD_MAX-1:0]  lead_pat;
    logic [PILOT_MAX-1:0] pilot_pat;
    logic [15:0]          verify_thr;
  } mf_prof_t;

  typedef struct packed {
    logic [MF_TAPS-1:0][COEF_W-1:0]   mf_coef;
    logic [3:0]                       snr_shift;
    logic [7:0]                       llr_scale_max;
    mf_prof_t [NUM_PROFILES-1:0][1:0] prof;
  } mf_cfg_t;

endpackage
