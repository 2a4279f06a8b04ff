# Atomics unit tests: the ALU against the RISC-V AMO definitions
ATOMIC_ALU_SOURCES := rtl/sp_lsu_pkg.sv rtl/sp_atomic_alu.sv dv/unit/atomic/tb_atomic_alu.sv

TESTS += unit_atomic_alu

build/unit_atomic_alu/Vtb_atomic_alu: $(ATOMIC_ALU_SOURCES) $(VLT_WAIVERS)
	@mkdir -p $(@D)
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) --Mdir $(@D) -o Vtb_atomic_alu \
	  --top-module tb_atomic_alu $(ATOMIC_ALU_SOURCES)

run-unit_atomic_alu: build/unit_atomic_alu/Vtb_atomic_alu
	$< $(VERILATOR_RUN_FLAGS) +seed=$(SEED)
