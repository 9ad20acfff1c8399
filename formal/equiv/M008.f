rtl/pkg/sp_pkg.sv
rtl/if/sp_msg_if.sv
-f rtl/lib.f
rtl/cache/sp_victim_queue.sv
rtl/cache/sp_wb_window.sv
rtl/cache/sp_cache_agent.sv
formal/equiv/sp_cache_agent_flat.sv
