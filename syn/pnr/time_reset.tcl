# Placement has buffered the reset by now, so its recovery and removal checks
# are timed from the clock tree onwards.
unset_path_exceptions -from [get_ports rst_n]
