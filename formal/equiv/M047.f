rtl/pkg/sp_pkg.sv
rtl/regs/sp_regs_pkg.sv
rtl/regs/sp_regs_log.sv
rtl/regs/sp_regs_errors.sv
