# The reset net has been buffered by the placement's design repair, so its
# false path is taken back here and recovery and removal are timed from the
# clock tree on.
unset_path_exceptions -from [get_ports rst_ni]
