# Added to the block constraints for synthesis, before placement

# The reset net is unbuffered until placement builds its tree, so it is not
# timed here. The router's run times it with the block constraints alone.
set_false_path -from [get_ports rst_n]
