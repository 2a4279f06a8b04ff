# Atomics unit tests: the ALU against the RISC-V AMO definitions, and the unit
ATOMIC_ALU_SOURCES := rtl/sp_lsu_pkg.sv rtl/sp_atomic_alu.sv dv/unit/atomic/tb_atomic_alu.sv

TESTS += unit_atomic_alu

build/unit_atomic_alu/Vtb_atomic_alu: $(ATOMIC_ALU_SOURCES) dv/unit/atomic/amo_ref.svh $(VLT_WAIVERS)
	@mkdir -p $(@D)
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) --Mdir $(@D) -o Vtb_atomic_alu -Idv/unit/atomic \
	  --top-module tb_atomic_alu $(ATOMIC_ALU_SOURCES)

TEST_NEEDS_unit_atomic_alu :=
run-unit_atomic_alu: build/unit_atomic_alu/Vtb_atomic_alu
	$< $(VERILATOR_RUN_FLAGS) +seed=$(SEED)

# The unit against models of its neighbours, one run per test, with the
# shortest and the longest legal hold window for the random run
ATOMIC_SOURCES := rtl/sp_lsu_pkg.sv rtl/sp_atomic_resv.sv rtl/sp_atomic.sv \
                  dv/unit/atomic/tb_atomic.sv
ATOMIC_TESTS := basic fetch lrsc hold flush fault refused random

TESTS += $(ATOMIC_TESTS:%=unit_atomic_%) unit_atomic_short_random unit_atomic_long_hold
TEST_PREREQS += build/unit_atomic/Vtb_atomic build/unit_atomic_short/Vtb_atomic \
                build/unit_atomic_long/Vtb_atomic

build/unit_atomic/Vtb_atomic: $(ATOMIC_SOURCES) dv/unit/atomic/amo_ref.svh $(VLT_WAIVERS)
	@mkdir -p $(@D)
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) --Mdir $(@D) -o Vtb_atomic -Idv/unit/atomic \
	  --top-module tb_atomic -GHOLD_CYCLES=64 $(ATOMIC_SOURCES)

build/unit_atomic_short/Vtb_atomic: $(ATOMIC_SOURCES) dv/unit/atomic/amo_ref.svh $(VLT_WAIVERS)
	@mkdir -p $(@D)
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) --Mdir $(@D) -o Vtb_atomic -Idv/unit/atomic \
	  --top-module tb_atomic -GHOLD_CYCLES=16 $(ATOMIC_SOURCES)

build/unit_atomic_long/Vtb_atomic: $(ATOMIC_SOURCES) dv/unit/atomic/amo_ref.svh $(VLT_WAIVERS)
	@mkdir -p $(@D)
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) --Mdir $(@D) -o Vtb_atomic -Idv/unit/atomic \
	  --top-module tb_atomic -GHOLD_CYCLES=256 $(ATOMIC_SOURCES)

$(foreach test,$(ATOMIC_TESTS),$(eval TEST_NEEDS_unit_atomic_$(test) := build/unit_atomic/Vtb_atomic))
TEST_NEEDS_unit_atomic_short_random := build/unit_atomic_short/Vtb_atomic
TEST_NEEDS_unit_atomic_long_hold := build/unit_atomic_long/Vtb_atomic

run-unit_atomic_%: build/unit_atomic/Vtb_atomic
	$< $(VERILATOR_RUN_FLAGS) +seed=$(SEED) +test=$*

run-unit_atomic_short_random: build/unit_atomic_short/Vtb_atomic
	$< $(VERILATOR_RUN_FLAGS) +seed=$(SEED) +test=random

run-unit_atomic_long_hold: build/unit_atomic_long/Vtb_atomic
	$< $(VERILATOR_RUN_FLAGS) +seed=$(SEED) +test=hold
