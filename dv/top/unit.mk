# Top-level tests

TOP_TB_FILES := dv/top/sp_top_tb.vlt dv/top/sp_top_tb_pkg.sv dv/top/sp_top_core_bfm.sv \
	dv/top/sp_top_io_bfm.sv dv/top/sp_top_mem_model.sv dv/top/sp_top_link_model.sv dv/top/sp_top_tb.sv

# RAM probes and link faults of the error tests
TOP_TB_FILES := dv/top/sp_top_fault_pkg.sv dv/top/sp_top_ram_probe.sv $(TOP_TB_FILES)

# RAM watchers of the power tests
TOP_TB_FILES := dv/top/sp_top_ram_watch_pkg.sv dv/top/sp_top_ram_watch.sv $(TOP_TB_FILES)
# Probes on the entry and ring stop gate wrappers
TOP_TB_FILES += dv/top/sp_top_gate_probe.sv

# The register tests read the offsets from the C header
TOP_TB_FILES := dv/regs/regs_tb.vlt $(BUILD_DIR)/gen/sp_node_regs_pkg.sv $(TOP_TB_FILES)

# Probes bound into the snoop responder and the home agent
TOP_TB_FILES := $(TOP_TB_FILES) dv/top/sp_top_snoop_probe.sv dv/top/sp_top_home_probe.sv

# Probes of the cases that the coverage tests drive, ahead of the tests that read them
TOP_TB_FILES := dv/top/sp_top_cover_probe.sv $(TOP_TB_FILES)

TOP_BUILDS := top_ring top_sa perf_ring perf_sa

# Compile the run code of the test builds at -O1, because their tests run about seven times
# faster than at -O0, which more than pays for the longer compile. Split the functions and join
# the files into eight groups, so that each compiler process stays small whatever the job count.
TOP_CXX_OPT := OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1
TOP_OPT := --output-split-cfuncs 5000 --output-groups 8 -MAKEFLAGS "$(TOP_CXX_OPT)"

# Keep the full-size and coverage builds at -O0 with a group per job, as they were measured
PERF_CXX_OPT := OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O1
PERF_OPT := --output-split-cfuncs 5000 -MAKEFLAGS "$(PERF_CXX_OPT)"
ifeq ($(COVERAGE),1)
TOP_CXX_OPT := $(PERF_CXX_OPT)
TOP_OPT := $(PERF_OPT)
endif

# Four nodes on one ring, layout size
top_ring_TOP := sp_top_tb
top_ring_FILES := -f rtl/sp_node_ring.f $(TOP_TB_FILES)
top_ring_FLAGS := -Idv/top -GNODES=4 -GRING_EN=1 -GLAYOUT=1 $(TOP_OPT)

# One standalone node, layout size
top_sa_TOP := sp_top_tb
top_sa_FILES := -f rtl/sp_node_standalone.f $(TOP_TB_FILES)
top_sa_FLAGS := -Idv/top -GNODES=1 -GRING_EN=0 -GLAYOUT=1 $(TOP_OPT)

# Full size for the figures, one node of each build with its ring links idle
perf_ring_TOP := sp_top_tb
perf_ring_FILES := -f rtl/sp_node_ring.f $(TOP_TB_FILES)
perf_ring_FLAGS := -Idv/top -GNODES=1 -GRING_EN=1 -GLAYOUT=0

perf_sa_TOP := sp_top_tb
perf_sa_FILES := -f rtl/sp_node_standalone.f $(TOP_TB_FILES)
perf_sa_FLAGS := -Idv/top -GNODES=1 -GRING_EN=0 -GLAYOUT=0

# Tests of the four-node ring
TOP_RING_TESTS := top_remote_read top_local_read top_read_hit top_read_unique top_bank_multi \
	top_random top_random_seed2 top_reset top_illegal_opcode top_memory_errors top_wb_reread \
	top_remote_dirty_read top_core_snoop top_upgrade_cross top_hot_lines top_core_wb_snoop \
	top_clean_victim_core top_io_basic top_io_partial_shared top_io_posted_order top_store_stream

