# Cache bank tests
#
# The testbench is built once per cache size, and each test runs that binary
# with its test name and seed.

BANK_TB_DEPENDS := rtl/lib.f rtl/lint_waivers.vlt dv/bank/bank.f \
	$(wildcard rtl/pkg/*.sv rtl/if/*.sv rtl/lib/*.sv rtl/cache/sp_bank*.sv \
	rtl/cache/sp_tag_pipe*.sv rtl/cache/sp_miss_tracker*.sv rtl/cache/sp_data_array.sv \
	rtl/sva/sp_bank*.sv rtl/sva/sp_tag_pipe*.sv rtl/sva/sp_miss_tracker*.sv \
	rtl/sva/sp_data_array*.sv dv/bank/*.sv dv/bank/*.svh)

BANK_CONFIGS := full layout
bank_full_FLAGS :=
bank_layout_FLAGS := +define+BANK_LAYOUT
# The test program becomes one coroutine of about 85,000 lines, which gcc takes many minutes to
# compile at -O1 and about one at -O0, so this testbench compiles at -O0 throughout. Its files are
# compiled one by one, so a mutant copy finds every file it leaves alone in the compiler cache.
BANK_OPT := --output-groups 0 -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"
bank_full_FLAGS += $(BANK_OPT)
bank_layout_FLAGS += $(BANK_OPT)

# Each test is a configuration and its plusargs
bank_hits_RUN := full +TEST=bank_hits +SEED=1
bank_misses_RUN := full +TEST=bank_misses +SEED=1
bank_conflicts_RUN := full +TEST=bank_conflicts +SEED=1
bank_ecc_RUN := full +TEST=bank_ecc +SEED=1
bank_lru_RUN := full +TEST=bank_lru +SEED=1
bank_gate_RUN := full +TEST=bank_gate +SEED=1
bank_snoops_RUN := full +TEST=bank_snoops +SEED=1
bank_snoop_resend_RUN := full +TEST=bank_snoop_resend +SEED=1
bank_snoop_release_RUN := full +TEST=bank_snoop_release +SEED=1
bank_wb_full_RUN := full +TEST=bank_wb_full +SEED=1
bank_misses_layout_RUN := layout +TEST=bank_misses +SEED=2
bank_flush_RUN := full +TEST=bank_flush +SEED=1
bank_wb_take_RUN := full +TEST=bank_wb_take +SEED=1
bank_worker_slot_RUN := full +TEST=bank_worker_slot +SEED=1
bank_poison_RUN := full +TEST=bank_poison +SEED=1
bank_flush_sweep_RUN := full +TEST=bank_flush_sweep +SEED=1
bank_flush_noted_RUN := full +TEST=bank_flush_noted +SEED=1
bank_flush_ue_count_RUN := full +TEST=bank_flush_ue_count +SEED=1
bank_flush_ue_two_sets_RUN := full +TEST=bank_flush_ue_two_sets +SEED=1
bank_dir_group_ue_RUN := full +TEST=bank_dir_group_ue +SEED=1
bank_group_wait_RUN := full +TEST=bank_group_wait +SEED=1
bank_data_sleep_RUN := full +TEST=bank_data_sleep +SEED=1
bank_probe_behind_RUN := full +TEST=bank_probe_behind +SEED=1
bank_probe_snoop_RUN := full +TEST=bank_probe_snoop +SEED=1
bank_probe_trackers_RUN := full +TEST=bank_probe_trackers +SEED=1
bank_probe_move_RUN := full +TEST=bank_probe_move +SEED=1
bank_probe_same_line_RUN := full +TEST=bank_probe_same_line +SEED=1
bank_probe_hit_RUN := full +TEST=bank_probe_hit +SEED=1
bank_tag_ue_noway_RUN := full +TEST=bank_tag_ue_noway +SEED=1

BANK_TESTS := bank_hits bank_misses bank_conflicts bank_ecc bank_lru bank_gate bank_misses_layout \
	bank_snoops
BANK_TESTS += bank_wb_full
BANK_TESTS += bank_flush
BANK_TESTS += bank_wb_take bank_worker_slot
BANK_TESTS += bank_snoop_resend bank_snoop_release
BANK_TESTS += bank_poison
BANK_TESTS += bank_flush_sweep bank_flush_noted bank_flush_ue_count bank_flush_ue_two_sets
BANK_TESTS += bank_dir_group_ue
BANK_TESTS += bank_group_wait
BANK_TESTS += bank_data_sleep
BANK_TESTS += bank_probe_behind bank_probe_snoop bank_probe_trackers bank_probe_move \
	bank_probe_same_line bank_probe_hit
BANK_TESTS += bank_tag_ue_noway

# A failed build leaves no binary, and every test of that configuration then reports it
define bank_build
$(BUILD_DIR)/test/bank_tb_$(1)/obj/sim: $(BANK_TB_DEPENDS)
	@mkdir -p $(BUILD_DIR)/test/bank_tb_$(1)
	@echo "build bank testbench ($(1))"
	@rm -f $$@
	@$(VERILATOR) $(VERILATOR_FLAGS) $(bank_$(1)_FLAGS) --top-module tb_bank \
		-Mdir $(BUILD_DIR)/test/bank_tb_$(1)/obj -o sim -f dv/bank/bank.f \
		> $(BUILD_DIR)/test/bank_tb_$(1)/build.log 2>&1 || \
		grep -E "^%Error" $(BUILD_DIR)/test/bank_tb_$(1)/build.log | head -n 20
endef

define bank_test
.PHONY: $(1)
$(1): $(BUILD_DIR)/test/bank_tb_$(firstword $($(1)_RUN))/obj/sim
	@mkdir -p $(BUILD_DIR)/test/$(1)
	@if [ ! -x $$< ]; then echo "FAIL $(1): build error" | tee $(BUILD_DIR)/test/$(1)/result; \
		exit 1; fi
	@scripts/run_test.sh $(1) $(TEST_TIMEOUT) $$< $(SIM_FLAGS) \
		$(wordlist 2,$(words $($(1)_RUN)),$($(1)_RUN)) +NAME=$(1)
endef

$(foreach c,$(BANK_CONFIGS),$(eval $(call bank_build,$(c))))
$(foreach t,$(BANK_TESTS),$(eval $(call bank_test,$(t))))

TEST_TARGETS += $(BANK_TESTS)
MUTANT_TESTS += $(BANK_TESTS)
