set repo [lindex $argv 0]
set platform [lindex $argv 1]
set parts_dir [lindex $argv 2]
set top [lindex $argv 3]
set parts [lindex $argv 4]
source [file dirname [info script]]/libraries.tcl

proc read_lines {path} {
  set channel [open $path]
  set lines [split [string trim [read $channel]] "\n"]
  close $channel
  return $lines
}

# PART FIGURES
foreach part $parts {
  foreach line [read_lines $parts_dir/$part/summary.txt] {
    set figure($part,[lindex $line 0]) [lrange $line 1 end]
  }
  set places($part) {}
  if {[file exists $parts_dir/$part/boxes.txt]} {
    foreach line [read_lines $parts_dir/$part/boxes.txt] {
      lappend places($part) [lindex $line 0] [lindex $line 1]
    }
  }
}

# Totals of a part with every box below it, and its worst slack over them
proc part_total {part name} {
  global figure places
  set total $figure($part,$name)
  foreach {box count} $places($part) {
    set total [expr {$total + $count * [part_total $box $name]}]
  }
  return $total
}

proc part_slack {part {name worst_setup_slack_ps}} {
  global figure places
  set slack none
  if {[info exists figure($part,$name)]} {
    set slack $figure($part,$name)
  }
  foreach {box count} $places($part) {
    set box_slack [part_slack $box $name]
    if {$slack eq "none" || ($box_slack ne "none" && $box_slack < $slack)} {
      set slack $box_slack
    }
  }
  return $slack
}

# UNIT FIGURES
# Written ahead of the link, so that they stand even where the link fails.
set summary [open $parts_dir/summary.txt w]
puts $summary "Each unit by its own runs, LANES 4, slow corner, 2.25 ns"
puts $summary [format "%-22s %10s %10s %10s %10s %7s %12s" unit slack_ps reset_ps cells registers macros multipliers]
foreach {part count} $places($top) {
  if {[info exists seen($part)]} {
    continue
  }
  set seen($part) 1
  puts $summary [format "%-22s %10s %10s %10d %10d %7d %12d" $part [part_slack $part] \
    [part_slack $part reset_setup_slack_ps] [part_total $part cells] [part_total $part registers] [part_total $part macros] \
    [part_total $part multipliers]]
}
puts $summary [format "%-22s %10s %10s %10d %10d %7d %12d" "block (sum)" "" "" \
  [part_total $top cells] [part_total $top registers] [part_total $top macros] \
  [part_total $top multipliers]]
puts $summary "Multipliers are the products of two signals that synthesis keeps as words;"
puts $summary "products written out as rows of partial products are built as adders and not counted."

# RUN TIMES
puts $summary "Synthesis runs, wall-clock time and peak memory"
foreach part $parts {
  if {[file exists $parts_dir/$part/resources.txt]} {
    foreach line [read_lines $parts_dir/$part/resources.txt] {
      set resource($part,[lindex $line 0]) [lindex $line 1]
    }
    puts $summary [format "  %-22s %8.0f s %7.1f GB" $part $resource($part,run_time_s) \
      [expr {$resource($part,peak_memory_kb) / 1048576.0}]]
  } else {
    puts $summary [format "  %-22s not recorded" $part]
  }
}
close $summary

# LINK
set netlists {}
foreach part $parts {
  lappend netlists $parts_dir/$part/$part.v
}
read_rtl -top $top $netlists
link_design -as_written $top

# CONSTRAINTS
# Every path is timed, the reset's too, because the netlists carry the trees
# that synthesis built.
read_sdc $repo/syn/bcpr/bcpr.sdc

# REPORTS
set out $parts_dir/block
file mkdir $out
report_checks -path_count 2000 -format end > $out/endpoints.txt
report_checks -path_count 10 > $out/paths.txt
report_wns -max
report_tns -max

# PATHS BETWEEN UNITS
# The top holds no logic, so a path between units is a path through one of
# the top's own wires.
set top_wires {}
foreach line [read_lines $parts_dir/$top/$top.v] {
  if {[regexp {^\s*wire\s+(?:\[[^]]*\]\s*)?(\S+);} $line match wire]} {
    lappend top_wires $wire
  }
}
set crossing_nets [get_nets -quiet $top_wires]
report_checks -through $crossing_nets -path_count 2000 -format end > $out/crossings.txt
report_checks -through $crossing_nets -path_count 5 > $out/crossing_paths.txt
set crossings {}
foreach line [read_lines $out/crossings.txt] {
  if {[regexp {^Endpoint (\S+), slack (\S+), from (\S+)} $line match endpoint slack startpoint]} {
    lappend crossings [list $slack $startpoint $endpoint]
  }
}

