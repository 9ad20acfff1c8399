# The mutant changes only the reset value of flush_groups. Every step that sets flush_arm or
# enters STEP_FLUSH loads flush_groups in the same cycle, and a bank reads the groups only
# together with flush_req, which the wrapper's bank_flush output shows.
# Every signal of the power manager is left unmatched and the outputs share one partition, so
# flush_req is derived from the sequence state there and never taken as a free input.
# Both designs start from their state after one reset cycle, which sim writes as the initial
# value of every register. The proof runs on from there with rst as a free input.

[gold]
read_slang -D SYNTHESIS --ignore-assertions -f gold.f --top sp_power_flat
prep -flatten -top sp_power_flat
sim -clock clk -reset rst -rstlen 1 -n 1 -w

[gate]
read_slang -D SYNTHESIS --ignore-assertions -f gate.f --top sp_power_flat
prep -flatten -top sp_power_flat
sim -clock clk -reset rst -rstlen 1 -n 1 -w

[match sp_power_flat]
gold-nomatch /(u_power\..*|flush_req|flush_groups)/

[collect *]
join *

# Prove every output in one partition
[partition sp_power_flat]
merge *

[strategy sat]
use sat
depth 2
timeout 10

[strategy sby]
use sby
depth 5
engine abc pdr
