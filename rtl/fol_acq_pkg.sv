// Acquisition search view

package fol_acq_pkg;

  import fol_pkg::*;

  localparam int ACQ_SEGS = 4;
  localparam int ACQ_LANES = 8;
  localparam int ACQ_FILL_W = 8;
  localparam int ACQ_FILL_MAX = 128;
  localparam int ACQ_FILL_FIRST = 65;
  localparam int ACQ_LEVEL_FRAC_W = 5;
  localparam int ACQ_LEVEL_SHIFT = 5;
  localparam int ACQ_LEVEL_W = 12;
  localparam int ACQ_NOISE_W = 16;
  localparam int ACQ_NOISE_FRAC_W = 4;
  localparam int ACQ_FLOOR_FRAC_W = 7;
  localparam int ACQ_LEVEL_HOLD = 8;
  localparam int ACQ_SLOW_SHIFT = 15;
  localparam int ACQ_METRIC_W = 16;
  localparam int ACQ_METRIC_SHIFT = 11;
  localparam int ACQ_AGE_W = 4;
  localparam int ACQ_HOLD = 12;
  localparam int ACQ_CORR_W = 11;
  localparam int ACQ_SUM_W = 12;
  localparam int ACQ_BANK_W = 21;
  localparam int ACQ_BANK_SHIFT = 7;
  localparam int ACQ_VQ_W = 14;
  localparam int ACQ_HYP_MAX = 3;
  localparam int ACQ_HYP_EDGE = 4;
  localparam int ACQ_HYPS = 2 * ACQ_HYP_EDGE + 1;
  localparam int ACQ_HYP_W = 3;
  localparam int ACQ_REF_ENERGY_W = 14;
  localparam int ACQ_HIST_ENERGY_W = 11;
  localparam int ACQ_X_W = ACQ_REF_ENERGY_W + ACQ_HIST_ENERGY_W;
  localparam int ACQ_THR_SHIFT = 19;
  localparam int ACQ_STRONG = 13;
  localparam int ACQ_STRONG_SHIFT = 16;
  localparam int ACQ_MAG_MAX = 2047;
  localparam int ACQ_OFFSET_W = 6;
  localparam int ACQ_FREQ_STEP_MUL = 3;
  localparam int ACQ_FREQ_STEP_SHIFT = 17;
  localparam int ACQ_PHASE_CARRY = 87;
  localparam int ACQ_PHASE_CARRY_SHIFT = 9;
  localparam int ANGLE_W = 16;

  // 2-bit I and Q codes: sign over magnitude
  typedef struct packed {
    logic i_sign;
    logic i_big;
    logic q_sign;
    logic q_big;
  } acq_code_t;

  typedef logic [ACQ_METRIC_W-1:0] acq_metric_t;
  typedef logic signed [ACQ_VQ_W-1:0] acq_vq_t;

  typedef struct packed {
    logic                        marker;
    acq_code_t [ACQ_HIST-1:0]    hist;
    logic [ACQ_FILL_W-1:0]       fill;
    logic [ACQ_LEVEL_FRAC_W-1:0] level_frac;
    logic                        warm;
    logic                        cand_valid;
    logic [ACQ_AGE_W-1:0]        cand_age;
    logic [ACQ_HYP_W-1:0]        cand_h;
    acq_metric_t                 prev_metric;
    acq_metric_t                 cand_metric;
    acq_metric_t                 cand_minus;
    acq_metric_t                 cand_plus;
    acq_metric_t                 cand_lo;
    acq_metric_t                 cand_hi;
    acq_vq_t                     cand_v_re;
    acq_vq_t                     cand_v_im;
    logic [ACQ_FLOOR_FRAC_W-1:0] noise_frac;
    logic                        cand_quiet;
    logic [4:0]                  reserved;
  } acq_view_t;

  // Configuration fields read by fol_acq
  typedef struct packed {
    logic [ACQ_HIST-1:0][1:0][ACQ_REF_W-1:0] acq_ref;
    logic [15:0]                             acq_thr;
    logic [3:0]                              noise_shift;
    logic [NUM_PROFILES-1:0]                 prof_cur;
  } acq_cfg_t;

endpackage
