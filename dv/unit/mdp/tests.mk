# Dependence predictor unit tests: the large build's store queue with the
# specified clearing period, and the smallest queue with a short period so that
# clearing happens several times in a run
MDP_UNIT_SOURCES := rtl/sp_lsu_pkg.sv rtl/sp_mdp.sv dv/unit/mdp/tb_mdp.sv
MDP_UNIT_TESTS := train group merge resolve flush flush_reuse flush_storm reset atomic train_ports random
MDP_SHORT_TESTS := clear random

TESTS += $(MDP_UNIT_TESTS:%=unit_mdp_%) $(MDP_SHORT_TESTS:%=unit_mdp_short_%)
TEST_PREREQS += build/unit_mdp/Vtb_mdp build/unit_mdp_short/Vtb_mdp
# Each build compiles one generated file of about 20 MB, at -O0 (see the
# Makefile), so the two builds still start first
TEST_BUILDS_FIRST += build/unit_mdp/Vtb_mdp build/unit_mdp_short/Vtb_mdp

build/unit_mdp/Vtb_mdp: $(MDP_UNIT_SOURCES) $(VLT_WAIVERS)
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) --Mdir $(@D) -o Vtb_mdp \
	  --top-module tb_mdp -GSQ_ENTRIES=56 -GCLEAR_PERIOD=65536 $(MDP_UNIT_SOURCES)

build/unit_mdp_short/Vtb_mdp: $(MDP_UNIT_SOURCES) $(VLT_WAIVERS)
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) --Mdir $(@D) -o Vtb_mdp \
	  --top-module tb_mdp -GSQ_ENTRIES=12 -GCLEAR_PERIOD=200 $(MDP_UNIT_SOURCES)

$(foreach test,$(MDP_UNIT_TESTS),$(eval TEST_NEEDS_unit_mdp_$(test) := build/unit_mdp/Vtb_mdp))
$(foreach test,$(MDP_SHORT_TESTS),$(eval TEST_NEEDS_unit_mdp_short_$(test) := build/unit_mdp_short/Vtb_mdp))

run-unit_mdp_%: build/unit_mdp/Vtb_mdp
	$< $(VERILATOR_RUN_FLAGS) +seed=$(SEED) +test=$*

run-unit_mdp_short_%: build/unit_mdp_short/Vtb_mdp
	$< $(VERILATOR_RUN_FLAGS) +seed=$(SEED) +test=$*
