# Sapelo node controller

SHELL := /bin/bash
.SHELLFLAGS := -o pipefail -c
.DEFAULT_GOAL := help

BUILD_DIR := build
BUILDS := ring standalone
SIZES := full layout
COMBINATIONS := $(foreach b,$(BUILDS),$(foreach s,$(SIZES),$(b)-$(s)))

# Tests run side by side, each Verilator build on two jobs
JOBS ?= $(shell n=$$(nproc); echo $$(( n > 3 ? n / 2 : 1 )))

VERILATOR ?= verilator
VERILATOR_FLAGS := --binary --timing --assert -Wall -Wno-fatal -x-initial unique -x-assign unique \
	-j 2 rtl/lint_waivers.vlt
SIM_FLAGS := +verilator+rand+reset+2
TEST_TIMEOUT ?= 900

# Unit fragments append to these lists
TEST_TARGETS :=
PERF_TARGETS :=
MUTANT_TESTS :=
VERILATOR_TESTS :=

include $(sort $(wildcard dv/*/unit.mk))
-include model/model.mk

# Model targets are those of model/model.mk unless it lists them itself
MODEL_TARGETS ?= $(shell sed -n 's/^\(model-[A-Za-z0-9_-]*\):.*/\1/p' model/model.mk 2> /dev/null)

.PHONY: help lint elab test perf model mutants synth pnr clean \
	$(addprefix lint-,$(COMBINATIONS) lib) $(addprefix elab-,$(COMBINATIONS) lib)

help:
	@echo "Targets:"
	@echo "  lint     Verilator -Wall and slang on both builds at both sizes"
	@echo "  elab     Yosys elaboration of the synthesis view, structural checks"
	@echo "  test     unit and top-level tests, closing with 'N passed, N failed'"
	@echo "  perf     performance measurements"
	@echo "  model    Murphi models checked with rumur"
	@echo "  formal   SymbiYosys proofs of the ring stop and the miss trackers"
	@echo "  mutants  planted faults from dv/mutants/mutants.tsv against their tests"
	@echo "  synth    ORFS synthesis and timing at full size"
	@echo "  pnr      ORFS place and route at layout size"
	@echo "  clean    remove build/"
	@echo "  <test>   one test by name: $(TEST_TARGETS) $(PERF_TARGETS)"

# Lint and elaboration of each build and size
lint: $(addprefix lint-,lib $(COMBINATIONS))

$(addprefix lint-,$(COMBINATIONS)): lint-%:
	@scripts/lint.sh $(subst -, ,$*)

lint-lib:
	@scripts/lint.sh lib

elab: $(addprefix elab-,lib $(COMBINATIONS))

$(addprefix elab-,$(COMBINATIONS)): elab-%:
	@scripts/elab.sh $(subst -, ,$*)

elab-lib:
	@scripts/elab.sh lib

# Verilator tests: a fragment sets <test>_TOP, <test>_FILES and optionally <test>_FLAGS,
# <test>_ARGS and <test>_TIMEOUT, and adds the name to VERILATOR_TESTS
define verilator_test
.PHONY: $(1)
$(1):
	@mkdir -p $(BUILD_DIR)/test/$(1)
	@rm -f $(BUILD_DIR)/test/$(1)/result
	@echo "build $(1)"
	@$(VERILATOR) $(VERILATOR_FLAGS) $$($(1)_FLAGS) --top-module $$($(1)_TOP) \
		-Mdir $(BUILD_DIR)/test/$(1)/obj -o sim $$($(1)_FILES) \
		> $(BUILD_DIR)/test/$(1)/build.log 2>&1 || { \
		grep -E "^%Error" $(BUILD_DIR)/test/$(1)/build.log | head -n 20; \
		echo "FAIL $(1): build error" | tee $(BUILD_DIR)/test/$(1)/result; exit 1; }
	@scripts/run_test.sh $(1) $$(or $$($(1)_TIMEOUT),$(TEST_TIMEOUT)) \
		$(BUILD_DIR)/test/$(1)/obj/sim $(SIM_FLAGS) $$($(1)_ARGS)
endef

$(foreach t,$(VERILATOR_TESTS),$(eval $(call verilator_test,$(t))))

# Every test runs, and the summary decides
test:
	@rm -f $(foreach t,$(TEST_TARGETS),$(BUILD_DIR)/test/$(t)/result)
	@$(MAKE) --no-print-directory -k -j $(JOBS) -O $(TEST_TARGETS) || true
	@scripts/summary.sh dv/known_issues.txt $(TEST_TARGETS)

perf:
	@rm -f $(foreach t,$(PERF_TARGETS),$(BUILD_DIR)/test/$(t)/result)
	@$(MAKE) --no-print-directory -k -j $(JOBS) -O $(PERF_TARGETS) || true
	@scripts/summary.sh dv/known_issues.txt $(PERF_TARGETS)

model:
	@if [ -z "$(strip $(MODEL_TARGETS))" ]; then echo "model: no model targets"; exit 1; fi
	@$(MAKE) --no-print-directory $(MODEL_TARGETS)

mutants:
	@scripts/mutants.sh run

# ORFS runs from a folder of its own under build/syn
ORFS_FLAGS = -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	SP_ROOT=$(CURDIR) NUM_CORES=$$(nproc)

synth:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(BUILD_DIR)/syn/full
	cd $(BUILD_DIR)/syn/full && $(MAKE) $(ORFS_FLAGS) SP_SIZE=full synth-report

pnr:
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(BUILD_DIR)/syn/layout
	cd $(BUILD_DIR)/syn/layout && $(MAKE) $(ORFS_FLAGS) SP_SIZE=layout

clean:
	rm -rf $(BUILD_DIR)
