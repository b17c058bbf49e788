// Preamble acquisition

module fol_acq
  import fol_pkg::*;
  import fol_acq_pkg::*;
  import fol_sync_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  acq_cfg_t              i_cfg,
    input  logic                  i_slot,
    input  fe_tok_t               i_tok,
    output fe_tok_t               o_tok,
    output logic                  o_hold_acq_valid,
    output logic     [PROF_W-1:0] o_hold_acq_prof,
    output logic                  o_hold_acq_copy,
    output logic                  o_evt_detect
);

  localparam int CYC_W = SLOT_CNT_W;
  localparam int LX_W = ACQ_LEVEL_W + ACQ_LEVEL_FRAC_W;
  localparam int SQ_W = 2 * ACQ_LEVEL_W;
  localparam int LANE_W = 8;
  localparam int POP_W = 8;
  localparam int CONST_W = 9;
  localparam int WIDE_W = ACQ_BANK_W + 2;
  localparam int POWER_W = 2 * ACQ_VQ_W;
  localparam int THR_W = ACQ_METRIC_W + ACQ_THR_SHIFT;
  localparam int STRONG_DIFF_W = SQ_W + 4;
  localparam int STRONG_PART_W = ACQ_X_W + STRONG_DIFF_W / 2;
  localparam int STRONG_W = ACQ_X_W + STRONG_DIFF_W;
  localparam int ML_W = ACQ_METRIC_W + SQ_W + ACQ_STRONG_SHIFT;
  localparam int STEP_W = 8;
  localparam int FLOOR_ACC_W = ACQ_NOISE_W + ACQ_FLOOR_FRAC_W;
  localparam int MUL_A_W = ACQ_X_W;
  localparam int MUL_B_W = ACQ_METRIC_W;
  localparam int MUL_W = ACQ_METRIC_W + SQ_W;

  // Slot schedule
  localparam logic [CYC_W-1:0] CYC_LEVEL_SQ = CYC_W'(1);
  localparam logic [CYC_W-1:0] CYC_FLOOR_SQ = CYC_W'(2);
  localparam logic [CYC_W-1:0] CYC_CORR_FIRST = CYC_W'(1);
  localparam logic [CYC_W-1:0] CYC_CORR_LAST = CYC_W'(8);
  localparam logic [CYC_W-1:0] CYC_STRONG_DIFF = CYC_W'(3);
  localparam logic [CYC_W-1:0] CYC_STRONG_SCALE = CYC_W'(4);
  localparam logic [CYC_W-1:0] CYC_COMMIT_FREQ = CYC_W'(7);
  localparam logic [CYC_W-1:0] CYC_COMMIT_CARRY = CYC_W'(8);
  localparam logic [CYC_W-1:0] CYC_SUMS = CYC_W'(9);
  localparam logic [CYC_W-1:0] CYC_ZERO_POWER = CYC_W'(10);
  localparam logic [CYC_W-1:0] CYC_BANK_FIRST = CYC_W'(10);
  localparam logic [CYC_W-1:0] CYC_BANK_LAST = CYC_W'(13);
  localparam logic [CYC_W-1:0] CYC_POWER_FIRST = CYC_W'(11);
  localparam logic [CYC_W-1:0] CYC_POWER_LAST = CYC_W'(14);
  localparam logic [CYC_W-1:0] CYC_THR = CYC_W'(10);
  localparam logic [CYC_W-1:0] CYC_XD_LOW = CYC_W'(11);
  localparam logic [CYC_W-1:0] CYC_XD_HIGH = CYC_W'(12);
  localparam logic [CYC_W-1:0] CYC_XD_SUM = CYC_W'(13);
  localparam logic [CYC_W-1:0] CYC_BEST = CYC_W'(15);
  localparam logic [CYC_W-1:0] CYC_PHASE = CYC_W'(16);
  localparam logic [CYC_W-1:0] CYC_TEST = CYC_W'(16);
  localparam logic [CYC_W-1:0] CYC_CROSS = CYC_W'(17);
  localparam logic [CYC_W-1:0] CYC_OUT = CYC_W'(17);
  localparam logic [CYC_W-1:0] CYC_CAPTURE = CYC_W'(18);
  localparam logic [CYC_W-1:0] CYC_LAST = CYC_W'(SLOT_CYCLES - 1);

  typedef logic signed [ACQ_CORR_W-1:0] corr_t;
  typedef logic signed [ACQ_SUM_W-1:0] sum_t;
  typedef logic signed [WIDE_W-1:0] wide_t;
  typedef logic [SQ_W-1:0] square_t;

  // Slot input and cycle counter
  fe_tok_t in_r;
  logic [CYC_W-1:0] cyc_r;

  fol_slot_input u_slot_input (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_slot (i_slot),
      .i_tok  (i_tok),
      .o_tok  (in_r),
      .o_cyc  (cyc_r)
  );

  // ---------------------------------------------------------------------------
  // Cycle 0: decode the record, quantize the sample, age the candidate
  // ---------------------------------------------------------------------------

  logic in_run;
  acq_view_t view_in;
  acq_code_t code_new;
  logic [10:0] mag_re;
  logic [10:0] mag_im;
  logic clean_start;
  logic [ACQ_LEVEL_W-1:0] level_in;
  logic level_hold;
  logic [ACQ_LEVEL_W-1:0] mag_mean;
  logic [LX_W-1:0] lx_in;
  logic [LX_W-1:0] lx_new;
  logic [ACQ_FILL_W-1:0] fill_new;
  logic full_new;
  logic warm_new;
  logic [ACQ_AGE_W-1:0] age_new;
  logic [ACQ_LEVEL_W-1:0] floor_as_read;
  logic drop;
  logic commit;
  logic [PROF_W-1:0] prof_sel;
  logic prof_copy_sel;

  // Return the magnitude of a 12-bit sample, clamped to 2047
  function automatic logic [10:0] sample_mag(input logic signed [SAMPLE_W-1:0] x);
    logic [SAMPLE_W-1:0] negated;
    logic [10:0] mag;
    negated = -x;
    if (!x[SAMPLE_W-1]) begin
      mag = x[10:0];
    end else if (negated[SAMPLE_W-1]) begin
      mag = 11'(ACQ_MAG_MAX);
    end else begin
      mag = negated[10:0];
    end
    return mag;
  endfunction

  // Return the floor level rounded to whole LSB
  function automatic logic [ACQ_LEVEL_W-1:0] floor_round(input logic [ACQ_NOISE_W-1:0] noise);
    return ACQ_LEVEL_W'((noise + ACQ_NOISE_W'(1 << (ACQ_NOISE_FRAC_W - 1))) >> ACQ_NOISE_FRAC_W);
  endfunction

  // Return a reference sample times a 2-bit code
  function automatic logic signed [ACQ_CORR_W-1:0] code_product(input logic signed [LANE_W-1:0] r,
                                                                input logic sign, input logic big);
    logic signed [ACQ_CORR_W-1:0] value;
    value = big ? ACQ_CORR_W'(r) + (ACQ_CORR_W'(r) <<< 1) : ACQ_CORR_W'(r);
    return sign ? -value : value;
  endfunction

  assign in_run = in_r.valid && !in_r.is_reset && (in_r.rec.common.mode == MODE_SEARCH);

  // Start from a clean, warm view while the track marker is still set
  always_comb begin
    view_in = acq_view_t'(in_r.rec.view.search.acq);
    if (in_r.rec.view.search.acq[VIEW_W-1]) begin
      view_in = '0;
      view_in.warm = 1'b1;
    end
  end

  // Restart the level from the floor at a clean start, because the level of
  // the last burst would hide a weak burst right behind it
  assign clean_start = in_r.rec.view.search.acq[VIEW_W-1];
  assign level_in = clean_start ? in_r.rec.common.noise[ACQ_NOISE_W-1:ACQ_NOISE_FRAC_W] :
      in_r.rec.common.level;
  assign mag_re = sample_mag(in_r.sample.re);
  assign mag_im = sample_mag(in_r.sample.im);
  assign code_new.i_sign = in_r.sample.re[SAMPLE_W-1];
  assign code_new.i_big = {1'b0, mag_re} >= level_in;
  assign code_new.q_sign = in_r.sample.im[SAMPLE_W-1];
  assign code_new.q_big = {1'b0, mag_im} >= level_in;

  // Track the mean magnitude, held over the guard that follows a clean start
  assign mag_mean = ({1'b0, mag_re} + {1'b0, mag_im}) >> 1;
  assign lx_in = {level_in, view_in.level_frac};
  assign level_hold = view_in.warm && (view_in.fill < ACQ_FILL_W'(ACQ_LEVEL_HOLD - 1));
  assign lx_new = level_hold ? lx_in : LX_W'($signed(
      {1'b0, lx_in}
  ) + ($signed(
      {1'b0, mag_mean, {ACQ_LEVEL_FRAC_W{1'b0}}} - {1'b0, lx_in}
  ) >>> ACQ_LEVEL_SHIFT));

  assign fill_new = (view_in.fill >= ACQ_FILL_W'(ACQ_FILL_MAX)) ? ACQ_FILL_W'(ACQ_FILL_MAX)
                  : view_in.fill + 1'b1;
  assign full_new = fill_new >= ACQ_FILL_W'(ACQ_HIST);
  assign warm_new = view_in.warm || (fill_new == ACQ_FILL_W'(ACQ_FILL_MAX));

  // Commit a candidate that has stayed the largest for the hold, unless it
  // was captured in quiet and a burst has come into sight since
  assign age_new = view_in.cand_age + 1'b1;
  assign floor_as_read = floor_round(in_r.rec.common.noise);
  assign drop = view_in.cand_quiet && ({1'b0, level_in} > {floor_as_read, 1'b0});
  assign commit = in_run && full_new && view_in.cand_valid && (age_new == ACQ_AGE_W'(ACQ_HOLD)) && !drop;

  // Profile a detection captures
  assign prof_sel = in_r.prof_sel;
  assign prof_copy_sel = i_cfg.prof_cur[prof_sel];

  logic run_r;
  logic full_r;
  logic first_r;
  logic warm_r;
  logic floor_run_r;
  logic floor_warm_r;
  logic held_r;
  logic commit_r;
  logic [3:0] floor_shift_r;
  acq_code_t code_new_r;
  logic [LX_W-1:0] lx_new_r;
  logic [ACQ_NOISE_W-1:0] noise_in_r;
  logic [ACQ_AGE_W-1:0] age_r;
  logic [PROF_W-1:0] prof_idx_r;
  logic prof_copy_r;

  // Average the first floor levels after a reset as a running mean
  logic [3:0] fill_log;

  always_comb begin
    fill_log = '0;
    for (int b = 1; b < ACQ_FILL_W; b++) begin
      if (fill_new[b]) begin
        fill_log = 4'(b);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r <= 1'b0;
      full_r <= 1'b0;
      first_r <= 1'b0;
      warm_r <= 1'b0;
      floor_run_r <= 1'b0;
      floor_warm_r <= 1'b0;
      held_r <= 1'b0;
      commit_r <= 1'b0;
      floor_shift_r <= '0;
      code_new_r <= '0;
      lx_new_r <= '0;
      noise_in_r <= '0;
      age_r <= '0;
      prof_idx_r <= '0;
      prof_copy_r <= 1'b0;
    end else if (cyc_r == '0) begin
      run_r <= in_run;
      full_r <= full_new;
      first_r <= fill_new >= ACQ_FILL_W'(ACQ_FILL_FIRST);
      warm_r <= warm_new;
      floor_warm_r <= view_in.warm;
      floor_run_r <= !view_in.cand_valid && (!view_in.warm ||
                                             (fill_new == ACQ_FILL_W'(ACQ_FILL_MAX)));
      held_r <= view_in.cand_valid && !(full_new && (age_new == ACQ_AGE_W'(ACQ_HOLD)) && drop);
      commit_r <= commit;
      floor_shift_r <= (warm_new || i_cfg.noise_shift < fill_log) ? i_cfg.noise_shift : fill_log;
      code_new_r <= code_new;
      lx_new_r <= lx_new;
      noise_in_r <= in_r.rec.common.noise;
      age_r <= age_new;
      prof_idx_r <= prof_sel;
      prof_copy_r <= prof_copy_sel;
    end
  end

  // Rebuild the view from the slot input, which holds still for the whole slot
  acq_view_t view_cur;

  always_comb begin
    view_cur = view_in;
    view_cur.hist = {view_in.hist[ACQ_HIST-2:0], code_new_r};
    view_cur.fill = fill_new;
  end

  // ---------------------------------------------------------------------------
  // Cycles 1 to 4: history energy, level and floor squares, floor level
  // ---------------------------------------------------------------------------

  logic [ACQ_LEVEL_W-1:0] level_new;
  logic [ACQ_LEVEL_W-1:0] floor_level;
  logic [POP_W-1:0] big_count;
  logic [POP_W-1:0] big_count_r;
  square_t level_sq_r;
  square_t floor_sq_r;
  logic [STRONG_DIFF_W-1:0] strong_diff_r;
  logic floor_in_sight;
  logic [FLOOR_ACC_W-1:0] floor_acc;
  logic signed [FLOOR_ACC_W+1:0] slow_delta;
  logic [FLOOR_ACC_W-1:0] slow_new;
  logic [3:0] slow_shift;
  logic quiet;
  logic [ACQ_NOISE_W-1:0] noise_new_r;
  logic [ACQ_FLOOR_FRAC_W-1:0] noise_frac_new_r;
  logic [MUL_W-1:0] mul_prod;

  assign level_new   = lx_new_r[LX_W-1:ACQ_LEVEL_FRAC_W];
  assign floor_level = floor_round(noise_in_r);

  // Count the magnitude bits of the history
  always_comb begin
    big_count = '0;
    for (int j = 0; j < ACQ_HIST; j++) begin
      big_count = big_count + POP_W'(view_cur.hist[j].i_big) + POP_W'(view_cur.hist[j].q_big);
    end
  end

  // Follow the level with the floor while no candidate is held, on the
  // accumulator with the extra fraction bits. Four fraction bits alone would
  // leave the floor up to 2^(shift - 4) LSB under the level. While a burst is
  // in sight (L^2 > 2 F^2) rise very slowly.
  assign quiet = !(level_sq_r > (floor_sq_r << 1));
  assign floor_in_sight = floor_warm_r && !quiet;
  assign slow_shift = floor_in_sight ? 4'(ACQ_SLOW_SHIFT) : floor_shift_r;
  assign floor_acc = {noise_in_r, view_cur.noise_frac};
  assign slow_delta = $signed(
      {2'b00, level_new, {(ACQ_NOISE_FRAC_W + ACQ_FLOOR_FRAC_W) {1'b0}}}
  ) - $signed(
      {2'b00, floor_acc}
  );
  assign slow_new = FLOOR_ACC_W'($signed({2'b00, floor_acc}) + (slow_delta >>> slow_shift));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      big_count_r   <= '0;
      level_sq_r    <= '0;
      floor_sq_r    <= '0;
      strong_diff_r <= '0;
      noise_new_r   <= '0;
      noise_frac_new_r <= '0;
    end else begin
      if (cyc_r == CYC_LEVEL_SQ) begin
        big_count_r <= big_count;
        level_sq_r  <= mul_prod[SQ_W-1:0];
      end
      if (cyc_r == CYC_FLOOR_SQ) begin
        floor_sq_r <= mul_prod[SQ_W-1:0];
      end
      if (cyc_r == CYC_STRONG_DIFF) begin
        strong_diff_r <= (level_sq_r > floor_sq_r) ? STRONG_DIFF_W'(level_sq_r - floor_sq_r) : '0;
        if (floor_run_r) begin
          noise_new_r      <= slow_new[FLOOR_ACC_W-1:ACQ_FLOOR_FRAC_W];
          noise_frac_new_r <= slow_new[ACQ_FLOOR_FRAC_W-1:0];
        end else begin
          noise_new_r      <= noise_in_r;
          noise_frac_new_r <= view_cur.noise_frac;
        end
      end
      if (cyc_r == CYC_STRONG_SCALE) begin
        strong_diff_r <= mul_prod[STRONG_DIFF_W-1:0];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Cycles 1 to 8: segment correlation and reference energy, eight reference
  // samples per cycle, two cycles per segment
  // ---------------------------------------------------------------------------

  logic [2:0] corr_step;
  logic [1:0] corr_seg;
  logic corr_second;
  corr_t lane_re;
  corr_t lane_im;
  logic [ACQ_REF_ENERGY_W-1:0] lane_energy;

  assign corr_step = 3'(cyc_r - CYC_CORR_FIRST);
  assign corr_seg = corr_step[2:1];
  assign corr_second = corr_step[0];

  always_comb begin
    int unsigned k;
    logic signed [LANE_W-1:0] r_re;
    logic signed [LANE_W-1:0] r_im;
    acq_code_t code;
    lane_re = '0;
    lane_im = '0;
    lane_energy = '0;
    for (int lane = 0; lane < ACQ_LANES; lane++) begin
      k = 8 * int'(corr_step) + lane;
      code = view_cur.hist[ACQ_HIST-1-k];
      r_re = LANE_W'($signed(i_cfg.acq_ref[k][0]));
      r_im = LANE_W'($signed(i_cfg.acq_ref[k][1]));
      lane_re = lane_re + code_product(r_re, code.i_sign, code.i_big) +
          code_product(r_im, code.q_sign, code.q_big);
      lane_im = lane_im + code_product(r_re, code.q_sign, code.q_big) -
          code_product(r_im, code.i_sign, code.i_big);
      lane_energy = lane_energy + ACQ_REF_ENERGY_W'(r_re * r_re + r_im * r_im);
    end
  end

  corr_t acc_re_r;
  corr_t acc_im_r;
  corr_t [ACQ_SEGS-1:0] seg_re_r;
  corr_t [ACQ_SEGS-1:0] seg_im_r;
  logic [ACQ_REF_ENERGY_W-1:0] ref_energy_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc_re_r <= '0;
      acc_im_r <= '0;
      seg_re_r <= '0;
      seg_im_r <= '0;
      ref_energy_r <= '0;
    end else if (cyc_r == CYC_CORR_FIRST) begin
      acc_re_r <= lane_re;
      acc_im_r <= lane_im;
      ref_energy_r <= lane_energy;
    end else if (cyc_r > CYC_CORR_FIRST && cyc_r <= CYC_CORR_LAST) begin
      ref_energy_r <= ref_energy_r + lane_energy;
      if (!corr_second) begin
        acc_re_r <= lane_re;
        acc_im_r <= lane_im;
      end else begin
        seg_re_r[corr_seg] <= acc_re_r + lane_re;
        seg_im_r[corr_seg] <= acc_im_r + lane_im;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Cycle 9: segment sums and differences, X = R E_q
  // ---------------------------------------------------------------------------

  sum_t a_re_r;
  sum_t a_im_r;
  sum_t b_re_r;
  sum_t b_im_r;
  sum_t e_re_r;
  sum_t e_im_r;
  sum_t g_re_r;
  sum_t g_im_r;
  logic [ACQ_X_W-1:0] x_r;
  logic [ACQ_HIST_ENERGY_W-1:0] hist_energy;
  sum_t a_re;
  sum_t a_im;
  sum_t e_re;
  sum_t e_im;
  acq_vq_t zero_re_r;
  acq_vq_t zero_im_r;

  // E_q is 2 per entry plus 8 per magnitude bit
  assign hist_energy = ACQ_HIST_ENERGY_W'(2 * ACQ_HIST) + (ACQ_HIST_ENERGY_W'(big_count_r) << 3);

  assign a_re = ACQ_SUM_W'(seg_re_r[0]) + ACQ_SUM_W'(seg_re_r[3]);
  assign a_im = ACQ_SUM_W'(seg_im_r[0]) + ACQ_SUM_W'(seg_im_r[3]);
  assign e_re = ACQ_SUM_W'(seg_re_r[1]) + ACQ_SUM_W'(seg_re_r[2]);
  assign e_im = ACQ_SUM_W'(seg_im_r[1]) + ACQ_SUM_W'(seg_im_r[2]);

  // Form Vq of h = 0 here, so the bank's own power stage can take it in cycle 10
  always_ff @(posedge i_clk) begin
    if (cyc_r == CYC_SUMS) begin
      a_re_r <= a_re;
      a_im_r <= a_im;
      b_re_r <= ACQ_SUM_W'(seg_re_r[0]) - ACQ_SUM_W'(seg_re_r[3]);
      b_im_r <= ACQ_SUM_W'(seg_im_r[0]) - ACQ_SUM_W'(seg_im_r[3]);
      e_re_r <= e_re;
      e_im_r <= e_im;
      zero_re_r <= ACQ_VQ_W'(a_re) + ACQ_VQ_W'(e_re);
      zero_im_r <= ACQ_VQ_W'(a_im) + ACQ_VQ_W'(e_im);
      g_re_r <= ACQ_SUM_W'(seg_re_r[1]) - ACQ_SUM_W'(seg_re_r[2]);
      g_im_r <= ACQ_SUM_W'(seg_im_r[1]) - ACQ_SUM_W'(seg_im_r[2]);
      x_r <= mul_prod[ACQ_X_W-1:0];
    end
  end

  // ---------------------------------------------------------------------------
  // Cycles 10 to 14: hypothesis bank, one pair +h and -h per cycle, their
  // powers a cycle later
  // ---------------------------------------------------------------------------

  // Return round(128 cos) and round(128 sin) of 2 pi 3a/128 for the turns in use
  function automatic logic signed [CONST_W-1:0] turn_cos(input int a);
    logic signed [CONST_W-1:0] value;
    case (a)
      1: value = CONST_W'(127);
      2: value = CONST_W'(122);
      3: value = CONST_W'(116);
      4: value = CONST_W'(106);
      6: value = CONST_W'(81);
      9: value = CONST_W'(31);
      12: value = CONST_W'(-25);
      default: value = '0;
    endcase
    return value;
  endfunction

  function automatic logic signed [CONST_W-1:0] turn_sin(input int a);
    logic signed [CONST_W-1:0] value;
    case (a)
      1: value = CONST_W'(19);
      2: value = CONST_W'(37);
      3: value = CONST_W'(55);
      4: value = CONST_W'(71);
      6: value = CONST_W'(99);
      9: value = CONST_W'(124);
      12: value = CONST_W'(126);
      default: value = '0;
    endcase
    return value;
  endfunction

  logic [2:0] bank_step;
  logic signed [CONST_W-1:0] c1;
  logic signed [CONST_W-1:0] s1;
  logic signed [CONST_W-1:0] c3;
  logic signed [CONST_W-1:0] s3;
  wide_t common_re;
  wide_t common_im;
  wide_t turn_re;
  wide_t turn_im;

  assign bank_step = 3'(cyc_r - CYC_BANK_FIRST + 1'b1);

  always_comb begin
    c1 = turn_cos(int'(bank_step));
    s1 = turn_sin(int'(bank_step));
    c3 = turn_cos(3 * int'(bank_step));
    s3 = turn_sin(3 * int'(bank_step));
  end

  assign common_re = wide_t'(c3) * wide_t'(a_re_r) + wide_t'(c1) * wide_t'(e_re_r);
  assign common_im = wide_t'(c3) * wide_t'(a_im_r) + wide_t'(c1) * wide_t'(e_im_r);
  assign turn_re   = wide_t'(s3) * wide_t'(b_im_r) + wide_t'(s1) * wide_t'(g_im_r);
  assign turn_im   = wide_t'(s3) * wide_t'(b_re_r) + wide_t'(s1) * wide_t'(g_re_r);

  // The parts of Vq fit in 14 bits, so the top bits of V are sign copies
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic acq_vq_t bank_round(input wide_t value);
    return value[ACQ_BANK_SHIFT+:ACQ_VQ_W];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  acq_vq_t pos_re_r;
  acq_vq_t pos_im_r;
  acq_vq_t neg_re_r;
  acq_vq_t neg_im_r;
  logic [2:0] pair_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pair_r <= '0;
    end else if (cyc_r >= CYC_BANK_FIRST && cyc_r <= CYC_BANK_LAST) begin
      pair_r <= bank_step;
    end
  end

  always_ff @(posedge i_clk) begin
    if (cyc_r >= CYC_BANK_FIRST && cyc_r <= CYC_BANK_LAST) begin
      pos_re_r <= bank_round(common_re - turn_re);
      pos_im_r <= bank_round(common_im + turn_im);
      neg_re_r <= bank_round(common_re + turn_re);
      neg_im_r <= bank_round(common_im - turn_im);
    end
  end

  // Square the magnitude bit by bit, each cross term once at double weight.
  // This takes about half the partial products of a general multiplier.
  function automatic logic [POWER_W-1:0] vq_square(input acq_vq_t value);
    logic [ACQ_VQ_W-1:0] magnitude;
    logic [ POWER_W-1:0] square;
    magnitude = value[ACQ_VQ_W-1] ? ACQ_VQ_W'(-value) : ACQ_VQ_W'(value);
    square = '0;
    for (int i = 0; i < ACQ_VQ_W; i++) begin
      square = square + (POWER_W'(magnitude[i]) << (2 * i));
      for (int j = i + 1; j < ACQ_VQ_W; j++) begin
        square = square + (POWER_W'(magnitude[i] & magnitude[j]) << (i + j + 1));
      end
    end
    return square;
  endfunction

  // Metric M_h = (Vq_re^2 + Vq_im^2) >> 11
  function automatic acq_metric_t bank_metric(input acq_vq_t v_re, input acq_vq_t v_im);
    logic [POWER_W-1:0] power;
    power = vq_square(v_re) + vq_square(v_im);
    return ACQ_METRIC_W'(power >> ACQ_METRIC_SHIFT);
  endfunction

  // Metrics of h = -4 .. 4 at index h + 4, and Vq of h = -3 .. 3 at h + 3
  acq_metric_t [ACQ_HYPS-1:0] metric_h_r;
  acq_vq_t [2*ACQ_HYP_MAX:0] v_re_h_r;
  acq_vq_t [2*ACQ_HYP_MAX:0] v_im_h_r;
  acq_vq_t power_re;
  acq_vq_t power_im;
  acq_metric_t pos_metric;

  // Square h = 0 in the idle cycle of the +h power stage
  assign power_re   = (cyc_r == CYC_ZERO_POWER) ? zero_re_r : pos_re_r;
  assign power_im   = (cyc_r == CYC_ZERO_POWER) ? zero_im_r : pos_im_r;
  assign pos_metric = bank_metric(power_re, power_im);

  always_ff @(posedge i_clk) begin
    if (cyc_r == CYC_ZERO_POWER) begin
      metric_h_r[ACQ_HYP_EDGE] <= pos_metric;
    end
    if (cyc_r >= CYC_POWER_FIRST && cyc_r <= CYC_POWER_LAST) begin
      metric_h_r[ACQ_HYP_EDGE+int'(pair_r)] <= pos_metric;
      metric_h_r[ACQ_HYP_EDGE-int'(pair_r)] <= bank_metric(neg_re_r, neg_im_r);
      if (pair_r <= 3'(ACQ_HYP_MAX)) begin
        v_re_h_r[ACQ_HYP_MAX+int'(pair_r)] <= pos_re_r;
        v_im_h_r[ACQ_HYP_MAX+int'(pair_r)] <= pos_im_r;
        v_re_h_r[ACQ_HYP_MAX-int'(pair_r)] <= neg_re_r;
        v_im_h_r[ACQ_HYP_MAX-int'(pair_r)] <= neg_im_r;
      end
    end
    if (cyc_r == CYC_POWER_FIRST) begin
      v_re_h_r[ACQ_HYP_MAX] <= zero_re_r;
      v_im_h_r[ACQ_HYP_MAX] <= zero_im_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Cycles 10 to 14: threshold and strong-signal floor products
  // ---------------------------------------------------------------------------

  logic [THR_W-1:0] thr_x_r;
  logic [STRONG_PART_W-1:0] xd_low_r;
  logic [STRONG_PART_W-1:0] xd_high_r;
  logic [STRONG_W-1:0] strong_rhs_r;

  // Split 13 X (L^2 - F^2) over two cycles
  always_ff @(posedge i_clk) begin
    if (cyc_r == CYC_THR) begin
      thr_x_r <= THR_W'(mul_prod);
    end
    if (cyc_r == CYC_XD_LOW) begin
      xd_low_r <= STRONG_PART_W'(mul_prod);
    end
    if (cyc_r == CYC_XD_HIGH) begin
      xd_high_r <= STRONG_PART_W'(mul_prod);
    end
    if (cyc_r == CYC_XD_SUM) begin
      strong_rhs_r <= STRONG_W'(xd_low_r) + (STRONG_W'(xd_high_r) << (STRONG_DIFF_W / 2));
    end
  end

  // ---------------------------------------------------------------------------
  // Cycle 15: best hypothesis, lowest h on a tie
  // ---------------------------------------------------------------------------

  acq_metric_t best_metric;
  logic [ACQ_HYP_W-1:0] best_index;

  always_comb begin
    best_metric = metric_h_r[ACQ_HYP_EDGE-ACQ_HYP_MAX];
    best_index  = '0;
    for (int h = 1; h <= 2 * ACQ_HYP_MAX; h++) begin
      if (metric_h_r[ACQ_HYP_EDGE-ACQ_HYP_MAX+h] > best_metric) begin
        best_metric = metric_h_r[ACQ_HYP_EDGE-ACQ_HYP_MAX+h];
        best_index  = ACQ_HYP_W'(h);
      end
    end
  end

  acq_metric_t metric_r;
  logic [ACQ_HYP_W-1:0] hyp_r;
  acq_metric_t lo_r;
  acq_metric_t hi_r;
  acq_vq_t v_re_r;
  acq_vq_t v_im_r;

  // Index h* + 3 reads M_(h*-1) at h* + 3 and M_(h*+1) at h* + 5
  always_ff @(posedge i_clk) begin
    if (cyc_r == CYC_BEST) begin
      metric_r <= best_metric;
      hyp_r    <= best_index;
      lo_r     <= metric_h_r[best_index];
      hi_r     <= metric_h_r[best_index+2];
      v_re_r   <= v_re_h_r[best_index];
      v_im_r   <= v_im_h_r[best_index];
    end
  end

  // ---------------------------------------------------------------------------
  // Shared multiplier
  // ---------------------------------------------------------------------------

  // One unsigned multiplier serves every product of the statistic, one a
  // cycle. Its operands must be stable registers by the cycle named here.
  logic [MUL_A_W-1:0] mul_a;
  logic [MUL_B_W-1:0] mul_b;

  always_comb begin
    mul_a = '0;
    mul_b = '0;
    case (cyc_r)
      CYC_LEVEL_SQ: begin
        mul_a = MUL_A_W'(level_new);
        mul_b = MUL_B_W'(level_new);
      end
      CYC_FLOOR_SQ: begin
        mul_a = MUL_A_W'(floor_level);
        mul_b = MUL_B_W'(floor_level);
      end
      CYC_STRONG_SCALE: begin
        mul_a = MUL_A_W'(strong_diff_r);
        mul_b = MUL_B_W'(ACQ_STRONG);
      end
      CYC_SUMS: begin
        mul_a = MUL_A_W'(ref_energy_r);
        mul_b = MUL_B_W'(hist_energy);
      end
      CYC_THR: begin
        mul_a = x_r;
        mul_b = MUL_B_W'(i_cfg.acq_thr[7:0]);
      end
      CYC_XD_LOW: begin
        mul_a = x_r;
        mul_b = MUL_B_W'(strong_diff_r[STRONG_DIFF_W/2-1:0]);
      end
      CYC_XD_HIGH: begin
        mul_a = x_r;
        mul_b = MUL_B_W'(strong_diff_r[STRONG_DIFF_W-1:STRONG_DIFF_W/2]);
      end
      CYC_TEST: begin
        mul_a = MUL_A_W'(level_sq_r);
        mul_b = metric_r;
      end
      default: ;
    endcase
  end

  assign mul_prod = MUL_W'(mul_a) * MUL_W'(mul_b);

  // ---------------------------------------------------------------------------
  // Cycles 16 and 17: threshold and floor tests
  // ---------------------------------------------------------------------------

  logic thr_ok_r;
  logic [ACQ_METRIC_W+SQ_W-1:0] metric_level_r;
  logic cross_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      thr_ok_r <= 1'b0;
      metric_level_r <= '0;
      cross_r <= 1'b0;
    end else begin
      if (cyc_r == CYC_TEST) begin
        thr_ok_r <= {metric_r, {ACQ_THR_SHIFT{1'b0}}} >= thr_x_r;
        metric_level_r <= (ACQ_METRIC_W + SQ_W)'(mul_prod);
      end
      if (cyc_r == CYC_CROSS) begin
        cross_r <= warm_r && first_r && thr_ok_r &&
            (ML_W'({metric_level_r, {ACQ_STRONG_SHIFT{1'b0}}}) >= ML_W'(strong_rhs_r));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Cycle 18: capture and view
  // ---------------------------------------------------------------------------

  logic capture;
  acq_view_t view_next;

  assign capture = full_r && cross_r && (!held_r || (metric_r > view_cur.cand_metric));

  always_comb begin
    view_next = view_cur;
    view_next.marker = 1'b0;
    view_next.warm = warm_r;
    view_next.reserved = '0;
    view_next.noise_frac = noise_frac_new_r;
    view_next.level_frac = lx_new_r[ACQ_LEVEL_FRAC_W-1:0];
    view_next.prev_metric = full_r ? metric_r : '0;
    if (capture) begin
      view_next.cand_valid = 1'b1;
      view_next.cand_age = '0;
      view_next.cand_metric = metric_r;
      view_next.cand_minus = view_cur.prev_metric;
      view_next.cand_plus = '0;
      view_next.cand_h = hyp_r;
      view_next.cand_lo = lo_r;
      view_next.cand_hi = hi_r;
      view_next.cand_v_re = v_re_r;
      view_next.cand_v_im = v_im_r;
      view_next.cand_quiet = quiet;
    end else if (held_r) begin
      view_next.cand_age = age_r;
      if (age_r == ACQ_AGE_W'(1)) begin
        view_next.cand_plus = metric_r;
      end
    end else begin
      view_next.cand_valid = 1'b0;
    end
  end

  acq_view_t view_out_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      view_out_r <= '0;
    end else if (cyc_r == CYC_CAPTURE) begin
      view_out_r <= view_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Detection: timing and frequency vertices, phase angle, sync state
  // ---------------------------------------------------------------------------

  logic signed [ACQ_OFFSET_W-1:0] delta_t;
  logic signed [ACQ_OFFSET_W-1:0] delta_f;
  logic busy_t;
  logic busy_f;
  logic signed [ANGLE_W-1:0] angle_v;
  logic angle_done;

  fol_acq_vertex #(
      .METRIC_W(ACQ_METRIC_W),
      .OFFSET_W(ACQ_OFFSET_W)
  ) u_vertex_timing (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_start (cyc_r == '0),
      .i_minus (view_in.cand_minus),
      .i_centre(view_in.cand_metric),
      .i_plus  (view_in.cand_plus),
      .o_offset(delta_t),
      .o_busy  (busy_t)
  );

  fol_acq_vertex #(
      .METRIC_W(ACQ_METRIC_W),
      .OFFSET_W(ACQ_OFFSET_W)
  ) u_vertex_freq (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_start (cyc_r == '0),
      .i_minus (view_in.cand_lo),
      .i_centre(view_in.cand_metric),
      .i_plus  (view_in.cand_hi),
      .o_offset(delta_f),
      .o_busy  (busy_f)
  );

  fol_cordic #(
      .IN_W   (ANGLE_W),
      .ITERS  (14),
      .ANGLE_W(ANGLE_W)
  ) u_cordic_phase (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_start(cyc_r == '0),
      .i_x    (ANGLE_W'(view_in.cand_v_re)),
      .i_y    (ANGLE_W'(view_in.cand_v_im)),
      .o_angle(angle_v),
      .o_done (angle_done)
  );

  // freq = (32 (h - 3) + delta_f) 3 2^17, the phase carried 43.5 samples on
  logic signed [STEP_W-1:0] freq_steps;
  logic signed [NCO_FREQ_W-1:0] freq_r;
  logic signed [NCO_FREQ_W+7:0] carry_r;
  logic [NCO_PHASE_W-1:0] phase_r;

  assign freq_steps = (STEP_W'($signed(
      {1'b0, view_cur.cand_h}
  )) - STEP_W'(ACQ_HYP_MAX)) * STEP_W'(32) + STEP_W'(delta_f);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      freq_r  <= '0;
      carry_r <= '0;
      phase_r <= '0;
    end else begin
      if (cyc_r == CYC_COMMIT_FREQ) begin
        freq_r <= (NCO_FREQ_W'(freq_steps) * NCO_FREQ_W'(ACQ_FREQ_STEP_MUL)) <<< ACQ_FREQ_STEP_SHIFT;
      end
      if (cyc_r == CYC_COMMIT_CARRY) begin
        carry_r <= (NCO_FREQ_W + 8)'(freq_r) * (NCO_FREQ_W + 8)'(ACQ_PHASE_CARRY);
      end
      if (cyc_r == CYC_PHASE) begin
        phase_r <= NCO_PHASE_W'({angle_v, 8'd0}) + NCO_PHASE_W'(carry_r >>> ACQ_PHASE_CARRY_SHIFT);
      end
    end
  end

  sync_state_t sync_init;
  track_view_t track_init;

  always_comb begin
    sync_init = '0;
    sync_init.marker = 1'b1;
    sync_init.sym_next = delta_t < 0;
    sync_init.phase = phase_r;
    sync_init.freq = freq_r;
    sync_init.pos = TIM_POS_W'(delta_t[ACQ_OFFSET_W-2:0]) << 14;
    track_init = '0;
    track_init.sync = sync_init;
  end

  // ---------------------------------------------------------------------------
  // Output token
  // ---------------------------------------------------------------------------

  fe_tok_t tok_next;

  always_comb begin
    tok_next = in_r;
    if (run_r) begin
      tok_next.rec.common.level = level_new;
      if (commit_r) begin
        tok_next.rec.common.mode = MODE_LEAD;
        tok_next.rec.common.hold = 1'b1;
        tok_next.rec.common.prof_idx = prof_idx_r;
        tok_next.rec.common.prof_copy = prof_copy_r;
        tok_next.rec.common.sym_cnt = '0;
        tok_next.rec.common.err_carrier = '0;
        tok_next.rec.common.err_timing = '0;
        tok_next.rec.common.err_valid = 1'b0;
        tok_next.rec.common.vfy = '0;
        tok_next.rec.view.track = track_init;
      end else begin
        tok_next.rec.common.noise = noise_new_r;
        tok_next.rec.view.search.acq = view_out_r;
      end
    end
  end

  logic detect_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      detect_r <= 1'b0;
    end else begin
      detect_r <= (cyc_r == CYC_OUT) && run_r && commit_r;
    end
  end

  // Build the output token from the slot input and the result registers,
  // which all hold still from cycle 19 until the next slot has started
  assign o_tok = tok_next;
  // Count the holder in the cycle prof_cur is read, so a commit can never
  // see the copy free after a channel has taken it
  assign o_hold_acq_valid = (cyc_r == '0) && commit;
  assign o_hold_acq_prof = prof_sel;
  assign o_hold_acq_copy = prof_copy_sel;
  assign o_evt_detect = detect_r;

`ifndef SYNTHESIS
  initial begin
    assert ($bits(acq_view_t) == VIEW_W);
    assert ($bits(sync_state_t) == SYNC_STATE_W);
  end

  // The angle and both vertices are ready before the phase step
  a_commit_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   cyc_r == CYC_PHASE |-> angle_done && !busy_t && !busy_f)
  else $error("fol_acq: detection values not ready");

  // A slot never starts before the previous one has produced its token
  a_slot_period :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_slot |-> cyc_r == CYC_LAST)
  else $error("fol_acq: slot arrived before the token was final");

  // A detection leaves the record in lead mode with its profile held
  a_detect_lead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   detect_r |-> o_tok.rec.common.mode == MODE_LEAD && o_tok.rec.common.hold)
  else $error("fol_acq: detection without lead mode");

  // A candidate never outlives its hold
  a_hold_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (cyc_r == '0 && in_run && view_in.cand_valid) |-> view_in.cand_age < ACQ_AGE_W'(ACQ_HOLD))
  else $error("fol_acq: candidate held past its commit");
`endif

endmodule
