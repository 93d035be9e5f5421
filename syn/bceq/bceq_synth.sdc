# Added to the block constraints for synthesis, before placement

# The reset net has no buffer tree until placement builds one, so its paths
# are not timed here. The router's run times them with the block
# constraints alone.
set_false_path -from [get_ports rst_n]
