# Time the reset net from clock tree synthesis on

# Drop the pre-placement reset exception
unset_path_exceptions -from [get_ports rst]
unset_path_exceptions -through [get_nets rst_cache]
puts "time_reset: reset paths from rst and rst_cache are timed from here on"
