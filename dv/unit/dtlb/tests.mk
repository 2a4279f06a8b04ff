# DTLB unit tests: three lookup ports (two load pipes) and two (one load pipe)
DTLB_UNIT_SOURCES := rtl/sp_lsu_pkg.sv rtl/sp_dtlb.sv dv/unit/dtlb/tb_dtlb.sv

TESTS += unit_dtlb unit_dtlb_two_ports
TEST_PREREQS += build/unit_dtlb/Vtb_dtlb build/unit_dtlb_two_ports/Vtb_dtlb

build/unit_dtlb/Vtb_dtlb: $(DTLB_UNIT_SOURCES) $(VLT_WAIVERS)
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) --Mdir $(@D) -o Vtb_dtlb --top-module tb_dtlb \
	  -GPORTS=3 $(DTLB_UNIT_SOURCES)

build/unit_dtlb_two_ports/Vtb_dtlb: $(DTLB_UNIT_SOURCES) $(VLT_WAIVERS)
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) --Mdir $(@D) -o Vtb_dtlb --top-module tb_dtlb \
	  -GPORTS=2 $(DTLB_UNIT_SOURCES)

TEST_NEEDS_unit_dtlb := build/unit_dtlb/Vtb_dtlb
TEST_NEEDS_unit_dtlb_two_ports := build/unit_dtlb_two_ports/Vtb_dtlb

run-unit_dtlb: build/unit_dtlb/Vtb_dtlb
	$< $(VERILATOR_RUN_FLAGS) +seed=$(SEED)

run-unit_dtlb_two_ports: build/unit_dtlb_two_ports/Vtb_dtlb
	$< $(VERILATOR_RUN_FLAGS) +seed=$(SEED)

# Walk slots kept for store halves against load ports that miss in nearly
# every cycle, with the store-address pipe in front of the DTLB
WALK_KEEP_SOURCES := rtl/sp_lsu_pkg.sv rtl/sp_agen.sv rtl/sp_sta_pipe.sv rtl/sp_dtlb.sv \
                     dv/unit/dtlb/tb_walk_keep.sv

TESTS += unit_walk_keep

build/unit_walk_keep/Vtb_walk_keep: $(WALK_KEEP_SOURCES) $(VLT_WAIVERS)
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) --Mdir $(@D) -o Vtb_walk_keep --top-module tb_walk_keep \
	  $(WALK_KEEP_SOURCES)

TEST_NEEDS_unit_walk_keep :=
run-unit_walk_keep: build/unit_walk_keep/Vtb_walk_keep
	$< $(VERILATOR_RUN_FLAGS) +seed=$(SEED)
