# Sapelo node controller

SHELL := /bin/bash
.SHELLFLAGS := -o pipefail -c
.DEFAULT_GOAL := help

BUILD_DIR := build
BUILDS := ring standalone
SIZES := full layout
COMBINATIONS := $(foreach b,$(BUILDS),$(foreach s,$(SIZES),$(b)-$(s)))
LINT_TOOLS := verilator slang

# Tests run side by side, each Verilator build on two jobs. Two cores get two jobs too, so that
# the unit builds keep both cores busy once the four-node tests are done.
CORES := $(shell nproc)
JOBS ?= $(shell n=$(CORES); echo $$(( n > 3 ? n / 2 : 2 )))

# The four-node build and its tests are the longest chain, so they run at the normal priority and
# everything else at a lower one, which takes the cores they leave idle. A compiler process of the
# four-node build takes up to 2 GB, beside Verilator at 3.1 GB. The build gets no more jobs than
# cores, and one job on two cores, so that the other core goes on with the unit builds.
SIDE_NICE ?= 10
TOP_JOBS ?= $(shell n=$(CORES); echo $$(( n <= 2 ? 1 : n < 4 ? n : 4 )))

VERILATOR ?= verilator

# Compile through ccache when it is installed. Mutant copies of the tree set CCACHE_DIR to the
# cache of the main tree, so each of them compiles only the module that it changes.
ifneq ($(shell command -v ccache 2> /dev/null),)
export OBJCACHE := ccache
export CCACHE_DIR ?= $(CURDIR)/$(BUILD_DIR)/ccache
export CCACHE_BASEDIR := $(CURDIR)
endif
VERILATOR_JOBS ?= 2
VERILATOR_FLAGS = --binary --timing --assert -Wall -Wno-fatal -x-initial unique -x-assign unique \
	-j $(VERILATOR_JOBS) rtl/lint_waivers.vlt
SIM_FLAGS := +verilator+rand+reset+2

# Coverage builds add Verilator's line, branch, toggle and user coverage and the checkers' cover
# groups (SP_COVER) to every build, and run_test.sh writes each test's data beside its result
ifeq ($(COVERAGE),1)
COVERAGE_KINDS := --coverage-line --coverage-toggle --coverage-user
VERILATOR_FLAGS += $(COVERAGE_KINDS) +define+SP_COVER dv/coverage.vlt
export SP_COVERAGE := 1

# The four-node build with toggle coverage ran out of memory on a 24 GB machine, so it counts
# lines, branches and cover bins only. It also compiles after Verilator has exited, because
# Verilator otherwise stays resident beside the compiler processes.
top_ring_build: COVERAGE_KINDS := --coverage-line --coverage-user
top_ring_build: TOP_COMPILE_APART := 1
endif
export SP_TEST_ROOT := $(BUILD_DIR)/test

# Unit testbenches simulate for seconds, so they compile the evaluation code at -O1 and the
# rest at -O0, which builds much faster than Verilator's -Os and runs nearly as fast. The
# top-level builds choose their own levels.
UNIT_OPT := -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O0"

# Testbenches whose tests take well under a second of processor time compile at -O0 throughout,
# which saves more build time than their tests lose
QUICK_OPT := -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"
TEST_TIMEOUT ?= 900

# A test's time limit is its own or the default. Coverage builds take the longer of the two,
# because their tests simulate more slowly.
test_limit = $(or $($(1)_TIMEOUT),$(TEST_TIMEOUT))
ifeq ($(COVERAGE),1)
test_limit = $(shell own=$(or $($(1)_TIMEOUT),0); echo $$(( own > $(TEST_TIMEOUT) ? own : $(TEST_TIMEOUT) )))
endif

# Unit fragments append to these lists
TEST_TARGETS :=
PERF_TARGETS :=
MUTANT_TESTS :=
VERILATOR_TESTS :=

