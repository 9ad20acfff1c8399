# Time the reset net from clock tree synthesis on

# Drop the pre-placement reset exception
# The node has both reset nets. A unit laid out alone may have rst alone or no reset at all.
set reset_port [get_ports -quiet rst]
set cache_reset [get_nets -quiet rst_cache]
if {$::env(DESIGN_NAME) eq "sp_node" && ([llength $reset_port] == 0 || [llength $cache_reset] == 0)} {
  error "time_reset: sp_node lacks rst or rst_cache"
}
if {[llength $reset_port] > 0} {
  unset_path_exceptions -from $reset_port
  puts "time_reset: reset paths from rst are timed from here on"
}
if {[llength $cache_reset] > 0} {
  unset_path_exceptions -through $cache_reset
  puts "time_reset: reset paths through rst_cache are timed from here on"
}
