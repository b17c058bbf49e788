[tasks]
jobq
out
metrics
jobq_bmc
out_bmc
metrics_bmc
jobq_live
jobq_cover
jobq_abort_bmc
spill
spill_pos
spill_bmc
spill_cover
dp_range_bmc

[options]
jobq: mode prove
jobq: depth 3
out: mode prove
out: depth 4
metrics: mode prove
metrics: depth 1
jobq_bmc: mode bmc
jobq_bmc: depth 24
out_bmc: mode bmc
out_bmc: depth 16
metrics_bmc: mode bmc
metrics_bmc: depth 3
jobq_live: mode bmc
jobq_live: depth 24
jobq_cover: mode cover
jobq_cover: depth 30
jobq_abort_bmc: mode bmc
jobq_abort_bmc: depth 16
spill: mode prove
spill: depth 4
spill_pos: mode prove
spill_pos: depth 4
spill_bmc: mode bmc
spill_bmc: depth 14
spill_cover: mode cover
spill_cover: depth 30
dp_range_bmc: mode bmc
dp_range_bmc: depth 6

[engines]
jobq: smtbmc bitwuzla
out: smtbmc yices
metrics: smtbmc yices
jobq_bmc: smtbmc bitwuzla
out_bmc: smtbmc yices
metrics_bmc: smtbmc yices
jobq_live: abc bmc3
jobq_cover: smtbmc bitwuzla
jobq_abort_bmc: smtbmc bitwuzla
spill: smtbmc yices
spill_pos: smtbmc yices
spill_bmc: smtbmc yices
spill_cover: smtbmc yices
dp_range_bmc: smtbmc yices

[script]
jobq: read_slang -D SYNTHESIS fol_pkg.sv fol_jobq_pkg.sv fol_ram_sp.sv fol_ram_1r1w.sv fol_jobq_fetch.sv fol_jobq_head.sv fol_jobq_decode.sv fol_jobq.sv jobq_once.sv --top jobq_once_fv
jobq_bmc: read_slang -D FOL_BMC -D FOL_NO_ABORT -D SYNTHESIS fol_pkg.sv fol_jobq_pkg.sv fol_ram_sp.sv fol_ram_1r1w.sv fol_jobq_fetch.sv fol_jobq_head.sv fol_jobq_decode.sv fol_jobq.sv jobq_once.sv --top jobq_once_fv -G DEPTH=2
jobq_live: read_slang -D FOL_BMC -D FOL_LIVE -D FOL_NO_ABORT -D SYNTHESIS fol_pkg.sv fol_jobq_pkg.sv fol_ram_sp.sv fol_ram_1r1w.sv fol_jobq_fetch.sv fol_jobq_head.sv fol_jobq_decode.sv fol_jobq.sv jobq_once.sv --top jobq_once_fv -G DEPTH=2
jobq: prep -top jobq_once_fv
jobq_bmc: prep -top jobq_once_fv
jobq_live: prep -top jobq_once_fv
jobq_cover: read_slang -D FOL_BMC -D FOL_COVER -D SYNTHESIS fol_pkg.sv fol_jobq_pkg.sv fol_ram_sp.sv fol_ram_1r1w.sv fol_jobq_fetch.sv fol_jobq_head.sv fol_jobq_decode.sv fol_jobq.sv jobq_once.sv --top jobq_once_fv
jobq_cover: prep -top jobq_once_fv
jobq_abort_bmc: read_slang -D FOL_BMC -D SYNTHESIS fol_pkg.sv fol_jobq_pkg.sv fol_ram_sp.sv fol_ram_1r1w.sv fol_jobq_fetch.sv fol_jobq_head.sv fol_jobq_decode.sv fol_jobq.sv jobq_once.sv --top jobq_once_fv
jobq_abort_bmc: prep -top jobq_once_fv
out: read_slang -D SYNTHESIS fol_pkg.sv fol_regs_pkg.sv fol_out_pkg.sv fol_out.sv out_once.sv --top out_once_fv
out_bmc: read_slang -D FOL_BMC -D SYNTHESIS fol_pkg.sv fol_regs_pkg.sv fol_out_pkg.sv fol_out.sv out_once.sv --top out_once_fv
out: prep -top out_once_fv
out_bmc: prep -top out_once_fv
metrics: read_slang fol_pkg.sv fol_siso_pkg.sv fol_siso_acs.sv acs_range.sv --top acs_range_fv
metrics_bmc: read_slang -D FOL_BMC fol_pkg.sv fol_siso_pkg.sv fol_siso_acs.sv acs_range.sv --top acs_range_fv
metrics: prep -top acs_range_fv
metrics_bmc: prep -top acs_range_fv
spill: read_slang -D SYNTHESIS -D FOL_NO_POS fol_pkg.sv fol_spill_pkg.sv fol_ram_sp.sv fol_spill_ring.sv spill_once.sv --top spill_once_fv
spill_pos: read_slang -D SYNTHESIS fol_pkg.sv fol_spill_pkg.sv fol_ram_sp.sv fol_spill_ring.sv spill_once.sv --top spill_once_fv -G RING_UNITS=256
spill_bmc: read_slang -D FOL_BMC -D SYNTHESIS fol_pkg.sv fol_spill_pkg.sv fol_ram_sp.sv fol_spill_ring.sv spill_once.sv --top spill_once_fv
spill_cover: read_slang -D FOL_BMC -D FOL_COVER -D SYNTHESIS fol_pkg.sv fol_spill_pkg.sv fol_ram_sp.sv fol_spill_ring.sv spill_once.sv --top spill_once_fv
spill: prep -top spill_once_fv
spill_pos: prep -top spill_once_fv
spill_bmc: prep -top spill_once_fv
spill_cover: prep -top spill_once_fv
dp_range_bmc: read_slang -D SYNTHESIS fol_pkg.sv fol_siso_pkg.sv fol_siso_acs.sv fol_siso_out.sv fol_siso_dp.sv dp_range.sv --top dp_range_fv
dp_range_bmc: prep -top dp_range_fv
setundef -zero -init

