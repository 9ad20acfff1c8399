# Formal proofs and the same properties in simulation

FORMAL_DIR := $(BUILD_DIR)/formal
FORMAL_TIMEOUT ?= 300

# Harnesses under random stimulus, with the property checkers bound
FORMAL_TRACKER_FILES := rtl/pkg/sp_pkg.sv -f rtl/lib.f rtl/cache/sp_bank_pkg.sv \
	rtl/if/sp_msg_if.sv rtl/if/sp_data_array_if.sv rtl/cache/sp_tag_pipe_array.sv \
	rtl/cache/sp_tag_pipe_arb.sv rtl/cache/sp_tag_pipe_compare.sv \
	rtl/cache/sp_tag_pipe_decide.sv rtl/cache/sp_tag_pipe.sv \
	rtl/cache/sp_miss_tracker_entry.sv rtl/cache/sp_miss_tracker.sv \
	dv/formal/sp_tracker_formal.sv dv/formal/sp_tracker_formal_checker.sv \
	dv/formal/sp_tracker_formal_sim.sv

formal_tracker_sim_TOP := sp_tracker_formal_sim
formal_tracker_sim_FILES := $(FORMAL_TRACKER_FILES)
formal_tracker_sim_ARGS := +seed=1

FORMAL_SIM_TESTS := formal_tracker_sim

VERILATOR_TESTS += $(FORMAL_SIM_TESTS)
TEST_TARGETS += $(FORMAL_SIM_TESTS)

# Proofs: each runs one task of an sby file and fails unless the task passes
FORMAL_PROOFS := formal_tracker_unique formal_tracker_match formal_tracker_merge \
	formal_tracker_gate formal_tracker_cover

formal_tracker_unique_TASK := tracker unique
formal_tracker_match_TASK := tracker match
formal_tracker_merge_TASK := tracker merge
formal_tracker_gate_TASK := tracker gate
formal_tracker_cover_TASK := tracker cover

define formal_proof
.PHONY: $(1)
$(1):
	@mkdir -p $(FORMAL_DIR)
	@scripts/run_test.sh $(1) $(FORMAL_TIMEOUT) scripts/prove.sh $(1) \
		dv/formal/$(word 1,$($(1)_TASK)).sby $(word 2,$($(1)_TASK)) \
		$(FORMAL_DIR)/$(word 1,$($(1)_TASK))
endef

$(foreach p,$(FORMAL_PROOFS),$(eval $(call formal_proof,$(p))))

# Every proof runs, two at a time, and the summary decides
.PHONY: formal
formal:
	@rm -f $(foreach p,$(FORMAL_PROOFS),$(BUILD_DIR)/test/$(p)/result)
	@start=$$(date +%s); \
		$(MAKE) --no-print-directory -k -j 2 -O $(FORMAL_PROOFS) || true; \
		echo "formal: $$(( $$(date +%s) - start )) s"
	@scripts/summary.sh dv/known_issues.txt $(FORMAL_PROOFS)
