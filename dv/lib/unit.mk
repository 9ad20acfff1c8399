# Library wrapper tests

LIB_SOURCES := -f rtl/lib.f
LIB_MACROS := $(wildcard dv/lib/macros/*.sv)

lib_secded_TOP := tb_sp_secded
lib_secded_FILES := $(LIB_SOURCES) dv/lib/secded_bench.sv dv/lib/tb_sp_secded.sv

lib_fifo_TOP := tb_sp_fifo
lib_fifo_FILES := $(LIB_SOURCES) dv/lib/fifo_bench.sv dv/lib/tb_sp_fifo.sv

lib_rr_arb_TOP := tb_sp_rr_arb
lib_rr_arb_FILES := $(LIB_SOURCES) dv/lib/arb_bench.sv dv/lib/tb_sp_rr_arb.sv

lib_age_matrix_TOP := tb_sp_age_matrix
lib_age_matrix_FILES := $(LIB_SOURCES) dv/lib/age_bench.sv dv/lib/tb_sp_age_matrix.sv

# Each RAM bench reads once while asleep on purpose, so the error limit allows those six
lib_ram_TOP := tb_sp_ram
lib_ram_FILES := $(LIB_SOURCES) dv/lib/ram_sp_bench.sv dv/lib/ram_1r1w_bench.sv dv/lib/tb_sp_ram.sv
lib_ram_ARGS := +verilator+error+limit+7

lib_ram_macros_TOP := tb_sp_ram
lib_ram_macros_FILES := $(LIB_SOURCES) $(LIB_MACROS) dv/lib/ram_sp_bench.sv \
	dv/lib/ram_1r1w_bench.sv dv/lib/tb_sp_ram.sv
lib_ram_macros_FLAGS := +define+SP_ASAP7_MACROS
lib_ram_macros_ARGS := +verilator+error+limit+7

lib_clock_gate_TOP := tb_sp_clock_gate
lib_clock_gate_FILES := $(LIB_SOURCES) dv/lib/tb_sp_clock_gate.sv

lib_clock_gate_cell_TOP := tb_sp_clock_gate
lib_clock_gate_cell_FILES := $(LIB_SOURCES) $(LIB_MACROS) dv/lib/tb_sp_clock_gate.sv
lib_clock_gate_cell_FLAGS := +define+SP_ASAP7_CELLS

lib_idle_gate_TOP := tb_sp_idle_gate
lib_idle_gate_FILES := $(LIB_SOURCES) dv/lib/tb_sp_idle_gate.sv

lib_reset_sync_TOP := tb_sp_reset_sync
lib_reset_sync_FILES := $(LIB_SOURCES) dv/lib/tb_sp_reset_sync.sv

LIB_TESTS := lib_secded lib_fifo lib_rr_arb lib_age_matrix lib_ram lib_ram_macros lib_clock_gate \
	lib_clock_gate_cell lib_reset_sync
LIB_TESTS += lib_idle_gate

VERILATOR_TESTS += $(LIB_TESTS)
TEST_TARGETS += $(LIB_TESTS)
MUTANT_TESTS += $(LIB_TESTS)
