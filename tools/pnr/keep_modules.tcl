# Before the first step, so that no step of the layout puts a port on a kept
# module or moves logic across one
set_opt_config -keep_module_ports 1

# The floorplan step removes logic that nothing reads, also behind the output
# ports of kept modules, which then no longer match their RTL at those ports.
# Such logic stays in these units.
rename eliminate_dead_logic {}
proc eliminate_dead_logic {} {
  puts "dead logic kept: the unit keeps its modules"
}
