`verilator_config

// The package made from the C header holds every field of the map, and a testbench reads only some
lint_off -rule UNUSEDPARAM -file "*/gen/sp_node_regs_pkg.sv"

// The reference model keeps its state in blocking variables inside a clocked process
lint_off -rule BLKSEQ -file "*dv/regs/regs_model.svh"

// Category numbers index arrays, and random reads discard what they return
lint_off -rule UNUSEDSIGNAL -file "*dv/regs/*"