# Snoop handler tests on the four-node ring
TOP_SNOOP_TESTS := top_snp_shared_rows top_snp_inv_rows top_snp_lost_victim top_snp_wb_buffer \
	top_snp_held_fill top_snp_upgrade_cross top_snp_backoff top_snp_before_fill \
	top_snp_backinv_upgrade top_snp_core_wb_race top_snp_wb_credits top_snp_wb_overtake \
	top_snp_set_evict top_snp_random top_snp_random_seed2 top_snp_reset top_retry_starvation \
	top_random_footprint top_snp_wb_full top_snp_worker_slot
TOP_RING_TESTS += $(TOP_SNOOP_TESTS)
$(foreach t,$(TOP_SNOOP_TESTS),$(eval $(t)_TIMEOUT := 2400))

# Tests of the standalone node
TOP_SA_TESTS := top_sa_local_read top_sa_read_hit top_sa_read_unique top_sa_bank_multi \
	top_sa_random top_sa_reset top_sa_memory_errors top_sa_wb_reread top_sa_core_snoop \
	top_sa_core_wb_snoop top_sa_io_basic top_sa_store_stream

TOP_RING_TESTS += top_regs
# Tests of the I/O port
TOP_RING_TESTS += top_io_read_rows top_io_write_rows top_io_owned_partial top_io_partial_sharers \
	top_io_posted_rounds top_io_retry top_io_bursts top_io_axi_special top_io_poison \
	top_io_random top_io_random_seed2 top_io_reset
# The burst test runs for about 850 s on a loaded machine, so it gets the long wall-clock limit
top_io_bursts_TIMEOUT := 2400
TOP_SA_TESTS += top_sa_io_read_rows top_sa_io_write_rows top_sa_io_bursts top_sa_io_axi_special \
	top_sa_io_poison top_sa_io_random top_sa_io_reset
TOP_SA_TESTS += top_sa_snp_init
TOP_SA_TESTS += top_sa_snp_shared_reads

# Writes of several AXI IDs racing on one line and its neighbours
TOP_SA_TESTS += top_sa_io_id_race
TOP_RING_TESTS += top_io_id_race
top_io_id_race_TIMEOUT := 2400

# Power manager, way shutdown and clock gate tests
TOP_POWER_TESTS := power_regs power_handshake power_arbiter way_shutdown way_shutdown_victim \
	cache_off_traffic power_reset gate_idle
TOP_POWER_RING_TESTS := $(addprefix top_,$(TOP_POWER_TESTS))
TOP_POWER_SA_TESTS := $(addprefix top_sa_,$(TOP_POWER_TESTS))
TOP_RING_TESTS += $(TOP_POWER_RING_TESTS)
TOP_SA_TESTS += $(TOP_POWER_SA_TESTS)
$(foreach t,$(TOP_POWER_RING_TESTS),$(eval $(t)_TIMEOUT := 2400))
# Entry and ring stop gate idle counts, and power register writes during sequences. The ring stop
# gate probe is compiled only where the file list has the ring stop.
top_ring_FLAGS += +define+SP_TOP_RING_BUILD
perf_ring_FLAGS += +define+SP_TOP_RING_BUILD
TOP_RING_TESTS += top_entry_gate_idle top_power_write_sequence
TOP_SA_TESTS += top_sa_entry_gate_idle top_sa_power_write_sequence
top_entry_gate_idle_TIMEOUT := 2400
top_power_write_sequence_TIMEOUT := 2400
# WAY_ENABLE moved between disjoint single groups under miss traffic
TOP_RING_TESTS += top_way_disjoint
TOP_SA_TESTS += top_sa_way_disjoint
# Error tests
TOP_RING_TESTS += top_err_poison top_err_data_ue top_err_dir_ue top_err_filter_ue top_err_tag_ue \
	top_err_corrected top_err_mem_write top_err_same_cycle top_err_protocol
TOP_SA_TESTS += top_sa_err_poison top_sa_err_data_ue top_sa_err_dir_ue top_sa_err_tag_ue \
	top_sa_err_corrected top_sa_err_mem_write top_sa_err_same_cycle top_sa_err_protocol
