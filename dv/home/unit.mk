# Home agent tests
#
# Each configuration is built once, and every test of that configuration runs its binary
# with +test and +seed.

HOME_TB_DEPENDS := rtl/lib.f rtl/home/home.f rtl/lint_waivers.vlt dv/home/home.f \
	$(wildcard rtl/pkg/*.sv rtl/if/*.sv rtl/lib/*.sv rtl/home/*.sv rtl/sva/sp_home*.sv \
	rtl/sva/sp_mem_port*.sv dv/home/*.sv dv/home/*.svh)

# Ring build at layout size, ring build at full size, standalone build
HOME_CONFIGS := ring full standalone
home_ring_FLAGS := -GRING_EN=1 -GLAYOUT=1
home_full_FLAGS := -GRING_EN=1 -GLAYOUT=0
home_standalone_FLAGS := -GRING_EN=0 -GLAYOUT=1
home_ring_FLAGS += $(UNIT_OPT)
home_full_FLAGS += $(UNIT_OPT)
home_standalone_FLAGS += $(UNIT_OPT)

# Compile the generated files one by one, so a mutant copy finds every file it leaves alone in
# the compiler cache
home_ring_FLAGS += --output-groups 0
home_full_FLAGS += --output-groups 0
home_standalone_FLAGS += --output-groups 0

# Each test is a configuration and its plusargs
home_table_RUN := ring +test=home_table +seed=1
home_counterexamples_RUN := ring +test=home_counterexamples +seed=1
home_counterexamples_standalone_RUN := standalone +test=home_counterexamples +seed=1
home_random_RUN := ring +test=home_random +length=100000 +seed=1
home_random_seed2_RUN := ring +test=home_random +length=100000 +seed=2
home_random_seed3_RUN := ring +test=home_random +length=100000 +seed=3
home_random_full_RUN := full +test=home_random +length=100000 +seed=4
home_random_stress_RUN := ring +test=home_random +stress +length=100000 +seed=5
home_reserve_RUN := ring +test=home_reserve +seed=1
home_filter_RUN := ring +test=home_filter +seed=1
home_wb_merge_RUN := ring +test=home_wb_merge +seed=1
home_io_RUN := ring +test=home_io +seed=1
home_errors_RUN := ring +test=home_errors +seed=1
home_filter_errors_RUN := ring +test=home_filter_errors +seed=1
home_reset_RUN := ring +test=home_reset +seed=1
home_standalone_RUN := standalone +test=home_standalone +seed=1
home_reset_standalone_RUN := standalone +test=home_reset +seed=2

# Every clock gate held open by test_enable, which must leave the outcome unchanged
home_random_test_enable_RUN := ring +test=home_random +test_enable +length=100000 +seed=6
home_standalone_test_enable_RUN := standalone +test=home_standalone +test_enable +seed=3

HOME_TESTS := home_table home_counterexamples home_counterexamples_standalone home_random \
	home_random_seed2 home_random_seed3 home_random_full home_random_stress home_reserve \
	home_filter home_wb_merge home_io home_errors home_filter_errors home_reset home_reset_standalone \
	home_standalone home_random_test_enable home_standalone_test_enable

# A failed build leaves no binary, and every test of that configuration then reports it
define home_build
$(BUILD_DIR)/test/home_tb_$(1)/obj/sim: $(HOME_TB_DEPENDS)
	@mkdir -p $(BUILD_DIR)/test/home_tb_$(1)
	@echo "build home testbench ($(1))"
	@rm -f $$@
	@$(VERILATOR) $(VERILATOR_FLAGS) $(home_$(1)_FLAGS) --top-module tb_home \
		-Mdir $(BUILD_DIR)/test/home_tb_$(1)/obj -o sim -f dv/home/home.f \
		> $(BUILD_DIR)/test/home_tb_$(1)/build.log 2>&1 || \
		grep -E "^%Error" $(BUILD_DIR)/test/home_tb_$(1)/build.log | head -n 20
endef

define home_test
.PHONY: $(1)
$(1): $(BUILD_DIR)/test/home_tb_$(firstword $($(1)_RUN))/obj/sim
	@mkdir -p $(BUILD_DIR)/test/$(1)
	@if [ ! -x $$< ]; then echo "FAIL $(1): build error" | tee $(BUILD_DIR)/test/$(1)/result; \
		exit 1; fi
	@scripts/run_test.sh $(1) $(TEST_TIMEOUT) $$< $(SIM_FLAGS) \
		$(wordlist 2,$(words $($(1)_RUN)),$($(1)_RUN)) +name=$(1) \
		+verilator+seed+$(lastword $(subst =, ,$(lastword $($(1)_RUN))))
endef

$(foreach c,$(HOME_CONFIGS),$(eval $(call home_build,$(c))))
$(foreach t,$(HOME_TESTS),$(eval $(call home_test,$(t))))

TEST_TARGETS += $(HOME_TESTS)
MUTANT_TESTS += $(HOME_TESTS)
