# I/O port tests

IO_SOURCES := rtl/pkg/sp_pkg.sv rtl/if/sp_msg_if.sv -f rtl/lib.f -f rtl/io/io.f \
	dv/io/io_tb_pkg.sv dv/io/io_axi_master.sv dv/io/io_router_model.sv dv/io/tb_io.sv

io_random_TOP := tb_io
io_random_FILES := $(IO_SOURCES)
io_random_FLAGS := -GRING_EN=1
io_random_ARGS := +test=io_random +seed=1 +verilator+seed+1

io_reset_TOP := tb_io
io_reset_FILES := $(IO_SOURCES)
io_reset_FLAGS := -GRING_EN=0
io_reset_ARGS := +test=io_reset +seed=2 +verilator+seed+2

IO_TESTS := io_random io_reset

VERILATOR_TESTS += $(IO_TESTS)
TEST_TARGETS += $(IO_TESTS)
MUTANT_TESTS += $(IO_TESTS)