# Poisoned lines written back and snooped from the cores
TOP_RING_TESTS += top_poison_core_wb top_poison_snoop
TOP_SA_TESTS += top_sa_poison_core_wb top_sa_poison_snoop
# I/O partial writes to lines held poisoned in memory or by an owner on another die
TOP_RING_TESTS += top_io_poison_partial top_io_poison_partial_owned
TOP_SA_TESTS += top_sa_io_poison_partial
# Snoop-class messages that are not snoops, at a node whose cache is off
TOP_RING_TESTS += top_err_snoop_off
# Directory error on a line shared with another die
TOP_RING_TESTS += top_dir_error_shared
top_err_snoop_off_TIMEOUT := 2400
# RAM shutdown while the cache is off
TOP_RING_TESTS += top_cache_off_rams
TOP_SA_TESTS += top_sa_cache_off_rams
top_cache_off_rams_TIMEOUT := 2400

$(foreach t,$(TOP_RING_TESTS),$(eval $(t)_BUILD := top_ring))
$(foreach t,$(TOP_SA_TESTS),$(eval $(t)_BUILD := top_sa))
$(foreach t,$(TOP_RING_TESTS) $(TOP_SA_TESTS),$(eval $(t)_ARGS := +test=$(t) +seed=1 +verilator+seed+1))

top_random_seed2_ARGS := +test=top_random_seed2 +seed=2 +verilator+seed+2
top_io_random_seed2_ARGS := +test=top_io_random_seed2 +seed=2 +verilator+seed+2
top_snp_random_seed2_ARGS := +test=top_snp_random_seed2 +seed=2 +verilator+seed+2

# Figures
perf_hit_latency_BUILD := perf_ring
perf_sa_hit_latency_BUILD := perf_sa
perf_stream_BUILD := perf_ring
TOP_PERF_TESTS := perf_hit_latency perf_sa_hit_latency perf_stream
perf_io_bandwidth_BUILD := perf_ring
perf_sa_io_bandwidth_BUILD := perf_sa
TOP_PERF_TESTS += perf_io_bandwidth perf_sa_io_bandwidth
$(foreach t,$(TOP_PERF_TESTS),$(eval $(t)_ARGS := +test=$(t) +seed=1 +verilator+seed+1))
perf_stream_TIMEOUT := 1800

# Compile the one-node full-size builds at -O0. At the default optimization the largest C++ file
# of perf_ring was still compiling after 100 minutes on a loaded machine.
perf_ring_FLAGS += $(PERF_OPT)
perf_sa_FLAGS += $(PERF_OPT)

# Four nodes at full size for the ring message and miss bandwidth figures
perf_complex_TOP := sp_top_tb
perf_complex_FILES := -f rtl/sp_node_ring.f $(TOP_TB_FILES)
perf_complex_FLAGS := -Idv/top -GNODES=4 -GRING_EN=1 -GLAYOUT=0 $(PERF_OPT)
TOP_BUILDS += perf_complex
perf_complex_FLAGS += +define+SP_TOP_RING_BUILD
PERF_COMPLEX_TESTS := perf_ring_messages perf_miss_bandwidth perf_miss_bandwidth_dirty
# On a machine of 8 cores and 24 GB this build did not finish: its 859 C++ files of about 3 MB
# each would take many hours to compile at -O0. PERF_COMPLEX=0 leaves it out of make perf, and
# its tests then fail as not built.
PERF_COMPLEX ?= 1
PERF_NOT_BUILT := $(if $(filter 0,$(PERF_COMPLEX)),$(PERF_COMPLEX_TESTS))
$(foreach t,$(PERF_COMPLEX_TESTS),$(eval $(t)_BUILD := perf_complex))
$(foreach t,$(PERF_COMPLEX_TESTS),$(eval $(t)_TIMEOUT := 7200))
$(foreach t,$(PERF_COMPLEX_TESTS),$(eval $(t)_ARGS := +test=$(t) +seed=1 +verilator+seed+1))
# The same workloads on the four-node build of the tests, at layout size (two banks of 256 KiB
# and 16 miss trackers a node), which builds here where perf_complex does not
PERF_LAYOUT_TESTS := perf_miss_bandwidth_layout perf_miss_bandwidth_dirty_layout
$(foreach t,$(PERF_LAYOUT_TESTS),$(eval $(t)_ARGS := +test=$(t:_layout=) +seed=1 +verilator+seed+1))
# Ring messages at a steered share of stores among the cores' loads and stores
RING_STORE_SHARES := 0 10 25 49
PERF_RING_SHARE_TESTS := $(foreach p,$(RING_STORE_SHARES),perf_ring_messages_stores$(p)_layout)
$(foreach p,$(RING_STORE_SHARES),$(eval perf_ring_messages_stores$(p)_layout_ARGS := \
	+test=perf_ring_messages +stores=$(p) +seed=1 +verilator+seed+1))
