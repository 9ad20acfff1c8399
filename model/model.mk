# Murphi models checked with rumur

RUMUR ?= rumur
RUMUR_FLAGS := --threads 2 --value-type int16_t --deadlock-detection stuck
MODEL_CC ?= gcc
MODEL_CFLAGS := -std=c11 -O2 -mcx16
MODEL_TIMEOUT ?= 600
# Address space of one verifier in KiB
MODEL_MEMORY ?= 4194304

# The full-size run is left out of make model, which keeps to the short runs
MODEL_TARGETS := model-protocol model-pipeline

# Show progress from a shell loop, because mawk reads a pipe in large blocks
# and would hold every line until the verifier ends.
show_progress = lines=0; while IFS= read -r line; do \
	case "$$line" in *"states explored"*) lines=$$((lines + 1)); \
	[ $$((lines % 100)) -ne 0 ] || echo "$(1): $$line";; esac; done

# Protocol model runs, each a list of constant overrides
PROTOCOL_DIR ?= $(BUILD_DIR)/protocol
PROTOCOL_PLAIN := MODEL_CORES=false DIR_ERRORS=false FILTER_ERRORS=false

protocol_ring_nodes := NUM_CACHE=4 NUM_ADDR=1 IO_ENABLED=false FILTER_EVICTIONS=false \
	$(PROTOCOL_PLAIN)
protocol_ring_evict := NUM_CACHE=3 NUM_ADDR=1 IO_ENABLED=false $(PROTOCOL_PLAIN)
protocol_ring_io := NUM_CACHE=2 NUM_ADDR=1 $(PROTOCOL_PLAIN)
protocol_ring_lines := NUM_CACHE=1 NUM_ADDR=2 FILTER_EVICTIONS=false DIR_ERRORS=false \
	FILTER_ERRORS=false
protocol_ring_errors := NUM_CACHE=2 NUM_ADDR=1
# The liveness check after the search ran past 600 s on a loaded machine
protocol_ring_errors_TIMEOUT := 1800
protocol_standalone := NUM_CACHE=1 NUM_ADDR=2 STANDALONE=true FILTER_EVICTIONS=false \
	$(PROTOCOL_PLAIN)

# Base protocol at the full size, with three hours and 6 GiB
# Pointers are stored in 48 bits, which holds for x86-64 with 4-level paging.
# Pass a wider PROTOCOL_POINTER_BITS on a host with 5-level paging.
PROTOCOL_POINTER_BITS ?= 48
PROTOCOL_FULL_FLAGS := --threads 4 --pointer-bits $(PROTOCOL_POINTER_BITS) \
	--symmetry-reduction heuristic
protocol_full := NUM_CACHE=4 NUM_ADDR=2 IO_ENABLED=true FILTER_EVICTIONS=false $(PROTOCOL_PLAIN)
protocol_full_TIMEOUT := 10800
protocol_full_MEMORY := 6291456
protocol_full_FLAGS := $(PROTOCOL_FULL_FLAGS)
protocol_full_no_io := NUM_CACHE=4 NUM_ADDR=2 IO_ENABLED=false FILTER_EVICTIONS=false \
	$(PROTOCOL_PLAIN)
protocol_full_no_io_TIMEOUT := 10800
protocol_full_no_io_MEMORY := 6291456
protocol_full_no_io_FLAGS := $(PROTOCOL_FULL_FLAGS)

# Base protocol with the I/O agent at one line, to show the growth with nodes
protocol_io_nodes2 := NUM_CACHE=2 NUM_ADDR=1 IO_ENABLED=true FILTER_EVICTIONS=false \
	$(PROTOCOL_PLAIN)
protocol_io_nodes3 := NUM_CACHE=3 NUM_ADDR=1 IO_ENABLED=true FILTER_EVICTIONS=false \
	$(PROTOCOL_PLAIN)
protocol_io_nodes3_TIMEOUT := 1800

# Runs with one fix switched off must find its counterexample
protocol_cx_clean_victim := $(protocol_ring_lines) FIX_CLEAN_VICTIM=false
protocol_cx_clean_victim_EXPECT := filter is a superset of the holders
protocol_cx_standalone_wait := NUM_CACHE=1 NUM_ADDR=1 STANDALONE=true FILTER_EVICTIONS=false \
	IO_ENABLED=false $(PROTOCOL_PLAIN) FIX_STANDALONE_WAIT=false
