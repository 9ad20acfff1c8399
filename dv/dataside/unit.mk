# Data array, writeback buffer and cache agent tests

DATASIDE_SOURCES := rtl/pkg/sp_pkg.sv -f rtl/lib.f

data_array_ecc_TOP := tb_data_array_ecc
data_array_ecc_FILES := $(DATASIDE_SOURCES) rtl/if/sp_data_array_if.sv rtl/cache/sp_data_array.sv \
	rtl/sva/sp_data_array_checker.sv dv/dataside/data_array_bench.sv \
	dv/dataside/tb_data_array_ecc.sv

wb_buffer_basic_TOP := tb_wb_buffer_basic
wb_buffer_basic_FILES := $(DATASIDE_SOURCES) rtl/if/sp_wb_if.sv rtl/if/sp_msg_if.sv \
	rtl/cache/sp_wb_buffer.sv rtl/sva/sp_wb_buffer_checker.sv dv/dataside/wb_buffer_bench.sv \
	dv/dataside/tb_wb_buffer_basic.sv

cache_agent_basic_TOP := tb_cache_agent_basic
cache_agent_basic_FILES := $(DATASIDE_SOURCES) rtl/if/sp_msg_if.sv rtl/cache/sp_victim_queue.sv \
	rtl/cache/sp_wb_window.sv rtl/cache/sp_cache_agent.sv rtl/sva/sp_cache_agent_checker.sv \
	dv/dataside/cache_agent_bench.sv dv/dataside/tb_cache_agent_basic.sv

DATASIDE_TESTS := data_array_ecc wb_buffer_basic cache_agent_basic
$(foreach t,$(DATASIDE_TESTS),$(eval $(t)_OPT := $(QUICK_OPT)))

VERILATOR_TESTS += $(DATASIDE_TESTS)
TEST_TARGETS += $(DATASIDE_TESTS)
MUTANT_TESTS += $(DATASIDE_TESTS)
