`verilator_config

// Testbench functions kept out of line read the ports only through the copy taken at each clock
// edge, so the ordering hazard that IMPURE warns of does not arise
lint_off -rule IMPURE -file "*dv/home/*"
