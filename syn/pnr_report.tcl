# Layout report of cells, routing and timing at both corners

source $::env(SCRIPTS_DIR)/load.tcl
source [file join [file dirname [info script]] report_util.tcl]
load_design 6_final.odb 6_final.sdc

set report_path $::env(MSF_REPORT)
set path_count 10

# Time the routed parasitics with propagated clocks
read_spef $::env(RESULTS_DIR)/6_final.spef
set_propagated_clock [all_clocks]

puts "report: counting cells"
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]

# Count logic cells apart from fill, tap and decap cells
set cells 0
set flops 0
set macros 0
set physical 0
set cell_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr { double([$master getWidth]) * [$master getHeight] / $dbu / $dbu }]
  if { [$master isFiller] || [$master isEndCap] || [string match "TAPCELL*" [$master getName]] ||
       [string match "DECAP*" [$master getName]] || [string match "FILLER*" [$master getName]] } {
    incr physical
    continue
  }
  incr cells
  set cell_area [expr { $cell_area + $area }]
  if { [$master isBlock] } {
    incr macros
  } elseif { [$master isSequential] } {
    incr flops
  }
}

# Core and die size
set core [$block getCoreArea]
set core_area [expr { double([$core dx]) * [$core dy] / $dbu / $dbu }]
set die [$block getDieArea]
set die_x [expr { double([$die dx]) / $dbu }]
set die_y [expr { double([$die dy]) / $dbu }]

puts "report: checking routes"

# A signal net with two or more pins must carry a wire
set routed 0
set unrouted {}
foreach net [$block getNets] {
  if { [$net isSpecial] || [$net getSigType] == "POWER" || [$net getSigType] == "GROUND" } {
    continue
  }
  set pins [expr { [llength [$net getITerms]] + [llength [$net getBTerms]] }]
  if { $pins < 2 } {
    continue
  }
  if { [$net getWire] == "NULL" } {
    lappend unrouted [$net getName]
  } else {
    incr routed
  }
}

puts "report: checking constraints"

# Look for unclocked flops, unconstrained endpoints and loops
set setup_problems [constraint_problems]

puts "report: checking port delays"

# Every port but the clock needs a minimum and a maximum delay in the final SDC
set sdc_channel [open $::env(RESULTS_DIR)/6_final.sdc]
set sdc_text [read $sdc_channel]
close $sdc_channel
set port_delays [dict create]
foreach line [split $sdc_text "\n"] {
  if { [regexp {^set_(input|output)_delay (\S+) -clock \[get_clocks \{(\S+)\}\] .*-(min|max)\M.*\[get_ports \{(.+)\}\]$} \
         $line match kind value clock_name min_max names] } {
    foreach name $names {
      dict set port_delays "$kind $min_max $name" "$clock_name [ps $value]"
    }
  }
}
set delay_missing {}
set delay_values [dict create]
set delay_ports 0
foreach {kind ports} [list input [all_inputs -no_clocks] output [all_outputs]] {
  foreach port $ports {
    incr delay_ports
    set name [get_full_name $port]
    foreach min_max {min max} {
      set key "$kind $min_max $name"
      if { [dict exists $port_delays $key] } {
        dict incr delay_values "$kind $min_max [dict get $port_delays $key]"
      } else {
        lappend delay_missing $key
      }
    }
  }
}

puts "report: timing at every corner"
set corners $::env(CORNERS)
set timing [dict create]
foreach corner $corners {
  foreach min_max {max min} {
    dict set timing $corner $min_max worst [ps [sta::worst_slack -$min_max -corner $corner]]
    dict set timing $corner $min_max total [ps [sta::total_negative_slack -$min_max -corner $corner]]
    set path_ends [find_timing_paths -path_delay $min_max -corner $corner \
      -group_path_count 1000000 -endpoint_path_count 1 -slack_max -0.001]
    dict set timing $corner $min_max failing [llength $path_ends]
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
  return [list [ps [get_property $path_end slack]] $levels \
    [plain_name [get_full_name $start]] [plain_name [get_full_name $end]]]
}

puts "report: writing $report_path"
set report [open $report_path.tmp w]
puts $report "Medway-SF layout report"
set clock [lindex [all_clocks] 0]
puts $report "design $::env(DESIGN_NICKNAME), clock [get_name $clock] at [ps [get_property $clock period]] ps"
puts $report ""

puts $report "Cells"
puts $report [format "cells %d" $cells]
puts $report [format "flops %d" $flops]
puts $report [format "macros %d" $macros]
puts $report [format "physical %d" $physical]
puts $report [format "cell area %.1f um2" $cell_area]
puts $report [format "core area %.1f um2" $core_area]
puts $report [format "die %.2f x %.2f um" $die_x $die_y]
puts $report [format "utilization %.1f %%" [expr { 100.0 * $cell_area / $core_area }]]
puts $report ""

puts $report "Routing"
puts $report "routed nets $routed"
puts $report "unrouted nets [llength $unrouted]"
foreach name [lrange $unrouted 0 19] {
  puts $report "unrouted $name"
}
puts $report ""

puts $report "Port delays"
puts $report "clock period [ps [get_property $clock period]] ps"
puts $report "checked ports $delay_ports"
foreach key [lsort [dict keys $delay_values]] {
  lassign $key kind min_max clock_name value
  puts $report "$kind $min_max delay $value ps against $clock_name on [dict get $delay_values $key] ports"
}
puts $report "missing port delays [llength $delay_missing]"
foreach item [lrange $delay_missing 0 19] {
  puts $report "missing $item"
}
puts $report ""

write_constraint_checks $report $setup_problems
puts $report ""

puts $report "Timing"
puts $report [format "%-6s %-6s %10s %10s %8s" corner check worst total failing]
foreach corner $corners {
  foreach {min_max check} {max setup min hold} {
    puts $report [format "%-6s %-6s %10s %10s %8d" $corner $check \
      [dict get $timing $corner $min_max worst] [dict get $timing $corner $min_max total] \
      [dict get $timing $corner $min_max failing]]
  }
}
puts $report ""

# Worst endpoints of each check
foreach corner $corners {
  foreach {min_max check} {max setup min hold} {
    puts $report "Worst $check endpoints at $corner"
    puts $report [format "%8s %6s  %s" slack levels "startpoint -> endpoint"]
    set path_ends [find_timing_paths -path_delay $min_max -corner $corner \
      -group_path_count $path_count -endpoint_path_count 1 -sort_by_slack]
    foreach path_end $path_ends {
      lassign [path_summary $path_end] slack levels start end
      puts $report [format "%8s %6d  %s -> %s" $slack $levels $start $end]
    }
    puts $report ""
  }
}

# Worst setup path in full
puts $report "Path details"
close $report
foreach corner $corners {
  set path_ends [find_timing_paths -path_delay max -corner $corner -group_path_count 1]
  sta::redirect_file_append_begin $report_path.tmp
  sta::report_path_end [lindex $path_ends 0]
  sta::redirect_file_end
}

file rename -force $report_path.tmp $report_path
puts "report: done"
