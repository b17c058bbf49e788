// Synchronization record slice

package fol_sync_pkg;

  import fol_pkg::*;

  localparam int NCO_PHASE_W = 24;
  localparam int NCO_FREQ_W = 28;
  localparam int NCO_RATE_W = 12;
  localparam int TIM_POS_W = 20;
  localparam int TIM_RATE_W = 12;
  localparam int DROT_W = 10;
  localparam int TRIG_W = 15;
  localparam int MU_W = 10;
  localparam int ERR_W = 10;
  localparam int TIM_ONE = 1 << (TIM_POS_W - 1);
  localparam int FARROW_SIXTH = 2731;
  localparam int FARROW_SIXTH_SHIFT = 20;

  // Burst gain T(f) * 2^(8 - p) / 128 from the leading one p of the level
  // estimate and the three bits f under it. The derotator shifts by 8 + p.
  localparam int LEVEL_W = 12;
  localparam int GAIN_W = 8;
  localparam int GAIN_OCTAVE_W = 3;
  localparam int GAIN_FRAC_W = 3;
  localparam int GAIN_MSB_MIN = 4;
  localparam int GAIN_ROUND = 7;
  localparam int GAIN_SHIFT_MIN = 8 + GAIN_MSB_MIN;

  // Carrier loop narrowing, in symbols after the first error term
  localparam int LOOP_FIRST_ERR = 8;
  localparam int LOOP_NARROW_ONE = 128;
  localparam int LOOP_NARROW_TWO = 256;
  localparam int LOOP_SHIFT_MAX = 15;

  typedef struct packed {
    logic signed [DROT_W-1:0] re;
    logic signed [DROT_W-1:0] im;
  } drot_t;

  typedef struct packed {
    logic                         marker;
    logic                         sym_next;
    logic [1:0]                   reserved;
    logic [NCO_PHASE_W-1:0]       phase;
    logic signed [NCO_FREQ_W-1:0] freq;
    logic signed [NCO_RATE_W-1:0] rate;
    logic [TIM_POS_W-1:0]         pos;
    logic signed [TIM_RATE_W-1:0] trate;
    drot_t                        h1;
    drot_t                        h2;
    drot_t                        h3;
  } sync_state_t;

  // Quarter-wave table, round(16383 * cos(2 * pi * i / 256)) for i = 0 to 64
  function automatic logic [TRIG_W-2:0] quarter_cos(input logic [6:0] index);
    logic [TRIG_W-2:0] value;
    case (index)
      7'd0: value = 14'd16383;
      7'd1: value = 14'd16378;
      7'd2: value = 14'd16363;
      7'd3: value = 14'd16339;
      7'd4: value = 14'd16304;
      7'd5: value = 14'd16260;
      7'd6: value = 14'd16206;
      7'd7: value = 14'd16142;
      7'd8: value = 14'd16068;
      7'd9: value = 14'd15985;
      7'd10: value = 14'd15892;
      7'd11: value = 14'd15790;
      7'd12: value = 14'd15678;
      7'd13: value = 14'd15556;
      7'd14: value = 14'd15425;
      7'd15: value = 14'd15285;
      7'd16: value = 14'd15136;
      7'd17: value = 14'd14977;
      7'd18: value = 14'd14810;
      7'd19: value = 14'd14634;
      7'd20: value = 14'd14449;
      7'd21: value = 14'd14255;
      7'd22: value = 14'd14052;
      7'd23: value = 14'd13841;
      7'd24: value = 14'd13622;
      7'd25: value = 14'd13394;
      7'd26: value = 14'd13159;
      7'd27: value = 14'd12915;
      7'd28: value = 14'd12664;
      7'd29: value = 14'd12405;
      7'd30: value = 14'd12139;
      7'd31: value = 14'd11865;
      7'd32: value = 14'd11585;
      7'd33: value = 14'd11297;
      7'd34: value = 14'd11002;
      7'd35: value = 14'd10701;
      7'd36: value = 14'd10393;
      7'd37: value = 14'd10079;
      7'd38: value = 14'd9759;
      7'd39: value = 14'd9433;
      7'd40: value = 14'd9102;
      7'd41: value = 14'd8765;
      7'd42: value = 14'd8423;
      7'd43: value = 14'd8075;
      7'd44: value = 14'd7723;
      7'd45: value = 14'd7366;
      7'd46: value = 14'd7005;
      7'd47: value = 14'd6639;
      7'd48: value = 14'd6270;
      7'd49: value = 14'd5896;
      7'd50: value = 14'd5519;
      7'd51: value = 14'd5139;
      7'd52: value = 14'd4756;
      7'd53: value = 14'd4370;
      7'd54: value = 14'd3981;
      7'd55: value = 14'd3590;
      7'd56: value = 14'd3196;
      7'd57: value = 14'd2801;
      7'd58: value = 14'd2404;
      7'd59: value = 14'd2005;
      7'd60: value = 14'd1606;
      7'd61: value = 14'd1205;
      7'd62: value = 14'd804;
      7'd63: value = 14'd402;
      default: value = 14'd0;
    endcase
    return value;
  endfunction

  // Gain mantissa, round(3712 / (17 + 2 f)), which is unity for L = 448 to 479
  function automatic logic [GAIN_W-1:0] gain_table(input logic [GAIN_FRAC_W-1:0] frac);
    logic [GAIN_W-1:0] value;
    case (frac)
      3'd0: value = 8'd218;
      3'd1: value = 8'd195;
      3'd2: value = 8'd177;
      3'd3: value = 8'd161;
      3'd4: value = 8'd148;
      3'd5: value = 8'd137;
      3'd6: value = 8'd128;
      default: value = 8'd120;
    endcase
    return value;
  endfunction

  // Add a narrowing step to a loop shift, saturating at the largest shift
  function automatic logic [3:0] gain_add(input logic [3:0] shift, input logic [2:0] step);
    logic [4:0] sum;
    sum = 5'(shift) + 5'(step);
    return (sum > 5'(LOOP_SHIFT_MAX)) ? 4'(LOOP_SHIFT_MAX) : sum[3:0];
  endfunction

  // Configuration fields read by fol_sync
  typedef struct packed {
    logic [3:0]  carrier_kp;
    logic [3:0]  carrier_ki;
    logic [3:0]  carrier_kr;
    logic [3:0]  timing_kp;
    logic [3:0]  timing_ki;
    logic [15:0] doppler_rate_max;
  } sync_cfg_t;

endpackage
