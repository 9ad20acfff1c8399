rtl/pkg/sp_pkg.sv
rtl/lib/sp_lib_pkg.sv
rtl/cache/sp_bank_pkg.sv
rtl/cache/sp_bank_flush.sv
formal/equiv/sp_bank_flush_flat.sv
