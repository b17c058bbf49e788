# Lane 1 forward gate of the engine, stuck to the window of lane 0

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS fol_pkg.sv fol_siso_pkg.sv fol_ram_1r1w.sv fol_siso_acs.sv fol_siso_ctrl.sv fol_siso_out.sv fol_siso_dp.sv fol_siso.sv m128_guard.sv --top fol_siso
prep -top fol_siso
# RAM read data and datapath values are free, as no control decision reads them
cutpoint w:*rd_data_r w:maxstar_r
cutpoint w:u_dp.cor_r w:u_dp.met_r w:u_dp.half_cor_r w:u_dp.half_met_r w:u_dp.fwd_pos_r
cutpoint w:u_dp.fwd_ref_r w:u_dp.s2_entry_r w:u_dp.s2_g_r w:u_dp.s2_mf_r w:u_dp.s2_u_r
cutpoint w:u_dp.s2_v_r w:u_dp.win_pos_r
cutpoint w:u_dp.u_out.bwd_pos_r w:u_dp.u_out.in3_idx_r w:u_dp.u_out.in3_total_r
cutpoint w:u_dp.u_out.in3_write_r w:u_dp.u_out.in4_diff_r w:u_dp.u_out.in4_idx_r
cutpoint w:u_dp.u_out.in4_write_r w:u_dp.u_out.o_dec_wr_bit w:u_dp.u_out.o_dec_wr_en
cutpoint w:u_dp.u_out.o_dec_wr_idx w:u_dp.u_out.o_ext_wr_data w:u_dp.u_out.o_ext_wr_en
cutpoint w:u_dp.u_out.o_ext_wr_idx w:u_dp.u_out.ou3_a0_r w:u_dp.u_out.ou3_a1_r
cutpoint w:u_dp.u_out.ou3_base_r w:u_dp.u_out.ou3_idx_r w:u_dp.u_out.ou4_a0_r
cutpoint w:u_dp.u_out.ou4_a1_r w:u_dp.u_out.ou4_idx_r w:u_dp.u_out.ou4_quad_r
cutpoint w:u_dp.u_out.ou5_a0_r w:u_dp.u_out.ou5_a1_r w:u_dp.u_out.ou5_beat0_r
cutpoint w:u_dp.u_out.ou5_beat1_r w:u_dp.u_out.ou5_idx_r w:u_dp.u_out.ou6_diff0_r
cutpoint w:u_dp.u_out.ou6_diff1_r w:u_dp.u_out.ou6_diff_u_r w:u_dp.u_out.ou6_idx_r
cutpoint w:u_dp.u_out.pend_data_r w:u_dp.u_out.pend_idx_r
cutpoint w:u_ctrl.lq_a0_r w:u_ctrl.lq_pilot_r w:u_ctrl.lq_sign_r w:u_ctrl.lq_store_r
cutpoint w:u_ctrl.ld_idx_r w:u_ctrl.ld_seg_r w:u_ctrl.ld_sym_r w:u_ctrl.ld_store_r
cutpoint w:u_ctrl.data_len_r w:u_ctrl.seg_len_r w:u_ctrl.pilot_pat_r
opt_clean

[files]
../../../rtl/fol_pkg.sv
../../../rtl/fol_siso_pkg.sv
../../../rtl/fol_ram_1r1w.sv
../../../rtl/fol_siso_acs.sv
../../../rtl/fol_siso_ctrl.sv
../../../rtl/fol_siso_out.sv
../../../rtl/fol_siso_dp.sv
../../../rtl/fol_siso.sv
m128_guard.sv
