# Cell count, area and worst setup slack of one synthesized unit

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# Sum standard cells and macros
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set cells 0
set flops 0
set std_area 0.0
set macros 0
set macro_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr { double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu) }]
  if { [$master isBlock] } {
    incr macros
    set macro_area [expr { $macro_area + $area }]
  } else {
    incr cells
    set std_area [expr { $std_area + $area }]
    if { [$master isSequential] } {
      incr flops
    }
  }
}

# Time data paths only, as in the whole-design report
set_false_path -from [get_ports i_rst_n]
set slack [sta::format_time [sta::worst_slack_cmd max] 1]

set fh [open $::env(FOL_UNIT_REPORT) w]
puts $fh [format "unit %s" $::env(DESIGN_NAME)]
puts $fh [format "cells %d" $cells]
puts $fh [format "flops %d" $flops]
puts $fh [format "std_area_um2 %.1f" $std_area]
puts $fh [format "macros %d" $macros]
puts $fh [format "macro_area_um2 %.1f" $macro_area]
puts $fh [format "worst_setup_slack_ps %s" $slack]
close $fh
puts "synth-unit-report: written to $::env(FOL_UNIT_REPORT)"
