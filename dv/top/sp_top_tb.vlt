`verilator_config

// Models keep their state in blocking variables inside clocked processes
lint_off -rule BLKSEQ -file "*dv/top/*"

// Helpers take whole integers and addresses and use some of their bits, and idle DUT outputs are left open
lint_off -rule UNUSEDSIGNAL -file "*dv/top/*"

// The reference model class sits in the testbench package
lint_off -rule DECLFILENAME -file "*dv/top/sp_top_tb_pkg.sv"

// The I/O master offers a queued burst on the falling edge of reset, so reset is also an edge there
lint_off -rule SYNCASYNCNET -file "*dv/top/sp_top_tb.sv"
