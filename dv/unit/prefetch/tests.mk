# Stride prefetcher unit tests: every test in one run per parameter set
# (entries, depth, queue and load pipes of the large, small, min and max builds)
PREFETCH_SETS := large small min max
PREFETCH_SOURCES := rtl/sp_lsu_pkg.sv rtl/common/sp_prio_pick.sv rtl/common/sp_onehot_enc.sv \
                    rtl/common/sp_rr_arb.sv rtl/sp_prefetch_window.sv rtl/sp_prefetch_table.sv \
                    rtl/sp_prefetch_queue.sv rtl/sp_prefetch.sv dv/unit/prefetch/tb_prefetch.sv

PREFETCH_PARAMS_large := -GLD_PIPES=2 -GPF_ENTRIES=16 -GPF_DEPTH=8 -GPF_QUEUE=4
PREFETCH_PARAMS_small := -GLD_PIPES=1 -GPF_ENTRIES=8 -GPF_DEPTH=4 -GPF_QUEUE=2
PREFETCH_PARAMS_min   := -GLD_PIPES=1 -GPF_ENTRIES=4 -GPF_DEPTH=2 -GPF_QUEUE=2
PREFETCH_PARAMS_max   := -GLD_PIPES=2 -GPF_ENTRIES=32 -GPF_DEPTH=16 -GPF_QUEUE=8

TESTS += $(addprefix unit_prefetch_,$(PREFETCH_SETS))
TEST_PREREQS += $(foreach set,$(PREFETCH_SETS),build/unit_prefetch_$(set)/Vtb_prefetch)

build/unit_prefetch_%/Vtb_prefetch: $(PREFETCH_SOURCES) $(VLT_WAIVERS)
	@mkdir -p $(@D)
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) -j 2 --Mdir $(@D) -o Vtb_prefetch --top-module tb_prefetch \
	  $(PREFETCH_PARAMS_$*) $(PREFETCH_SOURCES)

$(foreach set,$(PREFETCH_SETS),\
  $(eval TEST_NEEDS_unit_prefetch_$(set) := build/unit_prefetch_$(set)/Vtb_prefetch))

run-unit_prefetch_%: build/unit_prefetch_%/Vtb_prefetch
	$< $(VERILATOR_RUN_FLAGS) +seed=$(SEED) +test=all
