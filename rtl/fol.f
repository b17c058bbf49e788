rtl/fol_pkg.sv
rtl/fol_ingress_pkg.sv
rtl/fol_spill_pkg.sv
rtl/fol_mf_pkg.sv
rtl/fol_fade_pkg.sv
rtl/fol_siso_pkg.sv
rtl/fol_acq_pkg.sv
rtl/fol_sync_pkg.sv
rtl/fol_jobq_pkg.sv
rtl/fol_ilv_pkg.sv
rtl/fol_regs_pkg.sv
rtl/fol_out_pkg.sv
rtl/fol_ram_sp.sv
rtl/fol_ram_1r1w.sv
rtl/fol_fifo.sv
rtl/fol_axi_wr_arb.sv
rtl/fol_regs_prof.sv
rtl/fol_regs_cnt.sv
rtl/fol_regs.sv
rtl/fol_ingress.sv
rtl/fol_slot_input.sv
rtl/fol_cordic.sv
rtl/fol_acq_vertex.sv
rtl/fol_acq.sv
rtl/fol_sync.sv
rtl/fol_div.sv
rtl/fol_fade.sv
rtl/fol_mf_scale.sv
rtl/fol_mf.sv
rtl/fol_spill_wr.sv
rtl/fol_spill_ring.sv
rtl/fol_spill.sv
rtl/fol_jobq.sv
rtl/fol_siso.sv
rtl/fol_ilv.sv
rtl/fol_out.sv
rtl/fol_jobq_fetch.sv
rtl/fol_jobq_head.sv
rtl/fol_jobq_decode.sv
rtl/fol_ilv_chk.sv
rtl/fol_siso_acs.sv
rtl/fol_siso_ctrl.sv
rtl/fol_siso_out.sv
rtl/fol_siso_dp.sv
rtl/fol_top.sv
