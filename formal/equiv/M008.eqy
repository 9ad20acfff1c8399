# The mutant changes only the default of bank_selected, a combinational select that is seen
# only through select_hdr while a grant is present. bank_selected and the accept signal are left
# unmatched, so accept is derived from the grant inside the partition that loads select_hdr.

[gold]
read_slang -D SYNTHESIS --ignore-assertions -f gold.f --top sp_cache_agent_flat
prep -flatten -top sp_cache_agent_flat
memory_map
opt_clean

[gate]
read_slang -D SYNTHESIS --ignore-assertions -f gate.f --top sp_cache_agent_flat
prep -flatten -top sp_cache_agent_flat
memory_map
opt_clean

[match sp_cache_agent_flat]
gold-nomatch /u_cache_agent\.(bank_selected|select_accept|u_request_arb\.accept)/

[collect *]
join *

# A combinational partition that SAT alone does not finish in minutes (the window's at_limit
# compare) goes on to the next strategy, whose ABC front end merges the identical logic first
[strategy sat]
use sat
depth 2
timeout 10

[strategy sby]
use sby
depth 5
engine abc pdr
