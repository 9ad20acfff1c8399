`verilator_config

// Testbench models keep random state, message tables and counters in blocking variables
lint_off -rule BLKSEQ -file "*dv/ring/*"

// Checkers decode whole headers and identities and read only the fields they check
lint_off -rule UNUSEDSIGNAL -file "*dv/ring/*"