[files]
jobq: ../../../rtl/fol_pkg.sv
jobq_bmc: ../../../rtl/fol_pkg.sv
jobq_live: ../../../rtl/fol_pkg.sv
jobq_cover: ../../../rtl/fol_pkg.sv
jobq_abort_bmc: ../../../rtl/fol_pkg.sv
jobq: ../../../rtl/fol_jobq_pkg.sv
jobq_bmc: ../../../rtl/fol_jobq_pkg.sv
jobq_live: ../../../rtl/fol_jobq_pkg.sv
jobq_cover: ../../../rtl/fol_jobq_pkg.sv
jobq_abort_bmc: ../../../rtl/fol_jobq_pkg.sv
jobq: ../../../rtl/fol_ram_sp.sv
jobq: ../../../rtl/fol_ram_1r1w.sv
jobq_bmc: ../../../rtl/fol_ram_sp.sv
jobq_bmc: ../../../rtl/fol_ram_1r1w.sv
jobq_live: ../../../rtl/fol_ram_sp.sv
jobq_cover: ../../../rtl/fol_ram_sp.sv
jobq_abort_bmc: ../../../rtl/fol_ram_sp.sv
jobq_live: ../../../rtl/fol_ram_1r1w.sv
jobq_cover: ../../../rtl/fol_ram_1r1w.sv
jobq_abort_bmc: ../../../rtl/fol_ram_1r1w.sv
jobq: ../../../rtl/fol_jobq_fetch.sv
jobq: ../../../rtl/fol_jobq_head.sv
jobq: ../../../rtl/fol_jobq_decode.sv
jobq_bmc: ../../../rtl/fol_jobq_fetch.sv
jobq_bmc: ../../../rtl/fol_jobq_head.sv
jobq_bmc: ../../../rtl/fol_jobq_decode.sv
jobq_live: ../../../rtl/fol_jobq_fetch.sv
jobq_live: ../../../rtl/fol_jobq_head.sv
jobq_live: ../../../rtl/fol_jobq_decode.sv
jobq_cover: ../../../rtl/fol_jobq_fetch.sv
jobq_cover: ../../../rtl/fol_jobq_head.sv
jobq_cover: ../../../rtl/fol_jobq_decode.sv
jobq_abort_bmc: ../../../rtl/fol_jobq_fetch.sv
jobq_abort_bmc: ../../../rtl/fol_jobq_head.sv
jobq_abort_bmc: ../../../rtl/fol_jobq_decode.sv
jobq: ../../../rtl/fol_jobq.sv
jobq_bmc: ../../../rtl/fol_jobq.sv
jobq_live: ../../../rtl/fol_jobq.sv
jobq_cover: ../../../rtl/fol_jobq.sv
jobq_abort_bmc: ../../../rtl/fol_jobq.sv
jobq: jobq_once.sv
jobq_bmc: jobq_once.sv
jobq_live: jobq_once.sv
jobq_cover: jobq_once.sv
jobq_abort_bmc: jobq_once.sv
out: ../../../rtl/fol_pkg.sv
out_bmc: ../../../rtl/fol_pkg.sv
out: ../../../rtl/fol_regs_pkg.sv
out_bmc: ../../../rtl/fol_regs_pkg.sv
out: ../../../rtl/fol_out_pkg.sv
out_bmc: ../../../rtl/fol_out_pkg.sv
out: ../../../rtl/fol_out.sv
out_bmc: ../../../rtl/fol_out.sv
out: out_once.sv
out_bmc: out_once.sv
metrics: ../../../rtl/fol_pkg.sv
metrics_bmc: ../../../rtl/fol_pkg.sv
metrics: ../../../rtl/fol_siso_pkg.sv
metrics_bmc: ../../../rtl/fol_siso_pkg.sv
metrics: ../../../rtl/fol_siso_acs.sv
metrics_bmc: ../../../rtl/fol_siso_acs.sv
metrics: acs_range.sv
metrics_bmc: acs_range.sv
spill: ../../../rtl/fol_pkg.sv
spill: ../../../rtl/fol_spill_pkg.sv
spill: ../../../rtl/fol_ram_sp.sv
spill: ../../../rtl/fol_spill_ring.sv
spill: spill_once.sv
spill_pos: ../../../rtl/fol_pkg.sv
spill_pos: ../../../rtl/fol_spill_pkg.sv
spill_pos: ../../../rtl/fol_ram_sp.sv
spill_pos: ../../../rtl/fol_spill_ring.sv
spill_pos: spill_once.sv
spill_bmc: ../../../rtl/fol_pkg.sv
spill_bmc: ../../../rtl/fol_spill_pkg.sv
spill_bmc: ../../../rtl/fol_ram_sp.sv
spill_bmc: ../../../rtl/fol_spill_ring.sv
spill_bmc: spill_once.sv
spill_cover: ../../../rtl/fol_pkg.sv
spill_cover: ../../../rtl/fol_spill_pkg.sv
spill_cover: ../../../rtl/fol_ram_sp.sv
spill_cover: ../../../rtl/fol_spill_ring.sv
spill_cover: spill_once.sv
dp_range_bmc: ../../../rtl/fol_pkg.sv
dp_range_bmc: ../../../rtl/fol_siso_pkg.sv
dp_range_bmc: ../../../rtl/fol_siso_acs.sv
dp_range_bmc: ../../../rtl/fol_siso_out.sv
dp_range_bmc: ../../../rtl/fol_siso_dp.sv
dp_range_bmc: dp_range.sv
