// Fade estimation and compensation

module fol_fade
  import fol_pkg::*;
  import fol_fade_pkg::*;
(
    input  logic      i_clk,
    input  logic      i_rst_n,
    input  fade_cfg_t i_cfg,
    input  logic      i_slot,
    input  fe_tok_t   i_tok,
    output fe_tok_t   o_tok
);

  localparam int CYC_W = SLOT_CNT_W;
  localparam logic [CYC_W-1:0] CYC_FIRST_SUM = CYC_W'(1);
  localparam logic [CYC_W-1:0] CYC_CLASS = CYC_W'(7);
  localparam logic [CYC_W-1:0] CYC_ACC = CYC_W'(8);
  localparam logic [CYC_W-1:0] CYC_NORM = CYC_W'(9);
  localparam logic [CYC_W-1:0] CYC_UPDATE = CYC_W'(10);
  localparam logic [CYC_W-1:0] CYC_SECOND_PROD = CYC_W'(11);
  localparam logic [CYC_W-1:0] CYC_SECOND_SUM = CYC_W'(12);
  localparam logic [CYC_W-1:0] CYC_OUT = CYC_W'(13);

  localparam int POS_W = 9;
  localparam int DATA_W = 13;
  localparam int PROD_W = FADE_GAIN_W + IQ_W;
  localparam int SUM_W = PROD_W + 1;
  localparam int NORM_W = FADE_ACC_W + FADE_RECIP_W + 1;
  localparam int DIFF_W = FADE_GAIN_W + 3;

  typedef logic signed [FADE_GAIN_W-1:0] gain_t;
  typedef logic signed [FADE_ACC_W-1:0] acc_t;
  typedef logic signed [FADE_Q_W-1:0] q_t;

  fe_tok_t in_r;
  logic [CYC_W-1:0] cyc_r;
  fe_tok_t tok_r;

  // Slot decode held through the slot
  logic run_r;
  logic strobe_r;
  logic strobe_first_r;
  logic [SYM_W-1:0] sym_r;
  fade_state_t state_r;
  fade_state_t state_new_r;

  // Profile fields
  logic [7:0] prof_d_r;
  logic [4:0] prof_p_r;
  logic [DATA_W-1:0] coded_r;
  logic [PILOT_MAX-1:0] pilot_pat_r;
  logic [2:0] lead_bits_r;

  // ---------------------------------------------------------------------------
  // Slot input
  // ---------------------------------------------------------------------------

  fol_slot_input u_slot_input (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_slot (i_slot),
      .i_tok  (i_tok),
      .o_tok  (in_r),
      .o_cyc  (cyc_r)
  );

  // ---------------------------------------------------------------------------
  // Cycle 0: decode, rotation of the strobe and divider start
  // ---------------------------------------------------------------------------

  fade_state_t state_in;
  /* verilator lint_off UNUSEDSIGNAL */
  // The decoder fields of the profile are not used here
  fade_prof_t prof;
  /* verilator lint_on UNUSEDSIGNAL */
  logic in_run;
  logic strobe0;
  logic strobe1;
  logic [SYM_W-1:0] sym_in;
  logic [1:0] rot;
  iq_t x_strobe;
  logic [4:0] lead_idx;

  assign state_in = fade_state_t'(in_r.rec.view.track.fade);
  assign prof = i_cfg.prof[in_r.rec.common.prof_idx][in_r.rec.common.prof_copy];
  assign in_run = in_r.valid && !in_r.is_reset && in_r.interp_cnt != 2'd0 &&
      (in_r.rec.common.mode == MODE_VERIFY || in_r.rec.common.mode == MODE_TRACK);
  assign strobe0 = in_r.interp_strobe[0] && in_r.interp_cnt != 2'd0;
  assign strobe1 = in_r.interp_strobe[1] && in_r.interp_cnt == 2'd2 && !strobe0;
  assign sym_in = in_r.rec.common.sym_cnt;
  assign rot = 2'(sym_in + SYM_W'(prof.lead_len) + SYM_W'(3));
  assign x_strobe = strobe0 ? in_r.interp[0] : in_r.interp[1];
  assign lead_idx = 5'(SYM_W'(prof.lead_len) + sym_in - SYM_W'(FADE_LEAD_BACK));

  // Quantize a rotated component for the correlation
  function automatic q_t quantize(input logic signed [IQ_W:0] value);
    q_t result;
    logic signed [IQ_W+1:0] rounded;
    logic signed [IQ_W+1-FADE_Q_SHIFT:0] shifted;
    rounded = (IQ_W + 2)'(value) + (IQ_W + 2)'(1 << (FADE_Q_SHIFT - 1));
    shifted = (IQ_W + 2 - FADE_Q_SHIFT)'(rounded >>> FADE_Q_SHIFT);
    if (shifted > (IQ_W + 2 - FADE_Q_SHIFT)'(FADE_Q_MAX)) begin
      result = q_t'(FADE_Q_MAX);
    end else if (shifted < -(IQ_W + 2 - FADE_Q_SHIFT)'(FADE_Q_MAX)) begin
      result = q_t'(-FADE_Q_MAX);
    end else begin
      result = q_t'(shifted);
    end
    return result;
  endfunction

  logic signed [IQ_W:0] v_re;
  logic signed [IQ_W:0] v_im;

  always_comb begin
    case (rot)
      2'd0: begin
        v_re = (IQ_W + 1)'(x_strobe.re);
        v_im = (IQ_W + 1)'(x_strobe.im);
      end
      2'd1: begin
        v_re = (IQ_W + 1)'(x_strobe.im);
        v_im = -(IQ_W + 1)'(x_strobe.re);
      end
      2'd2: begin
        v_re = -(IQ_W + 1)'(x_strobe.re);
        v_im = -(IQ_W + 1)'(x_strobe.im);
      end
      default: begin
        v_re = -(IQ_W + 1)'(x_strobe.im);
        v_im = (IQ_W + 1)'(x_strobe.re);
      end
    endcase
  end

  q_t q_re_r;
  q_t q_im_r;

  always_ff @(posedge i_clk) begin
    if (cyc_r == '0) begin
      q_re_r <= quantize(v_re);
      q_im_r <= quantize(v_im);
      state_r <= state_in;
      prof_d_r <= prof.d;
      prof_p_r <= prof.p;
      coded_r <= DATA_W'(2) * (DATA_W'(prof.k) + DATA_W'(CRC_BITS + TAIL_BITS));
      pilot_pat_r <= prof.pilot_pat;
      lead_bits_r <= {
        prof.lead_pat[5'(lead_idx+1'b1)], prof.lead_pat[lead_idx], prof.lead_pat[5'(lead_idx-1'b1)]
      };
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r          <= 1'b0;
      strobe_r       <= 1'b0;
      strobe_first_r <= 1'b0;
      sym_r          <= '0;
    end else if (cyc_r == '0) begin
      run_r          <= in_run;
      strobe_r       <= in_run && (strobe0 || strobe1);
      strobe_first_r <= strobe0;
      sym_r          <= sym_in;
    end
  end

  // Burst position of the strobe
  logic [SYM_W-1:0] seg_quo;
  logic [POS_W-1:0] pos_rem;
  logic seg_busy;

  fol_div #(
      .NUM_W(SYM_W),
      .DEN_W(POS_W),
      .QUO_W(SYM_W)
  ) u_div_pos (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_start(cyc_r == '0),
      .i_num  (sym_in - SYM_W'(FADE_FIRST_DATA)),
      .i_den  (POS_W'(prof.d) + POS_W'(prof.p)),
      .o_quo  (seg_quo),
      .o_rem  (pos_rem),
      .o_busy (seg_busy)
  );

  // ---------------------------------------------------------------------------
  // Premultiply: one complex multiplier shared by the two interpolants
  // ---------------------------------------------------------------------------

  // A zero estimate passes the interpolant through
  function automatic fade_gain_t effective_gain(input fade_gain_t gain);
    fade_gain_t value;
    value = gain;
    if (gain.re == '0 && gain.im == '0) begin
      value.re = gain_t'(FADE_UNIT_GAIN);
    end
    return value;
  endfunction

  function automatic logic signed [IQ_W-1:0] premultiply_round(
      input logic signed [SUM_W-1:0] value);
    logic signed [ IQ_W-1:0] result;
    logic signed [SUM_W-1:0] shifted;
    shifted = (value + SUM_W'(1 << (FADE_OUT_SHIFT - 1))) >>> FADE_OUT_SHIFT;
    if (shifted > SUM_W'((1 << (IQ_W - 1)) - 1)) begin
      result = IQ_W'((1 << (IQ_W - 1)) - 1);
    end else if (shifted < -SUM_W'(1 << (IQ_W - 1))) begin
      result = IQ_W'(-(1 << (IQ_W - 1)));
    end else begin
      result = IQ_W'(shifted);
    end
    return result;
  endfunction

  fade_gain_t mult_gain;
  iq_t mult_x;
  logic signed [PROD_W-1:0] prod_rr_r;
  logic signed [PROD_W-1:0] prod_ii_r;
  logic signed [PROD_W-1:0] prod_ri_r;
  logic signed [PROD_W-1:0] prod_ir_r;
  iq_t out0_r;
  iq_t out1_r;

  always_comb begin
    if (cyc_r == '0) begin
      mult_gain = effective_gain(state_in.gain);
      mult_x = in_r.interp[0];
    end else begin
      mult_gain = effective_gain(strobe_first_r ? state_new_r.gain : state_r.gain);
      mult_x = in_r.interp[1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (cyc_r == '0 || cyc_r == CYC_SECOND_PROD) begin
      prod_rr_r <= PROD_W'(mult_gain.re) * PROD_W'(mult_x.re);
      prod_ii_r <= PROD_W'(mult_gain.im) * PROD_W'(mult_x.im);
      prod_ri_r <= PROD_W'(mult_gain.re) * PROD_W'(mult_x.im);
      prod_ir_r <= PROD_W'(mult_gain.im) * PROD_W'(mult_x.re);
    end
  end

  iq_t prod_out;

  assign prod_out.re = premultiply_round(SUM_W'(prod_rr_r) + SUM_W'(prod_ii_r));
  assign prod_out.im = premultiply_round(SUM_W'(prod_ri_r) - SUM_W'(prod_ir_r));

  always_ff @(posedge i_clk) begin
    if (cyc_r == CYC_FIRST_SUM) begin
      out0_r <= prod_out;
    end
    if (cyc_r == CYC_SECOND_SUM) begin
      out1_r <= prod_out;
    end
  end

  // ---------------------------------------------------------------------------
  // Cycle 7: known symbols and their neighbours
  // ---------------------------------------------------------------------------

  logic lead_known;
  logic is_pilot;
  logic [3:0] pilot_idx;
  logic [DATA_W+POS_W-1:0] data_end;

  assign lead_known = sym_r >= SYM_W'(FADE_LEAD_FIRST) && sym_r <= SYM_W'(FADE_LEAD_SEED);
  assign pilot_idx = 4'(pos_rem - POS_W'(prof_d_r));
  assign data_end = (DATA_W + POS_W)'(seg_quo + 1'b1) * (DATA_W + POS_W)'(prof_d_r);
  assign is_pilot = sym_r >= SYM_W'(FADE_FIRST_DATA) && pos_rem >= POS_W'(prof_d_r) &&
      data_end < (DATA_W + POS_W)'(coded_r);

  // Without smoothing only interior pilots are used, because the unknown data
  // neighbour of an edge pilot would turn g by up to 14 degrees at any SNR
  logic every_pilot;
  logic pilot_used;
  logic [4:0] pilot_count;

  assign every_pilot = i_cfg.fade_slope_max[FADE_GAIN_LSB+:4] != 4'd0;
  assign pilot_used = is_pilot &&
      (every_pilot || (pilot_idx != 4'd0 && 5'(pilot_idx) + 5'd2 <= prof_p_r));
  assign pilot_count = every_pilot ? 5'(pilot_idx) + 5'd1 : 5'(pilot_idx);

  logic known_r;
  logic group_end_r;
  logic [FADE_COUNT_W-1:0] count_r;
  logic sign_neg_r;
  logic signed [2:0] edge_r;

  // Known signs around the strobe: {next, own, previous}, 1 for -1
  logic [2:0] signs;
  logic next_known;
  logic prev_known;
  logic signed [2:0] next_term;
  logic signed [2:0] prev_term;

  assign signs = lead_known ? lead_bits_r : {
    pilot_pat_r[4'(pilot_idx+1'b1)], pilot_pat_r[pilot_idx], pilot_pat_r[4'(pilot_idx-1'b1)]
  };

  // A data neighbour of a pilot is unknown and counts as 0
  assign next_known = lead_known || 5'(pilot_idx) + 5'd1 < prof_p_r;
  assign prev_known = lead_known || pilot_idx != 4'd0;
  assign next_term = !next_known ? 3'sd0 : signs[2] ? -3'sd1 : 3'sd1;
  assign prev_term = !prev_known ? 3'sd0 : signs[0] ? -3'sd1 : 3'sd1;

  always_ff @(posedge i_clk) begin
    if (cyc_r == CYC_CLASS) begin
      known_r <= strobe_r && (lead_known || pilot_used);
      group_end_r <= strobe_r && pilot_used && pilot_count + (every_pilot ? 5'd0 : 5'd2) == prof_p_r;
      count_r <= lead_known ? FADE_COUNT_W'(sym_r) : FADE_COUNT_W'(pilot_count);
      sign_neg_r <= signs[1];
      edge_r <= next_term - prev_term;
    end
  end

  // ---------------------------------------------------------------------------
  // Cycle 8: correlation with the pilot waveform
  // ---------------------------------------------------------------------------

  function automatic acc_t acc_add(input acc_t acc, input logic signed [FADE_ACC_W+1:0] term);
    logic signed [FADE_ACC_W+1:0] sum;
    sum = (FADE_ACC_W + 2)'(acc) + term;
    if (sum > (FADE_ACC_W + 2)'((1 << (FADE_ACC_W - 1)) - 1)) begin
      return acc_t'((1 << (FADE_ACC_W - 1)) - 1);
    end else if (sum < -(FADE_ACC_W + 2)'(1 << (FADE_ACC_W - 1))) begin
      return acc_t'(-(1 << (FADE_ACC_W - 1)));
    end
    return acc_t'(sum);
  endfunction

  // Neighbour term e * q / 4: (e / 2) * (q >> 1) for even e, e * (q >> 2) for odd e
  function automatic logic signed [FADE_ACC_W+1:0] edge_term(input q_t q,
                                                             input logic signed [2:0] e);
    logic signed [FADE_ACC_W+1:0] half;
    logic signed [FADE_ACC_W+1:0] quarter;
    logic signed [FADE_ACC_W+1:0] result;
    half    = (FADE_ACC_W + 2)'(q >>> 1);
    quarter = (FADE_ACC_W + 2)'(q >>> 2);
    case (e)
      3'sd1:   result = quarter;
      3'sd2:   result = half;
      -3'sd1:  result = -quarter;
      -3'sd2:  result = -half;
      default: result = '0;
    endcase
    return result;
  endfunction

  logic signed [FADE_ACC_W+1:0] own_re;
  logic signed [FADE_ACC_W+1:0] own_im;
  logic signed [FADE_ACC_W+1:0] term_re;
  logic signed [FADE_ACC_W+1:0] term_im;

  assign own_re  = sign_neg_r ? -(FADE_ACC_W + 2)'(q_re_r) : (FADE_ACC_W + 2)'(q_re_r);
  assign own_im  = sign_neg_r ? -(FADE_ACC_W + 2)'(q_im_r) : (FADE_ACC_W + 2)'(q_im_r);
  assign term_re = own_re + edge_term(q_im_r, edge_r);
  assign term_im = own_im - edge_term(q_re_r, edge_r);

  fade_acc_t acc_new_r;

  always_ff @(posedge i_clk) begin
    if (cyc_r == CYC_ACC) begin
      if (known_r) begin
        acc_new_r.re <= acc_add(state_r.acc.re, term_re);
        acc_new_r.im <= acc_add(state_r.acc.im, term_im);
      end else begin
        acc_new_r <= state_r.acc;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Cycle 9: group estimate
  // ---------------------------------------------------------------------------

  function automatic gain_t normalize(input acc_t acc, input logic [FADE_RECIP_W-1:0] recip);
    gain_t result;
    logic signed [NORM_W-1:0] prod;
    logic signed [NORM_W-1:0] shifted;
    prod = NORM_W'(acc) * NORM_W'({1'b0, recip});
    shifted = (prod + NORM_W'(1 << (FADE_NORM_SHIFT - 1))) >>> FADE_NORM_SHIFT;
    if (shifted > NORM_W'((1 << (FADE_GAIN_W - 1)) - 1)) begin
      result = gain_t'((1 << (FADE_GAIN_W - 1)) - 1);
    end else if (shifted < -NORM_W'(1 << (FADE_GAIN_W - 1))) begin
      result = gain_t'(-(1 << (FADE_GAIN_W - 1)));
    end else begin
      result = gain_t'(shifted);
    end
    return result;
  endfunction

  fade_gain_t group_r;

  always_ff @(posedge i_clk) begin
    if (cyc_r == CYC_NORM) begin
      group_r.re <= normalize(acc_new_r.re, fade_recip(count_r));
      group_r.im <= normalize(acc_new_r.im, fade_recip(count_r));
    end
  end

  // ---------------------------------------------------------------------------
  // Cycle 10: estimate update along the line, smoothed at a group end
  // ---------------------------------------------------------------------------

  function automatic gain_t gain_step(input gain_t gain,
                                      input logic signed [FADE_SLOPE_W-1:0] slope);
    gain_t result;
    logic signed [FADE_GAIN_W:0] sum;
    sum = (FADE_GAIN_W + 1)'(gain) + (FADE_GAIN_W + 1)'(slope);
    if (sum > (FADE_GAIN_W + 1)'((1 << (FADE_GAIN_W - 1)) - 1)) begin
      result = gain_t'((1 << (FADE_GAIN_W - 1)) - 1);
    end else if (sum < -(FADE_GAIN_W + 1)'(1 << (FADE_GAIN_W - 1))) begin
      result = gain_t'(-(1 << (FADE_GAIN_W - 1)));
    end else begin
      result = gain_t'(sum);
    end
    return result;
  endfunction

  // Shift right with rounding to nearest, so small residuals still move the estimate
  function automatic logic signed [DIFF_W-1:0] round_shift(input logic signed [DIFF_W-1:0] value,
                                                           input logic [3:0] shift);
    logic signed [DIFF_W-1:0] half;
    half = DIFF_W'((17'd1 << shift) >> 1);
    return (value + half) >>> shift;
  endfunction

  function automatic logic signed [FADE_SLOPE_W-1:0] slope_update(
      input logic signed [FADE_SLOPE_W-1:0] slope, input gain_t group, input gain_t predicted,
      input logic [3:0] shift, input logic [FADE_SLOPE_W-2:0] limit);
    logic signed [FADE_SLOPE_W-1:0] result;
    logic signed [DIFF_W-1:0] diff;
    logic signed [DIFF_W-1:0] sum;
    logic signed [DIFF_W-1:0] bound;
    diff  = round_shift(DIFF_W'(group) - DIFF_W'(predicted), shift);
    sum   = diff + DIFF_W'(slope);
    bound = $signed(DIFF_W'(limit));
    if (sum > bound) begin
      result = FADE_SLOPE_W'(bound);
    end else if (sum < -bound) begin
      result = FADE_SLOPE_W'(-bound);
    end else begin
      result = FADE_SLOPE_W'(sum);
    end
    return result;
  endfunction

  function automatic gain_t gain_smooth(input gain_t group, input gain_t predicted,
                                        input logic [3:0] shift);
    gain_t result;
    logic signed [DIFF_W-1:0] diff;
    logic signed [DIFF_W-1:0] sum;
    diff = round_shift(DIFF_W'(group) - DIFF_W'(predicted), shift);
    sum  = DIFF_W'(predicted) + diff;
    if (sum > DIFF_W'((1 << (FADE_GAIN_W - 1)) - 1)) begin
      result = gain_t'((1 << (FADE_GAIN_W - 1)) - 1);
    end else if (sum < -DIFF_W'(1 << (FADE_GAIN_W - 1))) begin
      result = gain_t'(-(1 << (FADE_GAIN_W - 1)));
    end else begin
      result = gain_t'(sum);
    end
    return result;
  endfunction

  logic [7:0] slope_max;
  logic [3:0] smooth_shift;
  logic [FADE_SLOPE_W-2:0] slope_limit;
  fade_gain_t predicted;

  assign slope_max = i_cfg.fade_slope_max[FADE_SLOPE_MAX_LSB+:8];
  assign smooth_shift = i_cfg.fade_slope_max[FADE_GAIN_LSB+:4];
  assign slope_limit = (slope_max > 8'(FADE_SLOPE_LIMIT)) ? (FADE_SLOPE_W - 1)'(FADE_SLOPE_LIMIT)
                     : (FADE_SLOPE_W - 1)'(slope_max);

  // Register the prediction so the slope update starts from a flop
  always_ff @(posedge i_clk) begin
    if (cyc_r == CYC_NORM) begin
      predicted.re <= gain_step(state_r.gain.re, state_r.slope.re);
      predicted.im <= gain_step(state_r.gain.im, state_r.slope.im);
    end
  end

  fade_state_t state_new;

  always_comb begin
    state_new = state_r;
    if (strobe_r && lead_known) begin
      state_new.gain  = group_r;
      state_new.slope = '0;
      state_new.acc   = (sym_r == SYM_W'(FADE_LEAD_SEED)) ? '0 : acc_new_r;
    end else if (strobe_r && sym_r >= SYM_W'(FADE_FIRST_STEP)) begin
      if (group_end_r) begin
        state_new.slope.re =
            slope_update(state_r.slope.re, group_r.re, predicted.re, i_cfg.fade_shift, slope_limit);
        state_new.slope.im =
            slope_update(state_r.slope.im, group_r.im, predicted.im, i_cfg.fade_shift, slope_limit);
        state_new.gain.re = gain_smooth(group_r.re, predicted.re, smooth_shift);
        state_new.gain.im = gain_smooth(group_r.im, predicted.im, smooth_shift);
        state_new.acc = '0;
      end else begin
        state_new.gain = predicted;
        state_new.acc  = acc_new_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (cyc_r == CYC_UPDATE) begin
      state_new_r <= state_new;
    end
  end

  // ---------------------------------------------------------------------------
  // Cycle 13: token and record
  // ---------------------------------------------------------------------------

  fe_tok_t tok_out;

  always_comb begin
    tok_out = in_r;
    if (run_r) begin
      tok_out.interp[0] = out0_r;
      if (in_r.interp_cnt == 2'd2) begin
        tok_out.interp[1] = out1_r;
      end
      tok_out.rec.view.track.fade = state_new_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tok_r <= '0;
    end else if (cyc_r == CYC_OUT) begin
      tok_r <= tok_out;
    end
  end

  assign o_tok = tok_r;

`ifndef SYNTHESIS
  // The output must be final before the next slot captures it
  a_slot_period :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_slot |-> cyc_r > CYC_OUT)
  else $error("fol_fade: slot arrived before the token was final");

  a_divider_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (cyc_r == CYC_CLASS) |-> !seg_busy)
  else $error("fol_fade: position divider still busy");
`endif

endmodule
