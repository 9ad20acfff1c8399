# Register block tests

REGS_HEADER := include/sp_node_regs.h
REGS_PKG := $(BUILD_DIR)/gen/sp_node_regs_pkg.sv

# The testbenches read the register offsets from the C header
$(REGS_PKG): $(REGS_HEADER) scripts/regs_pkg.sh
	@scripts/regs_pkg.sh $(REGS_HEADER) $@

REGS_SOURCES := dv/regs/regs_tb.vlt rtl/pkg/sp_pkg.sv -f rtl/regs/regs.f $(REGS_PKG) dv/regs/regs_apb_master.sv \
	dv/regs/tb_regs.sv

regs_unit_TOP := tb_regs
regs_unit_FILES := $(REGS_SOURCES)
regs_unit_FLAGS := -Idv/regs -GRING_EN=1 -GLAYOUT=0

regs_unit_layout_TOP := tb_regs
regs_unit_layout_FILES := $(REGS_SOURCES)
regs_unit_layout_FLAGS := -Idv/regs -GRING_EN=0 -GLAYOUT=1

REGS_TESTS := regs_unit regs_unit_layout
$(foreach t,$(REGS_TESTS),$(eval $(t)_OPT := $(QUICK_OPT)))

# The build, not only the run, needs the generated package
regs_unit regs_unit_layout regs_unit_build regs_unit_layout_build: $(REGS_PKG)

VERILATOR_TESTS += $(REGS_TESTS)
TEST_TARGETS += $(REGS_TESTS)
MUTANT_TESTS += $(REGS_TESTS)
