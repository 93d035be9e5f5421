# Added to the synthesis constraints of the units and parts of the LANES 4
# block, which is linked and timed on their netlists as written

# No placement follows to build the trees of wide nets, so synthesis builds them.
set_max_fanout 16 [current_design]
