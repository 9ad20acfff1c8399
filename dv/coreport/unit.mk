# Core port tests

COREPORT_TESTS := coreport_basic coreport_crossbar coreport_snoop

# Every core port test runs the one testbench, with the test and seed on the command line
$(foreach t,$(COREPORT_TESTS),$(eval $(t)_TOP := tb_coreport))
$(foreach t,$(COREPORT_TESTS),$(eval $(t)_FILES := -f dv/coreport/coreport.f))
$(foreach t,$(COREPORT_TESTS),$(eval $(t)_ARGS := +test=$(t) +verilator+seed+1))
$(foreach t,$(COREPORT_TESTS),$(eval $(t)_OPT := $(QUICK_OPT)))

VERILATOR_TESTS += $(COREPORT_TESTS)
TEST_TARGETS += $(COREPORT_TESTS)
MUTANT_TESTS += $(COREPORT_TESTS)
