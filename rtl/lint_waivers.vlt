`verilator_config

// Packages define constants and field helpers for every unit, so a build leaves some unused
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/*"
lint_off -rule UNUSEDPARAM -file "*rtl/lib/sp_lib_pkg.sv"

// Field helpers take a whole line address and read only their own bits
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/*"
