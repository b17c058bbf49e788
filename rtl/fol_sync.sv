// Carrier and timing synchronization

module fol_sync
  import fol_pkg::*;
  import fol_sync_pkg::*;
(
    input  logic      i_clk,
    input  logic      i_rst_n,
    input  sync_cfg_t i_cfg,
    input  logic      i_slot,
    input  fe_tok_t   i_tok,
    output fe_tok_t   o_tok
);

  localparam int CYC_W = SLOT_CNT_W;
  localparam logic [CYC_W-1:0] CYC_FREQ = CYC_W'(1);
  localparam logic [CYC_W-1:0] CYC_GAIN_COS = CYC_W'(2);
  localparam logic [CYC_W-1:0] CYC_GAIN_SIN = CYC_W'(3);
  localparam logic [CYC_W-1:0] CYC_ROTATE_COS = CYC_W'(3);
  localparam logic [CYC_W-1:0] CYC_ROTATE_SIN = CYC_W'(4);
  localparam logic [CYC_W-1:0] CYC_ROUND = CYC_W'(5);
  localparam logic [CYC_W-1:0] CYC_COEF = CYC_W'(6);
  localparam logic [CYC_W-1:0] CYC_HORNER_FIRST = CYC_W'(7);
  localparam logic [CYC_W-1:0] CYC_HORNER_LAST = CYC_W'(12);
  localparam logic [CYC_W-1:0] CYC_SCALE_0 = CYC_W'(10);
  localparam logic [CYC_W-1:0] CYC_SCALE_1 = CYC_W'(13);
  localparam logic [CYC_W-1:0] CYC_OUT = CYC_W'(14);
  localparam logic [CYC_W-1:0] CYC_LAST = CYC_W'(SLOT_CYCLES - 1);

  localparam int TRIG_GAIN_W = TRIG_W + 1;
  localparam int TRIG_PROD_W = TRIG_W + GAIN_W + 1;
  localparam int PROD_W = SAMPLE_W + TRIG_GAIN_W;
  localparam int COEF_A_W = 15;
  localparam int HORNER_W = 18;
  localparam int SCALE_W = 40;
  localparam int RATE_TERM_W = ERR_W + 14;
  localparam int FREQ_TERM_W = ERR_W + 22;
  localparam int TIM_TERM_W = ERR_W + 10;
  localparam logic [TIM_POS_W-1:0] POS_MAX = '1;
  localparam logic signed [NCO_RATE_W-1:0] RATE_LIMIT = NCO_RATE_W'((1 << (NCO_RATE_W - 1)) - 1);
  localparam logic signed [FREQ_TERM_W+1:0] FREQ_MAX = (FREQ_TERM_W + 2)'((1 << (NCO_FREQ_W - 1)) - 1);
  localparam logic signed [FREQ_TERM_W+1:0] FREQ_MIN = -(FREQ_TERM_W + 2)'(1 << (NCO_FREQ_W - 1));

  typedef logic signed [COEF_A_W-1:0] coef_t;
  typedef logic signed [HORNER_W-1:0] horner_t;

  fe_tok_t in_r;
  logic [CYC_W-1:0] cyc_r;

  // Loop state after the error update
  logic run_r;
  sync_state_t state_r;
  logic signed [ERR_W-1:0] err_carrier_r;
  logic err_valid_r;
  logic signed [NCO_FREQ_W-1:0] freq_r;

  // Gain and derotation
  logic [GAIN_W-1:0] gain_r;
  logic [GAIN_OCTAVE_W-1:0] gain_octave_r;
  logic signed [TRIG_W-1:0] cos_r;
  logic signed [TRIG_W-1:0] sin_r;
  logic signed [TRIG_GAIN_W-1:0] cos_gain_r;
  logic signed [TRIG_GAIN_W-1:0] sin_gain_r;
  logic signed [PROD_W-1:0] prod_rc_r;
  logic signed [PROD_W-1:0] prod_is_r;
  logic signed [PROD_W-1:0] prod_ic_r;
  logic signed [PROD_W-1:0] prod_rs_r;
  drot_t d_r;

  // Interpolation
  coef_t a3_re_r;
  coef_t a2_re_r;
  coef_t a1_re_r;
  coef_t a3_im_r;
  coef_t a2_im_r;
  coef_t a1_im_r;
  logic [MU_W-1:0] mu0_r;
  logic [MU_W-1:0] mu1_r;
  logic [1:0] cnt_r;
  logic [TIM_POS_W-1:0] pos_end_r;
  horner_t v_re_r;
  horner_t v_im_r;
  logic signed [SCALE_W-1:0] w_re_r;
  logic signed [SCALE_W-1:0] w_im_r;
  iq_t [1:0] interp_r;


  // ---------------------------------------------------------------------------
  // Slot input
  // ---------------------------------------------------------------------------

  logic in_run;
  sync_state_t state_in;

  assign in_run = in_r.valid && !in_r.is_reset &&
      (in_r.rec.common.mode == MODE_LEAD || in_r.rec.common.mode == MODE_VERIFY ||
       in_r.rec.common.mode == MODE_TRACK);
  assign state_in = sync_state_t'(in_r.rec.view.track.sync);

  fol_slot_input u_slot_input (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_slot (i_slot),
      .i_tok  (i_tok),
      .o_tok  (in_r),
      .o_cyc  (cyc_r)
  );

  // ---------------------------------------------------------------------------
  // Cycle 0: rate, phase and timing updates from the error terms
  // ---------------------------------------------------------------------------

  logic signed [ERR_W-1:0] ec;
  logic signed [ERR_W-1:0] et;
  logic signed [RATE_TERM_W-1:0] ec_phase;
  logic signed [RATE_TERM_W-1:0] rate_term;
  logic signed [RATE_TERM_W-1:0] phase_term;
  logic signed [RATE_TERM_W:0] rate_sum;
  logic signed [RATE_TERM_W:0] rate_max;
  logic signed [NCO_RATE_W-1:0] rate_new;
  logic signed [TIM_TERM_W-1:0] et_scaled;
  logic signed [TIM_TERM_W-1:0] trate_term;
  logic signed [TIM_TERM_W-1:0] pos_term;
  logic signed [TIM_TERM_W:0] trate_sum;
  logic signed [TIM_TERM_W+1:0] pos_sum;
  sync_state_t state_upd;

  // Narrow the carrier loop as the burst goes on
  logic [1:0] loop_step;
  logic [3:0] carrier_kp;
  logic [3:0] carrier_ki;
  logic [4:0] carrier_kr;
  logic [3:0] carrier_ki_r;

  always_comb begin
    if (in_r.rec.common.sym_cnt >= SYM_W'(LOOP_FIRST_ERR + LOOP_NARROW_TWO)) begin
      loop_step = 2'd2;
    end else if (in_r.rec.common.sym_cnt >= SYM_W'(LOOP_FIRST_ERR + LOOP_NARROW_ONE)) begin
      loop_step = 2'd1;
    end else begin
      loop_step = 2'd0;
    end
  end

  assign carrier_kp = gain_add(i_cfg.carrier_kp, 3'(loop_step));
  assign carrier_ki = gain_add(i_cfg.carrier_ki, {loop_step, 1'b0});
  assign carrier_kr = 5'(i_cfg.carrier_kr) + 5'(loop_step) + 5'({loop_step, 1'b0});

  assign ec = in_r.rec.common.err_carrier;
  assign et = in_r.rec.common.err_timing;
  assign ec_phase = RATE_TERM_W'(ec) <<< 14;
  assign rate_term = ec_phase >>> carrier_kr;
  assign phase_term = ec_phase >>> carrier_kp;
  assign rate_sum = (RATE_TERM_W + 1)'(state_in.rate) + (RATE_TERM_W + 1)'(rate_term);
  assign rate_max = (i_cfg.doppler_rate_max > 16'(RATE_LIMIT)) ? (RATE_TERM_W + 1)'(RATE_LIMIT)
                  : $signed(
      (RATE_TERM_W + 1)'(i_cfg.doppler_rate_max)
  );
  assign rate_new = (rate_sum > rate_max) ? NCO_RATE_W'(rate_max)
                  : (rate_sum < -rate_max) ? NCO_RATE_W'(-rate_max) : NCO_RATE_W'(rate_sum);

  assign et_scaled = TIM_TERM_W'(et) <<< 10;
  assign trate_term = et_scaled >>> i_cfg.timing_ki;
  assign pos_term = et_scaled >>> i_cfg.timing_kp;
  assign trate_sum = (TIM_TERM_W + 1)'(state_in.trate) + (TIM_TERM_W + 1)'(trate_term);
  assign pos_sum = $signed({2'b00, state_in.pos}) + (TIM_TERM_W + 2)'(pos_term);

  always_comb begin
    state_upd = state_in;
    if (in_r.rec.common.err_valid) begin
      state_upd.rate  = rate_new;
      state_upd.phase = state_in.phase + NCO_PHASE_W'(phase_term);
      if (trate_sum > (TIM_TERM_W + 1)'(RATE_LIMIT)) begin
        state_upd.trate = RATE_LIMIT;
      end else if (trate_sum < -(TIM_TERM_W + 1)'(RATE_LIMIT) - 1) begin
        state_upd.trate = {1'b1, {(TIM_RATE_W - 1) {1'b0}}};
      end else begin
        state_upd.trate = TIM_RATE_W'(trate_sum);
      end
      if (pos_sum < 0) begin
        state_upd.pos = '0;
      end else if (pos_sum > $signed((TIM_TERM_W + 2)'(POS_MAX))) begin
        state_upd.pos = POS_MAX;
      end else begin
        state_upd.pos = TIM_POS_W'(pos_sum);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r <= 1'b0;
      state_r <= '0;
      err_carrier_r <= '0;
      err_valid_r <= 1'b0;
    end else if (cyc_r == '0) begin
      run_r <= in_run;
      state_r <= state_upd;
      err_carrier_r <= ec;
      err_valid_r <= in_r.rec.common.err_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (cyc_r == '0) begin
      carrier_ki_r <= carrier_ki;
    end
  end

  // ---------------------------------------------------------------------------
  // Cycle 0: burst gain from the level estimate
  // ---------------------------------------------------------------------------

  logic [LEVEL_W-1:0] gain_level;
  logic [GAIN_OCTAVE_W-1:0] gain_octave;
  logic [GAIN_FRAC_W-1:0] gain_frac;

  // Find the leading one, counting a level under 16 as 16
  assign gain_level = (in_r.rec.common.level < LEVEL_W'(1 << GAIN_MSB_MIN)) ? LEVEL_W'(1 << GAIN_MSB_MIN)
                    : in_r.rec.common.level;

  always_comb begin
    gain_octave = '0;
    for (int b = GAIN_MSB_MIN + 1; b < LEVEL_W; b++) begin
      if (gain_level[b]) begin
        gain_octave = GAIN_OCTAVE_W'(b - GAIN_MSB_MIN);
      end
    end
  end

  // Take the three bits under the leading one
  assign gain_frac = GAIN_FRAC_W'(gain_level >> ((GAIN_OCTAVE_W + 1)'(gain_octave) + 1'b1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gain_r <= '0;
      gain_octave_r <= '0;
    end else if (cyc_r == '0) begin
      gain_r <= gain_table(gain_frac);
      gain_octave_r <= gain_octave;
    end
  end

  // ---------------------------------------------------------------------------
  // Cycle 1: frequency update and table lookup
  // ---------------------------------------------------------------------------

  logic signed [FREQ_TERM_W-1:0] freq_term;
  logic signed [FREQ_TERM_W+1:0] freq_sum;
  logic signed [NCO_FREQ_W-1:0] freq_new;
  logic [1:0] quadrant;
  logic [5:0] offset;
  logic [TRIG_W-2:0] near;
  logic [TRIG_W-2:0] far;

  assign freq_term = (FREQ_TERM_W'(err_carrier_r) <<< 22) >>> carrier_ki_r;
  assign freq_sum = (FREQ_TERM_W + 2)'(state_r.freq) + (FREQ_TERM_W + 2)'(freq_term) +
      (FREQ_TERM_W + 2)'(state_r.rate);

  always_comb begin
    freq_new = state_r.freq;
    if (err_valid_r) begin
      if (freq_sum > FREQ_MAX) begin
        freq_new = NCO_FREQ_W'(FREQ_MAX);
      end else if (freq_sum < FREQ_MIN) begin
        freq_new = NCO_FREQ_W'(FREQ_MIN);
      end else begin
        freq_new = NCO_FREQ_W'(freq_sum);
      end
    end
  end

  // Fold the quarter-wave table over the four quadrants
  assign quadrant = state_r.phase[NCO_PHASE_W-1-:2];
  assign offset = state_r.phase[NCO_PHASE_W-3-:6];
  assign near = quarter_cos({1'b0, offset});
  assign far = quarter_cos(7'd64 - {1'b0, offset});

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      freq_r <= '0;
      cos_r  <= '0;
      sin_r  <= '0;
    end else if (cyc_r == CYC_FREQ) begin
      freq_r <= freq_new;
      case (quadrant)
        2'd0: begin
          cos_r <= $signed({1'b0, near});
          sin_r <= $signed({1'b0, far});
        end
        2'd1: begin
          cos_r <= -$signed({1'b0, far});
          sin_r <= $signed({1'b0, near});
        end
        2'd2: begin
          cos_r <= -$signed({1'b0, near});
          sin_r <= -$signed({1'b0, far});
        end
        default: begin
          cos_r <= $signed({1'b0, far});
          sin_r <= -$signed({1'b0, near});
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Cycles 2 and 3: cosine, then sine, times the gain mantissa
  // ---------------------------------------------------------------------------

  logic signed [TRIG_W-1:0] trig_in;

  // Return round(value * gain / 128)
  function automatic logic signed [TRIG_GAIN_W-1:0] trig_gain(input logic signed [TRIG_W-1:0] value,
                                                              input logic [GAIN_W-1:0] gain);
    logic signed [TRIG_PROD_W-1:0] product;
    product = TRIG_PROD_W'(value) * $signed({1'b0, gain});
    return TRIG_GAIN_W'((product + TRIG_PROD_W'(1 << (GAIN_ROUND - 1))) >>> GAIN_ROUND);
  endfunction

  assign trig_in = (cyc_r == CYC_GAIN_COS) ? cos_r : sin_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cos_gain_r <= '0;
      sin_gain_r <= '0;
    end else begin
      if (cyc_r == CYC_GAIN_COS) begin
        cos_gain_r <= trig_gain(trig_in, gain_r);
      end
      if (cyc_r == CYC_GAIN_SIN) begin
        sin_gain_r <= trig_gain(trig_in, gain_r);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Cycles 3 to 5: derotate on two multipliers, cosine products first, then
  // round at the gain's octave
  // ---------------------------------------------------------------------------

  logic signed [TRIG_GAIN_W-1:0] rot_trig;
  logic signed [PROD_W-1:0] prod_re;
  logic signed [PROD_W-1:0] prod_im;
  logic signed [PROD_W:0] rot_re;
  logic signed [PROD_W:0] rot_im;

  assign rot_trig = (cyc_r == CYC_ROTATE_COS) ? cos_gain_r : sin_gain_r;
  assign prod_re  = PROD_W'(in_r.sample.re) * PROD_W'(rot_trig);
  assign prod_im  = PROD_W'(in_r.sample.im) * PROD_W'(rot_trig);

  // Return a rounded, saturated 10-bit derotated component
  function automatic logic signed [DROT_W-1:0] drot_round(input logic signed [PROD_W:0] value,
                                                          input logic [GAIN_OCTAVE_W-1:0] octave);
    logic signed [PROD_W:0] shifted;
    logic signed [DROT_W-1:0] rounded;
    logic [4:0] shift;
    shift   = 5'(GAIN_SHIFT_MIN) + 5'(octave);
    shifted = (value + ((PROD_W + 1)'(1) <<< (shift - 1'b1))) >>> shift;
    if (shifted > (PROD_W + 1)'((1 << (DROT_W - 1)) - 1)) begin
      rounded = DROT_W'((1 << (DROT_W - 1)) - 1);
    end else if (shifted < -(PROD_W + 1)'(1 << (DROT_W - 1))) begin
      rounded = DROT_W'(-(1 << (DROT_W - 1)));
    end else begin
      rounded = DROT_W'(shifted);
    end
    return rounded;
  endfunction

  assign rot_re = (PROD_W + 1)'(prod_rc_r) + (PROD_W + 1)'(prod_is_r);
  assign rot_im = (PROD_W + 1)'(prod_ic_r) - (PROD_W + 1)'(prod_rs_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prod_rc_r <= '0;
      prod_is_r <= '0;
      prod_ic_r <= '0;
      prod_rs_r <= '0;
      d_r <= '0;
    end else begin
      if (cyc_r == CYC_ROTATE_COS) begin
        prod_rc_r <= prod_re;
        prod_ic_r <= prod_im;
      end
      if (cyc_r == CYC_ROTATE_SIN) begin
        prod_rs_r <= prod_re;
        prod_is_r <= prod_im;
      end
      if (cyc_r == CYC_ROUND) begin
        d_r.re <= drot_round(rot_re, gain_octave_r);
        d_r.im <= drot_round(rot_im, gain_octave_r);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Cycle 6: Farrow coefficients and interpolant positions
  // ---------------------------------------------------------------------------

  logic [TIM_POS_W:0] step;
  logic [TIM_POS_W+1:0] pos_next0;
  logic [TIM_POS_W+1:0] pos_next1;
  logic emit0;
  logic emit1;

  // Return six times the cubic, square and linear Farrow coefficients
  function automatic coef_t farrow_a3(
      input logic signed [DROT_W-1:0] s0, input logic signed [DROT_W-1:0] s1,
      input logic signed [DROT_W-1:0] s2, input logic signed [DROT_W-1:0] s3);
    return -coef_t'(s0) + 3 * coef_t'(s1) - 3 * coef_t'(s2) + coef_t'(s3);
  endfunction

  function automatic coef_t farrow_a2(input logic signed [DROT_W-1:0] s0,
                                      input logic signed [DROT_W-1:0] s1,
                                      input logic signed [DROT_W-1:0] s2);
    return 3 * coef_t'(s0) - 6 * coef_t'(s1) + 3 * coef_t'(s2);
  endfunction

  function automatic coef_t farrow_a1(
      input logic signed [DROT_W-1:0] s0, input logic signed [DROT_W-1:0] s1,
      input logic signed [DROT_W-1:0] s2, input logic signed [DROT_W-1:0] s3);
    return -2 * coef_t'(s0) - 3 * coef_t'(s1) + 6 * coef_t'(s2) - coef_t'(s3);
  endfunction

  assign step = (TIM_POS_W + 1)'(TIM_ONE) + (TIM_POS_W + 1)'(state_r.trate);
  assign emit0 = state_r.pos < TIM_POS_W'(TIM_ONE);
  assign pos_next0 = emit0 ? (TIM_POS_W + 2)'(state_r.pos) + (TIM_POS_W + 2)'(step)
                   : (TIM_POS_W + 2)'(state_r.pos);
  assign emit1 = emit0 && (pos_next0 < (TIM_POS_W + 2)'(TIM_ONE));
  assign pos_next1 = emit1 ? pos_next0 + (TIM_POS_W + 2)'(step) : pos_next0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      a3_re_r <= '0;
      a2_re_r <= '0;
      a1_re_r <= '0;
      a3_im_r <= '0;
      a2_im_r <= '0;
      a1_im_r <= '0;
      mu0_r <= '0;
      mu1_r <= '0;
      cnt_r <= '0;
      pos_end_r <= '0;
    end else if (cyc_r == CYC_COEF) begin
      a3_re_r <= farrow_a3(state_r.h3.re, state_r.h2.re, state_r.h1.re, d_r.re);
      a2_re_r <= farrow_a2(state_r.h3.re, state_r.h2.re, state_r.h1.re);
      a1_re_r <= farrow_a1(state_r.h3.re, state_r.h2.re, state_r.h1.re, d_r.re);
      a3_im_r <= farrow_a3(state_r.h3.im, state_r.h2.im, state_r.h1.im, d_r.im);
      a2_im_r <= farrow_a2(state_r.h3.im, state_r.h2.im, state_r.h1.im);
      a1_im_r <= farrow_a1(state_r.h3.im, state_r.h2.im, state_r.h1.im, d_r.im);
      mu0_r <= state_r.pos[TIM_POS_W-2-:MU_W];
      mu1_r <= pos_next0[TIM_POS_W-2-:MU_W];
      cnt_r <= {emit1, emit0 && !emit1};
      pos_end_r <= TIM_POS_W'(pos_next1 - (TIM_POS_W + 2)'(TIM_ONE));
    end
  end

  // ---------------------------------------------------------------------------
  // Cycles 7 to 13: Horner steps on one multiplier per component, then scaling
  // ---------------------------------------------------------------------------

  logic [CYC_W-1:0] horner_step;
  logic [1:0] horner_phase;
  logic [MU_W-1:0] mu;
  horner_t add_re;
  horner_t add_im;
  horner_t mul_in_re;
  horner_t mul_in_im;
  logic signed [HORNER_W+MU_W:0] mul_re;
  logic signed [HORNER_W+MU_W:0] mul_im;

  assign horner_step = cyc_r - CYC_HORNER_FIRST;
  assign horner_phase = (horner_step >= CYC_W'(3)) ? 2'(horner_step - CYC_W'(3)) : 2'(horner_step);
  assign mu = (horner_step >= CYC_W'(3)) ? mu1_r : mu0_r;

  always_comb begin
    case (horner_phase)
      2'd0: begin
        mul_in_re = horner_t'(a3_re_r);
        mul_in_im = horner_t'(a3_im_r);
        add_re = horner_t'(a2_re_r);
        add_im = horner_t'(a2_im_r);
      end
      2'd1: begin
        mul_in_re = v_re_r;
        mul_in_im = v_im_r;
        add_re = horner_t'(a1_re_r);
        add_im = horner_t'(a1_im_r);
      end
      default: begin
        mul_in_re = v_re_r;
        mul_in_im = v_im_r;
        add_re = '0;
        add_im = '0;
      end
    endcase
  end

  assign mul_re = (HORNER_W + MU_W + 1)'(mul_in_re) * $signed({1'b0, mu});
  assign mul_im = (HORNER_W + MU_W + 1)'(mul_in_im) * $signed({1'b0, mu});

  // Return round(16 * s1 + w / 384), saturated to 16 bits
  function automatic logic signed [IQ_W-1:0] farrow_out(input logic signed [DROT_W-1:0] s1,
                                                        input logic signed [SCALE_W-1:0] w);
    logic signed [SCALE_W-1:0] scaled;
    logic signed [SCALE_W-1:0] sum;
    logic signed [IQ_W-1:0] result;
    scaled = (w * SCALE_W'(FARROW_SIXTH) + SCALE_W'(1 << (FARROW_SIXTH_SHIFT - 1))) >>> FARROW_SIXTH_SHIFT;
    sum = (SCALE_W'(s1) <<< 4) + scaled;
    if (sum > SCALE_W'((1 << (IQ_W - 1)) - 1)) begin
      result = IQ_W'((1 << (IQ_W - 1)) - 1);
    end else if (sum < -SCALE_W'(1 << (IQ_W - 1))) begin
      result = IQ_W'(-(1 << (IQ_W - 1)));
    end else begin
      result = IQ_W'(sum);
    end
    return result;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      v_re_r   <= '0;
      v_im_r   <= '0;
      w_re_r   <= '0;
      w_im_r   <= '0;
      interp_r <= '0;
    end else begin
      if (cyc_r >= CYC_HORNER_FIRST && cyc_r <= CYC_HORNER_LAST) begin
        if (horner_phase == 2'd2) begin
          w_re_r <= SCALE_W'(mul_re);
          w_im_r <= SCALE_W'(mul_im);
        end else begin
          v_re_r <= horner_t'(mul_re >>> MU_W) + add_re;
          v_im_r <= horner_t'(mul_im >>> MU_W) + add_im;
        end
      end
      if (cyc_r == CYC_SCALE_0) begin
        interp_r[0].re <= farrow_out(state_r.h2.re, w_re_r);
        interp_r[0].im <= farrow_out(state_r.h2.im, w_im_r);
      end
      if (cyc_r == CYC_SCALE_1) begin
        interp_r[1].re <= farrow_out(state_r.h2.re, w_re_r);
        interp_r[1].im <= farrow_out(state_r.h2.im, w_im_r);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Output token
  // ---------------------------------------------------------------------------

  sync_state_t state_out;
  fe_tok_t tok_next;
  logic [1:0] count;

  assign count = cnt_r;

  always_comb begin
    state_out = state_r;
    state_out.marker = 1'b1;
    state_out.reserved = '0;
    state_out.freq = freq_r;
    state_out.phase = state_r.phase + NCO_PHASE_W'(freq_r >>> 8);
    state_out.pos = pos_end_r;
    state_out.sym_next = state_r.sym_next ^ count[0];
    state_out.h1 = d_r;
    state_out.h2 = state_r.h1;
    state_out.h3 = state_r.h2;

    tok_next = in_r;
    tok_next.interp_cnt = '0;
    tok_next.interp_strobe = '0;
    tok_next.interp = '0;
    tok_next.freq_est = '0;
    tok_next.timing_est = '0;
    if (run_r) begin
      tok_next.interp_cnt = count;
      if (count != 2'd0) begin
        tok_next.interp[0] = interp_r[0];
        tok_next.interp_strobe[0] = state_r.sym_next;
      end
      if (count == 2'd2) begin
        tok_next.interp[1] = interp_r[1];
        tok_next.interp_strobe[1] = !state_r.sym_next;
      end
      tok_next.freq_est = freq_r[NCO_FREQ_W-1-:16];
      tok_next.timing_est = 16'(state_r.trate);
      tok_next.rec.common.err_valid = 1'b0;
      tok_next.rec.view.track.sync = state_out;
    end
  end

  // Build the output token from the slot input and the result registers,
  // which all hold still from cycle 14 until the next slot has started.
  assign o_tok = tok_next;

`ifndef SYNTHESIS
  initial begin
    assert ($bits(sync_state_t) == SYNC_STATE_W);
  end

  // A slot never starts before the previous one has produced its token
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_slot |-> cyc_r == CYC_LAST);

  // The interpolant count stays within two per sample
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_slot |-> o_tok.interp_cnt <= 2'd2);

  // A running slot scales the sine and cosine by a table entry
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   run_r && cyc_r == CYC_ROTATE_COS |-> gain_r >= GAIN_W'(120) && gain_r <= GAIN_W'(218));

  // The next interpolant position stays below two samples
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   run_r && cyc_r == CYC_OUT |-> pos_end_r < TIM_POS_W'(2 * TIM_ONE - 1));
`endif

endmodule
