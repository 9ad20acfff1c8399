// Package and interfaces
rtl/pkg/sp_pkg.sv
rtl/if/sp_core_snoop_if.sv
rtl/if/sp_engine_if.sv

// Library wrappers and their checkers
-f rtl/lib.f

// Coherence engine, with the bank definitions for the tag width
rtl/cache/sp_bank_pkg.sv
rtl/cache/sp_engine_entry.sv
rtl/cache/sp_engine_issue.sv
rtl/cache/sp_coherence_engine.sv
rtl/sva/sp_coherence_engine_checker.sv

// Testbench
dv/engine/engine_tb_pkg.sv
dv/engine/engine_bank_model.sv
dv/engine/engine_core_model.sv
dv/engine/tb_engine.sv
