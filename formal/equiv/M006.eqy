# The mutant changes the reset value of held_group, which is read only while
# held_valid is set. Both registers are left unmatched so that one partition holds them and
# the read path behind them, and that partition is proved sequentially with PDR.
# Both designs start with held_valid clear, its reset value, so the proof starts from reset.
# The RAM macros are black boxes whose read data is shared by the two designs.
# The per-group hold registers (group_held) are mapped to flops. Left as a memory, its read
# address becomes a partition output, and held_group is then compared on its own, outside
# held_valid, where the two designs differ after reset.

[gold]
read_slang -D SYNTHESIS --ignore-assertions -f gold.f --top sp_data_array_flat --blackboxed-module sp_ram_sp
prep -flatten -top sp_data_array_flat
memory_map
setattr -set init 1'b0 w:u_data_array.held_valid

[gate]
read_slang -D SYNTHESIS --ignore-assertions -f gate.f --top sp_data_array_flat --blackboxed-module sp_ram_sp
prep -flatten -top sp_data_array_flat
memory_map
setattr -set init 1'b0 w:u_data_array.held_valid

[match sp_data_array_flat]
gold-nomatch /u_data_array\.(held_.*|read_row|decoded_.*|word_.*|gen_decode_beat.*)/

[collect *]
join *

# Prove read_valid and the four read outputs in one partition. Each output holds the whole read
# path, and read_valid gates them, so apart the proofs repeat the slowest step and see
# held_valid as a free input
[partition sp_data_array_flat]
merge /(port\.)?read_(valid|data|poison|corrected|uncorrected)/

# Combinational partitions first, with a short time limit, then PDR for the read path
[strategy sat]
use sat
depth 2
timeout 10

# Merge the signals that induction shows equal in both designs before PDR starts, because the
# read partition alone took 508 s in plain PDR and 394 s after the merge
[strategy sby]
use sby
depth 5
engine abc scorr; pdr
