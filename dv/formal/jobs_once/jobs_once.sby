[tasks]
jobq
out
metrics

[options]
jobq: mode prove
jobq: depth 3
out: mode prove
out: depth 4
metrics: mode prove
metrics: depth 1

[engines]
jobq: smtbmc bitwuzla
out: smtbmc yices
metrics: smtbmc yices

[script]
jobq: read_slang -D SYNTHESIS fol_pkg.sv fol_jobq_pkg.sv fol_ram_1r1w.sv fol_jobq_fetch.sv fol_jobq.sv jobq_once.sv --top jobq_once_fv
jobq: prep -top jobq_once_fv
out: read_slang -D SYNTHESIS fol_pkg.sv fol_regs_pkg.sv fol_out_pkg.sv fol_out.sv out_once.sv --top out_once_fv
out: prep -top out_once_fv
metrics: read_slang fol_pkg.sv fol_siso_pkg.sv fol_siso_acs.sv acs_range.sv --top acs_range_fv
metrics: prep -top acs_range_fv
setundef -zero -init

[files]
jobq: ../../../rtl/fol_pkg.sv
jobq: ../../../rtl/fol_jobq_pkg.sv
jobq: ../../../rtl/fol_ram_1r1w.sv
jobq: ../../../rtl/fol_jobq_fetch.sv
jobq: ../../../rtl/fol_jobq.sv
jobq: jobq_once.sv
out: ../../../rtl/fol_pkg.sv
out: ../../../rtl/fol_regs_pkg.sv
out: ../../../rtl/fol_out_pkg.sv
out: ../../../rtl/fol_out.sv
out: out_once.sv
metrics: ../../../rtl/fol_pkg.sv
metrics: ../../../rtl/fol_siso_pkg.sv
metrics: ../../../rtl/fol_siso_acs.sv
metrics: acs_range.sv
