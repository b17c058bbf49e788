// State metrics of the engine datapath over whole recursions

module dp_range_fv
  import fol_pkg::*;
  import fol_siso_pkg::*;
#(
    parameter  bit MAXSTAR_EN   = 1'b1,
    parameter  int METRIC_W     = MET_W,
    parameter  int BRANCH_W     = BR_W,
    parameter  int LLR_LIMIT    = 31,
    parameter  int ISI_LIMIT    = 4,
    parameter  int TABLE_LIMIT  = 2 ** MAXSTAR_W - 1,
    parameter  bit FIXED_HALF   = 1'b0,
    parameter  bit OUTER        = 1'b0,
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
  localparam logic signed [METRIC_W-1:0] METRIC_MIN = -(2 ** (METRIC_W - 1));
  localparam logic signed [METRIC_W-1:0] METRIC_MAX = 2 ** (METRIC_W - 1) - 1;

  typedef logic signed [METRIC_W-1:0] metric_t;

  logic                                           started_r = 1'b0;
  half_cfg_t                                      cfg;
  half_cfg_t                                      cfg_r;
  logic      [MAXSTAR_ENTRIES-1:0][MAXSTAR_W-1:0] maxstar_r;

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

  // Pin the half to one kind where a task asks for it
  always_comb begin
    cfg = i_cfg;
    if (FIXED_HALF) begin
      cfg.outer = OUTER;
    end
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

  // Reset in the first cycle only, then hold the job fields and the table
  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
    cfg_r     <= i_cfg;
    maxstar_r <= i_maxstar;
  end

  always_comb begin
    assume (i_rst_n == started_r);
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

  // Issue one recursion step per lane as fol_siso_ctrl does: the outer half on
  // lane 0 alone, in beat pairs whose second beat repeats the recursion and
  // the start flags of the first, and never one recursion on both lanes
  logic beat_r;
  tag_t pair_tag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_half_start) begin
      beat_r <= 1'b0;
    end else if (i_tag[0].valid && cfg.outer) begin
      beat_r <= !beat_r;
    end
    if (i_tag[0].valid && !i_tag[0].beat) begin
      pair_tag_r <= i_tag[0];
    end
  end

  always_comb begin
    if (cfg.outer) begin
      assume (!i_tag[1].valid && i_tag[0].beat == beat_r && i_tag[0].rec != REC_IDLE);
      assume (!(i_tag[0].valid && i_tag[0].beat) ||
              (i_tag[0].rec == pair_tag_r.rec && i_tag[0].first == pair_tag_r.first &&
               i_tag[0].chain == pair_tag_r.chain && i_tag[0].end_init == pair_tag_r.end_init));
    end
    for (int l = 0; l < NUM_LANES; l++) begin
      assume (!i_tag[l].valid || i_tag[l].rec != REC_IDLE);
    end
    assume (!(i_tag[0].valid && i_tag[1].valid && i_tag[0].rec == i_tag[1].rec));
    assume (!i_half_start || (!i_tag[0].valid && !i_tag[1].valid));
  end

  // Check that no recursion step saturates a metric at the top and that the
  // reference of every step stays off the floor
  metric_t            ref0;
  metric_t            ref1;
  logic [NUM_ACS-1:0] clip;

  assign ref0 = u_dp.ref_met[0];
  assign ref1 = u_dp.ref_met[1];

  for (genvar a = 0; a < NUM_ACS; a++) begin : g_clip
    logic signed [SUM_W:0] sum_a;
    logic signed [SUM_W:0] sum_b;
    logic valid;
    logic lane;

    assign lane = cfg.outer ? 1'b0 : a[2];
    assign valid = u_dp.s2_tag_r[lane].valid;
    assign sum_a = (SUM_W + 1)'(u_dp.acs_met_a[a]) + (SUM_W + 1)'(signed'({1'b0, u_dp.acs_cor_a[a]})) +
        (SUM_W + 1)'(u_dp.acs_br_a[a]) - (SUM_W + 1)'(u_dp.acs_ref[a]);
    assign sum_b = (SUM_W + 1)'(u_dp.acs_met_b[a]) + (SUM_W + 1)'(signed'({1'b0, u_dp.acs_cor_b[a]})) +
        (SUM_W + 1)'(u_dp.acs_br_b[a]) - (SUM_W + 1)'(u_dp.acs_ref[a]);
    assign clip[a] = valid && ((u_dp.acs_valid_a[a] && sum_a > (SUM_W + 1)'(METRIC_MAX)) ||
                               (u_dp.acs_valid_b[a] && sum_b > (SUM_W + 1)'(METRIC_MAX)));
  end

  a_no_clip :
  assert property (@(posedge i_clk) !i_rst_n || clip == '0);

  a_ref_live :
  assert property (@(posedge i_clk) !i_rst_n ||
                   ((!u_dp.s2_tag_r[0].valid || ref0 != METRIC_MIN) &&
                    (!u_dp.s2_tag_r[1].valid || ref1 != METRIC_MIN)));

endmodule
