# Sign-off figures of the routed unit at each corner, for pnr/check_layout.py
set signoff [open $::env(REPORTS_DIR)/signoff.txt w]
foreach corner $::env(CORNERS) {
  puts $signoff "corner $corner setup_ps [worst_slack -max -corner $corner] hold_ps [worst_slack -min -corner $corner]"
}

# ROUTED NETS
# Every signal net with a driver and a load must carry a wire.
set signal_nets 0
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $signoff "signal_nets $signal_nets unrouted $unrouted"
close $signoff
