# The mutant changes only the reset value of noted_valid. The flush walker sets a way's
# noted_valid and failed_ways bits together at its first failure, and failed_ways then stays set
# until reset, so noted_valid of a failed way is the same in both designs. The tag pipeline reads
# noted_valid only together with failed_ways (reported in sp_tag_pipe_flush), and the wrapper
# shows the pair as its noted_ways output.
# noted_valid is left unmatched and noted_ways shares a partition with failed_ways, so both
# registers are proved together by induction from the state after one reset cycle, which sim
# writes as the initial value of every register. noted_set has no reset and stays matched, so
# both designs share its value.

[gold]
read_slang -D SYNTHESIS --ignore-assertions -f gold.f --top sp_bank_flush_flat
prep -flatten -top sp_bank_flush_flat
sim -clock clk -reset rst -rstlen 1 -n 1 -w

[gate]
read_slang -D SYNTHESIS --ignore-assertions -f gate.f --top sp_bank_flush_flat
prep -flatten -top sp_bank_flush_flat
sim -clock clk -reset rst -rstlen 1 -n 1 -w

[match sp_bank_flush_flat]
gold-nomatch /(u_flush\.)?noted_valid|u_flush\.failed_ways/

[collect *]
join *

# Prove both masks in one partition, so that noted_ways never sees failed_ways as a free input
[partition sp_bank_flush_flat]
merge /(failed_ways|noted_ways)/

[strategy sat]
use sat
depth 2
timeout 10

[strategy sby]
use sby
depth 5
engine abc pdr
