# Synthesis hierarchy of sp_node

# Merge identical module copies
# The front end elaborates one module per instance, so without this step every bank, tracker
# entry and RAM tile would be mapped on its own.
set share_dir [file dirname [file normalize [info script]]]
set share_in $::env(OBJECTS_DIR)/sp_per_instance.rtlil
set share_out $::env(OBJECTS_DIR)/sp_shared.rtlil

write_rtlil $share_in
exec -- $::env(PYTHON_EXE) $share_dir/share_modules.py $share_in $share_out >@ stdout
design -reset
read_rtlil $share_out
hierarchy -check -top $::env(DESIGN_NAME)
file delete $share_in

# Keep units, flatten library modules
# Every unit module stays a block, so it is mapped once however often it is instantiated and its
# paths can be read by instance. The library wrappers and coders are flattened into their users,
# where constant inputs can still simplify them.
setattr -mod -set keep_hierarchy 1 sp_*
setattr -mod -unset keep_hierarchy sp_fifo* sp_rr_arb* sp_age_matrix* sp_secded_* sp_ram_* \
  sp_clock_gate* sp_idle_gate*
