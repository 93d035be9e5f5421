# Full-size synthesis of the LANES 4 build at the slow corner
# Arguments: repository folder, ASAP7 platform folder, output folder
set repo [lindex $argv 0]
set platform [lindex $argv 1]
set out [lindex $argv 2]
set lib_dir $platform/lib/NLDM
set top bcpr_top

# LIBRARIES
# Standard cells first because the first file sets the time unit, macros last.
set libs [list \
  $lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib]
foreach macro {fakeram7_2048x39 fakeram7_256x256 fakeram7_256x32 fakeram7_128x64 fakeram7_64x256} {
  lappend libs $lib_dir/$macro.lib
}
read_liberty -dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} $libs

# SOURCES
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
read_rtl -top $top -include $repo/rtl -define BCPR_MACROS=1 -parameter LANES=4 $files
set_design_rules -same_polarity
read_sdc $repo/syn/bcpr.sdc
read_sdc $repo/syn/bcpr_synth.sdc

set_thread_count 8
synthesize -effort 2

# REPORTS
report_wns -max
report_tns -max
report_worst_slack -max
report_worst_slack -min
report_checks -path_count 30 -format end
report_checks -path_count 5
report_design_area
report_cell_usage
report_memories
write_netlist $out/$top.v
puts "synthesis finished"
