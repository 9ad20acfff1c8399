rtl/lib/sp_lib_pkg.sv
rtl/lib/sp_secded_enc.sv
rtl/lib/sp_secded_dec.sv
rtl/lib/sp_ram_sp_macro.sv
rtl/lib/sp_ram_1r1w_macro.sv
rtl/lib/sp_ram_sp.sv
rtl/lib/sp_ram_1r1w.sv
rtl/lib/sp_clock_gate.sv
rtl/lib/sp_idle_gate.sv
rtl/lib/sp_reset_sync.sv
rtl/lib/sp_fifo.sv
rtl/lib/sp_rr_arb.sv
rtl/lib/sp_age_matrix.sv
rtl/sva/sp_fifo_checker.sv
rtl/sva/sp_ram_sp_checker.sv
rtl/sva/sp_ram_1r1w_checker.sv