include $(sort $(wildcard dv/*/unit.mk))
-include model/model.mk

# Model targets are those of model/model.mk unless it lists them itself
MODEL_TARGETS ?= $(shell sed -n 's/^\(model-[A-Za-z0-9_-]*\):.*/\1/p' model/model.mk 2> /dev/null)

# Mutants with an equivalence proof in formal/equiv
EQUIV_MUTANTS := $(sort $(patsubst formal/equiv/%.eqy,%,$(wildcard formal/equiv/M*.eqy)))

.PHONY: help lint elab elab-full test perf coverage model mutants equiv synth synth-join pnr clean \
	$(addprefix equiv-,$(EQUIV_MUTANTS)) \
	$(addprefix lint-,$(COMBINATIONS) lib) $(addprefix elab-,$(COMBINATIONS) lib) \
	$(foreach t,$(LINT_TOOLS),$(addsuffix -$(t),$(addprefix lint-,$(COMBINATIONS))))

help:
	@echo "Targets:"
	@echo "  lint     Verilator -Wall and slang on both builds at both sizes"
	@echo "  elab     Yosys elaboration of the synthesis view at layout size, structural checks"
	@echo "  elab-full  the same at full size"
	@echo "  test     unit and top-level tests, closing with 'N passed, N failed'"
	@echo "  perf     performance measurements"
	@echo "  coverage unit and top-level tests with coverage, per-unit figures"
	@echo "  model    Murphi models checked with rumur"
	@echo "  formal   SymbiYosys proofs of the ring stop and the miss trackers"
	@echo "  mutants  planted faults from dv/mutants/mutants.tsv against their tests"
	@echo "  equiv    eqy proofs of the mutants shown equivalent"
	@echo "  synth    ORFS synthesis and timing, SP_TOP=<unit> and SYNTH_SIZE=layout for one unit"
	@echo "  synth-join  timing of units synthesized alone, joined at their ports (JOIN=name)"
	@echo "  pnr      ORFS place and route at layout size of every unit in syn/layouts.txt, or of one with SP_TOP=<unit>"
	@echo "  clean    remove build/"
	@echo "  <test>   one test by name: $(TEST_TARGETS) $(PERF_TARGETS)"

# Print the time a step took, keeping its exit status
step_time = echo "time $(1): $$(( $$(date +%s) - start )) s on $(CORES) cores, load $$(cut -d ' ' -f 1 /proc/loadavg)"

# Print the wall time of each Verilator build from its report, of every build or of those named
build_times = for log in $(if $(1),$(wildcard $(patsubst %,$(BUILD_DIR)/test/%/build.log,$(1))),$(BUILD_DIR)/test/*/build.log); do \
	sed -n "s/^- Verilator: Walltime \([0-9.]*\) s (elab=[0-9.]*, cvt=\([0-9.]*\), bld=\([0-9.]*\)).*/time build $$(basename $$(dirname $$log)): \1 s, verilation \2 s, compile \3 s/p" $$log; \
	done

# Lint and elaboration of each build and size, full sizes first because they take longest
CHECK_ORDER := lib $(filter %-full,$(COMBINATIONS)) $(filter-out %-full,$(COMBINATIONS))

# Verilator and slang lint each build and size as separate single-threaded jobs, one per core,
# so the step lasts as long as the slowest of them
LINT_JOBS := lint-lib $(foreach c,$(filter-out lib,$(CHECK_ORDER)),$(foreach t,$(LINT_TOOLS),lint-$(c)-$(t)))

lint:
	@start=$$(date +%s); status=0; \
	nice -n $(SIDE_NICE) $(MAKE) --no-print-directory -k -j $(CORES) -O $(LINT_JOBS) || status=1; \
	$(call step_time,lint); exit $$status

$(addprefix lint-,$(COMBINATIONS)): lint-%:
	@scripts/lint.sh $(subst -, ,$*)

$(foreach t,$(LINT_TOOLS),$(addsuffix -$(t),$(addprefix lint-,$(COMBINATIONS)))): lint-%:
	@scripts/lint.sh $(subst -, ,$*)

lint-lib:
	@scripts/lint.sh lib

# The layout sizes run in CI. The full sizes read the same source and take most of an hour on
# two cores, so they have a target of their own, and make synth reads the full size too.
ELAB_CI := lib $(filter-out %-full,$(COMBINATIONS))
ELAB_FULL := $(filter %-full,$(COMBINATIONS))

elab:
	@start=$$(date +%s); status=0; \
	nice -n $(SIDE_NICE) $(MAKE) --no-print-directory -k -j $(JOBS) -O $(addprefix elab-,$(ELAB_CI)) \
		|| status=1; \
	$(call step_time,elab); exit $$status

elab-full:
	@start=$$(date +%s); status=0; \
	$(MAKE) --no-print-directory -k -j $(JOBS) -O $(addprefix elab-,$(ELAB_FULL)) || status=1; \
	$(call step_time,elab-full); exit $$status

$(addprefix elab-,$(COMBINATIONS)): elab-%:
	@scripts/elab.sh $(subst -, ,$*)

elab-lib:
	@scripts/elab.sh lib

# Verilator tests: a fragment sets <test>_TOP, <test>_FILES and optionally <test>_FLAGS,
# <test>_OPT (UNIT_OPT unless set), <test>_ARGS and <test>_TIMEOUT, and adds the name to
# VERILATOR_TESTS.
# Tests with the same top, files and flags share one build, named after the first of them.
verilator_key = x$(strip $($(1)_TOP) $($(1)_FILES) $($(1)_FLAGS))x
same_text = $(and $(findstring $(1),$(2)),$(findstring $(2),$(1)))
verilator_owner = $(firstword $(foreach u,$(VERILATOR_TESTS),\
	$(if $(call same_text,$(call verilator_key,$(u)),$(call verilator_key,$(1))),$(u))))

define verilator_build
.PHONY: $(1)_build
$(1)_build:
	@mkdir -p $(BUILD_DIR)/test/$(1)
	@echo "build $(1)"
	@$(VERILATOR) $(VERILATOR_FLAGS) $$($(1)_FLAGS) --top-module $$($(1)_TOP) \
		-Mdir $(BUILD_DIR)/test/$(1)/obj -o sim $$($(1)_FILES) \
		> $(BUILD_DIR)/test/$(1)/build.log 2>&1 || { \
		grep -E "^%Error" $(BUILD_DIR)/test/$(1)/build.log | head -n 20; \
		rm -f $(BUILD_DIR)/test/$(1)/obj/sim; }
endef

define verilator_test
.PHONY: $(1)
$(1): $(2)_build
	@mkdir -p $(BUILD_DIR)/test/$(1)
	@rm -f $(BUILD_DIR)/test/$(1)/result
	@if [ -x $(BUILD_DIR)/test/$(2)/obj/sim ]; then \
		scripts/run_test.sh $(1) $$(call test_limit,$(1)) \
			$(BUILD_DIR)/test/$(2)/obj/sim $(SIM_FLAGS) $$($(1)_ARGS); \
	else \
		echo "FAIL $(1): build error" | tee $(BUILD_DIR)/test/$(1)/result; exit 1; \
	fi
endef

$(foreach t,$(VERILATOR_TESTS),$(eval $(t)_FLAGS += $(or $($(t)_OPT),$(UNIT_OPT))))
VERILATOR_OWNERS := $(foreach t,$(VERILATOR_TESTS),$(call verilator_owner,$(t)))
$(foreach t,$(VERILATOR_TESTS),$(eval $(call verilator_test,$(t),$(call verilator_owner,$(t)))))
$(foreach b,$(sort $(VERILATOR_OWNERS)),$(eval $(call verilator_build,$(b))))

# Every test runs, and the summary decides. Make starts a waiting job in the order it became
# ready, so in one make of every test each test waited behind all the builds queued before it. The
# four-node tests therefore run in a make of their own, and every other build runs its tests as one
# job, so its results come as soon as it is built.

# The four-node tests run in a make with a job per core, because their one build is the longest and
# the simulations behind it are single-threaded. The slowest start first.
SLOW_RING_TESTS := top_random_footprint top_home_race_wb_reread top_io_bursts top_gate_idle \
	top_io_poison_partial_owned top_entry_gate_idle top_home_race_rsp_burst top_cache_off_traffic \
	top_io_poison_partial top_power_write_sequence top_way_shutdown top_home_race_io_merge \
	top_cache_off_rams top_home_race_filter_set top_io_random_seed2 top_home_race_wb_snoop \
	top_snp_random top_way_disjoint top_snp_random_seed2 top_io_random
RING_TEST_ORDER = $(foreach t,$(SLOW_RING_TESTS),$(filter $(t),$(TOP_RING_TESTS))) \
	$(filter-out $(SLOW_RING_TESTS),$(TOP_RING_TESTS))

# The build that each unit test runs
unit_build = $(strip \
	$(if $(filter $(1),$(BANK_TESTS)),bank_tb_$(firstword $($(1)_RUN)), \
	$(if $(filter $(1),$(HOME_TESTS)),home_tb_$(firstword $($(1)_RUN)), \
	$(if $(filter $(1),$(RING_TESTS)),ring_tb_$(firstword $($(1)_RUN)), \
	$(or $(call verilator_owner,$(1)),$(1))))))
uniq = $(if $(1),$(firstword $(1)) $(call uniq,$(filter-out $(firstword $(1)),$(1))))

# Unit tests in groups by build, bank and home first because most of the mutants wait for them
UNIT_TESTS = $(filter-out $(TOP_RING_TESTS) $(TOP_SA_TESTS),$(TEST_TARGETS))
UNIT_TEST_ORDER = $(filter $(BANK_TESTS) $(HOME_TESTS),$(UNIT_TESTS)) \
	$(filter-out $(BANK_TESTS) $(HOME_TESTS),$(UNIT_TESTS))
$(foreach t,$(UNIT_TEST_ORDER),$(eval $(t)_GROUP := $(call unit_build,$(t))))
UNIT_GROUPS := $(call uniq,$(foreach t,$(UNIT_TEST_ORDER),$($(t)_GROUP)))

define unit_group
.PHONY: group-$(1)
group-$(1):
	@$$(MAKE) --no-print-directory -k -O $(foreach t,$(UNIT_TEST_ORDER),$(if $(filter $(1),$($(t)_GROUP)),$(t)))
endef
$(foreach g,$(UNIT_GROUPS),$(eval $(call unit_group,$(g))))

# Limit the processor time of each test, because the tests share the cores at two priorities
test: export SP_TEST_CPU_LIMIT := 1

# Generate the register package before the test makes start. A build that waits on a
# prerequisite is otherwise queued behind every other goal.
test: $(BUILD_DIR)/gen/sp_node_regs_pkg.sv
	@rm -f $(foreach t,$(TEST_TARGETS),$(BUILD_DIR)/test/$(t)/result)
	@start=$$(date +%s); \
	$(MAKE) --no-print-directory -k -j $(CORES) -O $(RING_TEST_ORDER) & ring=$$!; \
	nice -n $(SIDE_NICE) $(MAKE) --no-print-directory -k -j $(JOBS) -O $(TOP_SA_TESTS) \
		$(addprefix group-,$(UNIT_GROUPS)) || true; \
	wait $$ring || true; \
	$(call step_time,test)
	@$(call build_times)
	@scripts/summary.sh dv/known_issues.txt $(TEST_TARGETS)

# Top-level builds of the figures, in the order of their first test
PERF_BUILDS = $(call uniq,$(foreach t,$(filter-out $(PERF_NOT_BUILT),$(PERF_TARGETS)),$($(t)_BUILD)))

# Under make perf each top-level build waits for the one before it, because side by side their
# compiler processes do not fit in memory. The tests of a build start as soon as it is done.
chain_builds = $(if $(word 2,$(1)),$(eval $(word 2,$(1))_build: $(firstword $(1))_build)\
	$(call chain_builds,$(wordlist 2,$(words $(1)),$(1))))
ifeq ($(PERF_CHAIN),1)
$(call chain_builds,$(PERF_BUILDS))

# Count the gate flops after the builds, because it elaborates the whole node at full size
gate_flops: $(addsuffix _build,$(lastword $(PERF_BUILDS)))
endif

perf: $(BUILD_DIR)/gen/sp_node_regs_pkg.sv
	@rm -f $(foreach t,$(PERF_TARGETS),$(BUILD_DIR)/test/$(t)/result)
	@echo "perf: builds $(strip $(PERF_BUILDS)), one at a time"
	@start=$$(date +%s); \
	$(MAKE) --no-print-directory -k -j $(JOBS) -O PERF_CHAIN=1 $(PERF_TARGETS) || true; \
	$(call step_time,perf)
	@$(call build_times,$(PERF_BUILDS) ring_tb_default)
	@scripts/summary.sh dv/known_issues.txt $(PERF_TARGETS)

# Coverage runs the tests again in builds of their own under build/coverage and merges the data of
# every test. The unit tests run beside the two top-level builds, which run one after the other,
# standalone first. The standalone tests start when their build is done, and the four-node tests
# when theirs and the unit tests are done. Every stage is also a target of its own.
COVERAGE_BUILD_DIR := $(BUILD_DIR)/coverage

# Coverage builds simulate several times slower than the test builds, so their tests get a longer
# limit, on processor time as under make test
COVERAGE_TIMEOUT ?= 3600
COVERAGE_MAKE = env SP_TEST_CPU_LIMIT=1 $(MAKE) --no-print-directory -k -O COVERAGE=1 \
	BUILD_DIR=$(COVERAGE_BUILD_DIR) TEST_TIMEOUT=$(COVERAGE_TIMEOUT)

# A command that the top-level coverage builds run under, for example one that waits for free
# memory on a shared machine. Empty by default.
COVERAGE_HEAVY ?=

.PHONY: coverage-unit coverage-top-sa coverage-top-ring coverage-report coverage-report-unit \
	coverage-build-sa coverage-build-ring coverage-tests-sa coverage-tests-ring

# Jobs of the top-level test makes, which can run beside the unit tests
COVERAGE_TEST_JOBS ?= $(JOBS)

coverage:
	@start=$$(date +%s); \
	$(MAKE) --no-print-directory coverage-unit & unit=$$!; \
	$(MAKE) --no-print-directory coverage-build-sa; \
	$(MAKE) --no-print-directory coverage-tests-sa & sa=$$!; \
	$(MAKE) --no-print-directory coverage-build-ring; \
	wait $$unit || true; \
	$(MAKE) --no-print-directory coverage-tests-ring || true; \
	wait $$sa || true; \
	$(call step_time,coverage)
	@$(MAKE) --no-print-directory coverage-report

# Each stage first removes the data of its tests, so a test that no longer runs leaves none
coverage_clear = rm -f $(foreach t,$(1),$(COVERAGE_BUILD_DIR)/test/$(t)/coverage.dat)

coverage-unit:
	@$(call coverage_clear,$(UNIT_TESTS))
	@$(COVERAGE_MAKE) $(COVERAGE_BUILD_DIR)/gen/sp_node_regs_pkg.sv
	@$(COVERAGE_MAKE) -j $(JOBS) $(addprefix group-,$(UNIT_GROUPS)) || true
	@SP_TEST_ROOT=$(COVERAGE_BUILD_DIR)/test scripts/summary.sh dv/known_issues.txt $(UNIT_TESTS)

# Print how long each top-level build took
coverage_build = start=$$(date +%s); \
	$(COVERAGE_HEAVY) $(COVERAGE_MAKE) $(1)_build; \
	status=$$?; \
	sed -n "s/^- Verilator: Walltime \([0-9.]*\) s .*allocated \([0-9.]*\) MB.*/verilation $(1): \1 s, \2 MB/p" \
		$(COVERAGE_BUILD_DIR)/test/$(1)/build.log; \
	grep -h "^compile: " $(COVERAGE_BUILD_DIR)/test/$(1)/build.log; \
	$(call step_time,coverage build $(1)); \
	test -x $(COVERAGE_BUILD_DIR)/test/$(1)/obj/sim || { echo "FAIL coverage build $(1)"; exit 1; }; \
	exit $$status

coverage-build-sa:
	@$(call coverage_build,top_sa)

coverage-build-ring:
	@$(call coverage_build,top_ring)

# The tests take the binary as it was built, so make is told not to build it again (-o)
coverage-tests-sa:
	@$(call coverage_clear,$(TOP_SA_TESTS))
	@$(COVERAGE_MAKE) -j $(COVERAGE_TEST_JOBS) -o top_sa_build $(TOP_SA_TESTS) || true
	@SP_TEST_ROOT=$(COVERAGE_BUILD_DIR)/test scripts/summary.sh dv/known_issues.txt $(TOP_SA_TESTS)

coverage-tests-ring:
	@$(call coverage_clear,$(TOP_RING_TESTS))
	@$(COVERAGE_MAKE) -j $(COVERAGE_TEST_JOBS) -o top_ring_build $(RING_TEST_ORDER) || true
	@SP_TEST_ROOT=$(COVERAGE_BUILD_DIR)/test scripts/summary.sh dv/known_issues.txt $(TOP_RING_TESTS)

coverage-top-sa:
	@$(MAKE) --no-print-directory coverage-build-sa && $(MAKE) --no-print-directory coverage-tests-sa

coverage-top-ring:
	@$(MAKE) --no-print-directory coverage-build-ring && $(MAKE) --no-print-directory coverage-tests-ring

coverage-report:
	@scripts/coverage.py $(COVERAGE_BUILD_DIR)

# Figures of the unit tests alone
coverage-report-unit:
	@scripts/coverage.py $(COVERAGE_BUILD_DIR) $(UNIT_TESTS)

model:
	@if [ -z "$(strip $(MODEL_TARGETS))" ]; then echo "model: no model targets"; exit 1; fi
	@$(MAKE) --no-print-directory $(MODEL_TARGETS)

mutants:
	@scripts/mutants.sh run

# Equivalence proofs of the mutants shown equivalent
equiv: $(addprefix equiv-,$(EQUIV_MUTANTS))

$(addprefix equiv-,$(EQUIV_MUTANTS)): equiv-%:
	@scripts/equiv.sh $*

# ORFS runs in a folder of its own for each top and size under build/syn
# On a shared machine, set ORFS_CORES lower than the core count to leave room for other builds.
ORFS_CORES ?= $(shell nproc)
SP_TOP ?= sp_node
SP_TOP_PARAMS ?=
SYNTH_SIZE ?= full
ORFS_FLAGS = -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	SP_ROOT=$(CURDIR) NUM_CORES=$(ORFS_CORES) SP_TOP=$(SP_TOP) SP_TOP_PARAMS="$(SP_TOP_PARAMS)"
SYNTH_DIR = $(BUILD_DIR)/syn/$(SP_TOP)_$(SYNTH_SIZE)

# The flow's own metrics report is skipped, because syn/report_units.tcl gives every figure and
# the metrics step took as long as the synthesis of a unit.
synth:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(SYNTH_DIR)
	cd $(SYNTH_DIR) && $(MAKE) $(ORFS_FLAGS) SP_SIZE=$(SYNTH_SIZE) synth
	cd $(SYNTH_DIR) && $(MAKE) $(ORFS_FLAGS) SP_SIZE=$(SYNTH_SIZE) run \
		RUN_SCRIPT=$(CURDIR)/syn/report_units.tcl RUN_LOG_NAME_STEM=1_3_units
	@grep -q '^units: done' $(SYNTH_DIR)/logs/asap7/$(SP_TOP)_$(or $(SP_BUILD),ring)_$(SYNTH_SIZE)/base/1_3_units.log || \
		{ echo "synth: the unit report did not finish"; exit 1; }

# Time units synthesized alone across their joined ports, with OpenSTA, setup at the slow corner
# and hold at the fast one. Negative slack in either check fails, as under make pnr.
SYNTH_JOIN_DIR = $(BUILD_DIR)/syn/join/$(JOIN)
orfs_libs = $$($(MAKE) -s $(ORFS_FLAGS) SP_SIZE=full print-$(1)_LIB_FILES | sed -n 's/^$(1)_LIB_FILES: //p')

synth-join:
	@test -n "$(JOIN)" || { echo "synth-join: set JOIN to a file name in syn/joins"; exit 1; }
	@mkdir -p $(SYNTH_JOIN_DIR)
	python3 syn/join_units.py syn/joins/$(JOIN).txt $(CURDIR)/$(BUILD_DIR)/syn $(SYNTH_JOIN_DIR)
	cd $(SYNTH_JOIN_DIR) && SP_ROOT=$(CURDIR) SP_LIBS_WC="$(call orfs_libs,WC)" \
		SP_LIBS_BC="$(call orfs_libs,BC)" \
		sta -no_splash -exit $(CURDIR)/syn/time_joined.tcl | tee time_joined.log
	@grep -q '^joined: done' $(SYNTH_JOIN_DIR)/time_joined.log || \
		{ echo "synth-join: the timing script did not finish"; exit 1; }
	@echo "synth-join: worst slack per joined group"
	@grep -E '^joined: .*, (setup|hold) at ' $(SYNTH_JOIN_DIR)/time_joined.log | cut -d , -f 1-3
	@if grep -q -E '^joined: .*, slack -' $(SYNTH_JOIN_DIR)/time_joined.log; then \
		echo "synth-join: FAIL, negative slack in the groups above"; exit 1; fi

# Lay out one unit, or with no SP_TOP every layout of syn/layouts.txt one after the other, because
# the whole node does not fit in memory. Each layout has its own folder, named by the list's first
# column, and the table of every row comes last.
PNR_LIST = syn/layouts.txt
PNR_NAME ?= $(SP_TOP)
PNR_DIR = $(BUILD_DIR)/syn/$(PNR_NAME)_layout

pnr:
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
ifeq ($(SP_TOP),sp_node)
	@test -s $(PNR_LIST) || { echo "pnr: $(PNR_LIST) is missing"; exit 1; }
	@status=0; uncovered=0; folders=(); \
	while read -r name unit params; do \
	  if [ "$$name" = uncovered ]; then \
	    echo "pnr: not laid out: $$unit, $$params"; uncovered=1; continue; \
	  fi; \
	  echo "pnr: laying out $$name ($$unit $$params) at $$(date +%H:%M)"; \
	  $(MAKE) --no-print-directory pnr SP_TOP=$$unit PNR_NAME=$$name SP_TOP_PARAMS="$$params" || status=1; \
	  folders+=($(BUILD_DIR)/syn/$${name}_layout); \
	done < <(sed -e 's/#.*//' -e '/^[[:space:]]*$$/d' $(PNR_LIST)); \
	echo "pnr: every layout of $(PNR_LIST)"; \
	scripts/pnr_report.sh "$${folders[@]}" || status=1; \
	if [ $$uncovered = 1 ]; then \
	  echo "pnr: FAIL, the logic listed as not laid out above has no layout"; status=1; \
	fi; \
	exit $$status
else
	@mkdir -p $(PNR_DIR)
	@echo 'make pnr SP_TOP=$(SP_TOP)$(if $(SP_TOP_PARAMS), SP_TOP_PARAMS="$(SP_TOP_PARAMS)")$(if $(filter-out $(SP_TOP),$(PNR_NAME)), PNR_NAME=$(PNR_NAME))' \
		> $(PNR_DIR)/make_target
	cd $(PNR_DIR) && $(MAKE) $(ORFS_FLAGS) SP_SIZE=layout
	scripts/pnr_report.sh $(PNR_DIR)
endif

clean:
	rm -rf $(BUILD_DIR)
