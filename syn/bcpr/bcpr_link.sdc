# The LANES 4 block is linked and timed on the netlists as written, and no
# placement follows to build the trees of wide nets, so synthesis builds them.
set_max_fanout 16 [current_design]
