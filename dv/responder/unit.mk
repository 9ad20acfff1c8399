# Snoop responder test

snoop_responder_unit_TOP := tb_snoop_responder
snoop_responder_unit_FILES := rtl/pkg/sp_pkg.sv rtl/if/sp_msg_if.sv rtl/cache/sp_snoop_responder.sv \
	rtl/sva/sp_snoop_responder_checker.sv dv/responder/tb_snoop_responder.sv

RESPONDER_TESTS := snoop_responder_unit

VERILATOR_TESTS += $(RESPONDER_TESTS)
TEST_TARGETS += $(RESPONDER_TESTS)
MUTANT_TESTS += $(RESPONDER_TESTS)
