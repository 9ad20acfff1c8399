// Register block and power controls with their checker
rtl/regs/sp_regs_pkg.sv
rtl/regs/sp_regs_log.sv
rtl/regs/sp_regs_errors.sv
rtl/regs/sp_regs.sv
rtl/sva/sp_regs_checker.sv
