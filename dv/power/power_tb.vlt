`verilator_config

// The package made from the C header holds every field of the map, and a testbench reads only some
lint_off -rule UNUSEDPARAM -file "*/gen/sp_node_regs_pkg.sv"

// The reference model and the cache model keep their state in blocking variables inside clocked processes
lint_off -rule BLKSEQ -file "*dv/power/*"

// The tests read only some of what the models and the APB master return
lint_off -rule UNUSEDSIGNAL -file "*dv/power/*"
lint_off -rule UNUSEDSIGNAL -file "*dv/regs/regs_apb_master.sv"
