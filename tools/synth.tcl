# Synthesis of the block or one unit at the slow corner
# Arguments: repository folder, ASAP7 platform folder, output folder, top
# module, effort, then parameter overrides as NAME=VALUE
set repo [lindex $argv 0]
set platform [lindex $argv 1]
set out [lindex $argv 2]
set top [lindex $argv 3]
set effort [lindex $argv 4]
set overrides [lrange $argv 5 end]
set lib_dir $platform/lib/NLDM

# LIBRARIES
# The same list as the full-size run, standard cells first for the time unit.
set libs [list \
  $lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib]
set macros {fakeram7_2048x39 fakeram7_256x256 fakeram7_256x32 fakeram7_128x64 fakeram7_64x256}
foreach macro $macros {
  lappend libs $lib_dir/$macro.lib
}
read_liberty -dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} $libs

# SOURCES
# The whole file list is read, and the top picks the unit with its submodules.
set files {}
set list_file [open $repo/rtl/bcpr.f]
foreach line [split [read $list_file] "\n"] {
  set line [string trim $line]
  if {$line eq "" || [string match "+incdir+*" $line] || [string match "#*" $line]} {
    continue
  }
  lappend files $repo/$line
}
close $list_file
set read_args [list -top $top -include $repo/rtl -define BCPR_MACROS=1]
foreach override $overrides {
  lappend read_args -parameter $override
}
read_rtl {*}$read_args $files
set_design_rules -same_polarity

# CONSTRAINTS
# The block's own files: the unit's ports take the block's port budgets.
read_sdc $repo/syn/bcpr.sdc
read_sdc $repo/syn/bcpr_synth.sdc

# SETTINGS
# Buffer trees to register and macro pins are built here, not left to layout,
# so that the netlist's own timing counts them. The build aims at 92 percent
# of the period with a 5 percent derate on register paths, because the
# balanced goal otherwise spends all spare time on area and the netlist ends
# up to 150 ps short of its own estimate on wide multiplier operands. Reports
# still time against the full period.
set_layout_estimate -figures {pin_trees 2 hand_over 0 derate 0.05 aim 0.92}
set_register_copies -max_fanout 16

set_thread_count 8
synthesize -effort $effort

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

set cells [get_cells -hierarchical *]
set registers 0
set macro_count 0
foreach cell $cells {
  if {[string match DFF* [get_property $cell ref_name]]} {
    incr registers
  }
  if {[get_property $cell is_macro]} {
    incr macro_count
  }
}

set summary [open $out/summary.txt w]
puts $summary "unit $top"
puts $summary "parameters $overrides"
puts $summary "effort $effort"
puts $summary "worst_setup_slack_ps [format %.1f [worst_slack -max]]"
puts $summary "total_negative_slack_ps [format %.1f [total_negative_slack -max]]"
puts $summary "cells [llength $cells]"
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
write_netlist $out/$top.v
puts "synthesis finished"
