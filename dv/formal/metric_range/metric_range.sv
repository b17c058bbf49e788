// State-metric range of the engine datapath

module metric_range_fv
  import fol_pkg::*;
  import fol_siso_pkg::*;
#(
    parameter  bit MAXSTAR_EN   = 1'b1,
    // Sizes and limits have no defaults, so a task whose override is
    // misspelled stops at elaboration instead of running at another size.
    // A step task without its goal stops at the goal check below.
    parameter  int METRIC_W,
    parameter  int BRANCH_W,
    parameter  bit OUTER,
    parameter  int LLR_LIMIT,
    parameter  int ISI_LIMIT,
    parameter  int TABLE_LIMIT,
    parameter  int GOAL         = -2,
    localparam int ALPHA_DATA_W = OUTER_STATES * METRIC_W
) (
    input logic                                           i_clk,
    input logic                                           i_rst_n,
    input logic                                           i_half_start,
    input half_cfg_t                                      i_cfg,
    input logic      [MAXSTAR_ENTRIES-1:0][MAXSTAR_W-1:0] i_maxstar,
    input tag_t      [      NUM_LANES-1:0]                i_tag,
    input entry_t    [                1:0]                i_buf_rd_data,
    input logic      [   ALPHA_DATA_W-1:0]                i_alpha_rd_data
);

  localparam int ALPHA_HALF_W = ALPHA_DATA_W / ALPHA_RAMS;
  localparam int METRIC_MIN = -(2 ** (METRIC_W - 1));
  localparam int METRIC_MAX = 2 ** (METRIC_W - 1) - 1;
  localparam int SET_FWD = 0;
  localparam int SET_WARM = 1;
  localparam int SET_BWD = 2;

  // Largest correction, inner branch value and outer branch metric
  localparam int CORR = MAXSTAR_EN ? TABLE_LIMIT : 0;
  localparam int INNER_BRANCH = 2 * LLR_LIMIT + ISI_LIMIT;
  localparam int OUTER_BRANCH = 2 * LLR_LIMIT;

  // Bounds of the inner forward recursion against its reference state
  localparam int FWD_PAIR = 2 * INNER_BRANCH + CORR;
  localparam int FWD_TOP = 2 * FWD_PAIR;
  localparam int FWD_FLOOR = -INNER_BRANCH;

  // Bounds of the inner backward recursions against state 0
  localparam int BWD_PAIR = 2 * ISI_LIMIT;
  localparam int BWD_SPREAD = 4 * ISI_LIMIT + 2 * LLR_LIMIT + CORR;
  localparam int BWD_TOP = BWD_SPREAD + CORR;
  localparam int BWD_FLOOR = -(BWD_SPREAD + INNER_BRANCH);

  // Bounds of the outer recursions per level of the state register
  localparam int OUTER_LEVEL = 2 * OUTER_BRANCH + CORR;
  localparam int OUTER_TOP = 4 * OUTER_LEVEL;
  localparam int OUTER_FLOOR = -OUTER_BRANCH;

  // Lemma arithmetic, wide enough for any difference of two metrics
  localparam int WIDE_W = METRIC_W + 3;

  typedef logic signed [WIDE_W-1:0] wide_t;
  typedef wide_t vec_t[OUTER_STATES];

  // Lemma layout: branch values and corrections, then per set the inner or
  // outer bounds, then the open outer pair
  localparam int INNER_SET_LEMMAS = 6;
  localparam int OUTER_SET_LEMMAS = 13;
  localparam int FWD_LEMMAS = 4;
  localparam int PAIR_LEMMAS = NUM_ACS;
  localparam int LEMMAS = OUTER ? 2 + 3 * OUTER_SET_LEMMAS + PAIR_LEMMAS :
      2 + FWD_LEMMAS + 2 * INNER_SET_LEMMAS;

  logic                                           started_r = 1'b0;
  half_cfg_t                                      cfg;
  half_cfg_t                                      cfg_r;
  logic      [MAXSTAR_ENTRIES-1:0][MAXSTAR_W-1:0] maxstar_r;
  tag_t      [      NUM_LANES-1:0]                tag;
  logic                                           init;

  // Unused outputs of the datapath
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [     ALPHA_RAMS-1:0]                alpha_wr_en;
  logic      [          ROW_W-1:0]                alpha_wr_addr;
  logic      [   ALPHA_DATA_W-1:0]                alpha_wr_data;
  logic                                           ext_wr_en;
  logic      [        CODED_W-1:0]                ext_wr_idx;
  logic      [          EXT_W-1:0]                ext_wr_data;
  logic                                           dec_wr_en;
  logic      [            K_W-1:0]                dec_wr_idx;
  logic                                           dec_wr_bit;
  logic                                           fwd_done;
  logic                                           warm_done;
  logic                                           bwd_done;
  /* verilator lint_on UNUSEDSIGNAL */

  // Pin the half to the task's kind
  always_comb begin
    cfg       = i_cfg;
    cfg.outer = OUTER;
  end

  fol_siso_dp #(
      .MAXSTAR_EN(MAXSTAR_EN),
      .METRIC_W  (METRIC_W),
      .BRANCH_W  (BRANCH_W)
  ) u_dp (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_half_start   (i_half_start),
      .i_cfg          (cfg),
      .i_maxstar      (i_maxstar),
      .i_tag          (i_tag),
      .i_buf_rd_data  (i_buf_rd_data),
      .i_alpha_rd_data(i_alpha_rd_data),
      .o_alpha_wr_en  (alpha_wr_en),
      .o_alpha_wr_addr(alpha_wr_addr),
      .o_alpha_wr_data(alpha_wr_data),
      .o_ext_wr_en    (ext_wr_en),
      .o_ext_wr_idx   (ext_wr_idx),
      .o_ext_wr_data  (ext_wr_data),
      .o_dec_wr_en    (dec_wr_en),
      .o_dec_wr_idx   (dec_wr_idx),
      .o_dec_wr_bit   (dec_wr_bit),
      .o_fwd_done     (fwd_done),
      .o_warm_done    (warm_done),
      .o_bwd_done     (bwd_done)
  );

  assign tag  = u_dp.s2_tag_r;
  assign init = u_dp.init_r;

  // Reset in the first cycle only, then hold the job fields and the table
  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
    cfg_r     <= i_cfg;
    maxstar_r <= i_maxstar;
  end

  always_comb begin
