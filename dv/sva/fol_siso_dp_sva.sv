// Soft-output and ACS checks bound into fol_siso_dp

module fol_siso_dp_sva
  import fol_pkg::*;
  import fol_siso_pkg::*;
(
    input logic                                      i_clk,
    input logic                                      i_rst_n,
    // Output stage inputs and writes
    input half_cfg_t                                 i_cfg,
    input logic                                      i_valid,
    input tag_t                                      i_tag,
    input entry_t                                    i_entry,
    input met_t      [OUTER_STATES-1:0]              i_fwd_met,
    input met_t      [OUTER_STATES-1:0]              i_bwd_met,
    input br_t       [             1:0]              i_channel,
    input logic      [   NUM_BANKS-1:0][CODED_W-1:0] i_win_pos,
    input logic                                      i_ext_wr_en,
    input logic      [     CODED_W-1:0]              i_ext_wr_idx,
    input logic      [       EXT_W-1:0]              i_ext_wr_data,
    // Add-compare-select array
    input met_t      [     NUM_ACS-1:0]              i_acs_met_a,
    input cor_t      [     NUM_ACS-1:0]              i_acs_cor_a,
    input br_t       [     NUM_ACS-1:0]              i_acs_br_a,
    input logic      [     NUM_ACS-1:0]              i_acs_valid_a,
    input met_t      [     NUM_ACS-1:0]              i_acs_met_b,
    input cor_t      [     NUM_ACS-1:0]              i_acs_cor_b,
    input br_t       [     NUM_ACS-1:0]              i_acs_br_b,
    input logic      [     NUM_ACS-1:0]              i_acs_valid_b,
    input met_t      [     NUM_ACS-1:0]              i_acs_ref,
    input met_t      [     NUM_ACS-1:0]              i_acs_met,
    input logic      [   NUM_LANES-1:0]              i_lane_valid
);

  localparam int METRIC_MIN = -(2 ** (MET_W - 1));
  localparam int METRIC_MAX = 2 ** (MET_W - 1) - 1;

  typedef struct packed {
    logic               en;
    logic [CODED_W-1:0] idx;
    logic [EXT_W-1:0]   data;
  } ext_wr_t;

  entry_t  apri_entry;
  entry_t  a0_entry;
  entry_t  a1_entry;
  ext_wr_t ref_wr;
  ext_wr_t apri_wr;
  ext_wr_t a0_wr;
  ext_wr_t a1_wr;

  // Unused outputs of the shadow stages
  /* verilator lint_off UNUSEDSIGNAL */
  logic    [2:0] dec_en;
  logic    [2:0][K_W-1:0] dec_idx;
  logic    [2:0] dec_bit;
  logic    [2:0] done;
  /* verilator lint_on UNUSEDSIGNAL */

  // Invert one a priori input per shadow copy of the output stage
  always_comb begin
    apri_entry = i_entry;
    a0_entry   = i_entry;
    a1_entry   = i_entry;
    if (!i_cfg.outer) begin
      apri_entry.aux = ~i_entry.aux;
    end
    a0_entry.llr = ~i_entry.llr;
    a1_entry.aux = ~i_entry.aux;
  end

  assign ref_wr = '{en: i_ext_wr_en, idx: i_ext_wr_idx, data: i_ext_wr_data};

  fol_siso_out u_apri (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_cfg        (i_cfg),
      .i_valid      (i_valid),
      .i_tag        (i_tag),
      .i_entry      (apri_entry),
      .i_fwd_met    (i_fwd_met),
      .i_bwd_met    (i_bwd_met),
      .i_channel    (i_channel),
      .i_win_pos    (i_win_pos),
      .o_ext_wr_en  (apri_wr.en),
      .o_ext_wr_idx (apri_wr.idx),
      .o_ext_wr_data(apri_wr.data),
      .o_dec_wr_en  (dec_en[0]),
      .o_dec_wr_idx (dec_idx[0]),
      .o_dec_wr_bit (dec_bit[0]),
      .o_bwd_done   (done[0])
  );

  fol_siso_out u_a0 (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_cfg        (i_cfg),
      .i_valid      (i_valid),
      .i_tag        (i_tag),
      .i_entry      (a0_entry),
      .i_fwd_met    (i_fwd_met),
      .i_bwd_met    (i_bwd_met),
      .i_channel    (i_channel),
      .i_win_pos    (i_win_pos),
      .o_ext_wr_en  (a0_wr.en),
      .o_ext_wr_idx (a0_wr.idx),
      .o_ext_wr_data(a0_wr.data),
      .o_dec_wr_en  (dec_en[1]),
      .o_dec_wr_idx (dec_idx[1]),
      .o_dec_wr_bit (dec_bit[1]),
      .o_bwd_done   (done[1])
  );

  fol_siso_out u_a1 (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_cfg        (i_cfg),
      .i_valid      (i_valid),
      .i_tag        (i_tag),
      .i_entry      (a1_entry),
      .i_fwd_met    (i_fwd_met),
      .i_bwd_met    (i_bwd_met),
      .i_channel    (i_channel),
      .i_win_pos    (i_win_pos),
      .o_ext_wr_en  (a1_wr.en),
      .o_ext_wr_idx (a1_wr.idx),
      .o_ext_wr_data(a1_wr.data),
      .o_dec_wr_en  (dec_en[2]),
      .o_dec_wr_idx (dec_idx[2]),
      .o_dec_wr_bit (dec_bit[2]),
      .o_bwd_done   (done[2])
  );

  a_inner_apri :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ref_wr.en |-> apri_wr == ref_wr)
  else $error("fol_siso_dp: extrinsic %0d depends on its own inner a priori value", ref_wr.idx);

  a_outer_a0 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   ref_wr.en && !ref_wr.idx[0] |-> a0_wr == ref_wr)
  else $error("fol_siso_dp: extrinsic of coded bit %0d depends on its own A0", ref_wr.idx);

  a_outer_a1 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   ref_wr.en && ref_wr.idx[0] |-> a1_wr == ref_wr)
  else $error("fol_siso_dp: extrinsic of coded bit %0d depends on its own A1", ref_wr.idx);

  // Each new metric is the clamped best of its valid sums, with no wrap
  for (genvar a = 0; a < NUM_ACS; a++) begin : g_acs
    int sum_a;
    int sum_b;
    int best;
    int expect_metric;

    always_comb begin
      sum_a = int'(i_acs_met_a[a]) + int'(i_acs_cor_a[a]) + int'(i_acs_br_a[a]) - int'(i_acs_ref[a]);
      sum_b = int'(i_acs_met_b[a]) + int'(i_acs_cor_b[a]) + int'(i_acs_br_b[a]) - int'(i_acs_ref[a]);
      if (i_acs_valid_a[a] && i_acs_valid_b[a]) begin
        best = (sum_a >= sum_b) ? sum_a : sum_b;
      end else begin
        best = i_acs_valid_a[a] ? sum_a : sum_b;
      end
      if (!i_acs_valid_a[a] && !i_acs_valid_b[a]) begin
        expect_metric = METRIC_MIN;
      end else if (best > METRIC_MAX) begin
        expect_metric = METRIC_MAX;
      end else if (best < METRIC_MIN) begin
        expect_metric = METRIC_MIN;
      end else begin
        expect_metric = best;
      end
    end

    a_metric_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     int'(i_acs_met[a]) == expect_metric &&
                     sum_a >= -(2 ** (SUM_W - 1)) && sum_a < 2 ** (SUM_W - 1) &&
                     sum_b >= -(2 ** (SUM_W - 1)) && sum_b < 2 ** (SUM_W - 1))
    else $error("fol_siso_dp: ACS %0d gave %0d, expected %0d", a, i_acs_met[a], expect_metric);

    // A valid path of an issued step never reaches the top of the range
    a_metric_top :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     i_lane_valid[i_cfg.outer ? 1'b0 : a[2]] |->
                     !(i_acs_valid_a[a] && sum_a > METRIC_MAX) &&
                     !(i_acs_valid_b[a] && sum_b > METRIC_MAX))
    else $error("fol_siso_dp: ACS %0d saturated at the top, sums %0d and %0d", a, sum_a, sum_b);
  end

