# sp_dcache against its line-level model, at the cache shapes of the four builds
DCACHE_BUILDS := large small min max
DCACHE_SOURCES := rtl/sp_lsu_pkg.sv rtl/common/sp_prio_pick.sv rtl/common/sp_ram_1rw.sv \
                  $(MACRO_MODELS) rtl/sp_dcache_state.sv rtl/sp_dcache_bank_queue.sv \
                  rtl/sp_dcache_lp_victim.sv rtl/sp_dcache_lp_drain_done.sv rtl/sp_atomic_alu.sv \
                  rtl/sp_dcache_lp_atomic.sv rtl/sp_dcache_lp_hold.sv rtl/sp_dcache_lp_select.sv \
                  rtl/sp_dcache_lp_lookup.sv \
                  rtl/sp_dcache_line_pipe.sv rtl/sp_dcache.sv dv/unit/dcache/tb_dcache.sv

DCACHE_PARAMS_large := -GLD_PIPES=2 -GL1_KIB=64 -GL1_WAYS=4 -GSNOOP_ENTRIES=4 -GFILL_BUFFERS=16
DCACHE_PARAMS_small := -GLD_PIPES=1 -GL1_KIB=32 -GL1_WAYS=4 -GSNOOP_ENTRIES=4 -GFILL_BUFFERS=8
DCACHE_PARAMS_min   := -GLD_PIPES=1 -GL1_KIB=16 -GL1_WAYS=2 -GSNOOP_ENTRIES=2 -GFILL_BUFFERS=4
DCACHE_PARAMS_max   := -GLD_PIPES=2 -GL1_KIB=64 -GL1_WAYS=8 -GSNOOP_ENTRIES=8 -GFILL_BUFFERS=16

# The refuse runs have the miss unit's side refuse a share of the ownership
# requests of drains and atomics
DCACHE_REFUSE_PERCENT := 30

TESTS += $(addprefix dcache_,$(DCACHE_BUILDS)) $(addprefix dcache_refuse_,$(DCACHE_BUILDS))
TEST_PREREQS += $(foreach b,$(DCACHE_BUILDS),build/dcache_$(b)/Vtb_dcache)

build/dcache_%/Vtb_dcache: $(DCACHE_SOURCES) $(VLT_WAIVERS)
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) -j 2 --Mdir $(@D) -o Vtb_dcache --top-module tb_dcache \
	  $(DCACHE_PARAMS_$*) $(DCACHE_SOURCES)

$(foreach build,$(DCACHE_BUILDS),$(eval TEST_NEEDS_dcache_$(build) := build/dcache_$(build)/Vtb_dcache))
$(foreach build,$(DCACHE_BUILDS),\
  $(eval TEST_NEEDS_dcache_refuse_$(build) := build/dcache_$(build)/Vtb_dcache))
run-dcache_refuse_%: build/dcache_%/Vtb_dcache
	$< $(VERILATOR_RUN_FLAGS) +seed=$(SEED) +refuse=$(DCACHE_REFUSE_PERCENT)

run-dcache_%: build/dcache_%/Vtb_dcache
	$< $(VERILATOR_RUN_FLAGS) +seed=$(SEED)
