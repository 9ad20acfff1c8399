# The mutant changes only the default of bank_selected, a combinational select that is seen
# only through select_hdr while a grant is present. bank_selected is left unmatched, so the proof
# is combinational between matched registers.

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
gold-nomatch u_cache_agent.bank_selected

[collect *]
join *

[strategy sat]
use sat
depth 1