PERF_LAYOUT_TESTS += $(PERF_RING_SHARE_TESTS)
$(foreach t,$(PERF_LAYOUT_TESTS),$(eval $(t)_BUILD := top_ring))
$(foreach t,$(PERF_LAYOUT_TESTS),$(eval $(t)_TIMEOUT := 7200))
TOP_PERF_TESTS += $(PERF_LAYOUT_TESTS)
# The I/O streams on the layout-size test builds
PERF_IO_LAYOUT_TESTS := perf_io_bandwidth_layout perf_sa_io_bandwidth_layout
perf_io_bandwidth_layout_BUILD := top_ring
perf_sa_io_bandwidth_layout_BUILD := top_sa
$(foreach t,$(PERF_IO_LAYOUT_TESTS),$(eval $(t)_ARGS := +test=$(t:_layout=) +seed=1 +verilator+seed+1))
TOP_PERF_TESTS += $(PERF_IO_LAYOUT_TESTS)
# Miss bandwidth of one standalone node at full size
PERF_SA_MISS_TESTS := perf_sa_miss_bandwidth perf_sa_miss_bandwidth_dirty
$(foreach t,$(PERF_SA_MISS_TESTS),$(eval $(t)_BUILD := perf_sa))
$(foreach t,$(PERF_SA_MISS_TESTS),$(eval $(t)_TIMEOUT := 7200))
$(foreach t,$(PERF_SA_MISS_TESTS),$(eval $(t)_ARGS := +test=$(t) +seed=1 +verilator+seed+1))
TOP_PERF_TESTS += $(PERF_SA_MISS_TESTS)
# The same on the standalone build of the tests, 16 miss trackers
PERF_SA_MISS_LAYOUT_TESTS := $(addsuffix _layout,$(PERF_SA_MISS_TESTS))
$(foreach t,$(PERF_SA_MISS_LAYOUT_TESTS),$(eval $(t)_BUILD := top_sa))
$(foreach t,$(PERF_SA_MISS_LAYOUT_TESTS),$(eval $(t)_TIMEOUT := 7200))
$(foreach t,$(PERF_SA_MISS_LAYOUT_TESTS),$(eval $(t)_ARGS := +test=$(t:_layout=) +seed=1 +verilator+seed+1))
TOP_PERF_TESTS += $(PERF_SA_MISS_LAYOUT_TESTS)
perf_gating_BUILD := perf_ring
perf_gating_ARGS := +test=perf_gating +seed=1 +verilator+seed+1
TOP_PERF_TESTS += $(PERF_COMPLEX_TESTS) perf_gating

# Flops behind each clock gate, for the gating figure and the specification. The figure is
# taken only when the counts that the testbench carries match the elaborated design.
.PHONY: gate_flops
gate_flops:
	@$(BUILD_QUEUE) scripts/gate_flops.sh $(if $(GATE_FLOPS_UPDATE),--update)
perf_gating: gate_flops

# Each build is compiled once and its tests run that binary with +test and +seed, so a test
# names its build in <test>_BUILD instead of listing sources of its own. Under a make with a job
# server, Verilator started its compile make without -j, which then took the job slots of the make
# above it instead of TOP_JOBS and ran the machine out of memory, so MAKEFLAGS is cleared for it.
# BUILD_QUEUE, when set, goes in front of each build and of make gate_flops, for example a
# command that waits for free memory on a shared machine.
BUILD_QUEUE ?=

