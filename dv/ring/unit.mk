# Ring stop tests

RING_SOURCES := rtl/pkg/sp_pkg.sv rtl/if/sp_link_if.sv rtl/if/sp_msg_if.sv -f rtl/lib.f \
	-f rtl/ring/ring.f
RING_TB_FILES := dv/ring/ring_tb.vlt dv/ring/sp_ring_tb_pkg.sv dv/ring/sp_ring_link_model.sv \
	dv/ring/sp_ring_traffic.sv dv/ring/sp_ring_sink.sv dv/ring/sp_ring_scoreboard.sv \
	dv/ring/sp_ring_bundle_checker.sv dv/ring/sp_ring_credit_checker.sv \
	dv/ring/sp_ring_stop_monitor.sv dv/ring/sp_ring_tb.sv
RING_DEPENDS := rtl/lib.f rtl/lint_waivers.vlt $(wildcard rtl/pkg/*.sv rtl/if/*.sv rtl/lib/*.sv \
	rtl/ring/* rtl/sva/sp_ring*.sv) $(RING_TB_FILES)

# One build per slot configuration: the stop's own defaults, and two slots per class, the
# least that bubble flow control allows
RING_CONFIGS := default min_slots
ring_default_FLAGS :=
ring_min_slots_FLAGS := -GSLOT_OVERRIDE=1 -GREQ_SLOTS=2 -GSNP_SLOTS=2 -GRSP_SLOTS=2
ring_default_FLAGS += $(UNIT_OPT)
ring_min_slots_FLAGS += $(UNIT_OPT)

# Each test is a configuration and its plusargs
ring_random_RUN := default +test=ring_random +seed=1
ring_random_seed2_RUN := default +test=ring_random +seed=2
ring_random_seed3_RUN := default +test=ring_random +seed=3
ring_random_min_slots_RUN := min_slots +test=ring_random +seed=4
ring_backpressure_RUN := default +test=ring_backpressure +seed=1
ring_backpressure_min_slots_RUN := min_slots +test=ring_backpressure +seed=5
ring_reset_RUN := default +test=ring_reset +seed=3
ring_reset_seed4_RUN := default +test=ring_reset +seed=4
ring_gate_RUN := default +test=ring_gate +seed=1
ring_util_RUN := default +test=ring_util +seed=1

RING_TESTS := ring_random ring_random_seed2 ring_random_seed3 ring_random_min_slots \
	ring_backpressure ring_backpressure_min_slots ring_reset ring_reset_seed4 ring_gate
RING_PERF := ring_util

# A failed build leaves no binary, and every test of that configuration then reports it
define ring_build
$(BUILD_DIR)/test/ring_tb_$(1)/obj/sim: $(RING_DEPENDS)
	@mkdir -p $(BUILD_DIR)/test/ring_tb_$(1)
	@echo "build ring testbench ($(1))"
	@rm -f $$@
	@$(VERILATOR) $(VERILATOR_FLAGS) $(ring_$(1)_FLAGS) --top-module sp_ring_tb \
		-Mdir $(BUILD_DIR)/test/ring_tb_$(1)/obj -o sim $(RING_SOURCES) $(RING_TB_FILES) \
		> $(BUILD_DIR)/test/ring_tb_$(1)/build.log 2>&1 || \
		grep -E "^%Error" $(BUILD_DIR)/test/ring_tb_$(1)/build.log | head -n 20
endef

define ring_test
.PHONY: $(1)
$(1): $(BUILD_DIR)/test/ring_tb_$(firstword $($(1)_RUN))/obj/sim
	@mkdir -p $(BUILD_DIR)/test/$(1)
	@if [ ! -x $$< ]; then echo "FAIL $(1): build error" | tee $(BUILD_DIR)/test/$(1)/result; \
		exit 1; fi
	@scripts/run_test.sh $(1) $(TEST_TIMEOUT) $$< $(SIM_FLAGS) \
		$(wordlist 2,$(words $($(1)_RUN)),$($(1)_RUN)) +name=$(1)
endef

$(foreach c,$(RING_CONFIGS),$(eval $(call ring_build,$(c))))
$(foreach t,$(RING_TESTS) $(RING_PERF),$(eval $(call ring_test,$(t))))

TEST_TARGETS += $(RING_TESTS)
PERF_TARGETS += $(RING_PERF)
MUTANT_TESTS += $(RING_TESTS)

# Headers that arrive without a slot, on the input link alone
ring_input_no_slot_TOP := tb_ring_input
ring_input_no_slot_FILES := $(RING_SOURCES) dv/ring/tb_ring_input.sv
VERILATOR_TESTS += ring_input_no_slot
TEST_TARGETS += ring_input_no_slot

# Heads of the input buffers against a queue model, cycle by cycle
ring_input_head_TOP := tb_ring_head
ring_input_head_FILES := $(RING_SOURCES) dv/ring/tb_ring_head.sv
ring_input_head_ARGS := +seed=1
VERILATOR_TESTS += ring_input_head
TEST_TARGETS += ring_input_head
