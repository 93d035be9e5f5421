set repo [lindex $argv 0]
set platform [lindex $argv 1]
set out [lindex $argv 2]
set top [lindex $argv 3]
set effort [lindex $argv 4]
set overrides [lindex $argv 5]
set boxes [lindex $argv 6]
set keep_stages [expr {[lindex $argv 7] eq "1"}]
set apart [expr {[lindex $argv 8] eq "1"}]
set linked [expr {[lindex $argv 9] eq "1"}]
set kept [lindex $argv 10]
set block [lindex $argv 11]
set for_layout [expr {[lindex $argv 12] eq "1"}]
if {$block eq ""} {
  set block bcpr
}
set constraints $repo/syn/$block
source [file dirname [info script]]/libraries.tcl

# SOURCES
# The block's whole file list is read, and the top picks the unit with its
# submodules.
set files {}
set folders {}
set list_file [open $repo/rtl/$block/$block.f]
foreach line [split [read $list_file] "\n"] {
  set line [string trim $line]
  if {[string match "+incdir+*" $line]} {
    lappend folders $repo/[string range $line 8 end]
    continue
  }
  if {$line eq "" || [string match "#*" $line]} {
    continue
  }
  lappend files $repo/$line
}
close $list_file
set read_args [list -top $top -define BCPR_MACROS=1]
foreach folder $folders {
  lappend read_args -include $folder
}
foreach override $overrides {
  lappend read_args -parameter $override
}
foreach box $boxes {
  lappend read_args -blackbox $box
}
read_rtl {*}$read_args $files
set_design_rules -same_polarity

# Kept modules keep the ports of their text and nothing crosses their borders,
# so that each can be proved alone against its RTL. Each place is built with
# the times of the whole design, which cost 41 ps of slack on bcpr_theta where
# building each module once for all its places cost 195.
if {[llength $kept] > 0} {
  set_keep_hierarchy -in_place $kept
}

# CONSTRAINTS
# The block's own files: the unit's ports take the block's port budgets. A
# netlist made for the layout adds the block's layout file, whose reset
# paths the router's run times after placement.
read_sdc $constraints/$block.sdc
if {$for_layout && [file exists $constraints/${block}_layout.sdc]} {
  read_sdc $constraints/${block}_layout.sdc
}
if {$linked && [file exists $constraints/${block}_link.sdc]} {
  read_sdc $constraints/${block}_link.sdc
}

# A unit synthesized in parts gives each part its boundary with the others:
# the submodules synthesized apart, and the rest of the unit around them.
if {($apart || [llength $boxes] > 0) && [file exists $constraints/$top.sdc]} {
  read_sdc $constraints/$top.sdc
}

# SETTINGS
# Buffer trees to register and macro pins are built here, not left to layout,
# so that the netlist's own timing counts them. The build aims at 92 percent
# of the period with a 5 percent derate on register paths, because the
# balanced goal otherwise spends all spare time on area and the netlist ends
# up to 150 ps short of its own estimate on wide multiplier operands. Reports
# still time against the full period. A part synthesized apart gets no port
# buffers, because the link joins its ports straight to the other parts.
set figures {pin_trees 2 hand_over 0 derate 0.05 aim 0.92}
if {$apart} {
  set_layout_estimate -no_port_buffers -figures $figures
} else {
  set_layout_estimate -figures $figures
}
set_register_copies -max_fanout 16

set_thread_count 8
if {$keep_stages} {
  synthesize -effort $effort -stages $out/stages
} else {
  synthesize -effort $effort
}

# The netlist is written ahead of the reports, which on the largest parts
# take memory of their own.
write_netlist $out/$top.v

# REPORTS
# Registers are the flip-flop cells. Multipliers are the products of two
# signals that remain in the word-level design after optimisation, so
# products by constants, which become sums, are left out.
write_elaborated_rtl $out/words.v
set products 0
set words_file [open $out/words.v]
foreach {match left right} [regexp -all -inline {(\S+) \*\s+(\S)} [read $words_file]] {
  if {![string is digit $right] && ![regexp {^[0-9]+'} $left]} {
    incr products
  }
}
close $words_file

set cell_count 0
set registers 0
set macro_count 0
foreach cell [get_cells -hierarchical *] {
  set ref_name [get_property $cell ref_name]
  if {[lsearch -exact $boxes $ref_name] >= 0} {
    continue
  }
  incr cell_count
  if {[string match DFF* $ref_name]} {
    incr registers
  }
  if {[get_property $cell is_macro]} {
    incr macro_count
  }
}
set slack [worst_slack -max]
if {$slack > 1e29} {
  set slack none
} else {
  set slack [format %.1f $slack]
}

# Worst setup slack of the paths from the reset port, none where the unit
# has no reset port or its paths are not timed
set reset_slack none
set reset_port [get_ports -quiet rst_n]
if {[llength $reset_port] > 0} {
  report_checks -from $reset_port -path_count 1 -format end > $out/reset.txt
  set reset_file [open $out/reset.txt]
  foreach line [split [read $reset_file] "\n"] {
    if {[regexp {^Endpoint \S+, slack (\S+),} $line match found]} {
      set reset_slack [format %.1f $found]
    }
  }
  close $reset_file
}

set summary [open $out/summary.txt w]
puts $summary "unit $top"
puts $summary "parameters [join $overrides ,]"
puts $summary "effort $effort"
puts $summary "worst_setup_slack_ps $slack"
puts $summary "total_negative_slack_ps [format %.1f [total_negative_slack -max]]"
puts $summary "reset_setup_slack_ps $reset_slack"
puts $summary "cells $cell_count"
puts $summary "registers $registers"
puts $summary "macros $macro_count"
puts $summary "multipliers $products"
close $summary

report_wns -max
report_tns -max
report_worst_slack -max
report_checks -path_count 30 -format end
report_checks -path_count 5
report_design_area
report_cell_usage -flat
report_memories
report_estimate -path_count 4
# BLACK BOXES
# A box keeps its parameters in the netlist, and its own run writes the
# module without them, so they are dropped here for the link of the block.
# The count of places goes to the summary for the block's totals.
if {[llength $boxes] > 0} {
  set netlist_file [open $out/$top.v]
  set netlist [read $netlist_file]
  close $netlist_file
  set parameter {\.[A-Za-z_0-9]+\([^()]*\)}
  set places [open $out/boxes.txt w]
  foreach box $boxes {
    regsub -all "(\\n\\s*$box) #\\($parameter\(, $parameter\)*\\) " $netlist {\1 } netlist
    puts $places "$box [regexp -all "\\n\\s*$box \[^ \]+ +\\(" $netlist]"
  }
  close $places
  set netlist_file [open $out/$top.v w]
  puts -nonewline $netlist_file $netlist
  close $netlist_file
}
puts "synthesis finished"