# A build with TOP_COMPILE_APART set runs Verilator without its own compile step and then the
# compile make, so that the memory that Verilator holds is free before the compiler starts.
top_verilator_flags = $(if $(TOP_COMPILE_APART),$(filter-out --binary,$(VERILATOR_FLAGS)) --main --exe,\
	$(VERILATOR_FLAGS))
top_compile = $(if $(TOP_COMPILE_APART),&& { started=$$(date +%s); \
	MAKEFLAGS= $(MAKE) -C $(1) -f V$(2).mk -j $(VERILATOR_JOBS) $(TOP_CXX_OPT) && \
	echo "compile: $$(( $$(date +%s) - started )) s on $(VERILATOR_JOBS) jobs"; })

define top_build
.PHONY: $(1)_build
$(1)_build:
	@mkdir -p $(BUILD_DIR)/test/$(1)
	@echo "build $(1)"
	@{ MAKEFLAGS= $(BUILD_QUEUE) $(VERILATOR) $$(top_verilator_flags) $$($(1)_FLAGS) --top-module $$($(1)_TOP) \
		-Mdir $(BUILD_DIR)/test/$(1)/obj -o sim $$($(1)_FILES) \
		$$(call top_compile,$(BUILD_DIR)/test/$(1)/obj,$$($(1)_TOP)); } \
		> $(BUILD_DIR)/test/$(1)/build.log 2>&1 || { \
		grep -E "^%Error" $(BUILD_DIR)/test/$(1)/build.log | head -n 20; \
		rm -f $(BUILD_DIR)/test/$(1)/obj/sim; }
endef

define top_test
.PHONY: $(1)
$(1): $$($(1)_BUILD)_build
	@mkdir -p $(BUILD_DIR)/test/$(1)
	@if [ -x $(BUILD_DIR)/test/$$($(1)_BUILD)/obj/sim ]; then \
		scripts/run_test.sh $(1) $$(call test_limit,$(1)) \
			$(BUILD_DIR)/test/$$($(1)_BUILD)/obj/sim $(SIM_FLAGS) $$($(1)_ARGS); \
	else \
		echo "FAIL $(1): build error" | tee $(BUILD_DIR)/test/$(1)/result; exit 1; \
	fi
endef

$(foreach b,$(TOP_BUILDS),$(eval $(call top_build,$(b))))

# Verilator jobs of each top-level build. A compiler process of the four-node build takes up to
# 2 GB beside Verilator at 3.1 GB, and no process of the standalone build takes more than 1 GB, so
# four jobs each let the two compile side by side in about 16 GB. The full-size builds have not
# been measured since the tests moved into classes and keep two jobs.
TOP_JOBS ?= 4
PERF_JOBS ?= 2
$(addsuffix _build,$(TOP_BUILDS)): VERILATOR_JOBS = $(TOP_JOBS)
$(addsuffix _build,$(filter perf_%,$(TOP_BUILDS))): VERILATOR_JOBS = $(PERF_JOBS)
$(addsuffix _build,$(TOP_BUILDS)): $(BUILD_DIR)/gen/sp_node_regs_pkg.sv
$(foreach t,$(filter-out $(PERF_NOT_BUILT),$(TOP_RING_TESTS) $(TOP_SA_TESTS) $(TOP_PERF_TESTS)),\
	$(eval $(call top_test,$(t))))

define perf_not_built
.PHONY: $(1)
$(1):
	@mkdir -p $(BUILD_DIR)/test/$(1)
	@echo "FAIL $(1): perf_complex not built (PERF_COMPLEX=0)" | tee $(BUILD_DIR)/test/$(1)/result; \
		exit 1
endef

$(foreach t,$(PERF_NOT_BUILT),$(eval $(call perf_not_built,$(t))))

TEST_TARGETS += $(TOP_RING_TESTS) $(TOP_SA_TESTS)
PERF_TARGETS += $(TOP_PERF_TESTS)

