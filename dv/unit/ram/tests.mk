# sp_ram_1rw at the shapes of the four builds and at the legal extremes
RAM_SHAPES := 128x64 256x64 128x27 256x26 32x64 512x64 32x29 512x25
RAM_BINARY := build/infra/ram/Vtb_ram_shapes

TESTS += $(addprefix ram_,$(RAM_SHAPES))
TEST_PREREQS += $(RAM_BINARY)

$(RAM_BINARY): rtl/common/sp_ram_1rw.sv $(MACRO_MODELS) $(MACROS_F) dv/unit/ram/tb_ram.sv dv/unit/ram/tb_ram_shapes.sv $(VLT_WAIVERS)
	@mkdir -p $(@D)
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) --Mdir $(@D) -o $(@F) --top-module tb_ram_shapes \
	  rtl/common/sp_ram_1rw.sv -F $(MACROS_F) dv/unit/ram/tb_ram.sv dv/unit/ram/tb_ram_shapes.sv

$(foreach shape,$(RAM_SHAPES),$(eval TEST_NEEDS_ram_$(shape) := $(RAM_BINARY)))
run-ram_%: $(RAM_BINARY)
	$< $(VERILATOR_RUN_FLAGS) +seed=$(SEED) +shape=$*
