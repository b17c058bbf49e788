// Acquisition search view

package fol_acq_pkg;

  import fol_pkg::*;

  localparam int ACQ_SEGS = 4;
  localparam int ACQ_LANES = 8;
  localparam int ACQ_FILL_W = 8;
  localparam int ACQ_FILL_MAX = 128;
  localparam int ACQ_LEVEL_FRAC_W = 5;
  localparam int ACQ_NOISE_FRAC_W = 8;
  localparam int ACQ_METRIC_W = 15;
  localparam int ACQ_AGE_W = 6;
  localparam int ACQ_CORR_W = 11;
  localparam int ACQ_DIFF_W = 14;
  localparam int ACQ_DIFF_SHIFT = 9;
  localparam int ACQ_LEAD_CORR_W = 10;
  localparam int ACQ_LEAD_ENERGY_W = 9;
  localparam int ACQ_MAG_MAX = 2047;
  localparam int ACQ_LEVEL_SHIFT = 5;
  localparam int ACQ_LEAD_MIN = 8;
  localparam int ACQ_LEAD_TOP = 32;
  localparam int ACQ_LEAD_TAIL = 7;
  localparam int ACQ_FIRST_LEAD_AGE = 5;
  localparam int ACQ_PART_MIN = 32;
  localparam int ACQ_LOUD_W = 7;
  localparam int ACQ_LOUD_MIN = 52;
  localparam int ANGLE_W = 16;

  // 2-bit I and Q codes: sign over magnitude
  typedef struct packed {
    logic i_sign;
    logic i_big;
    logic q_sign;
    logic q_big;
  } acq_code_t;

  typedef struct packed {
    logic                              marker;
    acq_code_t [ACQ_HIST-1:0]          hist;
    logic [ACQ_FILL_W-1:0]             fill;
    logic [ACQ_LEVEL_FRAC_W-1:0]       level_frac;
    logic [ACQ_NOISE_FRAC_W-1:0]       noise_frac;
    logic [ACQ_METRIC_W-1:0]           prev_metric;
    logic                              cand_valid;
    logic [ACQ_AGE_W-1:0]              cand_age;
    logic [ACQ_METRIC_W-1:0]           cand_metric;
    logic [ACQ_METRIC_W-1:0]           cand_minus;
    logic [ACQ_METRIC_W-1:0]           cand_plus;
    logic signed [ACQ_DIFF_W-1:0]      cand_d_re;
    logic signed [ACQ_DIFF_W-1:0]      cand_d_im;
    logic                              warm;
    logic                              reserved;
    logic signed [ACQ_CORR_W-1:0]      cand_s_re;
    logic signed [ACQ_CORR_W-1:0]      cand_s_im;
    logic signed [ACQ_LEAD_CORR_W-1:0] lead_corr;
    logic [ACQ_LEAD_ENERGY_W-1:0]      lead_energy;
  } acq_view_t;

  // Configuration fields read by fol_acq
  typedef struct packed {
    logic [5:0]          lead_len;
    logic [LEAD_MAX-1:0] lead_pat;
  } acq_prof_t;

  typedef struct packed {
    logic [PREAMBLE_LEN-1:0]                 preamble;
    logic [ACQ_HIST-1:0][1:0][ACQ_REF_W-1:0] acq_ref;
    logic [15:0]                             acq_thr;
    logic [3:0]                              noise_shift;
    acq_prof_t [NUM_PROFILES-1:0][1:0]       prof;
    logic [NUM_PROFILES-1:0]                 prof_cur;
  } acq_cfg_t;

endpackage