set block_slack [worst_slack -max]
report_checks -from [get_ports rst_n] -path_count 1 -format end > $out/reset.txt
set reset_line "no timed path"
foreach line [read_lines $out/reset.txt] {
  if {[regexp {^Endpoint (\S+), slack (\S+),} $line match endpoint slack]} {
    set reset_line [format "%.1f ps to %s" $slack $endpoint]
  }
}
set summary [open $parts_dir/summary.txt a]
puts $summary "Linked block, slow corner, 2.25 ns"
puts $summary "block worst setup slack ps [format %.1f $block_slack]"
puts $summary "block total negative slack ps [format %.1f [total_negative_slack -max]]"
puts $summary "block reset worst setup slack $reset_line"
puts $summary "worst endpoints of the linked block:"
set shown 0
foreach line [read_lines $out/endpoints.txt] {
  if {[string match "Endpoint *" $line] && $shown < 10} {
    puts $summary "  $line"
    incr shown
  }
}
puts $summary "wires between units [llength $crossing_nets] of [llength $top_wires] found in the link"
if {[llength $crossings] > 0} {
  puts $summary "worst paths between units:"
  foreach crossing [lrange [lsort -real -index 0 $crossings] 0 9] {
    puts $summary "  slack [lindex $crossing 0] from [lindex $crossing 1] to [lindex $crossing 2]"
  }
} else {
  puts $summary "no timed path between units"
}
close $summary

# FAILING ENDPOINTS BY PART
# Each failing endpoint is counted under the instances of its start and its
# end, down to the level where the parts were synthesized apart, so that
# paths across a part boundary inside one unit show as such.
proc part_of {pin} {
  set name [lindex [split $pin /] 0]
  if {[regexp {^(.*?\.u_mac)\.} $name match prefix] || [regexp {^(.*?\.u_dtable)\.} $name match prefix]} {
    return [regsub -all {\[[0-9]+\]} $prefix {[]}]
  }
  if {[regexp {^(u_[A-Za-z0-9_]+)\.} $name match prefix]} {
    return $prefix
  }
  return top
}
report_checks -slack_max 0 -path_count 1000000 -format end > $out/failing.txt
set failing_total 0
foreach line [read_lines $out/failing.txt] {
  if {[regexp {^Endpoint (\S+), slack (\S+), from (\S+)} $line match endpoint slack startpoint]} {
    set key "[part_of $startpoint] to [part_of $endpoint]"
    incr failing_total
    if {![info exists failing($key)]} {
      set failing($key) 0
      set failing_worst($key) $slack
    }
    incr failing($key)
    if {$slack < $failing_worst($key)} {
      set failing_worst($key) $slack
    }
  }
}
set summary [open $parts_dir/summary.txt a]
puts $summary "failing endpoints of the linked block: $failing_total"
foreach key [lsort [array names failing]] {
  puts $summary [format "  %8d  worst %10.1f ps  %s" $failing($key) $failing_worst($key) $key]
}
close $summary

# WORST PATHS BY PART
# The latest endpoint of each unit, and for each part synthesized apart the
# latest endpoint in it and the latest path from it, over all its places.
# Names are matched by pattern, so an index stands for every place.
proc worst_line {args} {
  global out worst_files
  incr worst_files
  set file $out/worst_$worst_files.txt
  report_checks {*}$args -path_count 1 -format end > $file
  foreach line [read_lines $file] {
    if {[regexp {^Endpoint (\S+), slack (\S+), from (\S+)} $line match endpoint slack startpoint]} {
      return [format "%10.1f ps  from %s to %s" $slack $startpoint $endpoint]
    }
  }
  return "no timed path"
}

# Instances of the parts in a netlist, an index standing for every place
proc part_places {netlist prefix} {
  global places
  set found {}
  foreach line [read_lines $netlist] {
    if {[regexp {^\s*(\S+)\s+\\?(\S+)\s+\($} $line match module instance] && [info exists places($module)] && ![dict exists $found $module]} {
      dict set found $module "$prefix[regsub -all {\[[0-9]+\]} $instance {[*]}]"
    }
  }
  return $found
}
set worst_files 0
set groups {}
dict for {unit instance} [part_places $parts_dir/$top/$top.v ""] {
  lappend groups $unit $instance unit
  if {[llength $places($unit)] > 0} {
    dict for {box box_instance} [part_places $parts_dir/$unit/$unit.v "$instance."] {
      lappend groups $box $box_instance apart
    }
  }
}
set summary [open $parts_dir/summary.txt a]
puts $summary "worst paths of the linked block by part:"
foreach {name instance kind} $groups {
  set cells [get_cells -quiet $instance.*]
  puts $summary "  $name, latest endpoint: [worst_line -to $cells]"
  if {$kind eq "apart"} {
    puts $summary "  $name, latest path from it: [worst_line -from $cells]"
  }
}
close $summary
puts "block timing finished"
