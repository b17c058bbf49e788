// Normalized range of the add-compare-select unit

module acs_range_fv
  import fol_pkg::*;
  import fol_siso_pkg::*;
(
    input logic                                             i_clk,
    input logic signed [          MET_W-1:0]                i_metric_a,
    input logic        [          COR_W-1:0]                i_corr_a,
    input logic signed [           BR_W-1:0]                i_branch_a,
    input logic                                             i_valid_a,
    input logic signed [          MET_W-1:0]                i_metric_b,
    input logic        [          COR_W-1:0]                i_corr_b,
    input logic signed [           BR_W-1:0]                i_branch_b,
    input logic                                             i_valid_b,
    input logic signed [          MET_W-1:0]                i_ref,
    input logic        [MAXSTAR_ENTRIES-1:0][MAXSTAR_W-1:0] i_table
);

  localparam int METRIC_MIN = -(2 ** (MET_W - 1));
  localparam int METRIC_MAX = 2 ** (MET_W - 1) - 1;

  logic signed [MET_W-1:0] metric_table;
  logic signed [MET_W-1:0] metric_plain;
  logic        [COR_W-1:0] corr_table;
  logic        [COR_W-1:0] corr_plain;
  int                      sum_a;
  int                      sum_b;
  int                      best;
  int                      expect_metric;

  for (genvar m = 0; m < 2; m++) begin : g_unit
    logic signed [MET_W-1:0] metric;
    logic        [COR_W-1:0] corr;

    fol_siso_acs #(
        .MAXSTAR_EN(m[0])
    ) u_acs (
        .i_clk     (i_clk),
        .i_metric_a(i_metric_a),
        .i_corr_a  (i_corr_a),
        .i_branch_a(i_branch_a),
        .i_valid_a (i_valid_a),
        .i_metric_b(i_metric_b),
        .i_corr_b  (i_corr_b),
        .i_branch_b(i_branch_b),
        .i_valid_b (i_valid_b),
        .i_ref     (i_ref),
        .i_table   (i_table),
        .o_metric  (metric),
        .o_corr    (corr)
    );
  end

  assign metric_plain = g_unit[0].metric;
  assign metric_table = g_unit[1].metric;
  assign corr_plain   = g_unit[0].corr;
  assign corr_table   = g_unit[1].corr;

  // Form the normalized sums in full-width integers
  always_comb begin
    sum_a = int'(i_metric_a) + int'(i_corr_a) + int'(i_branch_a) - int'(i_ref);
    sum_b = int'(i_metric_b) + int'(i_corr_b) + int'(i_branch_b) - int'(i_ref);
    if (i_valid_a && i_valid_b) begin
      best = (sum_a >= sum_b) ? sum_a : sum_b;
    end else begin
      best = i_valid_a ? sum_a : sum_b;
    end
    if (!i_valid_a && !i_valid_b) begin
      expect_metric = METRIC_MIN;
    end else if (best > METRIC_MAX) begin
      expect_metric = METRIC_MAX;
    end else if (best < METRIC_MIN) begin
      expect_metric = METRIC_MIN;
    end else begin
      expect_metric = best;
    end
  end

  // Check that the sums never wrap and the output is the clamped best
  a_no_wrap :
  assert property (@(posedge i_clk) sum_a >= -(2 ** (SUM_W - 1)) && sum_a < 2 ** (SUM_W - 1) &&
                   sum_b >= -(2 ** (SUM_W - 1)) && sum_b < 2 ** (SUM_W - 1));

  a_metric :
  assert property (@(posedge i_clk) int'(metric_plain) == expect_metric &&
                   int'(metric_table) == expect_metric);

  // Check that a correction comes only from the table and only with two paths
  a_corr :
  assert property (@(posedge i_clk) corr_plain == '0 &&
                   ((i_valid_a && i_valid_b) || corr_table == '0));

endmodule
