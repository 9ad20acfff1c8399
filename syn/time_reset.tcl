# Time the reset net from clock tree synthesis on

# Drop the pre-placement reset exception
unset_path_exceptions -from [get_ports rst]
puts "time_reset: reset paths from rst are timed from here on"
