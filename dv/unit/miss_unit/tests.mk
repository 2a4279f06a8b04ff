# sp_miss_unit against the protocol cases, with a scripted L2 and line pipe
MISS_UNIT_BUILDS := large small min
MISS_UNIT_SOURCES := rtl/sp_lsu_pkg.sv rtl/common/sp_prio_pick.sv rtl/common/sp_onehot_enc.sv \
                     rtl/common/sp_rr_arb.sv \
                     rtl/sp_miss_unit_snoop_queue.sv rtl/sp_miss_unit_snoop.sv \
                     rtl/sp_miss_unit_wb.sv rtl/sp_miss_unit_alloc.sv rtl/sp_miss_unit_install.sv \
                     rtl/sp_miss_unit_req.sv rtl/sp_miss_unit_ack.sv \
                     rtl/sp_miss_unit.sv \
                     dv/unit/miss_unit/tb_miss_unit.sv

MISS_UNIT_PARAMS_large := -GLD_PIPES=2 -GFILL_BUFFERS=16 -GWB_ENTRIES=4 -GSNOOP_ENTRIES=4 \
                          -GPF_FB_MAX=8 -GPF_FB_FREE=2
MISS_UNIT_PARAMS_small := -GLD_PIPES=1 -GFILL_BUFFERS=8 -GWB_ENTRIES=2 -GSNOOP_ENTRIES=4 \
                          -GPF_FB_MAX=4 -GPF_FB_FREE=1
MISS_UNIT_PARAMS_min   := -GLD_PIPES=1 -GFILL_BUFFERS=4 -GWB_ENTRIES=2 -GSNOOP_ENTRIES=2 \
                          -GPF_FB_MAX=1 -GPF_FB_FREE=1

TESTS += $(addprefix miss_unit_,$(MISS_UNIT_BUILDS))
TEST_PREREQS += $(foreach b,$(MISS_UNIT_BUILDS),build/miss_unit_$(b)/Vtb_miss_unit)

build/miss_unit_%/Vtb_miss_unit: $(MISS_UNIT_SOURCES) $(VLT_WAIVERS)
	@mkdir -p $(@D)
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) -j 2 --Mdir $(@D) -o Vtb_miss_unit \
	  --top-module tb_miss_unit $(MISS_UNIT_PARAMS_$*) $(MISS_UNIT_SOURCES)

$(foreach build,$(MISS_UNIT_BUILDS),$(eval TEST_NEEDS_miss_unit_$(build) := build/miss_unit_$(build)/Vtb_miss_unit))
run-miss_unit_%: build/miss_unit_%/Vtb_miss_unit
	$< $(VERILATOR_RUN_FLAGS) +seed=$(SEED)
