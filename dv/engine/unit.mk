# Coherence engine tests

ENGINE_TESTS := engine_basic engine_random engine_random_layout engine_test_enable

# Every engine test runs the one testbench, with the test and seed on the command line
$(foreach t,$(ENGINE_TESTS),$(eval $(t)_TOP := tb_engine))
$(foreach t,$(ENGINE_TESTS),$(eval $(t)_FILES := -f dv/engine/engine.f))
$(foreach t,$(ENGINE_TESTS),$(eval $(t)_ARGS := +test=$(t) +verilator+seed+1))
engine_random_layout_FLAGS := -GSIZE=1

VERILATOR_TESTS += $(ENGINE_TESTS)
TEST_TARGETS += $(ENGINE_TESTS)
MUTANT_TESTS += $(ENGINE_TESTS)
