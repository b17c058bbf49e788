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
  localparam int NX_W = 16 + ACQ_NOISE_FRAC_W;
  localparam int LX_W = 12 + ACQ_LEVEL_FRAC_W;
  localparam int THR_W = 16 + NX_W;
  localparam int ENERGY_W = 24;
  localparam int DIV_W = 18;
  localparam int DELTA_W = 6;
  localparam int LANE_W = 8;
  localparam int LEAD_AGE_W = 6;
  localparam int PAT_W = LEAD_MAX + 1;

  // Slot schedule
  localparam logic [CYC_W-1:0] CYC_CORR_FIRST = CYC_W'(1);
  localparam logic [CYC_W-1:0] CYC_CORR_LAST = CYC_W'(8);
  localparam logic [CYC_W-1:0] CYC_ENERGY_FIRST = CYC_W'(3);
  localparam logic [CYC_W-1:0] CYC_ENERGY_LAST = CYC_W'(9);
  localparam logic [CYC_W-1:0] CYC_MAGNITUDE = CYC_W'(10);
  localparam logic [CYC_W-1:0] CYC_THRESHOLD = CYC_W'(11);
  localparam logic [CYC_W-1:0] CYC_CAPTURE = CYC_W'(12);
  localparam logic [CYC_W-1:0] CYC_FREQ = CYC_W'(15);
  localparam logic [CYC_W-1:0] CYC_PHASE = CYC_W'(16);
  localparam logic [CYC_W-1:0] CYC_OUT = CYC_W'(17);
  localparam logic [CYC_W-1:0] CYC_LAST = CYC_W'(SLOT_CYCLES - 1);
  localparam int DIV_STEPS = 5;

  typedef logic signed [ACQ_CORR_W-1:0] corr_t;

  // Slot input and cycle counter
  fe_tok_t in_r;
  logic [CYC_W-1:0] cyc_r;

  // Stage 1: quantized sample, history and candidate bookkeeping
  logic run_r;
  logic search_r;
  logic warm_r;
  logic [3:0] warm_shift_r;
  logic noise_run_r;
  logic cand_live_r;
  logic commit_r;
  acq_view_t view_r;
  logic [LX_W-1:0] lx_new_r;
  logic [NX_W-1:0] nx_r;
  logic [THR_W-1:0] thr_r;
  logic [ACQ_AGE_W-1:0] age_r;
  logic signed [ACQ_LEAD_CORR_W-1:0] lead_corr_r;
  logic [ACQ_LEAD_ENERGY_W-1:0] lead_energy_r;
  logic [5:0] commit_age_r;
  logic [PROF_W-1:0] prof_idx_r;
  logic prof_copy_r;

  // Correlation and metric
  corr_t acc_re_r;
  corr_t acc_im_r;
  corr_t [ACQ_SEGS-1:0] seg_re_r;
  corr_t [ACQ_SEGS-1:0] seg_im_r;
  logic [ENERGY_W-1:0] energy_r;
  logic signed [ENERGY_W-1:0] diff_re_r;
  logic signed [ENERGY_W-1:0] diff_im_r;
  logic [ACQ_METRIC_W-1:0] metric_r;
  logic cross_r;

  // Search result
  acq_view_t view_out_r;
  logic [15:0] noise_out_r;

  // Detection: angles, timing fraction and sync state
  logic div_busy_r;
  logic [2:0] div_step_r;
  logic [DIV_W-1:0] div_rem_r;
  logic [DIV_W-1:0] div_den_r;
  logic [DELTA_W-2:0] div_quot_r;
  logic div_neg_r;
  logic div_clip_r;
  logic signed [NCO_FREQ_W-1:0] freq_r;
  logic signed [NCO_FREQ_W+7:0] advance_r;
  logic signed [ANGLE_W-1:0] angle_s_r;
  logic [NCO_PHASE_W-1:0] phase_r;

  logic detect_r;

  // ---------------------------------------------------------------------------
  // Stage 0: decode the record, quantize the sample
  // ---------------------------------------------------------------------------

  logic in_run;
  acq_view_t view_in;
  acq_code_t code_new;
  logic [10:0] mag_re;
  logic [10:0] mag_im;
  logic [11:0] level_in;
  logic [11:0] mag_mean;
  logic [LX_W-1:0] lx_in;
  logic [LX_W-1:0] lx_new;
  logic [ACQ_FILL_W-1:0] fill_new;
  logic full_new;
  logic search_new;
  logic [ACQ_FILL_W-1:0] warm_count;
  logic [3:0] warm_log;
  logic [ACQ_LOUD_W-1:0] loud;
  logic signed [ACQ_LEAD_ENERGY_W+3:0] lead_corr_wide;
  logic signed [ACQ_LEAD_ENERGY_W+3:0] lead_score;
  logic [ACQ_AGE_W-1:0] age_new;
  logic lead_term;
  logic [LEAD_AGE_W-1:0] lead_index;
  logic [PAT_W-1:0] pattern;
  logic lead_same;
  logic signed [4:0] n_re;
  logic signed [4:0] n_im;
  logic signed [4:0] o_re;
  logic signed [4:0] o_im;
  logic signed [ACQ_LEAD_CORR_W-1:0] lead_prod;
  logic signed [ACQ_LEAD_CORR_W-1:0] lead_corr_new;
  logic [ACQ_LEAD_ENERGY_W-1:0] lead_energy_new;
  logic signed [5:0] lead_square;
  logic [PROF_W-1:0] prof_sel;
  logic prof_copy_sel;
  logic [5:0] lead_len_sel;
  logic [5:0] lead_clamped;
  logic [5:0] commit_age;
  logic decide;
  logic pass;

  // Return the magnitude of a 12-bit sample, clamped to 2047
  function automatic logic [10:0] sample_mag(input logic signed [SAMPLE_W-1:0] x);
    logic [SAMPLE_W-1:0] negated;
    negated = -x;
    if (!x[SAMPLE_W-1]) begin
      return x[10:0];
    end else if (negated[SAMPLE_W-1]) begin
      return 11'(ACQ_MAG_MAX);
    end else begin
      return negated[10:0];
    end
  endfunction

  // Return the value of a 2-bit code
  function automatic logic signed [4:0] code_value(input logic sign, input logic big);
    logic signed [4:0] value;
    value = big ? 5'sd3 : 5'sd1;
    return sign ? -value : value;
  endfunction

  assign in_run = in_r.valid && !in_r.is_reset && (in_r.rec.common.mode == MODE_SEARCH);

  // Start from a clean view when the track marker is still set. The noise
  // estimate then comes from an earlier search, so the clean view is warm.
  always_comb begin
    view_in = acq_view_t'(in_r.rec.view.search.acq);
    if (in_r.rec.view.search.acq[VIEW_W-1]) begin
      view_in = '0;
      view_in.warm = 1'b1;
    end
  end

  assign level_in = in_r.rec.common.level;
  assign mag_re = sample_mag(in_r.sample.re);
  assign mag_im = sample_mag(in_r.sample.im);
  assign code_new.i_sign = in_r.sample.re[SAMPLE_W-1];
  assign code_new.i_big = {1'b0, mag_re} >= level_in;
  assign code_new.q_sign = in_r.sample.im[SAMPLE_W-1];
  assign code_new.q_big = {1'b0, mag_im} >= level_in;

  // Track the mean magnitude
  assign mag_mean = ({1'b0, mag_re} + {1'b0, mag_im}) >> 1;
  assign lx_in = {level_in, view_in.level_frac};
  assign lx_new = LX_W'($signed(
      {1'b0, lx_in}
  ) + ($signed(
      {1'b0, mag_mean, {ACQ_LEVEL_FRAC_W{1'b0}}} - {1'b0, lx_in}
  ) >>> ACQ_LEVEL_SHIFT));

  assign fill_new = (view_in.fill >= ACQ_FILL_W'(ACQ_FILL_MAX)) ? ACQ_FILL_W'(ACQ_FILL_MAX)
                  : view_in.fill + 1'b1;
  assign full_new = fill_new >= ACQ_FILL_W'(ACQ_HIST);
  assign search_new = full_new || (view_in.warm && (fill_new >= ACQ_FILL_W'(ACQ_PART_MIN)));

  // Average the first metrics after a reset as a running mean
  assign warm_count = fill_new - ACQ_FILL_W'(ACQ_HIST - 1);
  always_comb begin
    warm_log = '0;
    for (int b = 1; b < ACQ_FILL_W; b++) begin
      if (warm_count[b]) begin
        warm_log = 4'(b);
      end
    end
  end

  // Count the loud history entries
  always_comb begin
    loud = '0;
    for (int j = 0; j < ACQ_HIST; j++) begin
      loud = loud + ACQ_LOUD_W'(view_in.hist[j].i_big | view_in.hist[j].q_big);
    end
  end

  // Select the profile a detection would capture
  assign prof_sel = in_r.prof_sel;
  assign prof_copy_sel = i_cfg.prof_cur[prof_sel];
  assign lead_len_sel = i_cfg.prof[prof_sel][prof_copy_sel].lead_len;
  assign lead_clamped = (lead_len_sel < 6'(ACQ_LEAD_MIN)) ? 6'(ACQ_LEAD_MIN)
                      : (lead_len_sel > 6'(ACQ_LEAD_TOP)) ? 6'(ACQ_LEAD_TOP) : lead_len_sel;
  assign commit_age = (lead_clamped - 6'(ACQ_LEAD_TAIL)) << 1;

  // Check one lead symbol differentially
  assign age_new = view_in.cand_age + 1'b1;
  assign lead_term = view_in.cand_valid && age_new[0] && (age_new >= ACQ_AGE_W'(ACQ_FIRST_LEAD_AGE));
  assign lead_index = LEAD_AGE_W'(age_new - ACQ_AGE_W'(ACQ_FIRST_LEAD_AGE)) >> 1;
  assign pattern = {i_cfg.prof[prof_sel][prof_copy_sel].lead_pat, i_cfg.preamble[PREAMBLE_LEN-1]};
  assign lead_same = pattern[lead_index] == pattern[lead_index+1];
  assign n_re = code_value(code_new.i_sign, code_new.i_big);
  assign n_im = code_value(code_new.q_sign, code_new.q_big);
  assign o_re = code_value(view_in.hist[1].i_sign, view_in.hist[1].i_big);
  assign o_im = code_value(view_in.hist[1].q_sign, view_in.hist[1].q_big);
  assign lead_prod = ACQ_LEAD_CORR_W'(n_im) * ACQ_LEAD_CORR_W'(o_re)
                   - ACQ_LEAD_CORR_W'(n_re) * ACQ_LEAD_CORR_W'(o_im);
  assign lead_square = 6'(n_re) * 6'(n_re) + 6'(n_im) * 6'(n_im);
  assign lead_corr_new = !lead_term ? view_in.lead_corr
                       : lead_same ? view_in.lead_corr + lead_prod : view_in.lead_corr - lead_prod;
  assign lead_energy_new = !lead_term ? view_in.lead_energy
                         : view_in.lead_energy + ACQ_LEAD_ENERGY_W'(lead_square);

  // Decide a candidate that has reached the commit age
  assign decide = in_run && search_new && view_in.cand_valid && (age_new >= commit_age);

  // Require a positive lead sum in a strong signal
  assign lead_corr_wide = (ACQ_LEAD_ENERGY_W + 4)'(lead_corr_new);
  assign lead_score = (lead_corr_wide <<< 2) + (lead_corr_wide <<< 1) + $signed(
      (ACQ_LEAD_ENERGY_W + 4)'(lead_energy_new)
  );
  assign pass = (loud >= ACQ_LOUD_W'(ACQ_LOUD_MIN)) ? !lead_corr_new[ACQ_LEAD_CORR_W-1] : lead_score >= 0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_r  <= '0;
      cyc_r <= CYC_LAST;
    end else if (i_slot) begin
      in_r  <= i_tok;
      cyc_r <= '0;
    end else if (cyc_r != CYC_LAST) begin
      cyc_r <= cyc_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r <= 1'b0;
      search_r <= 1'b0;
      warm_r <= 1'b0;
      warm_shift_r <= '0;
      noise_run_r <= 1'b0;
      cand_live_r <= 1'b0;
      commit_r <= 1'b0;
      view_r <= '0;
      lx_new_r <= '0;
      nx_r <= '0;
      age_r <= '0;
      lead_corr_r <= '0;
      lead_energy_r <= '0;
      commit_age_r <= '0;
      prof_idx_r <= '0;
      prof_copy_r <= 1'b0;
    end else if (cyc_r == '0) begin
      run_r <= in_run;
      search_r <= search_new;
      warm_r <= view_in.warm || (fill_new == ACQ_FILL_W'(ACQ_FILL_MAX));
      warm_shift_r <= (i_cfg.noise_shift > warm_log) ? warm_log : i_cfg.noise_shift;
      noise_run_r <= full_new && !view_in.cand_valid
                  && (!view_in.warm || (fill_new == ACQ_FILL_W'(ACQ_FILL_MAX)));
      cand_live_r <= view_in.cand_valid && !decide;
      commit_r <= decide && pass;
      view_r <= view_in;
      view_r.hist <= {view_in.hist[ACQ_HIST-2:0], code_new};
      view_r.fill <= fill_new;
      lx_new_r <= lx_new;
      nx_r <= {in_r.rec.common.noise, view_in.noise_frac};
      age_r <= age_new;
      lead_corr_r <= lead_corr_new;
      lead_energy_r <= lead_energy_new;
      commit_age_r <= commit_age;
      prof_idx_r <= prof_sel;
      prof_copy_r <= prof_copy_sel;
    end
  end

  // ---------------------------------------------------------------------------
  // Correlation: eight reference samples per cycle, two cycles per segment
  // ---------------------------------------------------------------------------

  logic [2:0] corr_step;
  logic [1:0] corr_seg;
  logic corr_second;
  corr_t lane_re;
  corr_t lane_im;

  assign corr_step = 3'(cyc_r - CYC_CORR_FIRST);
  assign corr_seg = corr_step[2:1];
  assign corr_second = corr_step[0];

  always_comb begin
    int unsigned k;
    logic signed [LANE_W-1:0] r_re;
    logic signed [LANE_W-1:0] r_im;
    logic signed [LANE_W-1:0] q_re;
    logic signed [LANE_W-1:0] q_im;
    acq_code_t code;
    lane_re = '0;
    lane_im = '0;
    for (int lane = 0; lane < ACQ_LANES; lane++) begin
      k = 8 * int'(corr_step) + lane;
      code = view_r.hist[ACQ_HIST-1-k];
      r_re = LANE_W'($signed(i_cfg.acq_ref[k][0]));
      r_im = LANE_W'($signed(i_cfg.acq_ref[k][1]));
      q_re = LANE_W'(code_value(code.i_sign, code.i_big));
      q_im = LANE_W'(code_value(code.q_sign, code.q_big));
      if (ACQ_FILL_W'(ACQ_HIST - 1 - k) >= view_r.fill) begin
        q_re = '0;
        q_im = '0;
      end
      lane_re = lane_re + ACQ_CORR_W'(r_re * q_re + r_im * q_im);
      lane_im = lane_im + ACQ_CORR_W'(r_re * q_im - r_im * q_re);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc_re_r <= '0;
      acc_im_r <= '0;
      seg_re_r <= '0;
      seg_im_r <= '0;
    end else if (cyc_r >= CYC_CORR_FIRST && cyc_r <= CYC_CORR_LAST) begin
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
  // Energy and differential sums, one segment every other cycle
  // ---------------------------------------------------------------------------

  logic [2:0] energy_step;
  logic [1:0] energy_seg;
  logic energy_active;
  corr_t cur_re;
  corr_t cur_im;
  corr_t prv_re;
  corr_t prv_im;
  logic signed [2*ACQ_CORR_W-1:0] sq_re;
  logic signed [2*ACQ_CORR_W-1:0] sq_im;
  logic signed [2*ACQ_CORR_W:0] cross_re;
  logic signed [2*ACQ_CORR_W:0] cross_im;

  assign energy_step = 3'(cyc_r - CYC_ENERGY_FIRST);
  assign energy_seg = energy_step[2:1];
  assign energy_active = (cyc_r >= CYC_ENERGY_FIRST) && (cyc_r <= CYC_ENERGY_LAST) && !energy_step[0];
  assign cur_re = seg_re_r[energy_seg];
  assign cur_im = seg_im_r[energy_seg];
  assign prv_re = seg_re_r[energy_seg-1'b1];
  assign prv_im = seg_im_r[energy_seg-1'b1];
  assign sq_re = (2 * ACQ_CORR_W)'(cur_re) * (2 * ACQ_CORR_W)'(cur_re);
  assign sq_im = (2 * ACQ_CORR_W)'(cur_im) * (2 * ACQ_CORR_W)'(cur_im);
  assign cross_re = (2 * ACQ_CORR_W + 1)'(cur_re) * (2 * ACQ_CORR_W + 1)'(prv_re)
                  + (2 * ACQ_CORR_W + 1)'(cur_im) * (2 * ACQ_CORR_W + 1)'(prv_im);
  assign cross_im = (2 * ACQ_CORR_W + 1)'(cur_im) * (2 * ACQ_CORR_W + 1)'(prv_re)
                  - (2 * ACQ_CORR_W + 1)'(cur_re) * (2 * ACQ_CORR_W + 1)'(prv_im);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      energy_r  <= '0;
      diff_re_r <= '0;
      diff_im_r <= '0;
    end else if (cyc_r == '0) begin
      energy_r  <= '0;
      diff_re_r <= '0;
      diff_im_r <= '0;
    end else if (energy_active) begin
      energy_r <= energy_r + ENERGY_W'(sq_re) + ENERGY_W'(sq_im);
      if (energy_seg != '0) begin
        diff_re_r <= diff_re_r + ENERGY_W'(cross_re);
        diff_im_r <= diff_im_r + ENERGY_W'(cross_im);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Threshold, capture and noise estimate
  // ---------------------------------------------------------------------------

  logic [ACQ_METRIC_W-1:0] metric;
  logic [ENERGY_W-1:0] diff_abs_re;
  logic [ENERGY_W-1:0] diff_abs_im;
  logic [ENERGY_W-1:0] diff_max;
  logic [ENERGY_W-1:0] diff_min;
  logic [ENERGY_W:0] diff_mag_r;
  logic [3:0] noise_k;
  logic signed [NX_W+1:0] noise_delta;
  logic [NX_W-1:0] nx_new;
  logic capture;
  acq_view_t view_next;

  // Approximate |D| as max + 3/8 min
  assign diff_abs_re = diff_re_r[ENERGY_W-1] ? ENERGY_W'(-diff_re_r) : ENERGY_W'(diff_re_r);
  assign diff_abs_im = diff_im_r[ENERGY_W-1] ? ENERGY_W'(-diff_im_r) : ENERGY_W'(diff_im_r);
  assign diff_max = (diff_abs_re >= diff_abs_im) ? diff_abs_re : diff_abs_im;
  assign diff_min = (diff_abs_re >= diff_abs_im) ? diff_abs_im : diff_abs_re;
  assign metric = ACQ_METRIC_W'(((ENERGY_W + 2)'(energy_r) + (ENERGY_W + 2)'({diff_mag_r, 1'b0})) >> 9);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      thr_r <= '0;
      metric_r <= '0;
      cross_r <= 1'b0;
      diff_mag_r <= '0;
    end else begin
      if (cyc_r == CYC_MAGNITUDE) begin
        diff_mag_r <= (ENERGY_W + 1)'(diff_max) + (ENERGY_W + 1)'(diff_min >> 2) + (ENERGY_W + 1)'(diff_min >> 3);
      end
      if (cyc_r == CYC_CORR_FIRST) begin
        thr_r <= THR_W'(i_cfg.acq_thr) * THR_W'(nx_r);
      end
      if (cyc_r == CYC_THRESHOLD) begin
        metric_r <= metric;
        cross_r  <= warm_r && (THR_W'({metric, 12'd0}) >= thr_r);
      end
    end
  end

  assign noise_k = warm_r ? i_cfg.noise_shift : warm_shift_r;
  assign noise_delta = $signed({3'b000, metric_r, 8'd0}) - $signed({2'b00, nx_r});
  assign nx_new = NX_W'($signed({2'b00, nx_r}) + (noise_delta >>> noise_k));
  // Capture only once the previous metric is known, so that cand_minus is real
  assign capture = search_r && (view_r.fill != ACQ_FILL_W'(ACQ_PART_MIN)) && !commit_r && cross_r
                 && (!cand_live_r || (metric_r > view_r.cand_metric));

  always_comb begin
    view_next = view_r;
    view_next.marker = 1'b0;
    view_next.warm = warm_r;
    view_next.reserved = 1'b0;
    view_next.level_frac = lx_new_r[ACQ_LEVEL_FRAC_W-1:0];
    if (search_r) begin
      view_next.prev_metric = metric_r;
      if (noise_run_r) begin
        view_next.noise_frac = nx_new[ACQ_NOISE_FRAC_W-1:0];
      end
      if (capture) begin
        view_next.cand_valid = 1'b1;
        view_next.cand_age = '0;
        view_next.cand_metric = metric_r;
        view_next.cand_minus = view_r.prev_metric;
        view_next.cand_plus = '0;
        view_next.cand_d_re = ACQ_DIFF_W'(diff_re_r >>> ACQ_DIFF_SHIFT);
        view_next.cand_d_im = ACQ_DIFF_W'(diff_im_r >>> ACQ_DIFF_SHIFT);
        view_next.cand_s_re = seg_re_r[ACQ_SEGS-1];
        view_next.cand_s_im = seg_im_r[ACQ_SEGS-1];
        view_next.lead_corr = '0;
        view_next.lead_energy = '0;
      end else if (cand_live_r) begin
        view_next.cand_age = age_r;
        if (age_r == ACQ_AGE_W'(1)) begin
          view_next.cand_plus = metric_r;
        end
        view_next.lead_corr   = lead_corr_r;
        view_next.lead_energy = lead_energy_r;
      end else begin
        view_next.cand_valid = 1'b0;
      end
    end else begin
      view_next.prev_metric = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      view_out_r  <= '0;
      noise_out_r <= '0;
    end else if (cyc_r == CYC_CAPTURE) begin
      view_out_r  <= view_next;
      noise_out_r <= noise_run_r ? nx_new[NX_W-1:ACQ_NOISE_FRAC_W] : nx_r[NX_W-1:ACQ_NOISE_FRAC_W];
    end
  end

  // ---------------------------------------------------------------------------
  // Detection: frequency and phase angles, timing fraction
  // ---------------------------------------------------------------------------

  logic signed [ANGLE_W-1:0] angle_d;
  logic signed [ANGLE_W-1:0] angle_s;
  logic angle_d_done;
  logic angle_s_done;
  logic signed [ANGLE_W-1:0] s_re_scaled;
  logic signed [ANGLE_W-1:0] s_im_scaled;

  assign s_re_scaled = ANGLE_W'(view_in.cand_s_re) <<< 4;
  assign s_im_scaled = ANGLE_W'(view_in.cand_s_im) <<< 4;

  fol_cordic #(
      .IN_W   (ANGLE_W),
      .ITERS  (14),
      .ANGLE_W(ANGLE_W)
  ) u_cordic_freq (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_start(cyc_r == '0),
      .i_x    (ANGLE_W'(view_in.cand_d_re)),
      .i_y    (ANGLE_W'(view_in.cand_d_im)),
      .o_angle(angle_d),
      .o_done (angle_d_done)
  );

  fol_cordic #(
      .IN_W   (ANGLE_W),
      .ITERS  (14),
      .ANGLE_W(ANGLE_W)
  ) u_cordic_phase (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_start(cyc_r == '0),
      .i_x    (s_re_scaled),
      .i_y    (s_im_scaled),
      .o_angle(angle_s),
      .o_done (angle_s_done)
  );

  // Restoring division for the parabola vertex
  logic signed [ACQ_METRIC_W+1:0] para_num;
  logic signed [ACQ_METRIC_W+2:0] para_den;
  logic [DIV_W-1:0] div_trial;
  logic [ACQ_METRIC_W:0] para_mag;
  logic para_clip;

  assign para_num = $signed({2'b00, view_in.cand_plus}) - $signed({2'b00, view_in.cand_minus});
  assign para_den = ($signed(
      {3'b000, view_in.cand_metric}
  ) <<< 2) - ($signed(
      {3'b000, view_in.cand_minus}
  ) <<< 1) - ($signed(
      {3'b000, view_in.cand_plus}
  ) <<< 1);
  assign div_trial = div_rem_r << 1;

  // Put the peak half a sample toward the larger neighbour when the three
  // metrics give no vertex within half a sample (den < 2 or a quotient of 16
  // or more)
  assign para_mag = para_num < 0 ? (ACQ_METRIC_W + 1)'(-para_num) : (ACQ_METRIC_W + 1)'(para_num);
  assign para_clip = (para_num != 0) && ((para_den <= 0) || ($signed(
      {2'b00, para_mag, 1'b0}
  ) >= (ACQ_METRIC_W + 4)'(para_den)));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      div_busy_r <= 1'b0;
      div_step_r <= '0;
      div_rem_r  <= '0;
      div_den_r  <= '0;
      div_quot_r <= '0;
      div_neg_r  <= 1'b0;
      div_clip_r <= 1'b0;
    end else if (cyc_r == '0) begin
      div_busy_r <= 1'b1;
      div_step_r <= '0;
      div_rem_r  <= DIV_W'(para_num < 0 ? -para_num : para_num);
      div_den_r  <= para_den[ACQ_METRIC_W+2] ? '0 : DIV_W'(para_den);
      div_quot_r <= '0;
      div_neg_r  <= para_num < 0;
      div_clip_r <= para_clip;
    end else if (div_busy_r) begin
      if (div_trial >= div_den_r && div_den_r != '0) begin
        div_rem_r  <= div_trial - div_den_r;
        div_quot_r <= {div_quot_r[DELTA_W-3:0], 1'b1};
      end else begin
        div_rem_r  <= div_trial;
        div_quot_r <= {div_quot_r[DELTA_W-3:0], 1'b0};
      end
      div_step_r <= div_step_r + 1'b1;
      if (div_step_r == 3'(DIV_STEPS - 1)) begin
        div_busy_r <= 1'b0;
      end
    end
  end

  // Carry the segment-3 phase forward to the commit sample
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      freq_r    <= '0;
      advance_r <= '0;
      angle_s_r <= '0;
      phase_r   <= '0;
    end else begin
      if (cyc_r == CYC_FREQ) begin
        freq_r <= NCO_FREQ_W'(angle_d) <<< 12;
        advance_r <= (NCO_FREQ_W + 8)'(NCO_FREQ_W'(angle_d) <<< 12) * $signed(
            {1'b0, commit_age_r, 1'b0} + 8'd15
        );
        angle_s_r <= angle_s;
      end
      if (cyc_r == CYC_PHASE) begin
        phase_r <= NCO_PHASE_W'({angle_s_r, 8'd0}) + NCO_PHASE_W'(advance_r >>> 9);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Output token
  // ---------------------------------------------------------------------------

  logic signed [DELTA_W-1:0] delta;
  sync_state_t sync_init;
  track_view_t track_init;
  fe_tok_t tok_next;

  logic [DELTA_W-2:0] quotient;

  assign quotient = div_clip_r ? (DELTA_W - 1)'(16) : div_quot_r;
  assign delta = div_neg_r ? -$signed({1'b0, quotient}) : $signed({1'b0, quotient});

  always_comb begin
    sync_init = '0;
    sync_init.marker = 1'b1;
    sync_init.sym_next = delta < 0;
    sync_init.phase = phase_r;
    sync_init.freq = freq_r;
    sync_init.pos = TIM_POS_W'(delta[DELTA_W-2:0]) << 14;
    track_init = '0;
    track_init.sync = sync_init;
  end

  always_comb begin
    tok_next = in_r;
    if (run_r) begin
      tok_next.rec.common.level = lx_new_r[LX_W-1:ACQ_LEVEL_FRAC_W];
      if (commit_r) begin
        tok_next.rec.common.mode = MODE_VERIFY;
        tok_next.rec.common.hold = 1'b1;
        tok_next.rec.common.prof_idx = prof_idx_r;
        tok_next.rec.common.prof_copy = prof_copy_r;
        tok_next.rec.common.err_carrier = '0;
        tok_next.rec.common.err_timing = '0;
        tok_next.rec.common.err_valid = 1'b0;
        tok_next.rec.view.track = track_init;
      end else begin
        tok_next.rec.common.noise = noise_out_r;
        tok_next.rec.view.search.acq = view_out_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      detect_r <= 1'b0;
    end else begin
      detect_r <= (cyc_r == CYC_OUT) && run_r && commit_r;
    end
  end

  // Build the output token from the slot input and the result registers,
  // which all hold still from cycle 17 until the next slot has started.
  assign o_tok = tok_next;
  // Count the holder in the cycle prof_cur is read, so a commit can never
  // see the copy free after a channel has taken it
  assign o_hold_acq_valid = (cyc_r == '0) && decide && pass;
  assign o_hold_acq_prof = prof_sel;
  assign o_hold_acq_copy = prof_copy_sel;
  assign o_evt_detect = detect_r;

`ifndef SYNTHESIS
  initial begin
    assert ($bits(acq_view_t) == VIEW_W);
    assert ($bits(sync_state_t) == SYNC_STATE_W);
  end

  // Both angles and the vertex are ready before the phase step
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   cyc_r == CYC_FREQ |-> angle_d_done && angle_s_done && !div_busy_r);

  // A slot never starts before the previous one has produced its token
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_slot |-> cyc_r == CYC_LAST);

  // A detection leaves the record in verify mode with its profile held
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   detect_r |-> o_tok.rec.common.mode == MODE_VERIFY && o_tok.rec.common.hold);
`endif

endmodule