# Cases that the coverage run had not reached: errors found by a snoop's lookup, a full bank
# response queue, and dirty victims that fill the writeback buffer
COVER_SA_TESTS := top_sa_snp_errors top_sa_rsp_queue_full top_sa_dirty_victim_burst
$(foreach t,$(COVER_SA_TESTS),$(eval $(t)_BUILD := top_sa))
$(foreach t,$(COVER_SA_TESTS),$(eval $(t)_ARGS := +test=$(t) +seed=1 +verilator+seed+1))
$(foreach t,$(COVER_SA_TESTS),$(eval $(call top_test,$(t))))
TOP_SA_TESTS += $(COVER_SA_TESTS)
TEST_TARGETS += $(COVER_SA_TESTS)

# Races at the home agent: WBs against rereads and snoops, response bursts, partial I/O merges and
# one filter set under load
HOME_RACE_TESTS := wb_reread wb_snoop rsp_burst io_merge
HOME_RACE_RING_TESTS := $(addprefix top_home_race_,$(HOME_RACE_TESTS) filter_set)
HOME_RACE_SA_TESTS := $(addprefix top_sa_home_race_,$(HOME_RACE_TESTS))
$(foreach t,$(HOME_RACE_RING_TESTS),$(eval $(t)_BUILD := top_ring))
$(foreach t,$(HOME_RACE_SA_TESTS),$(eval $(t)_BUILD := top_sa))
$(foreach t,$(HOME_RACE_RING_TESTS) $(HOME_RACE_SA_TESTS),\
	$(eval $(t)_ARGS := +test=$(t) +seed=1 +verilator+seed+1))
$(foreach t,$(HOME_RACE_RING_TESTS),$(eval $(t)_TIMEOUT := 2400))
$(foreach t,$(HOME_RACE_RING_TESTS) $(HOME_RACE_SA_TESTS),$(eval $(call top_test,$(t))))
TOP_RING_TESTS += $(HOME_RACE_RING_TESTS)
TOP_SA_TESTS += $(HOME_RACE_SA_TESTS)
TEST_TARGETS += $(HOME_RACE_RING_TESTS) $(HOME_RACE_SA_TESTS)

# Shared-line and mixed traffic with test_enable holding every clock gate open
ENABLE_RING_TESTS := top_test_enable_shared top_test_enable_mixed
ENABLE_SA_TESTS := top_sa_test_enable_shared top_sa_test_enable_mixed
$(foreach t,$(ENABLE_RING_TESTS),$(eval $(t)_BUILD := top_ring))
$(foreach t,$(ENABLE_SA_TESTS),$(eval $(t)_BUILD := top_sa))
$(foreach t,$(ENABLE_RING_TESTS) $(ENABLE_SA_TESTS),\
	$(eval $(t)_ARGS := +test=$(t) +seed=1 +verilator+seed+1))
$(foreach t,$(ENABLE_RING_TESTS) $(ENABLE_SA_TESTS),$(eval $(call top_test,$(t))))
TOP_RING_TESTS += $(ENABLE_RING_TESTS)
TOP_SA_TESTS += $(ENABLE_SA_TESTS)
TEST_TARGETS += $(ENABLE_RING_TESTS) $(ENABLE_SA_TESTS)

# Data RAM sleep after a bank idles, and the hit that wakes it
SLEEP_RING_TESTS := top_data_sleep
SLEEP_SA_TESTS := top_sa_data_sleep
$(foreach t,$(SLEEP_RING_TESTS),$(eval $(t)_BUILD := top_ring))
$(foreach t,$(SLEEP_SA_TESTS),$(eval $(t)_BUILD := top_sa))
$(foreach t,$(SLEEP_RING_TESTS) $(SLEEP_SA_TESTS),\
	$(eval $(t)_ARGS := +test=$(t) +seed=1 +verilator+seed+1))
$(foreach t,$(SLEEP_RING_TESTS) $(SLEEP_SA_TESTS),$(eval $(call top_test,$(t))))
TOP_RING_TESTS += $(SLEEP_RING_TESTS)
TOP_SA_TESTS += $(SLEEP_SA_TESTS)
TEST_TARGETS += $(SLEEP_RING_TESTS) $(SLEEP_SA_TESTS)
