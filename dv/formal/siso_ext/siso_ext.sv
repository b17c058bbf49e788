// Extrinsic independence of the soft-output stage

module siso_ext_fv
  import fol_pkg::*;
  import fol_siso_pkg::*;
(
    input logic                                      i_clk,
    input logic                                      i_rst_n,
    input half_cfg_t                                 i_cfg,
    input logic                                      i_valid,
    input tag_t                                      i_tag,
    input entry_t                                    i_entry,
    input met_t      [OUTER_STATES-1:0]              i_fwd_met,
    input met_t      [OUTER_STATES-1:0]              i_bwd_met,
    input br_t       [             1:0]              i_channel,
    input logic      [   NUM_BANKS-1:0][CODED_W-1:0] i_win_pos,
    input logic      [       LLR_W-1:0]              i_other_apri,
    input logic      [       LLR_W-1:0]              i_other_a0,
    input logic      [       LLR_W-1:0]              i_other_a1
);

  typedef struct packed {
    logic               ext_en;
    logic [CODED_W-1:0] ext_idx;
    logic [EXT_W-1:0]   ext_data;
    logic               dec_en;
    logic [K_W-1:0]     dec_idx;
    logic               dec_bit;
    logic               done;
  } out_t_fv;

  out_t_fv ref_out;
  out_t_fv apri_out;
  out_t_fv a0_out;
  out_t_fv a1_out;
  entry_t  apri_entry;
  entry_t  a0_entry;
  entry_t  a1_entry;
  logic    started_r = 1'b0;
  logic    beat0_r = 1'b0;

  // Hold reset in the first cycle
  always_ff @(posedge i_clk) started_r <= 1'b1;
  always_comb if (!started_r) assume (!i_rst_n);

  // Pair the beats of an outer step as the engine issues them
  always_ff @(posedge i_clk) beat0_r <= i_valid && i_cfg.outer && !i_tag.beat;
  always_comb assume (beat0_r == (i_valid && i_cfg.outer && i_tag.beat));

  // Replace one a priori input per copy with a free value
  always_comb begin
    apri_entry = i_entry;
    a0_entry   = i_entry;
    a1_entry   = i_entry;
    if (!i_cfg.outer) begin
      apri_entry.aux = i_other_apri;
    end
    a0_entry.llr = i_other_a0;
    a1_entry.aux = i_other_a1;
  end

  fol_siso_out u_ref (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_cfg        (i_cfg),
      .i_valid      (i_valid),
      .i_tag        (i_tag),
      .i_entry      (i_entry),
      .i_fwd_met    (i_fwd_met),
      .i_bwd_met    (i_bwd_met),
      .i_channel    (i_channel),
      .i_win_pos    (i_win_pos),
      .o_ext_wr_en  (ref_out.ext_en),
      .o_ext_wr_idx (ref_out.ext_idx),
      .o_ext_wr_data(ref_out.ext_data),
      .o_dec_wr_en  (ref_out.dec_en),
      .o_dec_wr_idx (ref_out.dec_idx),
      .o_dec_wr_bit (ref_out.dec_bit),
      .o_bwd_done   (ref_out.done)
  );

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
      .o_ext_wr_en  (apri_out.ext_en),
      .o_ext_wr_idx (apri_out.ext_idx),
      .o_ext_wr_data(apri_out.ext_data),
      .o_dec_wr_en  (apri_out.dec_en),
      .o_dec_wr_idx (apri_out.dec_idx),
      .o_dec_wr_bit (apri_out.dec_bit),
      .o_bwd_done   (apri_out.done)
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
      .o_ext_wr_en  (a0_out.ext_en),
      .o_ext_wr_idx (a0_out.ext_idx),
      .o_ext_wr_data(a0_out.ext_data),
      .o_dec_wr_en  (a0_out.dec_en),
      .o_dec_wr_idx (a0_out.dec_idx),
      .o_dec_wr_bit (a0_out.dec_bit),
      .o_bwd_done   (a0_out.done)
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
      .o_ext_wr_en  (a1_out.ext_en),
      .o_ext_wr_idx (a1_out.ext_idx),
      .o_ext_wr_data(a1_out.ext_data),
      .o_dec_wr_en  (a1_out.dec_en),
      .o_dec_wr_idx (a1_out.dec_idx),
      .o_dec_wr_bit (a1_out.dec_bit),
      .o_bwd_done   (a1_out.done)
  );

  // Check the inner half: no inner a priori value reaches any output
  a_inner_apri :
  assert property (@(posedge i_clk) !i_rst_n || apri_out == ref_out);

  // Check the outer half: bit 2k ignores A0, bit 2k+1 ignores A1
  a_outer_a0 :
  assert property (@(posedge i_clk) !i_rst_n || !ref_out.ext_en || ref_out.ext_idx[0] ||
                   (a0_out.ext_en && a0_out.ext_idx == ref_out.ext_idx &&
                    a0_out.ext_data == ref_out.ext_data));

  a_outer_a1 :
  assert property (@(posedge i_clk) !i_rst_n || !ref_out.ext_en || !ref_out.ext_idx[0] ||
                   (a1_out.ext_en && a1_out.ext_idx == ref_out.ext_idx &&
                    a1_out.ext_data == ref_out.ext_data));

