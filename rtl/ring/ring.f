// Ring stop and message router with their checkers
rtl/ring/sp_ring_buffer.sv
rtl/ring/sp_ring_input.sv
rtl/ring/sp_ring_output.sv
rtl/ring/sp_ring_eject.sv
rtl/ring/sp_ring_stop.sv
rtl/ring/sp_msg_router.sv
rtl/sva/sp_ring_stop_checker.sv
rtl/sva/sp_msg_router_checker.sv