protocol_cx_standalone_wait_EXPECT := grant carries stale data
protocol_cx_comp := NUM_CACHE=2 NUM_ADDR=1 FILTER_EVICTIONS=false $(PROTOCOL_PLAIN) FIX_COMP=false
protocol_cx_comp_EXPECT := every copy holds the latest value
protocol_cx_dir_error := NUM_CACHE=2 NUM_ADDR=1 IO_ENABLED=false MODEL_CORES=false \
	FILTER_ERRORS=false FILTER_EVICTIONS=false FIX_DIR_ERROR=false
protocol_cx_dir_error_EXPECT := one writer or many readers\|filter is a superset of the holders
protocol_cx_present_wait := NUM_CACHE=2 NUM_ADDR=1 IO_ENABLED=false MODEL_CORES=false \
	FILTER_ERRORS=false FILTER_EVICTIONS=false FIX_PRESENT_WAIT=false
protocol_cx_present_wait_EXPECT := filter is a superset of the holders

PROTOCOL_RUNS := ring_nodes ring_evict ring_io ring_lines ring_errors standalone
PROTOCOL_COUNTEREXAMPLES := cx_clean_victim cx_standalone_wait cx_comp cx_dir_error \
	cx_present_wait
PROTOCOL_FULL_RUNS := full full_no_io
PROTOCOL_SCALE_RUNS := io_nodes2 io_nodes3

.PHONY: model-protocol model-full model-full-no-io model-scale \
	$(addprefix protocol-,$(PROTOCOL_RUNS) $(PROTOCOL_COUNTEREXAMPLES) $(PROTOCOL_FULL_RUNS) \
		$(PROTOCOL_SCALE_RUNS))

model-protocol: $(addprefix protocol-,$(PROTOCOL_COUNTEREXAMPLES) $(PROTOCOL_RUNS))

model-full: protocol-full

model-full-no-io: protocol-full_no_io

model-scale: $(addprefix protocol-,$(PROTOCOL_SCALE_RUNS))

# Write the run's copy of the model, generate and build its verifier, then
# run it. The verifier prints every 10,000 states, so only every 100th line
# is shown.
$(addprefix protocol-,$(PROTOCOL_RUNS) $(PROTOCOL_COUNTEREXAMPLES) $(PROTOCOL_FULL_RUNS) \
		$(PROTOCOL_SCALE_RUNS)): protocol-%: model/sp_protocol.m
	@test -n "$(protocol_$*)" || { echo "FAIL model_$*: no such run"; exit 1; }
	@mkdir -p $(PROTOCOL_DIR)
	@echo "model_$*: $(strip $(protocol_$*))"
	@sed $(foreach kv,$(protocol_$*),-e 's/^\( *$(firstword $(subst =, ,$(kv))):\).*/\1 $(lastword $(subst =, ,$(kv)));/') \
		$< > $(PROTOCOL_DIR)/$*.m
	@$(RUMUR) $(RUMUR_FLAGS) $(protocol_$*_FLAGS) --output $(PROTOCOL_DIR)/$*.c $(PROTOCOL_DIR)/$*.m
	@$(MODEL_CC) $(MODEL_CFLAGS) -o $(PROTOCOL_DIR)/$* $(PROTOCOL_DIR)/$*.c -lpthread
	@start=$$(date +%s); \
	( ulimit -v $(or $(protocol_$*_MEMORY),$(MODEL_MEMORY)); \
	  exec timeout $(or $(protocol_$*_TIMEOUT),$(MODEL_TIMEOUT)) \
		stdbuf -oL $(PROTOCOL_DIR)/$* ) 2>&1 | \
		tee $(PROTOCOL_DIR)/$*.log | \
		{ $(call show_progress,model_$*); }; \
	status=$${PIPESTATUS[0]}; seconds=$$(( $$(date +%s) - start )); \
	summary=$$(grep -o '[0-9]* states, [0-9]* rules fired' $(PROTOCOL_DIR)/$*.log); \
	expect="$(protocol_$*_EXPECT)"; \
	if [ -n "$$expect" ]; then \
		if grep -q "$$expect" $(PROTOCOL_DIR)/$*.log; then \
			echo "PASS model_$*: found '$$expect' ($$summary, $$seconds s)"; \
		else \
			echo "FAIL model_$*: expected '$$expect' was not found"; exit 1; \
		fi; \
	elif [ $$status -eq 0 ] && grep -q 'No error found' $(PROTOCOL_DIR)/$*.log; then \
		echo "PASS model_$*: $$summary, $$seconds s"; \
	else \
		reason=$$(grep -m1 -A2 'error trace for' $(PROTOCOL_DIR)/$*.log | tail -1 | sed 's/^\s*//'); \
		if grep -q 'out of memory' $(PROTOCOL_DIR)/$*.log; then \
			reason="out of memory at $(or $(protocol_$*_MEMORY),$(MODEL_MEMORY)) KiB after $$seconds s"; \
		fi; \
		reached=$$(grep 'states explored' $(PROTOCOL_DIR)/$*.log | tail -1 | sed 's/^\s*//'); \
		echo "FAIL model_$*: $${reason:-verifier exit $$status after $$seconds s}"; \
		if [ -n "$$reached" ]; then echo "model_$*: last progress: $$reached"; fi; \
		exit 1; \
	fi

