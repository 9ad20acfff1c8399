# The mutant changes only the default of ue_source, which the error log loads only while ue_any
# is set, and ue_any is set only by a loop pass that also overwrites ue_source. Both are left
# unmatched, with the log ports they drive, so that the log registers see ue_any derived from the
# held reports rather than as a free input.

[gold]
read_slang -D SYNTHESIS --ignore-assertions -f gold.f --top sp_regs_errors
prep -flatten -top sp_regs_errors

[gate]
read_slang -D SYNTHESIS --ignore-assertions -f gate.f --top sp_regs_errors
prep -flatten -top sp_regs_errors

[match sp_regs_errors]
gold-nomatch /(ue_source|ue_any|u_ue_log\.event_(source|valid))/

[collect *]
join *

[strategy sat]
use sat
depth 2
timeout 10

[strategy sby]
use sby
depth 5
engine abc pdr
