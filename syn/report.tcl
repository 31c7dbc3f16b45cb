# Synthesis report of cells and setup timing

source $::env(SCRIPTS_DIR)/load.tcl
source [file join [file dirname [info script]] report_util.tcl]
load_design 1_synth.odb 1_synth.sdc

set report_path $::env(MSF_REPORT)
set corner WC
set endpoint_count 10

# Name the unit that holds a pin or an instance
proc unit_of { name } {
  global unit_names
  set parts [split [plain_name $name] "/"]
  if { [llength $parts] > 1 && [dict exists $unit_names [lindex $parts 0]] } {
    return [dict get $unit_names [lindex $parts 0]]
  }
  return msf_top
}

# Look for unclocked flops, unconstrained endpoints and loops. Run this
# first, because the reset exception below leaves flops that only load a
# reset value unconstrained, and the check clears paths already found.
puts "report: checking constraints"
set setup_problems [constraint_problems]

# Leave the reset out of this report. Until placement its net has one
# unbuffered driver for every flop, so its delay says nothing about the logic.
set_false_path -from [get_ports rst]

puts "report: counting cells per unit"

# Map unit instances to module names
set block [ord::get_db_block]
set unit_names [dict create]
set unit_instances [dict create msf_top 1]
foreach mod_inst [[$block getTopModule] getChildren] {
  set module_name [lindex [split [[$mod_inst getMaster] getName] "\$"] 0]
  dict set unit_names [plain_name [$mod_inst getHierarchicalName]] $module_name
  dict incr unit_instances $module_name
}

# Count the flops of each copy of each voted register
set voted_flops [dict create]
proc count_voted_flop { name } {
  global voted_flops
  if { [regexp {^(.*)[./]u_copy_([abc])/} $name -> register copy] } {
    dict incr voted_flops "$register $copy"
  }
}

# Count cells, flops, macros and area
set counts [dict create]
set dbu [$block getDbUnitsPerMicron]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set unit [unit_of [$inst getName]]
  if { ![dict exists $counts $unit] } {
    dict set counts $unit [dict create cells 0 flops 0 macros 0 area 0.0]
  }
  if { ![$master isBlock] && [$master isSequential] } {
    count_voted_flop [plain_name [$inst getName]]
  }
  dict with counts $unit {
    incr cells
    if { [$master isBlock] } {
      incr macros
    } elseif { [$master isSequential] } {
      incr flops
    }
    set area [expr { $area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu }]
  }
}

puts "report: timing every endpoint at $corner"

# One path per endpoint, worst first
set path_ends [find_timing_paths -path_delay max -corner $corner \
  -group_path_count 1000000 -endpoint_path_count 1 -sort_by_slack]
if { [llength $path_ends] == 0 } {
  error "no timing paths found"
}

# Worst path and failing count per unit
set unit_worst [dict create]
set unit_failing [dict create]
foreach path_end $path_ends {
  set unit [unit_of [get_full_name [get_property $path_end endpoint]]]
  if { ![dict exists $unit_worst $unit] } {
    dict set unit_worst $unit $path_end
    dict set unit_failing $unit 0
  }
  if { [get_property $path_end slack] < 0 } {
    dict incr unit_failing $unit
  }
}

# Summarize one path
proc path_summary { path_end } {
  set start [get_property $path_end startpoint]
  set end [get_property $path_end endpoint]

  # Count gates after the launching flop or port
  set levels [expr { [get_property $start is_port] ? 0 : -1 }]
  foreach point [get_property $path_end points] {
    set pin [get_property $point pin]
    if { [get_property $pin direction] == "output" && ![get_property $pin is_port] } {
      incr levels
    }
  }

  return [list \
    [ps [get_property $path_end slack]] \
    [unit_of [get_full_name $start]] \
    [plain_name [get_full_name $start]] \
    [plain_name [get_full_name $end]] \
    $levels]
}

# Read the synthesis run time from the flow log
set synth_time unknown
set log [open $::env(LOG_DIR)/1_2_yosys.log]
regexp {Elapsed time: ([0-9:.]+)} [read $log] -> synth_time
close $log

puts "report: writing $report_path"
set report [open $report_path.tmp w]

