rtl/pkg/sp_pkg.sv
rtl/regs/sp_regs_pkg.sv
rtl/power/sp_power.sv
formal/equiv/sp_power_flat.sv
