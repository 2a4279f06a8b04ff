# Ordering unit tests: the default table with the large build's queues, the
# smallest table with the smallest queues, and the largest table with the
# largest queues
ORD_UNIT_SOURCES := rtl/sp_lsu_pkg.sv rtl/sp_ordering.sv dv/unit/ordering/tb_ordering.sv

TESTS += unit_ordering unit_ordering_min unit_ordering_max

build/unit_ordering/Vtb_ordering: $(ORD_UNIT_SOURCES) $(VLT_WAIVERS)
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) --Mdir $(@D) -o Vtb_ordering --top-module tb_ordering \
	  -GBAR_ENTRIES=4 -GLQ_ENTRIES=72 -GSQ_ENTRIES=56 -GLD_PIPES=2 $(ORD_UNIT_SOURCES)

build/unit_ordering_min/Vtb_ordering: $(ORD_UNIT_SOURCES) $(VLT_WAIVERS)
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) --Mdir $(@D) -o Vtb_ordering --top-module tb_ordering \
	  -GBAR_ENTRIES=2 -GLQ_ENTRIES=16 -GSQ_ENTRIES=12 -GLD_PIPES=1 $(ORD_UNIT_SOURCES)

build/unit_ordering_max/Vtb_ordering: $(ORD_UNIT_SOURCES) $(VLT_WAIVERS)
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) --Mdir $(@D) -o Vtb_ordering --top-module tb_ordering \
	  -GBAR_ENTRIES=8 -GLQ_ENTRIES=96 -GSQ_ENTRIES=64 -GLD_PIPES=2 $(ORD_UNIT_SOURCES)

# Each build has one test, which makes it
TEST_NEEDS_unit_ordering :=
TEST_NEEDS_unit_ordering_min :=
TEST_NEEDS_unit_ordering_max :=

run-unit_ordering: build/unit_ordering/Vtb_ordering
	$< $(VERILATOR_RUN_FLAGS) +seed=$(SEED)

run-unit_ordering_min: build/unit_ordering_min/Vtb_ordering
	$< $(VERILATOR_RUN_FLAGS) +seed=$(SEED)

run-unit_ordering_max: build/unit_ordering_max/Vtb_ordering
	$< $(VERILATOR_RUN_FLAGS) +seed=$(SEED)
