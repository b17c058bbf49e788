[tasks]
jobq
out
metrics
jobq_bmc
out_bmc
metrics_bmc
jobq_live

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

[engines]
jobq: smtbmc bitwuzla
out: smtbmc yices
metrics: smtbmc yices
jobq_bmc: smtbmc bitwuzla
out_bmc: smtbmc yices
metrics_bmc: smtbmc yices
jobq_live: abc bmc3

[script]
jobq: read_slang -D SYNTHESIS fol_pkg.sv fol_jobq_pkg.sv fol_ram_sp.sv fol_ram_1r1w.sv fol_jobq_fetch.sv fol_jobq.sv jobq_once.sv --top jobq_once_fv
jobq_bmc: read_slang -D FOL_BMC -D SYNTHESIS fol_pkg.sv fol_jobq_pkg.sv fol_ram_sp.sv fol_ram_1r1w.sv fol_jobq_fetch.sv fol_jobq.sv jobq_once.sv --top jobq_once_fv
jobq_live: read_slang -D FOL_BMC -D FOL_LIVE -D SYNTHESIS fol_pkg.sv fol_jobq_pkg.sv fol_ram_sp.sv fol_ram_1r1w.sv fol_jobq_fetch.sv fol_jobq.sv jobq_once.sv --top jobq_once_fv
jobq: prep -top jobq_once_fv
jobq_bmc: prep -top jobq_once_fv
jobq_live: prep -top jobq_once_fv
out: read_slang -D SYNTHESIS fol_pkg.sv fol_regs_pkg.sv fol_out_pkg.sv fol_out.sv out_once.sv --top out_once_fv
out_bmc: read_slang -D FOL_BMC -D SYNTHESIS fol_pkg.sv fol_regs_pkg.sv fol_out_pkg.sv fol_out.sv out_once.sv --top out_once_fv
out: prep -top out_once_fv
out_bmc: prep -top out_once_fv
metrics: read_slang fol_pkg.sv fol_siso_pkg.sv fol_siso_acs.sv acs_range.sv --top acs_range_fv
metrics_bmc: read_slang -D FOL_BMC fol_pkg.sv fol_siso_pkg.sv fol_siso_acs.sv acs_range.sv --top acs_range_fv
metrics: prep -top acs_range_fv
metrics_bmc: prep -top acs_range_fv
setundef -zero -init

[files]
jobq: ../../../rtl/fol_pkg.sv
jobq_bmc: ../../../rtl/fol_pkg.sv
jobq_live: ../../../rtl/fol_pkg.sv
jobq: ../../../rtl/fol_jobq_pkg.sv
jobq_bmc: ../../../rtl/fol_jobq_pkg.sv
jobq_live: ../../../rtl/fol_jobq_pkg.sv
jobq: ../../../rtl/fol_ram_sp.sv
jobq: ../../../rtl/fol_ram_1r1w.sv
jobq_bmc: ../../../rtl/fol_ram_sp.sv
jobq_bmc: ../../../rtl/fol_ram_1r1w.sv
jobq_live: ../../../rtl/fol_ram_sp.sv
jobq_live: ../../../rtl/fol_ram_1r1w.sv
jobq: ../../../rtl/fol_jobq_fetch.sv
jobq_bmc: ../../../rtl/fol_jobq_fetch.sv
jobq_live: ../../../rtl/fol_jobq_fetch.sv
jobq: ../../../rtl/fol_jobq.sv
jobq_bmc: ../../../rtl/fol_jobq.sv
jobq_live: ../../../rtl/fol_jobq.sv
jobq: jobq_once.sv
jobq_bmc: jobq_once.sv
jobq_live: jobq_once.sv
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
