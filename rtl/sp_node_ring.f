// Package and interfaces
rtl/pkg/sp_pkg.sv
rtl/if/sp_bank_req_if.sv
rtl/if/sp_bank_rsp_if.sv
rtl/if/sp_core_snoop_if.sv
rtl/if/sp_data_array_if.sv
rtl/if/sp_engine_if.sv
rtl/if/sp_link_if.sv
rtl/if/sp_mem_if.sv
rtl/if/sp_msg_if.sv
rtl/if/sp_wb_if.sv

// Library wrappers and their checkers
-f rtl/lib.f

// Units
-f rtl/ring/ring.f
-f rtl/cache/cache.f
-f rtl/home/home.f
-f rtl/io/io.f
-f rtl/regs/regs.f
-f rtl/power/power.f

// Top
rtl/top/sp_node.sv