`ifndef FOL_BMC
  // Keep the state that no a priori value reaches equal in every copy
  // as induction lemmas
  l_apri_bwd_pos_r :
  assert property (@(posedge i_clk) u_apri.bwd_pos_r == u_ref.bwd_pos_r);
  l_apri_in3_valid_r :
  assert property (@(posedge i_clk) u_apri.in3_valid_r == u_ref.in3_valid_r);
  l_apri_in3_write_r :
  assert property (@(posedge i_clk) u_apri.in3_write_r == u_ref.in3_write_r);
  l_apri_in3_last_r :
  assert property (@(posedge i_clk) u_apri.in3_last_r == u_ref.in3_last_r);
  l_apri_in3_idx_r :
  assert property (@(posedge i_clk) u_apri.in3_idx_r == u_ref.in3_idx_r);
  l_apri_in3_total_r :
  assert property (@(posedge i_clk) u_apri.in3_total_r == u_ref.in3_total_r);
  l_apri_in4_valid_r :
  assert property (@(posedge i_clk) u_apri.in4_valid_r == u_ref.in4_valid_r);
  l_apri_in4_write_r :
  assert property (@(posedge i_clk) u_apri.in4_write_r == u_ref.in4_write_r);
  l_apri_in4_last_r :
  assert property (@(posedge i_clk) u_apri.in4_last_r == u_ref.in4_last_r);
  l_apri_in4_idx_r :
  assert property (@(posedge i_clk) u_apri.in4_idx_r == u_ref.in4_idx_r);
  l_apri_in4_diff_r :
  assert property (@(posedge i_clk) u_apri.in4_diff_r == u_ref.in4_diff_r);
  l_apri_ou3_valid_r :
  assert property (@(posedge i_clk) u_apri.ou3_valid_r == u_ref.ou3_valid_r);
  l_apri_ou3_beat_r :
  assert property (@(posedge i_clk) u_apri.ou3_beat_r == u_ref.ou3_beat_r);
  l_apri_ou3_last_r :
  assert property (@(posedge i_clk) u_apri.ou3_last_r == u_ref.ou3_last_r);
  l_apri_ou3_idx_r :
  assert property (@(posedge i_clk) u_apri.ou3_idx_r == u_ref.ou3_idx_r);
  l_apri_ou3_base_r :
  assert property (@(posedge i_clk) u_apri.ou3_base_r == u_ref.ou3_base_r);
  l_apri_ou4_valid_r :
  assert property (@(posedge i_clk) u_apri.ou4_valid_r == u_ref.ou4_valid_r);
  l_apri_ou4_beat_r :
  assert property (@(posedge i_clk) u_apri.ou4_beat_r == u_ref.ou4_beat_r);
  l_apri_ou4_last_r :
  assert property (@(posedge i_clk) u_apri.ou4_last_r == u_ref.ou4_last_r);
  l_apri_ou4_idx_r :
  assert property (@(posedge i_clk) u_apri.ou4_idx_r == u_ref.ou4_idx_r);
  l_apri_ou4_quad_r :
  assert property (@(posedge i_clk) u_apri.ou4_quad_r == u_ref.ou4_quad_r);
  l_apri_ou5_valid_r :
  assert property (@(posedge i_clk) u_apri.ou5_valid_r == u_ref.ou5_valid_r);
  l_apri_ou5_last_r :
  assert property (@(posedge i_clk) u_apri.ou5_last_r == u_ref.ou5_last_r);
  l_apri_ou5_idx_r :
  assert property (@(posedge i_clk) u_apri.ou5_idx_r == u_ref.ou5_idx_r);
  l_apri_ou5_beat0_r :
  assert property (@(posedge i_clk) u_apri.ou5_beat0_r == u_ref.ou5_beat0_r);
  l_apri_ou5_beat1_r :
  assert property (@(posedge i_clk) u_apri.ou5_beat1_r == u_ref.ou5_beat1_r);
  l_apri_ou6_valid_r :
  assert property (@(posedge i_clk) u_apri.ou6_valid_r == u_ref.ou6_valid_r);
  l_apri_ou6_last_r :
  assert property (@(posedge i_clk) u_apri.ou6_last_r == u_ref.ou6_last_r);
  l_apri_ou6_idx_r :
  assert property (@(posedge i_clk) u_apri.ou6_idx_r == u_ref.ou6_idx_r);
  l_apri_o_ext_wr_en :
  assert property (@(posedge i_clk) u_apri.o_ext_wr_en == u_ref.o_ext_wr_en);
  l_apri_o_ext_wr_idx :
  assert property (@(posedge i_clk) u_apri.o_ext_wr_idx == u_ref.o_ext_wr_idx);
  l_apri_o_dec_wr_en :
  assert property (@(posedge i_clk) u_apri.o_dec_wr_en == u_ref.o_dec_wr_en);
  l_apri_o_dec_wr_idx :
  assert property (@(posedge i_clk) u_apri.o_dec_wr_idx == u_ref.o_dec_wr_idx);
  l_apri_o_bwd_done :
  assert property (@(posedge i_clk) u_apri.o_bwd_done == u_ref.o_bwd_done);
  l_apri_pend_valid_r :
  assert property (@(posedge i_clk) u_apri.pend_valid_r == u_ref.pend_valid_r);
  l_apri_pend_last_r :
  assert property (@(posedge i_clk) u_apri.pend_last_r == u_ref.pend_last_r);
  l_apri_pend_idx_r :
  assert property (@(posedge i_clk) u_apri.pend_idx_r == u_ref.pend_idx_r);
  l_a0_bwd_pos_r :
  assert property (@(posedge i_clk) u_a0.bwd_pos_r == u_ref.bwd_pos_r);
  l_a0_in3_valid_r :
  assert property (@(posedge i_clk) u_a0.in3_valid_r == u_ref.in3_valid_r);
  l_a0_in3_write_r :
  assert property (@(posedge i_clk) u_a0.in3_write_r == u_ref.in3_write_r);
  l_a0_in3_last_r :
  assert property (@(posedge i_clk) u_a0.in3_last_r == u_ref.in3_last_r);
  l_a0_in3_idx_r :
  assert property (@(posedge i_clk) u_a0.in3_idx_r == u_ref.in3_idx_r);
  l_a0_in3_total_r :
  assert property (@(posedge i_clk) u_a0.in3_total_r == u_ref.in3_total_r);
  l_a0_in4_valid_r :
  assert property (@(posedge i_clk) u_a0.in4_valid_r == u_ref.in4_valid_r);
  l_a0_in4_write_r :
  assert property (@(posedge i_clk) u_a0.in4_write_r == u_ref.in4_write_r);
  l_a0_in4_last_r :
  assert property (@(posedge i_clk) u_a0.in4_last_r == u_ref.in4_last_r);
  l_a0_in4_idx_r :
  assert property (@(posedge i_clk) u_a0.in4_idx_r == u_ref.in4_idx_r);
  l_a0_in4_diff_r :
  assert property (@(posedge i_clk) u_a0.in4_diff_r == u_ref.in4_diff_r);
  l_a0_ou3_valid_r :
  assert property (@(posedge i_clk) u_a0.ou3_valid_r == u_ref.ou3_valid_r);
  l_a0_ou3_beat_r :
  assert property (@(posedge i_clk) u_a0.ou3_beat_r == u_ref.ou3_beat_r);
  l_a0_ou3_last_r :
  assert property (@(posedge i_clk) u_a0.ou3_last_r == u_ref.ou3_last_r);
  l_a0_ou3_idx_r :
  assert property (@(posedge i_clk) u_a0.ou3_idx_r == u_ref.ou3_idx_r);
  l_a0_ou3_base_r :
  assert property (@(posedge i_clk) u_a0.ou3_base_r == u_ref.ou3_base_r);
  l_a0_ou4_valid_r :
  assert property (@(posedge i_clk) u_a0.ou4_valid_r == u_ref.ou4_valid_r);
  l_a0_ou4_beat_r :
  assert property (@(posedge i_clk) u_a0.ou4_beat_r == u_ref.ou4_beat_r);
  l_a0_ou4_last_r :
  assert property (@(posedge i_clk) u_a0.ou4_last_r == u_ref.ou4_last_r);
  l_a0_ou4_idx_r :
  assert property (@(posedge i_clk) u_a0.ou4_idx_r == u_ref.ou4_idx_r);
  l_a0_ou4_quad_r :
  assert property (@(posedge i_clk) u_a0.ou4_quad_r == u_ref.ou4_quad_r);
  l_a0_ou5_valid_r :
  assert property (@(posedge i_clk) u_a0.ou5_valid_r == u_ref.ou5_valid_r);
  l_a0_ou5_last_r :
  assert property (@(posedge i_clk) u_a0.ou5_last_r == u_ref.ou5_last_r);
  l_a0_ou5_idx_r :
  assert property (@(posedge i_clk) u_a0.ou5_idx_r == u_ref.ou5_idx_r);
  l_a0_ou5_beat0_r :
  assert property (@(posedge i_clk) u_a0.ou5_beat0_r == u_ref.ou5_beat0_r);
  l_a0_ou5_beat1_r :
  assert property (@(posedge i_clk) u_a0.ou5_beat1_r == u_ref.ou5_beat1_r);
  l_a0_ou6_valid_r :
  assert property (@(posedge i_clk) u_a0.ou6_valid_r == u_ref.ou6_valid_r);
  l_a0_ou6_last_r :
  assert property (@(posedge i_clk) u_a0.ou6_last_r == u_ref.ou6_last_r);
  l_a0_ou6_idx_r :
  assert property (@(posedge i_clk) u_a0.ou6_idx_r == u_ref.ou6_idx_r);
  l_a0_o_ext_wr_en :
  assert property (@(posedge i_clk) u_a0.o_ext_wr_en == u_ref.o_ext_wr_en);
  l_a0_o_ext_wr_idx :
  assert property (@(posedge i_clk) u_a0.o_ext_wr_idx == u_ref.o_ext_wr_idx);
  l_a0_o_dec_wr_en :
  assert property (@(posedge i_clk) u_a0.o_dec_wr_en == u_ref.o_dec_wr_en);
  l_a0_o_dec_wr_idx :
  assert property (@(posedge i_clk) u_a0.o_dec_wr_idx == u_ref.o_dec_wr_idx);
  l_a0_o_bwd_done :
  assert property (@(posedge i_clk) u_a0.o_bwd_done == u_ref.o_bwd_done);
  l_a0_pend_valid_r :
  assert property (@(posedge i_clk) u_a0.pend_valid_r == u_ref.pend_valid_r);
  l_a0_pend_last_r :
  assert property (@(posedge i_clk) u_a0.pend_last_r == u_ref.pend_last_r);
  l_a0_pend_idx_r :
  assert property (@(posedge i_clk) u_a0.pend_idx_r == u_ref.pend_idx_r);
  l_a1_bwd_pos_r :
  assert property (@(posedge i_clk) u_a1.bwd_pos_r == u_ref.bwd_pos_r);
  l_a1_in3_valid_r :
  assert property (@(posedge i_clk) u_a1.in3_valid_r == u_ref.in3_valid_r);
  l_a1_in3_write_r :
  assert property (@(posedge i_clk) u_a1.in3_write_r == u_ref.in3_write_r);
  l_a1_in3_last_r :
  assert property (@(posedge i_clk) u_a1.in3_last_r == u_ref.in3_last_r);
  l_a1_in3_idx_r :
  assert property (@(posedge i_clk) u_a1.in3_idx_r == u_ref.in3_idx_r);
  l_a1_in3_total_r :
  assert property (@(posedge i_clk) u_a1.in3_total_r == u_ref.in3_total_r);
  l_a1_in4_valid_r :
  assert property (@(posedge i_clk) u_a1.in4_valid_r == u_ref.in4_valid_r);
  l_a1_in4_write_r :
  assert property (@(posedge i_clk) u_a1.in4_write_r == u_ref.in4_write_r);
  l_a1_in4_last_r :
  assert property (@(posedge i_clk) u_a1.in4_last_r == u_ref.in4_last_r);
  l_a1_in4_idx_r :
  assert property (@(posedge i_clk) u_a1.in4_idx_r == u_ref.in4_idx_r);
  l_a1_in4_diff_r :
  assert property (@(posedge i_clk) u_a1.in4_diff_r == u_ref.in4_diff_r);
  l_a1_ou3_valid_r :
  assert property (@(posedge i_clk) u_a1.ou3_valid_r == u_ref.ou3_valid_r);
  l_a1_ou3_beat_r :
  assert property (@(posedge i_clk) u_a1.ou3_beat_r == u_ref.ou3_beat_r);
  l_a1_ou3_last_r :
  assert property (@(posedge i_clk) u_a1.ou3_last_r == u_ref.ou3_last_r);
  l_a1_ou3_idx_r :
  assert property (@(posedge i_clk) u_a1.ou3_idx_r == u_ref.ou3_idx_r);
  l_a1_ou3_base_r :
  assert property (@(posedge i_clk) u_a1.ou3_base_r == u_ref.ou3_base_r);
  l_a1_ou4_valid_r :
  assert property (@(posedge i_clk) u_a1.ou4_valid_r == u_ref.ou4_valid_r);
  l_a1_ou4_beat_r :
  assert property (@(posedge i_clk) u_a1.ou4_beat_r == u_ref.ou4_beat_r);
  l_a1_ou4_last_r :
  assert property (@(posedge i_clk) u_a1.ou4_last_r == u_ref.ou4_last_r);
  l_a1_ou4_idx_r :
  assert property (@(posedge i_clk) u_a1.ou4_idx_r == u_ref.ou4_idx_r);
  l_a1_ou4_quad_r :
  assert property (@(posedge i_clk) u_a1.ou4_quad_r == u_ref.ou4_quad_r);
  l_a1_ou5_valid_r :
  assert property (@(posedge i_clk) u_a1.ou5_valid_r == u_ref.ou5_valid_r);
  l_a1_ou5_last_r :
  assert property (@(posedge i_clk) u_a1.ou5_last_r == u_ref.ou5_last_r);
  l_a1_ou5_idx_r :
  assert property (@(posedge i_clk) u_a1.ou5_idx_r == u_ref.ou5_idx_r);
  l_a1_ou5_beat0_r :
  assert property (@(posedge i_clk) u_a1.ou5_beat0_r == u_ref.ou5_beat0_r);
  l_a1_ou5_beat1_r :
  assert property (@(posedge i_clk) u_a1.ou5_beat1_r == u_ref.ou5_beat1_r);
  l_a1_ou6_valid_r :
  assert property (@(posedge i_clk) u_a1.ou6_valid_r == u_ref.ou6_valid_r);
  l_a1_ou6_last_r :
  assert property (@(posedge i_clk) u_a1.ou6_last_r == u_ref.ou6_last_r);
  l_a1_ou6_idx_r :
  assert property (@(posedge i_clk) u_a1.ou6_idx_r == u_ref.ou6_idx_r);
  l_a1_o_ext_wr_en :
  assert property (@(posedge i_clk) u_a1.o_ext_wr_en == u_ref.o_ext_wr_en);
  l_a1_o_ext_wr_idx :
  assert property (@(posedge i_clk) u_a1.o_ext_wr_idx == u_ref.o_ext_wr_idx);
  l_a1_o_dec_wr_en :
  assert property (@(posedge i_clk) u_a1.o_dec_wr_en == u_ref.o_dec_wr_en);
  l_a1_o_dec_wr_idx :
  assert property (@(posedge i_clk) u_a1.o_dec_wr_idx == u_ref.o_dec_wr_idx);
  l_a1_o_bwd_done :
  assert property (@(posedge i_clk) u_a1.o_bwd_done == u_ref.o_bwd_done);
  l_a1_pend_valid_r :
  assert property (@(posedge i_clk) u_a1.pend_valid_r == u_ref.pend_valid_r);
  l_a1_pend_last_r :
  assert property (@(posedge i_clk) u_a1.pend_last_r == u_ref.pend_last_r);
  l_a1_pend_idx_r :
  assert property (@(posedge i_clk) u_a1.pend_idx_r == u_ref.pend_idx_r);
  l_apri_ou3_a1_r :
  assert property (@(posedge i_clk) !u_ref.ou3_valid_r || u_apri.ou3_a1_r == u_ref.ou3_a1_r);
  l_apri_ou4_a1_r :
  assert property (@(posedge i_clk) !u_ref.ou4_valid_r || u_apri.ou4_a1_r == u_ref.ou4_a1_r);
  l_apri_ou5_a1_r :
  assert property (@(posedge i_clk) !u_ref.ou5_valid_r || u_apri.ou5_a1_r == u_ref.ou5_a1_r);
  l_apri_ou6_diff0_r :
  assert property (@(posedge i_clk) !u_ref.ou6_valid_r || u_apri.ou6_diff0_r == u_ref.ou6_diff0_r);
  l_apri_ou6_diff1_r :
  assert property (@(posedge i_clk) !u_ref.ou6_valid_r || u_apri.ou6_diff1_r == u_ref.ou6_diff1_r);
  l_apri_ou6_diff_u_r :
  assert property (@(posedge i_clk) !u_ref.ou6_valid_r || u_apri.ou6_diff_u_r == u_ref.ou6_diff_u_r);
  l_apri_pend_data_r :
  assert property (@(posedge i_clk) !u_ref.pend_valid_r || u_apri.pend_data_r == u_ref.pend_data_r);
  l_apri_ou3_a0_r :
  assert property (@(posedge i_clk) u_apri.ou3_a0_r == u_ref.ou3_a0_r);
  l_apri_ou4_a0_r :
  assert property (@(posedge i_clk) u_apri.ou4_a0_r == u_ref.ou4_a0_r);
  l_apri_ou5_a0_r :
  assert property (@(posedge i_clk) u_apri.ou5_a0_r == u_ref.ou5_a0_r);
  l_a0_ou3_a1_r :
  assert property (@(posedge i_clk) u_a0.ou3_a1_r == u_ref.ou3_a1_r);
  l_a0_ou4_a1_r :
  assert property (@(posedge i_clk) u_a0.ou4_a1_r == u_ref.ou4_a1_r);
  l_a0_ou5_a1_r :
  assert property (@(posedge i_clk) u_a0.ou5_a1_r == u_ref.ou5_a1_r);
  l_a0_ou6_diff0_r :
  assert property (@(posedge i_clk) u_a0.ou6_diff0_r == u_ref.ou6_diff0_r);
  l_a0_pend_data_r :
  assert property (@(posedge i_clk) u_a0.pend_data_r == u_ref.pend_data_r);
  l_a1_ou3_a0_r :
  assert property (@(posedge i_clk) u_a1.ou3_a0_r == u_ref.ou3_a0_r);
  l_a1_ou4_a0_r :
  assert property (@(posedge i_clk) u_a1.ou4_a0_r == u_ref.ou4_a0_r);
  l_a1_ou5_a0_r :
  assert property (@(posedge i_clk) u_a1.ou5_a0_r == u_ref.ou5_a0_r);
  l_a1_ou6_diff1_r :
  assert property (@(posedge i_clk) u_a1.ou6_diff1_r == u_ref.ou6_diff1_r);


  // Outer steps carry even indexes from issue to the pending write
  l_even_ou3 :
  assert property (@(posedge i_clk) !u_ref.ou3_idx_r[0]);
  l_even_ou4 :
  assert property (@(posedge i_clk) !u_ref.ou4_idx_r[0]);
  l_even_ou5 :
  assert property (@(posedge i_clk) !u_ref.ou5_idx_r[0]);
  l_even_ou6 :
  assert property (@(posedge i_clk) !u_ref.ou6_idx_r[0]);
  l_even_pend :
  assert property (@(posedge i_clk) !u_ref.pend_idx_r[0]);
`endif

endmodule
