// Package and interfaces
rtl/pkg/sp_pkg.sv
rtl/if/sp_msg_if.sv
rtl/if/sp_mem_if.sv

// Library wrappers and their checkers
-f rtl/lib.f

// Home agent, memory port and their checkers
-f rtl/home/home.f

// Testbench
+incdir+dv/home
dv/home/tb_home.vlt
dv/home/home_tb_pkg.sv
dv/home/home_axi_mem.sv
dv/home/tb_home.sv
