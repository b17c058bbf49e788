# Unit layout sign-off figures

source $::env(SCRIPTS_DIR)/load.tcl

set unit $::env(DESIGN_NAME)
set corners {WC BC}
set input_activity 0.1
set failures {}

proc report_figure { name value } {
  puts [format "pnr: %-28s %s" $name $value]
}

proc fail { reason } {
  global failures
  lappend failures $reason
  puts "pnr: FAIL, $reason"
}

proc require_file { path } {
  if { ![file exists $path] } {
    fail "missing [file tail $path]"
    return 0
  }
  return 1
}

# Load the routed design and its extracted parasitics
set odb_file $::env(RESULTS_DIR)/6_final.odb
set sdc_file $::env(RESULTS_DIR)/6_final.sdc
set spef_file $::env(RESULTS_DIR)/6_final.spef
if { ![require_file $odb_file] || ![require_file $sdc_file] || ![require_file $spef_file] } {
  puts "pnr: $unit FAIL"
  exit 1
}
load_design 6_final.odb 6_final.sdc
read_spef $spef_file
set_propagated_clock [all_clocks]
puts "pnr: $unit, routed design and parasitics loaded"

# Time setup and hold at both corners
foreach corner $corners {
  foreach {check min_max} {setup max hold min} {
    set path [lindex [find_timing_paths -corner $corner -path_delay $min_max -group_path_count 1] 0]
    if { $path == "" } {
      fail "no $check path at corner $corner"
      continue
    }
    set slack [get_property $path slack]
    if { ![string is double -strict $slack] } {
      fail "$check slack at corner $corner not a number ($slack)"
      continue
    }
    set start [get_full_name [get_property $path startpoint]]
    set end [get_full_name [get_property $path endpoint]]
    report_figure "$check slack $corner" [format "%.1f ps, %s -> %s" $slack $start $end]
    if { $slack < 0 } {
      fail "negative $check slack at corner $corner"
    }
  }
}

# Measure die, core and cell areas
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set die [$block getDieArea]
set core [$block getCoreArea]
set die_width [expr { double([$die dx]) / $dbu }]
set die_height [expr { double([$die dy]) / $dbu }]
set core_area [expr { double([$core dx]) * [$core dy] / ($dbu * $dbu) }]
set std_area 0.0
set macro_area 0.0
set std_count 0
set macro_count 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { [$master isFiller] || [string match "CORE_WELLTAP" [$master getType]] ||
      [string match "ENDCAP*" [$master getType]] } {
    continue
  }
  set area [expr { double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu) }]
  if { [$master isBlock] } {
    set macro_area [expr { $macro_area + $area }]
    incr macro_count
  } else {
    set std_area [expr { $std_area + $area }]
    incr std_count
  }
}
if { $core_area <= 0 || $std_count == 0 } {
  fail "no core area or no standard cells in the final database"
} else {
  set utilization [expr { 100.0 * ($std_area + $macro_area) / $core_area }]
  report_figure "die size" [format "%.2f x %.2f um" $die_width $die_height]
  report_figure "core utilization" [format "%.1f %%" $utilization]
  report_figure "standard cells" [format "%d cells, %.1f um2" $std_count $std_area]
  report_figure "macros" [format "%d macros, %.1f um2" $macro_count $macro_area]
}

# Count nets left without wires
set unrouted 0
foreach net [$block getNets] {
  if { [$net getSigType] == "POWER" || [$net getSigType] == "GROUND" } {
    continue
  }
  if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
    continue
  }
  if { [$net getWire] == "NULL" } {
    incr unrouted
  }
}
report_figure "unrouted nets" $unrouted
if { $unrouted > 0 } {
  fail "$unrouted unrouted nets"
}

# Read the router violation count from its last iteration
set route_log $::env(LOG_DIR)/5_2_route.log
set drc_count ""
if { [require_file $route_log] } {
  set fh [open $route_log r]
  foreach line [split [read $fh] "\n"] {
    regexp {Number of violations = ([0-9]+)} $line -> drc_count
  }
  close $fh
  if { $drc_count == "" } {
    fail "no violation count in [file tail $route_log]"
  } else {
    report_figure "router DRC violations" $drc_count
    if { $drc_count > 0 } {
      fail "$drc_count router DRC violations"
    }
  }
}

# Estimate power with every data input toggling in a tenth of the cycles
set data_inputs [delete_from_list [all_inputs] [get_ports i_clk]]
set_power_activity -input_ports $data_inputs -activity $input_activity -duty 0.5
foreach corner $corners {
  set power [sta::design_power [sta::find_scene $corner]]
  set total [lindex $power 3]
  if { ![string is double -strict $total] } {
    fail "power at corner $corner not a number ($total)"
  } else {
    report_figure "power $corner" [format "%.3f mW at input activity %.2f" \
      [expr { $total * 1e3 }] $input_activity]
  }
}

# Sum the run time and peak memory of the flow steps
set elapsed 0.0
set peak 0
set stages 0
foreach log [lsort [glob -nocomplain $::env(LOG_DIR)/\[1-6\]_*.log]] {
  if { [string match "*.tmp.log" $log] } {
    fail "step log [file tail $log] not finished"
    continue
  }
  set fh [open $log r]
  set text [read $fh]
  close $fh
  set matches [regexp -all -line -inline \
    {Elapsed time: ([0-9:.]+)\[h:\]min:sec.*Peak memory: ([0-9]+)KB} $text]
  if { [llength $matches] == 0 } {
    fail "no elapsed time in [file tail $log]"
    continue
  }
  foreach {line time memory} $matches {
    set seconds 0.0
    foreach part [split $time ":"] {
      set seconds [expr { $seconds * 60 + [scan $part %f] }]
    }
    set elapsed [expr { $elapsed + $seconds }]
    set peak [expr { max($peak, $memory) }]
  }
  incr stages
}
if { $stages == 0 } {
  fail "no flow step logs in $::env(LOG_DIR)"
} else {
  report_figure "run time" [format "%.1f min over %d steps, peak %.1f GB" \
    [expr { $elapsed / 60 }] $stages [expr { $peak / 1048576.0 }]]
}

if { [llength $failures] == 0 } {
  puts "pnr: $unit PASS"
} else {
  puts "pnr: $unit FAIL"
  exit 1
}