`ifndef FOL_STEP
    assume (i_rst_n == started_r);
`endif
    if (started_r) begin
      assume (i_cfg == cfg_r && i_maxstar == maxstar_r);
    end
  end

  // Keep soft values, a priori values, the ISI weight and the max* table
  // inside what the front end, the extrinsic limit and the task allow
  function automatic logic entry_ok(input entry_t entry);
    return entry.llr >= LLR_W'(-LLR_LIMIT) && entry.llr <= LLR_W'(LLR_LIMIT) &&
        entry.aux >= LLR_W'(-LLR_LIMIT) && entry.aux <= LLR_W'(LLR_LIMIT);
  endfunction

  always_comb begin
    assume (i_cfg.isi_w <= ISI_W'(ISI_LIMIT) && i_cfg.isi_w >= ISI_W'(-ISI_LIMIT));
    assume (entry_ok(i_buf_rd_data[0]) && entry_ok(i_buf_rd_data[1]));
    assume (entry_ok(entry_t'(i_alpha_rd_data[INNER_STATES*METRIC_W+:ENTRY_W])));
    assume (entry_ok(entry_t'(i_alpha_rd_data[ALPHA_HALF_W+INNER_STATES*METRIC_W+:ENTRY_W])));
    for (int e = 0; e < MAXSTAR_ENTRIES; e++) begin
      assume (i_maxstar[e] <= MAXSTAR_W'(TABLE_LIMIT));
    end
  end

  // ---------------------------------------------------------------------------
  // Issue rules of fol_siso_ctrl, stated at the ACS stage
  // ---------------------------------------------------------------------------

  // Track the open beat pair of an outer step. A half start drops it, as
  // the controller clears its lanes.
  logic pair_open_r;
  tag_t pair_tag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || init) begin
      pair_open_r <= 1'b0;
    end else if (tag[0].valid) begin
      pair_open_r <= !tag[0].beat;
    end
    if (tag[0].valid && !tag[0].beat) begin
      pair_tag_r <= tag[0];
    end
  end

  always_comb begin
    if (i_rst_n) begin
      for (int l = 0; l < NUM_LANES; l++) begin
        assume (!tag[l].valid || tag[l].rec != REC_IDLE);
      end
      assume (!(tag[0].valid && tag[1].valid && tag[0].rec == tag[1].rec));
      if (OUTER) begin
        assume (!tag[1].valid);
        assume (!tag[0].valid || tag[0].beat == pair_open_r);
        assume (!(tag[0].valid && tag[0].beat) ||
                (tag[0].rec == pair_tag_r.rec && tag[0].first == pair_tag_r.first &&
                 tag[0].chain == pair_tag_r.chain && tag[0].end_init == pair_tag_r.end_init));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Metric vectors
  // ---------------------------------------------------------------------------

  localparam wide_t FLOOR = wide_t'(METRIC_MIN);
  localparam wide_t CEILING = wide_t'(METRIC_MAX);

  function automatic wide_t larger(input wide_t a, input wide_t b);
    return (a > b) ? a : b;
  endfunction

  function automatic wide_t clamp(input wide_t value);
    if (value > CEILING) begin
      return CEILING;
    end else if (value < FLOOR) begin
      return FLOOR;
    end
    return value;
  endfunction

  function automatic wide_t widen(input logic signed [METRIC_W-1:0] metric);
    return wide_t'(metric);
  endfunction

  function automatic wide_t widen_corr(input logic [COR_W-1:0] corr);
    return wide_t'(signed'({1'b0, corr}));
  endfunction

  // Metrics without and with the pending correction, per recursion set
  vec_t met [3];
  vec_t full[3];

  always_comb begin
    for (int r = 0; r < 3; r++) begin
      for (int s = 0; s < OUTER_STATES; s++) begin
        met[r][s]  = widen(u_dp.met_r[r][s]);
        full[r][s] = widen(u_dp.met_r[r][s]) + widen_corr(u_dp.cor_r[r][s]);
      end
    end
  end

  // Largest metric over the states whose register bits under mask equal
  // value
  function automatic wide_t group_max(input vec_t vec, input int mask, input int value);
    wide_t best;
    best = FLOOR;
    for (int s = 0; s < OUTER_STATES; s++) begin
      if ((s & mask) == value && vec[s] > best) begin
        best = vec[s];
      end
    end
    return best;
  endfunction

  // Largest metric over the inner states
  function automatic wide_t inner_max(input vec_t vec);
    return larger(larger(vec[0], vec[1]), larger(vec[2], vec[3]));
  endfunction

  // Check the outer bounds of one set. At level j the states are grouped
  // by their j newest bits (forward) or their j oldest bits (backward), and
  // every group stays within j levels of the group of zeros. The best state
  // stays within four levels of the reference state 0.
  function automatic logic [OUTER_SET_LEMMAS-1:0] outer_bounds(
      input vec_t metric, input vec_t total, input logic backward);
    logic [OUTER_SET_LEMMAS-1:0] ok;
    int                          index;
    ok[0] = metric[0] >= wide_t'(OUTER_FLOOR);
    index = 1;
    for (int level = 1; level < 4; level++) begin
      int    mask;
      wide_t zeros;
      mask  = backward ? ((1 << level) - 1) : (((1 << level) - 1) << (4 - level));
      zeros = group_max(total, mask, 0);
      for (int v = 1; v < (1 << level); v++) begin
        int value;
        value = backward ? v : (v << (4 - level));
        ok[index] = group_max(total, mask, value) - zeros <= wide_t'(level * OUTER_LEVEL);
        index++;
      end
    end
    ok[12] = group_max(total, 0, 0) - metric[0] <= wide_t'(OUTER_TOP);
    return ok;
  endfunction

  // ---------------------------------------------------------------------------
  // Lemmas
  // ---------------------------------------------------------------------------

  logic                        l_branch;
  logic                        l_corr;
  logic [      FWD_LEMMAS-1:0] l_inner_fwd;
  logic [INNER_SET_LEMMAS-1:0] l_inner_bwd [SET_WARM:SET_BWD];
  logic [OUTER_SET_LEMMAS-1:0] l_outer     [               3];
  logic [     PAIR_LEMMAS-1:0] l_pair;
  logic [          LEMMAS-1:0] lemma;

  // Tie the stage 2 branch values to the entry they were formed from
  always_comb begin
    logic signed [BRANCH_W-1:0] isi;
    isi      = BRANCH_W'(i_cfg.isi_w);
    l_branch = 1'b1;
    for (int l = 0; l < NUM_LANES; l++) begin
      logic signed [BRANCH_W-1:0] llr;
      logic signed [BRANCH_W-1:0] apri;
      llr      = BRANCH_W'(u_dp.s2_entry_r[l].llr);
      apri     = u_dp.s2_entry_r[l].pilot ? '0 : BRANCH_W'(u_dp.s2_entry_r[l].aux);
      l_branch = l_branch && entry_ok(u_dp.s2_entry_r[l]);
      for (int q = 0; q < INNER_STATES; q++) begin
        l_branch = l_branch &&
            (u_dp.s2_v_r[l][q] == llr + (q[0] ? -isi : isi) + (q[1] ? -apri : apri));
      end
    end
    for (int c = 0; c < 4; c++) begin
      logic signed [BRANCH_W-1:0] a0;
      logic signed [BRANCH_W-1:0] a1;
      a0       = BRANCH_W'(u_dp.s2_entry_r[0].llr);
      a1       = BRANCH_W'(u_dp.s2_entry_r[0].aux);
      l_branch = l_branch && (u_dp.s2_g_r[c] == (c[1] ? -a0 : a0) + (c[0] ? -a1 : a1));
    end
  end

  // Keep every correction within the table
  always_comb begin
    l_corr = 1'b1;
    for (int r = 0; r < 3; r++) begin
      for (int s = 0; s < OUTER_STATES; s++) begin
        l_corr = l_corr && (u_dp.cor_r[r][s] <= COR_W'(CORR));
      end
    end
    for (int a = 0; a < NUM_ACS; a++) begin
      l_corr = l_corr && (u_dp.half_cor_r[a] <= COR_W'(CORR));
    end
  end

  // Inner forward: a state whose newest sign differs from the reference
  // state's stays within 2V + C above the state with the same older sign,
  // which shares its predecessors, and every state within twice that above
  // the reference state
  always_comb begin
    logic [1:0] ref_state;
    ref_state = u_dp.fwd_ref_r;
    l_inner_fwd[0] = met[SET_FWD][ref_state] >= wide_t'(FWD_FLOOR);
    for (int x = 0; x < 2; x++) begin
      l_inner_fwd[1+x] = full[SET_FWD][{!ref_state[1], x[0]}] -
          met[SET_FWD][{ref_state[1], x[0]}] <= wide_t'(FWD_PAIR);
    end
    l_inner_fwd[3] = inner_max(full[SET_FWD]) - met[SET_FWD][ref_state] <= wide_t'(FWD_TOP);
  end

  // Inner backward: states that differ in the oldest sign share their
  // successors, and every state stays near state 0
  always_comb begin
    for (int r = SET_WARM; r <= SET_BWD; r++) begin
      wide_t lowest;
      lowest = met[r][0];
      for (int q = 1; q < INNER_STATES; q++) begin
        lowest = (met[r][q] < lowest) ? met[r][q] : lowest;
      end
      l_inner_bwd[r][0] = met[r][0] >= wide_t'(BWD_FLOOR);
      for (int q = 0; q < INNER_STATES; q += 2) begin
        l_inner_bwd[r][1+q/2] = met[r][q+1] - met[r][q] <= wide_t'(BWD_PAIR) &&
            met[r][q] - met[r][q+1] <= wide_t'(BWD_PAIR);
      end
      l_inner_bwd[r][3] = inner_max(met[r]) - met[r][0] <= wide_t'(BWD_SPREAD);
      l_inner_bwd[r][4] = met[r][0] - lowest <= wide_t'(BWD_SPREAD);
      l_inner_bwd[r][5] = inner_max(full[r]) - met[r][0] <= wide_t'(BWD_TOP);
    end
  end

  // Outer sets
  always_comb begin
    l_outer[SET_FWD]  = outer_bounds(met[SET_FWD], full[SET_FWD], 1'b0);
    l_outer[SET_WARM] = outer_bounds(met[SET_WARM], full[SET_WARM], 1'b1);
    l_outer[SET_BWD]  = outer_bounds(met[SET_BWD], full[SET_BWD], 1'b1);
  end

  // Open pair: the first beat's metrics lie within one outer branch of the
  // best of their two sources, against the reference of the same sources
  vec_t pair_met;
  vec_t pair_full;

  always_comb begin
    int set;
    case (pair_tag_r.rec)
      REC_WARM: set = SET_WARM;
      REC_BWD:  set = SET_BWD;
      default:  set = SET_FWD;
    endcase
    pair_met  = met[set];
    pair_full = full[set];
    if (pair_tag_r.first && pair_tag_r.rec != REC_FWD && !pair_tag_r.chain) begin
      for (int s = 0; s < OUTER_STATES; s++) begin
        if (pair_tag_r.end_init) begin
          pair_met[s] = (s == 0) ? '0 : FLOOR;
        end else if (pair_tag_r.rec == REC_WARM) begin
          pair_met[s] = '0;
        end else begin
          pair_met[s] = met[SET_WARM][s];
        end
        pair_full[s] = pair_met[s];
        if (!pair_tag_r.end_init && pair_tag_r.rec == REC_BWD) begin
          pair_full[s] = full[SET_WARM][s];
        end
      end
    end
  end

  always_comb begin
    for (int a = 0; a < NUM_ACS; a++) begin
      wide_t source;
      wide_t half;
      if (pair_tag_r.rec == REC_FWD) begin
        source = larger(pair_full[2*a], pair_full[2*a+1]);
      end else begin
        source = larger(pair_full[a>>1], pair_full[8+(a>>1)]);
      end
      half = widen(u_dp.half_met_r[a]);
      l_pair[a] = !pair_open_r || (half >= clamp(source - wide_t'(OUTER_BRANCH) - pair_met[0]) &&
                                   half <= clamp(source + wide_t'(OUTER_BRANCH) - pair_met[0]));
    end
  end

  always_comb begin
    if (OUTER) begin
      lemma = {l_pair, l_outer[SET_BWD], l_outer[SET_WARM], l_outer[SET_FWD], l_corr, l_branch};
    end else begin
      lemma = {l_inner_bwd[SET_BWD], l_inner_bwd[SET_WARM], l_inner_fwd, l_corr, l_branch};
    end
  end

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------

  // A valid path of an issued step never reaches past the top of the range
  logic [NUM_ACS-1:0] clip;
  logic               range_ok;

  for (genvar a = 0; a < NUM_ACS; a++) begin : g_clip
    logic signed [SUM_W:0] sum_a;
    logic signed [SUM_W:0] sum_b;
    logic                  lane;

    assign lane = OUTER ? 1'b0 : a[2];
    assign sum_a = (SUM_W + 1)'(u_dp.acs_met_a[a]) +
        (SUM_W + 1)'(signed'({1'b0, u_dp.acs_cor_a[a]})) + (SUM_W + 1)'(u_dp.acs_br_a[a]) -
        (SUM_W + 1)'(u_dp.acs_ref[a]);
    assign sum_b = (SUM_W + 1)'(u_dp.acs_met_b[a]) +
        (SUM_W + 1)'(signed'({1'b0, u_dp.acs_cor_b[a]})) + (SUM_W + 1)'(u_dp.acs_br_b[a]) -
        (SUM_W + 1)'(u_dp.acs_ref[a]);
    assign clip[a] = tag[lane].valid &&
        ((u_dp.acs_valid_a[a] && sum_a > (SUM_W + 1)'(METRIC_MAX)) ||
         (u_dp.acs_valid_b[a] && sum_b > (SUM_W + 1)'(METRIC_MAX)));
  end

  // The reference of every issued step stays off the floor
  assign range_ok = (clip == '0) &&
      (!tag[0].valid || u_dp.ref_met[0] != METRIC_W'(METRIC_MIN)) &&
      (!tag[1].valid || u_dp.ref_met[1] != METRIC_W'(METRIC_MIN));

`ifdef FOL_STEP
  // Check one goal of the induction step. The registers start free and
  // every lemma is assumed in the first cycle. Goal -1 checks the range in
  // that cycle, and goal n checks lemma n one cycle later.
  if (GOAL < -1 || GOAL >= LEMMAS) begin : g_bad_goal
    $error("metric_range_fv: goal %0d is not -1 or a lemma below %0d", GOAL, LEMMAS);
  end

  logic first_r = 1'b1;

  always_ff @(posedge i_clk) first_r <= 1'b0;

  always_comb begin
    assume (i_rst_n);
    if (first_r) begin
      assume (lemma == '1);
      if (GOAL < 0) begin
        a_range : assert (range_ok);
      end
    end else if (GOAL >= 0) begin
      a_goal : assert (lemma[GOAL]);
    end
  end
`else
  // Base case and bounded run from reset
  always_comb begin
    if (i_rst_n) begin
      a_range : assert (range_ok);
      a_lemmas : assert (lemma == '1);
    end
  end
`endif

endmodule
