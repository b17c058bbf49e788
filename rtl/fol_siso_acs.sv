// Add-compare-select unit

module fol_siso_acs
  import fol_pkg::*;
  import fol_siso_pkg::*;
#(
    parameter bit MAXSTAR_EN = 1'b1,
    parameter int METRIC_W   = MET_W,
    parameter int BRANCH_W   = BR_W
) (
    // Clocks the assertions only
    input  logic                                             i_clk,
    input  logic signed [       METRIC_W-1:0]                i_metric_a,
    input  logic        [          COR_W-1:0]                i_corr_a,
    input  logic signed [       BRANCH_W-1:0]                i_branch_a,
    input  logic                                             i_valid_a,
    input  logic signed [       METRIC_W-1:0]                i_metric_b,
    input  logic        [          COR_W-1:0]                i_corr_b,
    input  logic signed [       BRANCH_W-1:0]                i_branch_b,
    input  logic                                             i_valid_b,
    input  logic signed [       METRIC_W-1:0]                i_ref,
    input  logic        [MAXSTAR_ENTRIES-1:0][MAXSTAR_W-1:0] i_table,
    output logic signed [       METRIC_W-1:0]                o_metric,
    output logic        [          COR_W-1:0]                o_corr
);

  localparam logic signed [METRIC_W-1:0] METRIC_MIN = -(2 ** (METRIC_W - 1));
  localparam logic signed [METRIC_W-1:0] METRIC_MAX = 2 ** (METRIC_W - 1) - 1;

  logic signed [SUM_W-1:0] sum_a;
  logic signed [SUM_W-1:0] sum_b;
  logic signed [SUM_W-1:0] best;
  logic signed [SUM_W-1:0] diff;
  logic        [SUM_W-1:0] gap;
  logic        [      2:0] index;

  // Sum metric, late correction, branch and normalization
  assign sum_a = SUM_W'(i_metric_a) + SUM_W'(signed'({1'b0, i_corr_a})) + SUM_W'(i_branch_a) -
      SUM_W'(i_ref);
  assign sum_b = SUM_W'(i_metric_b) + SUM_W'(signed'({1'b0, i_corr_b})) + SUM_W'(i_branch_b) -
      SUM_W'(i_ref);

  // Compare and select
  assign diff = sum_a - sum_b;
  assign gap = (diff[SUM_W-1] ? SUM_W'(-diff) : SUM_W'(diff)) >> 1;
  assign index = (gap > SUM_W'(7)) ? 3'd7 : gap[2:0];

  always_comb begin
    if (i_valid_a && i_valid_b) begin
      best = diff[SUM_W-1] ? sum_b : sum_a;
    end else if (i_valid_a) begin
      best = sum_a;
    end else begin
      best = sum_b;
    end
  end

  // Saturate and look up the correction
  always_comb begin
    if (!i_valid_a && !i_valid_b) begin
      o_metric = METRIC_MIN;
    end else if (best > SUM_W'(METRIC_MAX)) begin
      o_metric = METRIC_MAX;
    end else if (best < SUM_W'(METRIC_MIN)) begin
      o_metric = METRIC_MIN;
    end else begin
      o_metric = best[METRIC_W-1:0];
    end
  end

  assign o_corr = (MAXSTAR_EN && i_valid_a && i_valid_b) ? i_table[index] : '0;

`ifndef SYNTHESIS
  // Keep every property to one expression, which the formal tools also take
  int sum_a_full;
  int sum_b_full;
  int clamp_a;
  int clamp_b;

  function automatic int clamp(input int value);
    if (value > int'(METRIC_MAX)) begin
      return int'(METRIC_MAX);
    end else if (value < int'(METRIC_MIN)) begin
      return int'(METRIC_MIN);
    end
    return value;
  endfunction

  // Form the sums in full width
  assign sum_a_full = int'(i_metric_a) + int'(i_corr_a) + int'(i_branch_a) - int'(i_ref);
  assign sum_b_full = int'(i_metric_b) + int'(i_corr_b) + int'(i_branch_b) - int'(i_ref);
  assign clamp_a = clamp(sum_a_full);
  assign clamp_b = clamp(sum_b_full);

  a_no_wrap :
  assert property (@(posedge i_clk) int'(sum_a) == sum_a_full && int'(sum_b) == sum_b_full)
  else $error("fol_siso_acs: normalized sum wraps, %0d and %0d", sum_a_full, sum_b_full);

  a_no_path :
  assert property (@(posedge i_clk) i_valid_a || i_valid_b ||
                   (o_metric == METRIC_MIN && o_corr == '0))
  else $error("fol_siso_acs: state without a valid path left at %0d", o_metric);

  a_best_bound :
  assert property (@(posedge i_clk) (!i_valid_a || int'(o_metric) >= clamp_a) &&
                   (!i_valid_b || int'(o_metric) >= clamp_b))
  else $error("fol_siso_acs: %0d is below a valid path, %0d or %0d", o_metric, clamp_a, clamp_b);

  a_best_taken :
  assert property (@(posedge i_clk) !(i_valid_a || i_valid_b) ||
                   (i_valid_a && int'(o_metric) == clamp_a) ||
                   (i_valid_b && int'(o_metric) == clamp_b))
  else $error("fol_siso_acs: %0d is the sum of no valid path", o_metric);

  a_corr_merge :
  assert property (@(posedge i_clk) (MAXSTAR_EN && i_valid_a && i_valid_b) || o_corr == '0)
  else $error("fol_siso_acs: correction %0d without two merging paths", o_corr);
`endif

endmodule