# Home pipeline model runs, each a list of constant overrides
PIPELINE_DIR := $(BUILD_DIR)/pipeline

pipeline_one_line := ADDRS=1
pipeline_two_lines := ADDRS=2 RSP_CHAN=2 RESERVE=false STORE_ADDRS=0 UNIQUE=false

# Runs with one stall switched off must find its counterexample
pipeline_cx_set_stall := ADDRS=1 SET_STALL=false
pipeline_cx_set_stall_EXPECT := filter is a superset of holders
pipeline_cx_wb_stall := ADDRS=1 WB_STALL=false
pipeline_cx_wb_stall_EXPECT := no writeback slot beside a tracker

PIPELINE_RUNS := one_line two_lines
PIPELINE_COUNTEREXAMPLES := cx_set_stall cx_wb_stall

.PHONY: model-pipeline $(addprefix pipeline-,$(PIPELINE_RUNS) $(PIPELINE_COUNTEREXAMPLES))

model-pipeline: $(addprefix pipeline-,$(PIPELINE_COUNTEREXAMPLES) $(PIPELINE_RUNS))

# A static pattern rule, because make skips implicit rules for phony targets
$(addprefix pipeline-,$(PIPELINE_RUNS) $(PIPELINE_COUNTEREXAMPLES)): pipeline-%: \
		model/sp_home_pipeline.m
	@test -n "$(pipeline_$*)" || { echo "FAIL pipeline_$*: no such run"; exit 1; }
	@mkdir -p $(PIPELINE_DIR)
	@echo "pipeline_$*: $(strip $(pipeline_$*))"
	@sed $(foreach kv,$(pipeline_$*),-e 's/^\( *$(firstword $(subst =, ,$(kv))):\).*/\1 $(lastword $(subst =, ,$(kv)));/') \
		$< > $(PIPELINE_DIR)/$*.m
	@$(RUMUR) $(RUMUR_FLAGS) --output $(PIPELINE_DIR)/$*.c $(PIPELINE_DIR)/$*.m
	@$(MODEL_CC) $(MODEL_CFLAGS) -o $(PIPELINE_DIR)/$* $(PIPELINE_DIR)/$*.c -lpthread
	@start=$$(date +%s); \
	timeout $(MODEL_TIMEOUT) stdbuf -oL $(PIPELINE_DIR)/$* 2>&1 | tee $(PIPELINE_DIR)/$*.log | \
		{ $(call show_progress,pipeline_$*); }; \
	status=$${PIPESTATUS[0]}; seconds=$$(( $$(date +%s) - start )); \
	summary=$$(grep -o '[0-9]* states, [0-9]* rules fired' $(PIPELINE_DIR)/$*.log); \
	expect="$(pipeline_$*_EXPECT)"; \
	if [ -n "$$expect" ]; then \
		if grep -q "$$expect" $(PIPELINE_DIR)/$*.log; then \
			echo "PASS pipeline_$*: found '$$expect' ($$summary, $$seconds s)"; \
		else \
			echo "FAIL pipeline_$*: expected '$$expect' was not found"; exit 1; \
		fi; \
	elif [ $$status -eq 0 ] && grep -q 'No error found' $(PIPELINE_DIR)/$*.log; then \
		echo "PASS pipeline_$*: $$summary, $$seconds s"; \
	else \
		reason=$$(grep -m1 -A2 'error trace for' $(PIPELINE_DIR)/$*.log | tail -1 | sed 's/^\s*//'); \
		echo "FAIL pipeline_$*: $${reason:-verifier exit $$status after $$seconds s}"; exit 1; \
	fi
