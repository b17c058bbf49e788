// Fade record slice and constants

package fol_fade_pkg;

  import fol_pkg::*;

  localparam int FADE_GAIN_W = 13;
  localparam int FADE_SLOPE_W = 7;
  localparam int FADE_ACC_W = 12;
  localparam int FADE_Q_W = 7;
  localparam int FADE_Q_SHIFT = 7;
  localparam int FADE_Q_MAX = 63;
  localparam int FADE_OUT_SHIFT = 10;
  localparam int FADE_RECIP_W = 13;
  localparam int FADE_NORM_SHIFT = 6;
  localparam int FADE_UNIT_GAIN = 1024;
  localparam int FADE_SLOPE_LIMIT = 63;
  localparam int FADE_COUNT_W = 5;

  // Fields of fade_slope_max
  localparam int FADE_SLOPE_MAX_LSB = 0;
  localparam int FADE_GAIN_LSB = 8;

  // Strobe schedule after detection
  localparam int FADE_LEAD_FIRST = 1;
  localparam int FADE_LEAD_SEED = 8;
  localparam int FADE_FIRST_STEP = 9;
  localparam int FADE_FIRST_DATA = 10;
  localparam int FADE_LEAD_BACK = 10;

  typedef struct packed {
    logic signed [FADE_GAIN_W-1:0] re;
    logic signed [FADE_GAIN_W-1:0] im;
  } fade_gain_t;

  typedef struct packed {
    logic signed [FADE_SLOPE_W-1:0] re;
    logic signed [FADE_SLOPE_W-1:0] im;
  } fade_slope_t;

  typedef struct packed {
    logic signed [FADE_ACC_W-1:0] re;
    logic signed [FADE_ACC_W-1:0] im;
  } fade_acc_t;

  typedef struct packed {
    fade_gain_t  gain;
    fade_slope_t slope;
    fade_acc_t   acc;
  } fade_state_t;

  // Reciprocal round(4096 / n) of the known-symbol count
  function automatic logic [FADE_RECIP_W-1:0] fade_recip(input logic [FADE_COUNT_W-1:0] count);
    logic [FADE_RECIP_W-1:0] value;
    case (count)
      5'd1: value = 13'd4096;
      5'd2: value = 13'd2048;
      5'd3: value = 13'd1365;
      5'd4: value = 13'd1024;
      5'd5: value = 13'd819;
      5'd6: value = 13'd683;
      5'd7: value = 13'd585;
      5'd8: value = 13'd512;
      5'd9: value = 13'd455;
      5'd10: value = 13'd410;
      5'd11: value = 13'd372;
      5'd12: value = 13'd341;
      5'd13: value = 13'd315;
      5'd14: value = 13'd293;
      5'd15: value = 13'd273;
      5'd16: value = 13'd256;
      default: value = 13'd0;
    endcase
    return value;
  endfunction

  // Configuration fields read by fol_fade
  typedef struct packed {
    logic [K_W-1:0]       k;
    logic [7:0]           d;
    logic [4:0]           p;
    logic [5:0]           lead_len;
    logic [LEAD_MAX-1:0]  lead_pat;
    logic [PILOT_MAX-1:0] pilot_pat;
  } fade_prof_t;

  typedef struct packed {
    logic [3:0]                         fade_shift;
    logic [15:0]                        fade_slope_max;
    fade_prof_t [NUM_PROFILES-1:0][1:0] prof;
  } fade_cfg_t;

endpackage