endmodule

bind fol_siso_dp fol_siso_dp_sva u_sva (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_cfg        (u_out.i_cfg),
    .i_valid      (u_out.i_valid),
    .i_tag        (u_out.i_tag),
    .i_entry      (u_out.i_entry),
    .i_fwd_met    (u_out.i_fwd_met),
    .i_bwd_met    (u_out.i_bwd_met),
    .i_channel    (u_out.i_channel),
    .i_win_pos    (u_out.i_win_pos),
    .i_ext_wr_en  (u_out.o_ext_wr_en),
    .i_ext_wr_idx (u_out.o_ext_wr_idx),
    .i_ext_wr_data(u_out.o_ext_wr_data),
    .i_acs_met_a  (acs_met_a),
    .i_acs_cor_a  (acs_cor_a),
    .i_acs_br_a   (acs_br_a),
    .i_acs_valid_a(acs_valid_a),
    .i_acs_met_b  (acs_met_b),
    .i_acs_cor_b  (acs_cor_b),
    .i_acs_br_b   (acs_br_b),
    .i_acs_valid_b(acs_valid_b),
    .i_acs_ref    (acs_ref),
    .i_acs_met    (acs_met),
    .i_lane_valid ({s2_tag_r[1].valid, s2_tag_r[0].valid})
);
