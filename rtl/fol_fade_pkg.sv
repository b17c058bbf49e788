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

  // Reciprocal round(4096 / n) of the interior-symbol count
  function automatic logic [FADE_RECIP_W-1:0] fade_recip(input logic [3:0] count);
    logic [FADE_RECIP_W-1:0] value;
    case (count)
      4'd1: value = 13'd4096;
      4'd2: value = 13'd2048;
      4'd3: value = 13'd1365;
      4'd4: value = 13'd1024;
      4'd5: value = 13'd819;
      4'd6: value = 13'd683;
      4'd7: value = 13'd585;
      4'd8: value = 13'd512;
      4'd9: value = 13'd455;
      4'd10: value = 13'd410;
      4'd11: value = 13'd372;
      4'd12: value = 13'd341;
      4'd13: value = 13'd315;
      4'd14: value = 13'd293;
      default: value = 13'd0;
    endcase
    return value;
  endfunction

endpackage
