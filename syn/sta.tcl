# LIBRARIES AND NETLIST
suppress_msg 1212
foreach lib $::env(STA_LIBS) {
  read_liberty $lib
}
read_verilog $::env(SYNTH_RESULTS)/1_2_yosys.v
link_design $::env(STA_DESIGN)
read_sdc $::env(SYNTH_RESULTS)/1_2_yosys.sdc

# Resets are not buffered before placement, so only data pins are timed here.
set sta_recovery_removal_checks_enabled 0

# SIZE
set leaf_cells [get_cells -hierarchical -filter "is_hierarchical == 0" *]
set macro_cells [get_cells -hierarchical -filter "is_memory == 1" *]
puts "cells [llength $leaf_cells], macros [llength $macro_cells]"
set macro_count [dict create]
foreach cell $macro_cells {
  dict incr macro_count [get_property $cell ref_name]
}
dict for {cell_name count} $macro_count {
  puts "  $cell_name $count"
}

# SIZE PER UNIT
proc macro_bits { cells } {
  set bits 0
  foreach cell $cells {
    if { [regexp {_(\d+)x(\d+)$} [get_property $cell ref_name] match depth width] } {
      incr bits [expr {$depth * $width}]
    }
  }
  return $bits
}

proc report_size { name cells } {
  set leaf_count 0
  set macro_cells {}
  foreach cell $cells {
    if { ![get_property $cell is_hierarchical] } {
      incr leaf_count
    }
    if { [get_property $cell is_memory] } {
      lappend macro_cells $cell
    }
  }
  puts [format "%-7s cells %7d, macros %4d, macro bits %9d" $name $leaf_count \
    [llength $macro_cells] [macro_bits $macro_cells]]
}

# The units of the top, Anteater-ISP's unless the caller names others.
set sta_units {ing dpc mrg me tnr ref csr}
if { [info exists ::env(STA_UNITS)] } {
  set sta_units $::env(STA_UNITS)
}
set units_found 0
foreach unit $sta_units {
  if { [get_cells -quiet u_$unit] != "" } {
    report_size $unit [get_cells u_$unit/*]
    incr units_found
  }
}
if { $units_found == 0 } {
  report_size $::env(STA_DESIGN) $leaf_cells
}

# SLACK PER UNIT
proc instance_of { pin_name } {
  return [string range $pin_name 0 [expr {[string last / $pin_name] - 1}]]
}

proc path_depth { path } {
  set ends [list [instance_of [get_full_name [[$path start_path] pin]]] \
    [instance_of [get_full_name [$path pin]]]]
  set cells {}
  foreach pin [$path pins] {
    set cell [instance_of [get_full_name $pin]]
    if { $cell != "" && [lsearch -exact $ends $cell] < 0 } {
      lappend cells $cell
    }
  }
  return [llength [lsort -unique $cells]]
}

# Path ends are freed by the next search, so each list is printed at once.
proc print_paths { args } {
  set ends [find_timing_paths -path_delay max -group_path_count 5 -endpoint_path_count 1 \
    -sort_by_slack {*}$args]
  foreach path_end $ends {
    set path [$path_end path]
    puts [format "  %7.1f ps depth %3d %s -> %s" [sta::time_sta_ui [$path_end slack]] \
      [path_depth $path] [get_full_name [[$path start_path] pin]] [get_full_name [$path pin]]]
  }
}

proc report_unit { name endpoints } {
  puts "$name"
  print_paths -to $endpoints
  report_checks -path_delay max -to $endpoints -fields {fanout} > sta_$name.rpt
}

# A unit synthesized as its own top is reported whole.
foreach unit $sta_units {
  if { [get_cells -quiet u_$unit] != "" } {
    report_unit $unit [get_cells u_$unit/*]
  }
}
report_unit top [concat [get_cells -filter "is_hierarchical == 0" *] [all_outputs]]
puts "register to register"
print_paths -from [all_registers -clock_pins] -to [all_registers -data_pins]
report_checks -path_delay max -from [all_registers -clock_pins] -to [all_registers -data_pins] \
  -group_path_count 20 -endpoint_path_count 1 -fields {fanout} > sta_register.rpt
puts "failing endpoints [sta::endpoint_violation_count max]"
report_wns
report_tns
