// Metric set reset of the engine datapath

module siso_dp_reset_fv
  import fol_pkg::*;
  import fol_siso_pkg::*;
(
    input logic                                          i_clk,
    input logic                                          i_rst_n,
    input dec_job_t                                      i_job,
    input logic                                          i_half_start,
    input logic                                          i_half_outer,
    input logic     [         ITER_W-1:0]                i_iter,
    input logic     [          LLR_W-1:0]                i_llr_rd_data,
    input logic     [          EXT_W-1:0]                i_apri_rd_data,
    input logic     [MAXSTAR_ENTRIES-1:0][MAXSTAR_W-1:0] i_maxstar,
    input entry_t   [                1:0]                i_buf_rd_data,
    input logic     [        ALPHA_W-1:0]                i_alpha_rd_data
);

  localparam int SET_FWD = 0;
  localparam int SET_WARM = 1;
  localparam int SET_BWD = 2;
  localparam int REC_SETS = 3;
  localparam int CNT_W = WIN_IDX_W + 2;

  // A header of no symbols wraps the last window index to all ones
  localparam int LAST_WIN_MAX = (MAX_SYMS - 1) / WIN;
  localparam int LAST_WIN_EMPTY = 2 ** WIN_IDX_W - 1;

  typedef logic [CNT_W-1:0] count_t;

  typedef struct packed {
    logic [ALPHA_RAMS-1:0] alpha_wr_en;
    logic [ROW_W-1:0]      alpha_wr_addr;
    logic [ALPHA_W-1:0]    alpha_wr_data;
    logic                  ext_wr_en;
    logic [CODED_W-1:0]    ext_wr_idx;
    logic [EXT_W-1:0]      ext_wr_data;
    logic                  dec_wr_en;
    logic [K_W-1:0]        dec_wr_idx;
    logic                  dec_wr_bit;
    logic                  fwd_done;
    logic                  warm_done;
    logic                  bwd_done;
  } dp_out_t;

  half_cfg_t                 cfg;
  tag_t      [NUM_LANES-1:0] tag;
  dp_out_t                   gold;
  dp_out_t                   gate;

  // ---------------------------------------------------------------------------
  // One controller drives both copies
  // ---------------------------------------------------------------------------

  // The controller sees the completions of the gold copy. That is the same
  // as two whole engines as long as the completions of both copies agree,
  // which the port check includes. Buffer and forward metric words are free
  // inputs seen by both copies, which stands for two RAMs that get the same
  // writes, again part of the port check.
  /* verilator lint_off PINCONNECTEMPTY */
  fol_siso_ctrl u_ctrl (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_job          (i_job),
      .i_half_start   (i_half_start),
      .i_half_outer   (i_half_outer),
      .i_iter         (i_iter),
      .o_half_done    (),
      .o_busy         (),
      .o_cfg          (cfg),
      .o_llr_rd_en    (),
      .o_llr_rd_addr  (),
      .i_llr_rd_data  (i_llr_rd_data),
      .o_apri_rd_en   (),
      .o_apri_rd_idx  (),
      .i_apri_rd_data (i_apri_rd_data),
      .o_buf_wr_en    (),
      .o_buf_wr_half  (),
      .o_buf_wr_addr  (),
      .o_buf_wr_data  (),
      .o_tag          (tag),
      .o_buf_rd_en    (),
      .o_buf_rd_addr  (),
      .o_alpha_rd_en  (),
      .o_alpha_rd_addr(),
      .i_fwd_done     (gold.fwd_done),
      .i_warm_done    (gold.warm_done),
      .i_bwd_done     (gold.bwd_done)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  fol_siso_dp u_gold (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_half_start   (i_half_start),
      .i_cfg          (cfg),
      .i_maxstar      (i_maxstar),
      .i_tag          (tag),
      .i_buf_rd_data  (i_buf_rd_data),
      .i_alpha_rd_data(i_alpha_rd_data),
      .o_alpha_wr_en  (gold.alpha_wr_en),
      .o_alpha_wr_addr(gold.alpha_wr_addr),
      .o_alpha_wr_data(gold.alpha_wr_data),
      .o_ext_wr_en    (gold.ext_wr_en),
      .o_ext_wr_idx   (gold.ext_wr_idx),
      .o_ext_wr_data  (gold.ext_wr_data),
      .o_dec_wr_en    (gold.dec_wr_en),
      .o_dec_wr_idx   (gold.dec_wr_idx),
      .o_dec_wr_bit   (gold.dec_wr_bit),
      .o_fwd_done     (gold.fwd_done),
      .o_warm_done    (gold.warm_done),
      .o_bwd_done     (gold.bwd_done)
  );

  fol_siso_dp_gate u_gate (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_half_start   (i_half_start),
      .i_cfg          (cfg),
      .i_maxstar      (i_maxstar),
      .i_tag          (tag),
      .i_buf_rd_data  (i_buf_rd_data),
      .i_alpha_rd_data(i_alpha_rd_data),
      .o_alpha_wr_en  (gate.alpha_wr_en),
      .o_alpha_wr_addr(gate.alpha_wr_addr),
      .o_alpha_wr_data(gate.alpha_wr_data),
      .o_ext_wr_en    (gate.ext_wr_en),
      .o_ext_wr_idx   (gate.ext_wr_idx),
      .o_ext_wr_data  (gate.ext_wr_data),
      .o_dec_wr_en    (gate.dec_wr_en),
      .o_dec_wr_idx   (gate.dec_wr_idx),
      .o_dec_wr_bit   (gate.dec_wr_bit),
      .o_fwd_done     (gate.fwd_done),
      .o_warm_done    (gate.warm_done),
      .o_bwd_done     (gate.bwd_done)
  );

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------

  // Start from reset. The unreset stage registers of the two copies power up
  // apart, so they are compared from the second cycle on.
  logic armed = 1'b0;
  logic settled = 1'b0;

  always_ff @(posedge i_clk) begin
    armed   <= 1'b1;
    settled <= armed;
  end

  // Start a half only while fol_siso_ctrl is idle, as it asserts, and
  // take only symbol counts that the header check of fol_jobq lets through.
  // A half start in reset changes nothing, so it is left free.
  always_comb begin
    if (!armed) begin
      assume (!i_rst_n);
    end
    if (i_half_start && i_rst_n) begin
      assume (u_ctrl.state_r == HALF_IDLE);
    end
    assume (i_job.num_syms <= SYM_W'(MAX_SYMS));
  end

  // The ACS units of both copies are cut out by the script. Their outputs are
  // free but alike whenever their inputs are, as for any combinational unit,
  // which spares the solver the adders.
  always_comb begin
    for (int a = 0; a < NUM_ACS; a++) begin
      if (u_gold.acs_met_a[a] == u_gate.acs_met_a[a] &&
          u_gold.acs_cor_a[a] == u_gate.acs_cor_a[a] &&
          u_gold.acs_br_a[a] == u_gate.acs_br_a[a] &&
          u_gold.acs_valid_a[a] == u_gate.acs_valid_a[a] &&
          u_gold.acs_met_b[a] == u_gate.acs_met_b[a] &&
          u_gold.acs_cor_b[a] == u_gate.acs_cor_b[a] &&
          u_gold.acs_br_b[a] == u_gate.acs_br_b[a] &&
          u_gold.acs_valid_b[a] == u_gate.acs_valid_b[a] &&
          u_gold.acs_ref[a] == u_gate.acs_ref[a]) begin
        assume (u_gold.acs_met[a] == u_gate.acs_met[a] && u_gold.acs_cor[a] == u_gate.acs_cor[a]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------

  // Compare data only where its enable is set
  logic ports_ok;

  always_comb begin
    ports_ok = (gold.alpha_wr_en == gate.alpha_wr_en) && (gold.ext_wr_en == gate.ext_wr_en) &&
        (gold.dec_wr_en == gate.dec_wr_en) && (gold.fwd_done == gate.fwd_done) &&
        (gold.warm_done == gate.warm_done) && (gold.bwd_done == gate.bwd_done);
    for (int r = 0; r < ALPHA_RAMS; r++) begin
      if (gold.alpha_wr_en[r]) begin
        ports_ok = ports_ok && (gold.alpha_wr_addr == gate.alpha_wr_addr) &&
            (gold.alpha_wr_data[r*ALPHA_RAM_W+:ALPHA_RAM_W] ==
             gate.alpha_wr_data[r*ALPHA_RAM_W+:ALPHA_RAM_W]);
      end
    end
    if (gold.ext_wr_en) begin
      ports_ok = ports_ok && (gold.ext_wr_idx == gate.ext_wr_idx) &&
          (gold.ext_wr_data == gate.ext_wr_data);
    end
    if (gold.dec_wr_en) begin
      ports_ok = ports_ok && (gold.dec_wr_idx == gate.dec_wr_idx) &&
          (gold.dec_wr_bit == gate.dec_wr_bit);
    end
  end

  // ---------------------------------------------------------------------------
  // Lemmas
  // ---------------------------------------------------------------------------

  logic                   run;
  logic                   outer;
  logic                   empty_half;
  count_t                 last_win;
  count_t                 warm_top;
  tag_t   [NUM_LANES-1:0] s1;
  tag_t   [NUM_LANES-1:0] s2;

  assign run        = (u_ctrl.state_r == HALF_RUN);
  assign outer      = u_ctrl.cfg_r.outer;
  assign last_win   = count_t'(u_ctrl.cfg_r.last_win);
  assign empty_half = (last_win == count_t'(LAST_WIN_EMPTY));
  assign warm_top   = last_win - count_t'(u_ctrl.merge);
  assign s1         = u_gold.s1_tag_r;
  assign s2         = u_gold.s2_tag_r;

  function automatic logic is_pass(input tag_t tag);
    return tag.valid && (tag.rec == REC_WARM || tag.rec == REC_BWD);
  endfunction

  function automatic logic same_pass(input tag_t a, input tag_t b);
    return a.rec == b.rec && a.first == b.first && a.end_init == b.end_init && a.chain == b.chain;
  endfunction

  // A step that writes its whole set in this cycle: every inner step, and
  // the second beat of an outer step
  function automatic logic writer(input tag_t [NUM_LANES-1:0] tags, input logic in_outer,
                                  input rec_e rec);
    logic found;
    found = 1'b0;
    for (int l = 0; l < NUM_LANES; l++) begin
      found = found || (tags[l].valid && tags[l].rec == rec && (!in_outer || tags[l].beat));
    end
    return found;
  endfunction

  // Show sets that agree in both copies: the forward set in all states, the
  // others in the states of the half
  logic [REC_SETS-1:0] set_same;
  logic                fwd_same;

  always_comb begin
    fwd_same = 1'b1;
    for (int r = 0; r < REC_SETS; r++) begin
      set_same[r] = 1'b1;
      for (int s = 0; s < OUTER_STATES; s++) begin
        if (s < INNER_STATES || outer) begin
          set_same[r] = set_same[r] && (u_gold.met_r[r][s] == u_gate.met_r[r][s]) &&
              (u_gold.cor_r[r][s] == u_gate.cor_r[r][s]);
        end
      end
    end
    for (int s = 0; s < OUTER_STATES; s++) begin
      fwd_same = fwd_same && (u_gold.met_r[SET_FWD][s] == u_gate.met_r[SET_FWD][s]) &&
          (u_gold.cor_r[SET_FWD][s] == u_gate.cor_r[SET_FWD][s]);
    end
  end

  // Count the last steps of backward passes on their way to a completion
  count_t bwd_flight;

  always_comb begin
    bwd_flight = count_t'(u_gold.o_bwd_done);
    for (int l = 0; l < NUM_LANES; l++) begin
      bwd_flight += count_t'(s1[l].valid && s1[l].rec == REC_BWD && s1[l].last &&
                             (!outer || s1[l].beat));
      bwd_flight += count_t'(s2[l].valid && s2[l].rec == REC_BWD && s2[l].last &&
                             (!outer || s2[l].beat));
    end
    bwd_flight += count_t'(u_gold.u_out.in3_valid_r && u_gold.u_out.in3_last_r);
    bwd_flight += count_t'(u_gold.u_out.in4_valid_r && u_gold.u_out.in4_last_r);
    bwd_flight += count_t'(u_gold.u_out.ou3_valid_r && u_gold.u_out.ou3_beat_r &&
                           u_gold.u_out.ou3_last_r);
    bwd_flight += count_t'(u_gold.u_out.ou4_valid_r && u_gold.u_out.ou4_beat_r &&
                           u_gold.u_out.ou4_last_r);
    bwd_flight += count_t'(u_gold.u_out.ou5_valid_r && u_gold.u_out.ou5_last_r);
    bwd_flight += count_t'(u_gold.u_out.ou6_valid_r && u_gold.u_out.ou6_last_r);
    bwd_flight += count_t'(u_gold.u_out.pend_valid_r && u_gold.u_out.pend_last_r);
  end

  // Count busy lanes per recursion
  count_t busy_fwd;
  count_t busy_warm;
  count_t busy_bwd;
  logic   pass_busy;

  always_comb begin
    busy_fwd  = '0;
    busy_warm = '0;
    busy_bwd  = '0;
    for (int l = 0; l < NUM_LANES; l++) begin
      busy_fwd += count_t'(u_ctrl.lane_busy_r[l] && u_ctrl.lane_rec_r[l] == REC_FWD);
      busy_warm += count_t'(u_ctrl.lane_busy_r[l] && u_ctrl.lane_rec_r[l] == REC_WARM);
      busy_bwd += count_t'(u_ctrl.lane_busy_r[l] && u_ctrl.lane_rec_r[l] == REC_BWD);
    end
    pass_busy = (busy_warm != '0) || (busy_bwd != '0);
  end

  // Mark the first half start after reset
  logic inited_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inited_r <= 1'b0;
    end else if (u_gold.init_r) begin
      inited_r <= 1'b1;
    end
  end

  // Registers that agree at all times, and stage registers from the second
  // cycle on
  logic regs_same;
  logic stage_same;

  always_comb begin
    regs_same  = 1'b1;
    regs_same  = regs_same && (u_gold.init_r == u_gate.init_r);
    regs_same  = regs_same && (u_gold.s1_tag_r == u_gate.s1_tag_r);
    regs_same  = regs_same && (u_gold.s2_tag_r == u_gate.s2_tag_r);
    regs_same  = regs_same && (u_gold.half_met_r == u_gate.half_met_r);
    regs_same  = regs_same && (u_gold.half_cor_r == u_gate.half_cor_r);
    regs_same  = regs_same && (u_gold.fwd_ref_r == u_gate.fwd_ref_r);
    regs_same  = regs_same && (u_gold.fwd_pos_r == u_gate.fwd_pos_r);
    regs_same  = regs_same && (u_gold.win_pos_r == u_gate.win_pos_r);
    regs_same  = regs_same && (u_gold.o_fwd_done == u_gate.o_fwd_done);
    regs_same  = regs_same && (u_gold.o_warm_done == u_gate.o_warm_done);
    regs_same  = regs_same && (u_gold.u_out.bwd_pos_r == u_gate.u_out.bwd_pos_r);
    regs_same  = regs_same && (u_gold.u_out.in3_valid_r == u_gate.u_out.in3_valid_r);
    regs_same  = regs_same && (u_gold.u_out.in3_write_r == u_gate.u_out.in3_write_r);
    regs_same  = regs_same && (u_gold.u_out.in3_last_r == u_gate.u_out.in3_last_r);
    regs_same  = regs_same && (u_gold.u_out.in3_idx_r == u_gate.u_out.in3_idx_r);
    regs_same  = regs_same && (u_gold.u_out.in4_valid_r == u_gate.u_out.in4_valid_r);
    regs_same  = regs_same && (u_gold.u_out.in4_write_r == u_gate.u_out.in4_write_r);
    regs_same  = regs_same && (u_gold.u_out.in4_last_r == u_gate.u_out.in4_last_r);
    regs_same  = regs_same && (u_gold.u_out.in4_idx_r == u_gate.u_out.in4_idx_r);
    regs_same  = regs_same && (u_gold.u_out.ou3_valid_r == u_gate.u_out.ou3_valid_r);
    regs_same  = regs_same && (u_gold.u_out.ou3_beat_r == u_gate.u_out.ou3_beat_r);
    regs_same  = regs_same && (u_gold.u_out.ou3_last_r == u_gate.u_out.ou3_last_r);
    regs_same  = regs_same && (u_gold.u_out.ou3_idx_r == u_gate.u_out.ou3_idx_r);
    regs_same  = regs_same && (u_gold.u_out.ou4_valid_r == u_gate.u_out.ou4_valid_r);
    regs_same  = regs_same && (u_gold.u_out.ou4_beat_r == u_gate.u_out.ou4_beat_r);
    regs_same  = regs_same && (u_gold.u_out.ou4_last_r == u_gate.u_out.ou4_last_r);
    regs_same  = regs_same && (u_gold.u_out.ou4_idx_r == u_gate.u_out.ou4_idx_r);
    regs_same  = regs_same && (u_gold.u_out.ou5_valid_r == u_gate.u_out.ou5_valid_r);
    regs_same  = regs_same && (u_gold.u_out.ou5_last_r == u_gate.u_out.ou5_last_r);
    regs_same  = regs_same && (u_gold.u_out.ou5_idx_r == u_gate.u_out.ou5_idx_r);
    regs_same  = regs_same && (u_gold.u_out.ou6_valid_r == u_gate.u_out.ou6_valid_r);
    regs_same  = regs_same && (u_gold.u_out.ou6_last_r == u_gate.u_out.ou6_last_r);
    regs_same  = regs_same && (u_gold.u_out.ou6_idx_r == u_gate.u_out.ou6_idx_r);
    regs_same  = regs_same && (u_gold.u_out.o_ext_wr_en == u_gate.u_out.o_ext_wr_en);
    regs_same  = regs_same && (u_gold.u_out.o_ext_wr_idx == u_gate.u_out.o_ext_wr_idx);
    regs_same  = regs_same && (u_gold.u_out.o_dec_wr_en == u_gate.u_out.o_dec_wr_en);
    regs_same  = regs_same && (u_gold.u_out.o_dec_wr_idx == u_gate.u_out.o_dec_wr_idx);
    regs_same  = regs_same && (u_gold.u_out.o_bwd_done == u_gate.u_out.o_bwd_done);
    regs_same  = regs_same && (u_gold.u_out.pend_valid_r == u_gate.u_out.pend_valid_r);
    regs_same  = regs_same && (u_gold.u_out.pend_last_r == u_gate.u_out.pend_last_r);
    regs_same  = regs_same && (u_gold.u_out.pend_idx_r == u_gate.u_out.pend_idx_r);
    stage_same = 1'b1;
    stage_same = stage_same && (u_gold.s2_entry_r == u_gate.s2_entry_r);
    stage_same = stage_same && (u_gold.s2_v_r == u_gate.s2_v_r);
    stage_same = stage_same && (u_gold.s2_u_r == u_gate.s2_u_r);
    stage_same = stage_same && (u_gold.s2_g_r == u_gate.s2_g_r);
    stage_same = stage_same && (u_gold.s2_mf_r == u_gate.s2_mf_r);
  end

  // Soft-output data agrees where its stage is valid
  logic out_same;

  always_comb begin
    out_same = 1'b1;
    if (u_gold.u_out.in3_valid_r) begin
      out_same = out_same && (u_gold.u_out.in3_total_r == u_gate.u_out.in3_total_r);
    end
    if (u_gold.u_out.in4_valid_r) begin
      out_same = out_same && (u_gold.u_out.in4_diff_r == u_gate.u_out.in4_diff_r);
    end
    if (u_gold.u_out.ou3_valid_r) begin
      out_same = out_same && (u_gold.u_out.ou3_base_r == u_gate.u_out.ou3_base_r);
      out_same = out_same && (u_gold.u_out.ou3_a0_r == u_gate.u_out.ou3_a0_r);
      out_same = out_same && (u_gold.u_out.ou3_a1_r == u_gate.u_out.ou3_a1_r);
    end
    if (u_gold.u_out.ou4_valid_r) begin
      out_same = out_same && (u_gold.u_out.ou4_quad_r == u_gate.u_out.ou4_quad_r);
      out_same = out_same && (u_gold.u_out.ou4_a0_r == u_gate.u_out.ou4_a0_r);
      out_same = out_same && (u_gold.u_out.ou4_a1_r == u_gate.u_out.ou4_a1_r);
    end
    if (u_gold.u_out.ou4_valid_r && u_gold.u_out.ou4_beat_r) begin
      out_same = out_same && (u_gold.u_out.ou5_beat0_r == u_gate.u_out.ou5_beat0_r);
    end
    if (u_gold.u_out.ou5_valid_r) begin
      out_same = out_same && (u_gold.u_out.ou5_beat0_r == u_gate.u_out.ou5_beat0_r);
      out_same = out_same && (u_gold.u_out.ou5_beat1_r == u_gate.u_out.ou5_beat1_r);
      out_same = out_same && (u_gold.u_out.ou5_a0_r == u_gate.u_out.ou5_a0_r);
      out_same = out_same && (u_gold.u_out.ou5_a1_r == u_gate.u_out.ou5_a1_r);
    end
    if (u_gold.u_out.ou6_valid_r) begin
      out_same = out_same && (u_gold.u_out.ou6_diff0_r == u_gate.u_out.ou6_diff0_r);
      out_same = out_same && (u_gold.u_out.ou6_diff1_r == u_gate.u_out.ou6_diff1_r);
      out_same = out_same && (u_gold.u_out.ou6_diff_u_r == u_gate.u_out.ou6_diff_u_r);
    end
    if (u_gold.u_out.pend_valid_r) begin
      out_same = out_same && (u_gold.u_out.pend_data_r == u_gate.u_out.pend_data_r);
    end
    if (u_gold.u_out.o_ext_wr_en) begin
      out_same = out_same && (u_gold.u_out.o_ext_wr_data == u_gate.u_out.o_ext_wr_data);
    end
    if (u_gold.u_out.o_dec_wr_en) begin
      out_same = out_same && (u_gold.u_out.o_dec_wr_bit == u_gate.u_out.o_dec_wr_bit);
    end
  end

  // Outer beat pairs, from the lane down to the soft outputs
  logic [5:0] pairs_ok;

  always_comb begin
    tag_t lane_tag;
    logic lane_pass;
    lane_tag = '0;
    lane_tag.rec = u_ctrl.lane_rec_r[0];
    lane_tag.first = u_ctrl.lane_first_r[0];
    lane_tag.end_init = u_ctrl.lane_init_r[0];
    lane_tag.chain = u_ctrl.lane_chain_r[0];
    lane_pass         = outer && u_ctrl.lane_busy_r[0] &&
        (lane_tag.rec == REC_WARM || lane_tag.rec == REC_BWD);
    pairs_ok[0] = !(lane_pass && u_ctrl.lane_beat_r[0]) ||
        (s1[0].valid && !s1[0].beat && same_pass(s1[0], lane_tag));
    pairs_ok[1] = !(lane_pass && !u_ctrl.lane_beat_r[0] && !lane_tag.first) ||
        (s1[0].valid && s1[0].beat);
    pairs_ok[2] = !(outer && is_pass(s1[0]) && s1[0].beat) ||
        (s2[0].valid && !s2[0].beat && same_pass(s2[0], s1[0]));
    pairs_ok[3] = !(outer && is_pass(s1[0]) && !s1[0].beat && !s1[0].first) ||
        (s2[0].valid && s2[0].beat);
    pairs_ok[4] = !(outer && s2[0].valid && s2[0].rec == REC_BWD && s2[0].beat) ||
        (u_gold.u_out.ou3_valid_r && !u_gold.u_out.ou3_beat_r);
    pairs_ok[5] = !(u_gold.u_out.ou3_valid_r && u_gold.u_out.ou3_beat_r) ||
        (u_gold.u_out.ou4_valid_r && !u_gold.u_out.ou4_beat_r);
  end

  // Schedule of the controller. Warm-up and backward passes end before the
  // half does. A forward pass of a half of no symbols may run on into the
  // next half start, which only rereads the forward set.
  logic [11:0] sched_ok;

  always_comb begin
    count_t fwd_next;
    count_t warm_next;
    count_t bwd_next;
    count_t fwd_iss;
    count_t warm_iss;
    count_t bwd_iss;
    count_t bwd_done;
    fwd_next = count_t'(u_ctrl.fwd_next_r);
    warm_next = count_t'(u_ctrl.warm_next_r);
    bwd_next = count_t'(u_ctrl.bwd_next_r);
    fwd_iss = count_t'(u_ctrl.fwd_iss_r);
    warm_iss = count_t'(u_ctrl.warm_iss_r);
    bwd_iss = count_t'(u_ctrl.bwd_iss_r);
    bwd_done = count_t'(u_ctrl.bwd_done_r);

    sched_ok = '1;
    sched_ok[0] = (u_ctrl.state_r != 2'd3) && (u_ctrl.fwd_bank_r != 2'd3) &&
        (u_ctrl.bwd_bank_r != 2'd3) &&
        ((last_win <= count_t'(LAST_WIN_MAX)) || (empty_half && !outer));
    for (int l = 0; l < NUM_LANES; l++) begin
      sched_ok[1] = sched_ok[1] &&
          (u_ctrl.lane_busy_r[l] == (u_ctrl.lane_rec_r[l] != REC_IDLE)) &&
          (!s1[l].valid || s1[l].rec != REC_IDLE) && (!s2[l].valid || s2[l].rec != REC_IDLE);
      sched_ok[2] = sched_ok[2] && (u_ctrl.lane_bank_r[l] != 2'd3) && (s1[l].bank != 2'd3) &&
          (s2[l].bank != 2'd3);
      sched_ok[3] = sched_ok[3] &&
          (!u_ctrl.lane_busy_r[l] || !u_ctrl.lane_chain_r[l] ||
           u_ctrl.lane_rec_r[l] == REC_BWD) &&
          (!s1[l].valid || !s1[l].chain || s1[l].rec == REC_BWD) &&
          (!s2[l].valid || !s2[l].chain || s2[l].rec == REC_BWD);
    end
    sched_ok[4] = !(u_ctrl.lane_busy_r[0] && u_ctrl.lane_busy_r[1] &&
                    u_ctrl.lane_rec_r[0] == u_ctrl.lane_rec_r[1]) &&
        !(s1[0].valid && s1[1].valid && s1[0].rec == s1[1].rec) &&
        !(s2[0].valid && s2[1].valid && s2[0].rec == s2[1].rec);
    sched_ok[5] = !outer || (!u_ctrl.lane_busy_r[1] && !is_pass(s1[1]) && !is_pass(s2[1]));

    // Nothing of a half is left over at the next half start
    sched_ok[6] = run || (!pass_busy && !is_pass(s1[0]) && !is_pass(s1[1]) && (bwd_flight == '0));
    sched_ok[7] = !u_gold.init_r ||
        (run && !u_ctrl.lane_busy_r[0] && !u_ctrl.lane_busy_r[1] && !is_pass(s1[0]) &&
        !is_pass(s1[1]) && !is_pass(s2[0]) && !is_pass(s2[1]) && (bwd_flight == '0) &&
        (u_ctrl.fwd_next_r == '0) && (u_ctrl.warm_next_r == '0) && (u_ctrl.bwd_next_r == '0) &&
        (u_ctrl.fwd_iss_r == '0) && (u_ctrl.warm_iss_r == '0) && (u_ctrl.bwd_iss_r == '0) &&
        (u_ctrl.fwd_done_r == '0) && (u_ctrl.bwd_done_r == '0) && (u_ctrl.wr_full_r == '0));
    sched_ok[8] = !(run && empty_half) || u_gold.init_r;
    sched_ok[9] = inited_r || ((u_ctrl.state_r == HALF_IDLE || u_gold.init_r) &&
                               !u_ctrl.lane_busy_r[0] && !u_ctrl.lane_busy_r[1] &&
                               !s1[0].valid && !s1[1].valid && !s2[0].valid && !s2[1].valid);

    // Window counts of a running half
    sched_ok[10] = !run || ((fwd_next == fwd_iss + busy_fwd) &&
                            (warm_next == warm_iss + busy_warm) &&
                            (bwd_next == bwd_iss + busy_bwd) && (fwd_next <= last_win + 1) &&
                            (warm_next <= warm_top) && (bwd_next <= last_win + 1));
    sched_ok[11] = !run || ((bwd_done + bwd_flight <= bwd_iss) &&
                            (warm_iss >= ((bwd_next < warm_top) ? bwd_next : warm_top)));
  end

  // Metric sets agree wherever a later step reads them
  logic [          2:0]      set_ready;
  logic [NUM_LANES-1:0][6:0] lane_ok;

  always_comb begin
    set_ready[SET_FWD] = !inited_r || fwd_same;
    set_ready[SET_WARM] = (u_ctrl.warm_iss_r == '0) || set_same[SET_WARM] ||
        writer(s1, outer, REC_WARM) || writer(s2, outer, REC_WARM);
    set_ready[SET_BWD] = (u_ctrl.bwd_iss_r == '0) || set_same[SET_BWD] ||
        writer(s1, outer, REC_BWD) || writer(s2, outer, REC_BWD);
    for (int l = 0; l < NUM_LANES; l++) begin
      logic lane_pass;
      logic lane_bwd;
      lane_pass = u_ctrl.lane_busy_r[l] &&
          (u_ctrl.lane_rec_r[l] == REC_WARM || u_ctrl.lane_rec_r[l] == REC_BWD);
      lane_bwd = u_ctrl.lane_busy_r[l] && u_ctrl.lane_rec_r[l] == REC_BWD;

      // Steps after the first follow their pass in the next cycle
      lane_ok[l][0] = !(lane_pass && !u_ctrl.lane_first_r[l]) ||
          (s1[l].valid && s1[l].rec == u_ctrl.lane_rec_r[l]);
      lane_ok[l][1] = !(is_pass(s1[l]) && !s1[l].first) || (s2[l].valid && s2[l].rec == s1[l].rec);
      lane_ok[l][2] = (!(s2[l].valid && s2[l].rec == REC_WARM && !s2[l].first) ||
                       set_same[SET_WARM]) &&
          (!(s2[l].valid && s2[l].rec == REC_BWD && !s2[l].first) || set_same[SET_BWD]);

      // A backward pass takes over the warm-up result
      lane_ok[l][3] = !(lane_bwd && u_ctrl.lane_first_r[l] && !u_ctrl.lane_init_r[l] &&
                        !u_ctrl.lane_chain_r[l]) || set_same[SET_WARM] ||
          writer(s1, outer, REC_WARM) || writer(s2, outer, REC_WARM);
      lane_ok[l][4] = !(s1[l].valid && s1[l].rec == REC_BWD && s1[l].first &&
                        !s1[l].end_init && !s1[l].chain) || set_same[SET_WARM] ||
          writer(s2, outer, REC_WARM);
      lane_ok[l][5] = !(s2[l].valid && s2[l].rec == REC_BWD && s2[l].first &&
                        !s2[l].end_init && !s2[l].chain) || set_same[SET_WARM];

      // A chained backward pass goes on from the pass before it
      lane_ok[l][6] = (!(lane_bwd && u_ctrl.lane_first_r[l] && u_ctrl.lane_chain_r[l]) ||
                       set_same[SET_BWD] || writer(s1, outer, REC_BWD) || writer(s2, outer, REC_BWD)
          ) && (!(s1[l].valid && s1[l].rec == REC_BWD && s1[l].first && s1[l].chain) ||
                set_same[SET_BWD] || writer(s2, outer, REC_BWD)) &&
          (!(s2[l].valid && s2[l].rec == REC_BWD && s2[l].first && s2[l].chain) ||
           set_same[SET_BWD]);
    end
  end

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------

  always_comb begin
    if (armed) begin
      a_ports : assert (ports_ok);
      a_regs : assert (regs_same && (!settled || stage_same) && out_same);
      a_settle : assert (settled || (!s2[0].valid && !s2[1].valid));
      a_pairs : assert (pairs_ok == '1);
      a_sched : assert (sched_ok == '1);
      a_sets : assert ((set_ready == '1) && (lane_ok == '1));
    end
  end

endmodule
