# Placement has buffered the reset net by now, so recovery and removal at the clears are timed
# from here on. The SDC keeps the reset out of timing before placement.
unset_path_exceptions -from [get_ports rst_n]
