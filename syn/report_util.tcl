# Procedures shared by the synthesis and layout reports

# Round a time in picoseconds
proc ps { value } {
  return [format "%.0f" $value]
}

# Strip the escapes from a name
proc plain_name { name } {
  return [string map {"\\" ""} $name]
}

# Return the unclocked flops, unconstrained endpoints and loops, or nothing
proc constraint_problems { } {
  sta::redirect_string_begin
  check_setup -verbose -unconstrained_endpoints -no_clock -multiple_clock -loops -generated_clocks
  return [string trim [sta::redirect_string_end]]
}

# Write the constraint check section
proc write_constraint_checks { report problems } {
  puts $report "Constraint checks"
  if { $problems == "" } {
    puts $report "constraint checks clean"
  } else {
    puts $report "constraint checks failed"
    puts $report $problems
  }
}
