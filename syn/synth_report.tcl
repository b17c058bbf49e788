# Post-synthesis area and timing by unit

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

set out_dir $::env(FOL_REPORT_DIR)
set build $::env(FOL_BUILD)
set paths_per_unit 5

# Name the unit of an instance or pin path by its module
proc unit_of { name } {
  set name [string trimleft $name "\\"]
  if { [regexp {^(?:g_[a-z_]+\.)?u_([a-z_]+)[/.]} $name -> head] } {
    if { $head == "wr_arb" } {
      return "fol_axi_wr_arb"
    }
    return "fol_$head"
  }
  return "fol_top"
}

# Name the register behind an endpoint pin
proc register_of { pin } {
  regsub {/[^/]*$} $pin {} cell
  regsub {\$_.*$} $cell {} cell
  regsub {(\[[0-9]+\])+$} $cell {} cell
  return $cell
}

# Sum cell area by unit
puts "synth-report: summing cell area by unit"
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
array set std_area {}
array set macro_area {}
array set cell_count {}
set units {}
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr { double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu) }]
  set unit [unit_of [$inst getName]]
  if { [lsearch -exact $units $unit] < 0 } {
    lappend units $unit
    set std_area($unit) 0.0
    set macro_area($unit) 0.0
    set cell_count($unit) 0
  }
  if { [$master isBlock] } {
    set macro_area($unit) [expr { $macro_area($unit) + $area }]
  } else {
    set std_area($unit) [expr { $std_area($unit) + $area }]
    incr cell_count($unit)
  }
}
set units [lsort $units]

set fh [open $out_dir/area_$build.txt w]
puts $fh [format "%-14s %10s %14s %14s" unit cells "std cell um2" "macro um2"]
set total_std 0.0
set total_macro 0.0
set total_cells 0
foreach unit $units {
  puts $fh [format "%-14s %10d %14.1f %14.1f" $unit $cell_count($unit) \
    $std_area($unit) $macro_area($unit)]
  set total_std [expr { $total_std + $std_area($unit) }]
  set total_macro [expr { $total_macro + $macro_area($unit) }]
  incr total_cells $cell_count($unit)
}
puts $fh [format "%-14s %10d %14.1f %14.1f" total $total_cells $total_std $total_macro]
close $fh

# Time reset paths apart, so they do not hide data paths to the same register
puts "synth-report: timing reset paths at corner WC"
set reset_rows {}
foreach path_end [find_timing_paths -path_delay max -corner WC -from [get_ports i_rst_n] \
    -group_path_count 5 -endpoint_path_count 1 -sort_by_slack] {
  lappend reset_rows [list [get_property $path_end slack] i_rst_n \
    [get_full_name [get_property $path_end endpoint]]]
}
set_false_path -from [get_ports i_rst_n]

# Collect the worst data path to every endpoint at the slow corner
puts "synth-report: timing data paths at corner WC"
set ends [find_timing_paths -path_delay max -corner WC -group_path_count 1000000 \
  -endpoint_path_count 1 -unique_paths_to_endpoint -sort_by_slack]
puts "synth-report: [llength $ends] endpoints timed"

array set rows {}
array set worst {}
array set failing {}
array set groups {}
array set group_count {}
array set group_slack {}
array set group_start {}
array set blocks {}
array set block_slack {}
foreach path_end $ends {
  set start [get_full_name [get_property $path_end startpoint]]
  set end_pin [get_full_name [get_property $path_end endpoint]]
  set slack [get_property $path_end slack]
  set unit [unit_of $end_pin]
  if { [string first "/" $end_pin] < 0 } {
    set block "output ports"
  } else {
    regsub {/[^/]*/[^/]*$} $end_pin {} block
  }
  if { ![info exists block_slack($block)] } {
    set block_slack($block) $slack
    lappend blocks($unit) $block
  }
  if { ![info exists rows($unit)] } {
    set rows($unit) {}
    set failing($unit) 0
    set worst($unit) [list $start $end_pin]
  }
  if { $slack < 0 } {
    incr failing($unit)
    set register [register_of $end_pin]
    if { ![info exists group_count($register)] } {
      set group_count($register) 0
      set group_slack($register) $slack
      set group_start($register) $start
      lappend groups($unit) $register
    }
    incr group_count($register)
  }
  if { [llength $rows($unit)] < $paths_per_unit } {
    lappend rows($unit) [list $slack $start $end_pin]
  }
}

set fh [open $out_dir/timing_$build.txt w]
puts $fh "Setup at corner WC, clock core_clock 3125 ps, worst data paths by endpoint unit"
set any_fail 0
foreach unit [lsort [array names rows]] {
  set first [lindex $rows($unit) 0]
  puts $fh ""
  puts $fh [format "%s: worst slack %.1f ps, %d failing endpoints" $unit \
    [lindex $first 0] $failing($unit)]
  foreach row $rows($unit) {
    puts $fh [format "  %9.1f  %s -> %s" {*}$row]
  }
  puts $fh "  worst slack by instance:"
  foreach block [lsort $blocks($unit)] {
    puts $fh [format "  %9.1f  %s" $block_slack($block) $block]
  }
  if { [info exists groups($unit)] } {
    puts $fh "  failing registers (worst slack, endpoints, worst start point):"
    foreach register $groups($unit) {
      puts $fh [format "  %9.1f  %5d  %s  from %s" $group_slack($register) \
        $group_count($register) $register $group_start($register)]
    }
  }
  if { $failing($unit) > 0 } {
    set any_fail 1
  }
}
puts $fh ""
puts $fh "Worst paths from i_rst_n"
foreach row $reset_rows {
  puts $fh [format "  %9.1f  %s -> %s" {*}$row]
  if { [lindex $row 0] < 0 } {
    set any_fail 1
  }
}
puts $fh ""
puts $fh [expr { $any_fail ? "setup: FAIL" : "setup: PASS" }]
close $fh

# Write the full worst path of every unit
set fh [open $out_dir/paths_$build.txt w]
close $fh
foreach unit [lsort [array names worst]] {
  set fh [open $out_dir/paths_$build.txt a]
  puts $fh "\n==== $unit"
  close $fh
  lassign $worst($unit) start end_pin
  if { [llength [get_ports -quiet $start]] } {
    set from [get_ports $start]
  } else {
    set from [get_pins $start]
  }
  report_checks -path_delay max -corner WC -from $from -to $end_pin \
    -fields {fanout cap slew} -digits 1 >> $out_dir/paths_$build.txt
}

puts "synth-report: written to $out_dir"
if { $any_fail } {
  puts "synth-report: setup FAIL at 320 MHz"
}
