// Matched filter and LLR scaling

module fol_mf
  import fol_pkg::*;
  import fol_mf_pkg::*;
(
    input  logic    i_clk,
    input  logic    i_rst_n,
    input  mf_cfg_t i_cfg,
    input  logic    i_slot,
    input  fe_tok_t i_tok,
    output fe_tok_t o_tok,
    output logic    o_evt_false_alarm
);

  localparam int CYC_W = SLOT_CNT_W;

  localparam int TAPS_PER_CYC = 4;
  localparam int POS_W = 9;
  localparam int SEG_W = SYM_W;
  localparam int DATA_W = 13;
  localparam int PROD_W = COEF_W + MF_W_W;
  localparam int EIN_W = 12;
  localparam int EPROD_W = EIN_W + MF_SCALE_W + 1;
  localparam int ESCALE_W = EPROD_W + 12;
  localparam int SQ_W = 2 * MF_Y_W;
  localparam int STAT_W = MF_POW_W + 3;
  localparam int VFY_TERM_W = MF_Y_W + 11;

  typedef logic signed [MF_Z_W-1:0] z_t;
  typedef logic signed [MF_Y_W-1:0] y_t;

  fe_tok_t in_r;
  logic [CYC_W-1:0] cyc_r;
  fe_tok_t tok_r;
  logic false_alarm_r;

  // Record state held through the slot
  logic signed [MF_AMP_W-1:0] amp_r;
  logic [MF_POW_W-1:0] state_pow_r;
  logic signed [MF_Y_W-1:0] q_prev_r;
  logic d_prev_r;
  logic d_prev2_r;

  // Symbol class
  logic is_sym_r;
  logic is_out_r;
  logic is_err_r;
  logic is_lead_r;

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
  // Cycle 0: decode and window
  // ---------------------------------------------------------------------------

  mf_state_t state_in;
  /* verilator lint_off UNUSEDSIGNAL */
  // The decoder fields of the profile are not used here
  mf_prof_t prof;
  /* verilator lint_on UNUSEDSIGNAL */
  logic in_run;
  logic strobe0;
  logic strobe1;
  logic lead_mode;
  logic [SYM_W-1:0] sym_in;
  logic signed [MF_AMP_W-1:0] amp_in;

  assign state_in = mf_state_t'(in_r.rec.view.track.mf);
  assign prof = i_cfg.prof[in_r.rec.common.prof_idx][in_r.rec.common.prof_copy];
  assign in_run = in_r.valid && !in_r.is_reset && in_r.interp_cnt != 2'd0 &&
      (in_r.rec.common.mode == MODE_LEAD || in_r.rec.common.mode == MODE_VERIFY ||
       in_r.rec.common.mode == MODE_TRACK);
  assign strobe0 = in_r.interp_strobe[0] && in_r.interp_cnt != 2'd0;
  assign strobe1 = in_r.interp_strobe[1] && in_r.interp_cnt == 2'd2 && !strobe0;
  assign lead_mode = in_r.rec.common.mode == MODE_LEAD;

  // Burst strobe: the count in lead mode, restarted at LEAD_LEN - 13 after it
  assign sym_in = lead_mode ? in_r.rec.common.sym_cnt :
      in_r.rec.common.sym_cnt + SYM_W'(prof.lead_len) - SYM_W'(MF_LEAD_BACK - 1);
  assign amp_in = state_in.amp;

  // Quantize the interpolants into window entries
  function automatic logic signed [MF_W_W-1:0] quantize(input logic signed [IQ_W-1:0] value);
    logic signed [MF_W_W-1:0] result;
    logic signed [IQ_W:0] rounded;
    logic signed [IQ_W-MF_IN_SHIFT:0] shifted;
    rounded = (IQ_W + 1)'(value) + (IQ_W + 1)'(1 << (MF_IN_SHIFT - 1));
    shifted = (IQ_W - MF_IN_SHIFT + 1)'(rounded >>> MF_IN_SHIFT);
    if (shifted > (IQ_W - MF_IN_SHIFT + 1)'(MF_W_MAX)) begin
      result = MF_W_W'(MF_W_MAX);
    end else if (shifted < -(IQ_W - MF_IN_SHIFT + 1)'(MF_W_MAX)) begin
      result = MF_W_W'(-MF_W_MAX);
    end else begin
      result = MF_W_W'(shifted);
    end
    return result;
  endfunction

  mf_w_t x0;
  mf_w_t x1;
  mf_w_t [MF_TAPS-1:0] window;
  mf_w_t [MF_HIST-1:0] hist_new;

  assign x0.re = quantize(in_r.interp[0].re);
  assign x0.im = quantize(in_r.interp[0].im);
  assign x1.re = quantize(in_r.interp[1].re);
  assign x1.im = quantize(in_r.interp[1].im);

  // Window at the strobe and history after the slot
  always_comb begin
    if (strobe0) begin
      window = {state_in.hist, x0};
    end else begin
      window = {state_in.hist[MF_HIST-2:0], x0, x1};
    end
    if (in_r.interp_cnt == 2'd2) begin
      hist_new = {state_in.hist[MF_HIST-3:0], x0, x1};
    end else begin
      hist_new = {state_in.hist[MF_HIST-2:0], x0};
    end
  end

  // Neighbour term R1 of Q, from amp as read
  logic signed [MF_AMP_W+8:0] r1_prod;
  logic signed [MF_AMP_W-1:0] r1;

  assign r1_prod = (MF_AMP_W + 9)'(amp_in) * (MF_AMP_W + 9)'(MF_R1_MUL) +
      (MF_AMP_W + 9)'(1 << (MF_R1_SHIFT - 1));
  assign r1 = MF_AMP_W'(r1_prod >>> MF_R1_SHIFT);

  // Output symbol's spilled index and rotation
  logic [SYM_W-1:0] sym_out_idx;
  logic [1:0] rot;
  logic [POS_W-1:0] period;
  logic [4:0] lead_idx;

  assign sym_out_idx = sym_in - SYM_W'(prof.lead_len) - 1'b1;
  assign rot = sym_in[1:0];
  assign period = POS_W'(prof.d) + POS_W'(prof.p);
  assign lead_idx = 5'(sym_in - 1'b1);

  logic run_r;
  logic strobe_r;
  logic [SYM_W-1:0] sym_r;
  logic [1:0] rot_r;
  mf_w_t [MF_TAPS-1:0] window_r;
  mf_w_t [MF_HIST-1:0] hist_new_r;
  logic signed [MF_AMP_W-1:0] r1_r;
  logic [7:0] prof_d_r;
  logic [PILOT_MAX-1:0] pilot_pat_r;
  logic [DATA_W-1:0] last_data_r;
  logic [7:0] tau_r;
  logic [5:0] lead_len_r;
  logic lead_bit_r;
  logic lead_mode_r;
  logic lead_last_r;
  logic [SYM_W-1:0] cnt_r;

  always_ff @(posedge i_clk) begin
    if (cyc_r == '0) begin
      window_r    <= window;
      hist_new_r  <= hist_new;
      r1_r        <= r1;
      rot_r       <= rot;
      prof_d_r    <= prof.d;
      pilot_pat_r <= prof.pilot_pat;
      last_data_r <= DATA_W'(2) * (DATA_W'(prof.k) + DATA_W'(CRC_BITS + TAIL_BITS)) - 1'b1;
      tau_r       <= prof.verify_thr[15:8];
      lead_len_r  <= prof.lead_len;
      lead_bit_r  <= prof.lead_pat[lead_idx];
      lead_mode_r <= lead_mode;
      lead_last_r <= in_r.rec.common.sym_cnt == SYM_W'(prof.lead_len) - SYM_W'(MF_LEAD_BACK);
      cnt_r       <= in_r.rec.common.sym_cnt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r    <= 1'b0;
      strobe_r <= 1'b0;
      sym_r    <= '0;
    end else if (cyc_r == '0) begin
      run_r    <= in_run;
      strobe_r <= in_run && (strobe0 || strobe1);
      sym_r    <= sym_in;
    end
  end

  // ---------------------------------------------------------------------------
  // Divider: burst position of the output symbol
  // ---------------------------------------------------------------------------

  logic [SEG_W-1:0] seg_quo;
  logic [POS_W-1:0] pos_rem;
  logic seg_busy;

  fol_div #(
      .NUM_W(SYM_W),
      .DEN_W(POS_W),
      .QUO_W(SEG_W)
  ) u_div_pos (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_start(cyc_r == '0),
      .i_num  (sym_out_idx),
      .i_den  (period),
      .o_quo  (seg_quo),
      .o_rem  (pos_rem),
      .o_busy (seg_busy)
  );

  // ---------------------------------------------------------------------------
  // Cycles 1 to 4: filter, four complex taps per cycle
  // ---------------------------------------------------------------------------

  z_t z_re_r;
  z_t z_im_r;
  z_t tap_re;
  z_t tap_im;
  logic [1:0] group;

  assign group = 2'(cyc_r - MF_CYC_MAC_FIRST);

  always_comb begin
    tap_re = '0;
    tap_im = '0;
    for (int t = 0; t < TAPS_PER_CYC; t++) begin
      logic signed [COEF_W-1:0] coef;
      mf_w_t entry;
      coef   = i_cfg.mf_coef[{group, 2'(t)}];
      entry  = window_r[{group, 2'(t)}];
      tap_re = tap_re + MF_Z_W'(PROD_W'(coef) * PROD_W'(entry.re));
      tap_im = tap_im + MF_Z_W'(PROD_W'(coef) * PROD_W'(entry.im));
    end
  end

  always_ff @(posedge i_clk) begin
    if (cyc_r == MF_CYC_MAC_FIRST) begin
      z_re_r <= tap_re;
      z_im_r <= tap_im;
    end else if (cyc_r > MF_CYC_MAC_FIRST && cyc_r <= MF_CYC_MAC_LAST) begin
      z_re_r <= z_re_r + tap_re;
      z_im_r <= z_im_r + tap_im;
    end
  end

  // ---------------------------------------------------------------------------
  // Cycle 5: rotation onto the real axis
  // ---------------------------------------------------------------------------

  function automatic y_t round_y(input z_t value);
    y_t result;
    logic signed [MF_Z_W:0] rounded;
    logic signed [MF_Z_W-MF_Y_SHIFT:0] shifted;
    rounded = (MF_Z_W + 1)'(value) + (MF_Z_W + 1)'(1 << (MF_Y_SHIFT - 1));
    shifted = (MF_Z_W - MF_Y_SHIFT + 1)'(rounded >>> MF_Y_SHIFT);
    if (shifted > (1 << (MF_Y_W - 1)) - 1) begin
      result = y_t'((1 << (MF_Y_W - 1)) - 1);
    end else if (shifted < -(1 << (MF_Y_W - 1))) begin
      result = y_t'(-(1 << (MF_Y_W - 1)));
    end else begin
      result = y_t'(shifted);
    end
    return result;
  endfunction

  z_t u_re;
  z_t u_im;
  y_t y_r;
  y_t q_r;

  always_comb begin
    case (rot_r)
      2'd0: begin
        u_re = z_re_r;
        u_im = z_im_r;
      end
      2'd1: begin
        u_re = z_im_r;
        u_im = -z_re_r;
      end
      2'd2: begin
        u_re = -z_re_r;
        u_im = -z_im_r;
      end
      default: begin
        u_re = -z_im_r;
        u_im = z_re_r;
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (cyc_r == MF_CYC_ROTATE) begin
      y_r <= round_y(u_re);
      q_r <= round_y(u_im);
    end
  end

  // ---------------------------------------------------------------------------
  // Cycle 6: power of y
  // ---------------------------------------------------------------------------

  logic [SQ_W-1:0] y_sq_r;

  always_ff @(posedge i_clk) begin
    if (cyc_r == MF_CYC_SQUARE) begin
      y_sq_r <= SQ_W'(y_r * y_r);
    end
  end

  // ---------------------------------------------------------------------------
  // Cycle 7: symbol class and decision
  // ---------------------------------------------------------------------------

  logic is_lead;
  logic is_out;
  logic is_sym;
  logic is_pilot;
  logic [3:0] pilot_idx;
  logic [DATA_W+POS_W-1:0] data_pos;
  logic known_neg;

  assign is_out = sym_r >= SYM_W'(MF_FIRST_OUT);
  assign is_sym = sym_r > SYM_W'(lead_len_r);
  assign is_lead = is_out && !is_sym;
  assign is_pilot = is_sym && pos_rem >= POS_W'(prof_d_r);
  assign pilot_idx = 4'(pos_rem - POS_W'(prof_d_r));
  assign data_pos = (DATA_W + POS_W)'(seg_quo) * (DATA_W + POS_W)'(prof_d_r) +
      (DATA_W + POS_W)'(pos_rem);
  assign known_neg = is_lead ? lead_bit_r : pilot_pat_r[pilot_idx];

  logic d_neg_r;
  logic last_r;

  always_ff @(posedge i_clk) begin
    if (cyc_r == MF_CYC_CLASS) begin
      d_neg_r <= (is_lead || is_pilot) ? known_neg : y_r < 0;
      last_r  <= is_sym && !is_pilot && data_pos >= (DATA_W + POS_W)'(last_data_r);
    end
  end

  // ---------------------------------------------------------------------------
  // Cycle 8: SNR statistics and error-term inputs
  // ---------------------------------------------------------------------------

  // Averaging shift min(snr_shift, floor(log2(k))) with k = s - 5
  logic [SYM_W-1:0] stat_count;
  logic [3:0] count_log2;
  logic [3:0] stat_shift;

  assign stat_count = sym_r - SYM_W'(MF_FIRST_OUT - 1);

  always_comb begin
    count_log2 = '0;
    for (int b = 0; b < SYM_W; b++) begin
      if (stat_count[b]) begin
        count_log2 = 4'(b);
      end
    end
  end

  assign stat_shift = (i_cfg.snr_shift < count_log2) ? i_cfg.snr_shift : count_log2;

  logic signed [STAT_W-1:0] amp_target;
  logic signed [STAT_W-1:0] amp_step;
  logic signed [STAT_W-1:0] amp_sum;
  logic signed [STAT_W-1:0] pow_step;
  logic signed [STAT_W-1:0] pow_sum;
  logic signed [MF_AMP_W-1:0] amp_new;
  logic [MF_POW_W-1:0] pow_new;

  // Round the averaging steps, because a floored step leaves amp low and the variance high
  logic signed [STAT_W-1:0] stat_half;

  assign stat_half = (stat_shift == '0) ? '0 : STAT_W'(1) <<< (stat_shift - 1'b1);

  always_comb begin
    amp_target = d_neg_r ? -(STAT_W'(y_r) <<< 2) : (STAT_W'(y_r) <<< 2);
    amp_step = (amp_target - STAT_W'(amp_r) + stat_half) >>> stat_shift;
    amp_sum = STAT_W'(amp_r) + amp_step;
    if (amp_sum > (1 <<< (MF_AMP_W - 1)) - 1) begin
      amp_new = MF_AMP_W'((1 <<< (MF_AMP_W - 1)) - 1);
    end else if (amp_sum < -(1 <<< (MF_AMP_W - 1))) begin
      amp_new = MF_AMP_W'(-(1 <<< (MF_AMP_W - 1)));
    end else begin
      amp_new = MF_AMP_W'(amp_sum);
    end
    pow_step = ($signed(STAT_W'(y_sq_r)) - $signed(STAT_W'(state_pow_r)) + stat_half) >>>
        stat_shift;
    pow_sum = $signed(STAT_W'(state_pow_r)) + pow_step;
    if (pow_sum > (1 <<< MF_POW_W) - 1) begin
      pow_new = '1;
    end else if (pow_sum < 0) begin
      pow_new = '0;
    end else begin
      pow_new = MF_POW_W'(pow_sum);
    end
  end

  // Error-term inputs from the stored previous symbol
  always_ff @(posedge i_clk) begin
    if (cyc_r == '0) begin
      amp_r       <= amp_in;
      state_pow_r <= state_in.pow;
      q_prev_r    <= state_in.q_prev;
      d_prev_r    <= state_in.d_prev;
      d_prev2_r   <= state_in.d_prev2;
    end
  end

  logic signed [EIN_W-1:0] d_diff_r1;
  logic signed [EIN_W-1:0] ec_core;
  logic signed [EIN_W-1:0] ec_in;
  logic signed [EIN_W-1:0] et_in;

  always_comb begin
    // (d - d'') R1 is -2 R1, 0 or +2 R1
    if (d_neg_r == d_prev2_r) begin
      d_diff_r1 = '0;
    end else if (!d_neg_r) begin
      d_diff_r1 = EIN_W'(r1_r) <<< 1;
    end else begin
      d_diff_r1 = -(EIN_W'(r1_r) <<< 1);
    end
    ec_core = EIN_W'(q_prev_r) - d_diff_r1;
    ec_in   = d_prev_r ? -ec_core : ec_core;
    // (d + d'') Q' is -2 Q', 0 or +2 Q'
    if (d_neg_r != d_prev2_r) begin
      et_in = '0;
    end else if (!d_neg_r) begin
      et_in = EIN_W'(q_prev_r) <<< 1;
    end else begin
      et_in = -(EIN_W'(q_prev_r) <<< 1);
    end
  end

  // Lead term of the verification sum, (256 d y - tau (|y| + |Q|) + 1024) >> 11
  logic signed [VFY_TERM_W-1:0] vfy_corr;
  logic signed [VFY_TERM_W-1:0] vfy_mag;
  logic signed [VFY_TERM_W-1:0] vfy_sum;
  logic signed [  MF_VFY_W-1:0] vfy_term;

  always_comb begin
    vfy_corr = VFY_TERM_W'(y_r) <<< 8;
    if (d_neg_r) begin
      vfy_corr = -vfy_corr;
    end
    vfy_mag = VFY_TERM_W'(y_r < 0 ? -VFY_TERM_W'(y_r) : VFY_TERM_W'(y_r)) +
        VFY_TERM_W'(q_r < 0 ? -VFY_TERM_W'(q_r) : VFY_TERM_W'(q_r));
    vfy_sum = vfy_corr - $signed({{(VFY_TERM_W - 8) {1'b0}}, tau_r}) * vfy_mag +
        VFY_TERM_W'(1 << 10);
    vfy_term = MF_VFY_W'(vfy_sum >>> 11);
  end

  logic signed [MF_AMP_W-1:0] amp_new_r;
  logic [MF_POW_W-1:0] pow_new_r;
  logic signed [EIN_W-1:0] ec_in_r;
  logic signed [EIN_W-1:0] et_in_r;
  logic signed [MF_VFY_W-1:0] vfy_term_r;

  always_ff @(posedge i_clk) begin
    if (cyc_r == MF_CYC_STATS) begin
      amp_new_r  <= amp_new;
      pow_new_r  <= pow_new;
      ec_in_r    <= ec_in;
      et_in_r    <= et_in;
      vfy_term_r <= vfy_term;
    end
  end

  // Saturate the verification sum to its record field
  logic signed [  MF_VFY_W:0] vfy_next;
  logic signed [MF_VFY_W-1:0] vfy_new_r;

  assign vfy_next = (MF_VFY_W + 1)'(in_r.rec.common.vfy) + (MF_VFY_W + 1)'(vfy_term_r);

  always_ff @(posedge i_clk) begin
    if (cyc_r == MF_CYC_INV) begin
      if (vfy_next > (MF_VFY_W + 1)'((1 << (MF_VFY_W - 1)) - 1)) begin
        vfy_new_r <= MF_VFY_W'((1 << (MF_VFY_W - 1)) - 1);
      end else if (vfy_next < -(MF_VFY_W + 1)'(1 << (MF_VFY_W - 1))) begin
        vfy_new_r <= MF_VFY_W'(-(1 << (MF_VFY_W - 1)));
      end else begin
        vfy_new_r <= MF_VFY_W'(vfy_next);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Cycles 9 to 12: LLR scale, error products and verification
  // ---------------------------------------------------------------------------

  logic [MF_SCALE_W-1:0] inv;
  logic signed [LLR_W-1:0] llr;
  logic [7:0] llr_scale;
  logic [15:0] snr;
  logic [ISI_W-1:0] isi_w;

  fol_mf_scale u_scale (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_cyc      (cyc_r),
      .i_amp      (amp_in),
      .i_pow      (state_in.pow),
      .i_cap      ((i_cfg.llr_scale_max == '0) ? 8'(MF_CAP_DEFAULT) : i_cfg.llr_scale_max),
      .i_y        (y_r),
      .o_inv      (inv),
      .o_llr      (llr),
      .o_llr_scale(llr_scale),
      .o_snr      (snr),
      .o_isi_w    (isi_w)
  );

  logic signed [EPROD_W-1:0] ec_prod_r;
  logic signed [EPROD_W-1:0] et_prod_r;

  always_ff @(posedge i_clk) begin
    if (cyc_r == MF_CYC_INV) begin
      ec_prod_r <= EPROD_W'(ec_in_r) * EPROD_W'({1'b0, inv});
      et_prod_r <= EPROD_W'(et_in_r) * EPROD_W'({1'b0, inv});
    end
  end

  // Scale the error terms to 2^-10 cycle and 2^-10 symbol, rounding a cycle later
  function automatic logic signed [MF_ERR_W-1:0] err_round(input logic signed [ESCALE_W-1:0] value,
                                                           input logic negate);
    logic signed [ESCALE_W-1:0] shifted;
    shifted = (value + ESCALE_W'(1 << (MF_ERR_SHIFT - 1))) >>> MF_ERR_SHIFT;
    if (negate) begin
      shifted = -shifted;
    end
    if (shifted > ESCALE_W'((1 << (MF_ERR_W - 1)) - 1)) begin
      return MF_ERR_W'((1 << (MF_ERR_W - 1)) - 1);
    end else if (shifted < -ESCALE_W'(1 << (MF_ERR_W - 1))) begin
      return MF_ERR_W'(-(1 << (MF_ERR_W - 1)));
    end
    return MF_ERR_W'(shifted);
  endfunction

  logic signed [ESCALE_W-1:0] ec_scaled_r;
  logic signed [ESCALE_W-1:0] et_scaled_r;
  logic signed [MF_ERR_W-1:0] err_carrier_r;
  logic signed [MF_ERR_W-1:0] err_timing_r;

  always_ff @(posedge i_clk) begin
    if (cyc_r == MF_CYC_SCALE) begin
      ec_scaled_r <= ESCALE_W'(ec_prod_r) * ESCALE_W'(MF_KC);
      et_scaled_r <= ESCALE_W'(et_prod_r) * ESCALE_W'(MF_KT);
    end
    if (cyc_r == MF_CYC_LLR) begin
      err_carrier_r <= err_round(ec_scaled_r, 1'b0);
      err_timing_r  <= err_round(et_scaled_r, 1'b1);
    end
  end

  // ---------------------------------------------------------------------------
  // Cycle 13: token and record
  // ---------------------------------------------------------------------------

  fe_tok_t tok_out;
  mf_state_t state_out;
  logic sym_out;
  logic verify_now;
  logic verify_ok;
  logic verify_fail;
  logic burst_end;

  assign sym_out = strobe_r && is_sym_r;
  assign verify_now = strobe_r && sym_r == SYM_W'(lead_len_r);
  assign verify_ok = vfy_new_r > 0;
  assign verify_fail = verify_now && !verify_ok;
  assign burst_end = sym_out && last_r;

  always_ff @(posedge i_clk) begin
    if (cyc_r == MF_CYC_CLASS) begin
      is_sym_r  <= is_sym;
      is_out_r  <= is_out;
      is_err_r  <= sym_r >= SYM_W'(MF_FIRST_ERR);
      is_lead_r <= is_lead;
    end
  end

  always_comb begin
    tok_out = in_r;
    tok_out.sym_valid = 1'b0;
    tok_out.llr = '0;
    tok_out.sym_idx = '0;
    tok_out.sym_last = 1'b0;
    tok_out.verify_pass = 1'b0;
    tok_out.verify_fail = 1'b0;
    tok_out.snr_est = '0;
    tok_out.isi_w = '0;
    tok_out.llr_scale = '0;

    state_out = mf_state_t'(in_r.rec.view.track.mf);
    state_out.hist = hist_new_r;

    if (strobe_r && is_out_r) begin
      state_out.amp = amp_new_r;
      state_out.pow = pow_new_r;
      state_out.q_prev = q_r;
      state_out.d_prev = d_neg_r;
      state_out.d_prev2 = d_prev_r;
    end

    if (run_r) begin
      tok_out.rec.view.track.mf = state_out;
    end

    // Leave lead mode after its last strobe and restart the count
    if (strobe_r) begin
      if (lead_mode_r && lead_last_r) begin
        tok_out.rec.common.mode = MODE_VERIFY;
        tok_out.rec.common.sym_cnt = '0;
      end else begin
        tok_out.rec.common.sym_cnt = cnt_r + 1'b1;
      end
    end

    if (strobe_r && is_lead_r) begin
      tok_out.rec.common.vfy = vfy_new_r;
    end

    if (strobe_r && is_err_r) begin
      tok_out.rec.common.err_carrier = err_carrier_r;
      tok_out.rec.common.err_timing  = err_timing_r;
      tok_out.rec.common.err_valid   = 1'b1;
    end

    if (sym_out) begin
      tok_out.sym_valid = 1'b1;
      tok_out.llr = llr;
      tok_out.sym_idx = sym_r - SYM_W'(lead_len_r) - 1'b1;
      tok_out.sym_last = last_r;
      tok_out.snr_est = snr;
      tok_out.isi_w = isi_w;
      tok_out.llr_scale = llr_scale;
    end

    if (verify_now) begin
      tok_out.verify_pass = verify_ok;
      tok_out.verify_fail = !verify_ok;
      if (verify_ok) begin
        tok_out.rec.common.mode = MODE_TRACK;
      end
    end

    if (verify_fail || burst_end) begin
      tok_out.rec.common.mode = MODE_SEARCH;
      tok_out.rec.common.hold = 1'b0;
      tok_out.rec.common.sym_cnt = '0;
      tok_out.rec.common.err_carrier = '0;
      tok_out.rec.common.err_timing = '0;
      tok_out.rec.common.err_valid = 1'b0;
    end

    if (burst_end) begin
      tok_out.rec.common.seq = in_r.rec.common.seq + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tok_r         <= '0;
      false_alarm_r <= 1'b0;
    end else begin
      false_alarm_r <= cyc_r == MF_CYC_OUT && verify_fail;
      if (cyc_r == MF_CYC_OUT) begin
        tok_r <= tok_out;
      end
    end
  end

  assign o_tok = tok_r;
  assign o_evt_false_alarm = false_alarm_r;

`ifndef SYNTHESIS
  // The output must be final before the next slot captures it
  a_slot_period :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_slot |-> cyc_r > MF_CYC_OUT)
  else $error("fol_mf: slot arrived before the token was final");

  a_one_strobe :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (cyc_r == '0 && in_run) |-> !(strobe0 && in_r.interp_strobe[1] &&
                                                 in_r.interp_cnt == 2'd2))
  else $error("fol_mf: two strobed interpolants in one slot");

  a_interp_cnt :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (cyc_r == '0 && in_r.valid) |->
                   in_r.interp_cnt <= 2'd2)
  else $error("fol_mf: interp_cnt above 2");

  a_divider_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (cyc_r == MF_CYC_CLASS) |-> !seg_busy)
  else $error("fol_mf: position divider still busy");
`endif

endmodule