puts $report "Medway-SF synthesis report"
puts $report "design $::env(DESIGN_NICKNAME), clock clk at [ps [get_property [get_clocks clk] period]] ps"
puts $report "Yosys run time $synth_time (h:min:s)"
puts $report ""

# Cells per unit
puts $report "Cells per unit"
puts $report [format "%-18s %9s %9s %9s %7s %12s" unit instances cells flops macros "area (um2)"]
set total [dict create cells 0 flops 0 macros 0 area 0.0]
foreach unit [lsort [dict keys $counts]] {
  set row [dict get $counts $unit]
  puts $report [format "%-18s %9d %9d %9d %7d %12.1f" $unit [dict get $unit_instances $unit] \
    [dict get $row cells] [dict get $row flops] [dict get $row macros] [dict get $row area]]
  foreach key {cells flops macros area} {
    dict set total $key [expr { [dict get $total $key] + [dict get $row $key] }]
  }
}
puts $report [format "%-18s %9s %9d %9d %7d %12.1f" total "" \
  [dict get $total cells] [dict get $total flops] [dict get $total macros] [dict get $total area]]
puts $report ""

# Overall setup summary
set failing 0
foreach path_end $path_ends {
  if { [get_property $path_end slack] < 0 } {
    incr failing
  }
}
set worst_slack [ps [get_property [lindex $path_ends 0] slack]]
puts $report "Setup at $corner"
puts $report "worst slack $worst_slack ps, $failing of [llength $path_ends] endpoints failing"
puts $report ""

# Three flops per voted bit
set voted_registers [lsort -unique [lmap key [dict keys $voted_flops] { lindex $key 0 }]]
set voted_bits 0
set voted_faults {}
foreach register $voted_registers {
  set copy_flops {}
  foreach copy {a b c} {
    if { [dict exists $voted_flops "$register $copy"] } {
      lappend copy_flops [dict get $voted_flops "$register $copy"]
    } else {
      lappend copy_flops 0
    }
  }
  if { [lindex $copy_flops 0] == 0 || [llength [lsort -unique $copy_flops]] != 1 } {
    lappend voted_faults "$register copies a b c hold $copy_flops flops"
  }
  incr voted_bits [lindex $copy_flops 0]
}
puts $report "Voted registers"
puts $report "[llength $voted_registers] voted registers, $voted_bits voted bits, [expr { 3 * $voted_bits }] flops in their copies"
if { [llength $voted_registers] == 0 } {
  puts $report "voted copies failed: no voted register found"
} elseif { [llength $voted_faults] == 0 } {
  puts $report "voted copies clean: every copy kept, three flops per voted bit"
} else {
  puts $report "voted copies failed"
  foreach fault $voted_faults {
    puts $report $fault
  }
}
puts $report ""

# Constraint checks
write_constraint_checks $report $setup_problems
puts $report ""

# Worst endpoints overall
puts $report "Worst endpoints"
puts $report [format "%4s %8s %-16s %6s  %s" rank slack unit levels "startpoint -> endpoint"]
set rank 0
foreach path_end [lrange $path_ends 0 [expr { $endpoint_count - 1 }]] {
  incr rank
  lassign [path_summary $path_end] slack start_unit start end levels
  puts $report [format "%4d %8s %-16s %6d  %s -> %s" $rank $slack \
    [unit_of $end] $levels $start $end]
}
puts $report ""

# Worst path per unit
puts $report "Worst path per unit"
puts $report [format "%-18s %8s %8s %-16s %6s  %s" unit slack failing from levels "startpoint -> endpoint"]
foreach unit [lsort [dict keys $unit_worst]] {
  lassign [path_summary [dict get $unit_worst $unit]] slack start_unit start end levels
  puts $report [format "%-18s %8s %8d %-16s %6d  %s -> %s" $unit $slack \
    [dict get $unit_failing $unit] $start_unit $levels $start $end]
}
puts $report ""

# Path details
puts $report "Path details"
puts $report ""
close $report
foreach unit [lsort [dict keys $unit_worst]] {
  set report [open $report_path.tmp a]
  puts $report "Worst path ending in $unit"
  close $report
  sta::redirect_file_append_begin $report_path.tmp
  sta::report_path_end [dict get $unit_worst $unit]
  sta::redirect_file_end
}

file rename -force $report_path.tmp $report_path
puts "report: worst slack $worst_slack ps, $failing endpoints failing"
