// Power manager with its checker
rtl/power/sp_power.sv
rtl/sva/sp_power_checker.sv
