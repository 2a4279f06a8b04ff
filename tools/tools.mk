# Commands of the synthesis and four-state simulation tools

GATESYN ?= gatesyn
POPPY ?= poppy
REQUIRED_TOOLS += $(GATESYN) $(POPPY)

# Elaboration check: the whole design as synthesis reads it, with the SRAM
# macros as black boxes. Refuses latches, logic loops, undriven and multiply
# driven nets, asynchronous resets and falling edges.
ELAB_RULES := --rules chip --no-latches --no-async --rising-only
ELAB_BOXES := --blackbox '$(MACRO_NAMES)' $(addprefix --ours ,$(MACRO_MODELS))

.PHONY: elab
elab: $(addprefix elab-,$(BUILDS))

elab-%: $(RTL_SOURCES)
	@mkdir -p build/infra/elab
	@echo "elab $*: gatesyn lint"
	@command -v $(GATESYN) > /dev/null || { echo "elab: $(GATESYN) not found"; exit 1; }
	$(GATESYN) lint --top $(TOP) $(PARAMS_$*) $(ELAB_RULES) $(ELAB_BOXES) \
	  --lists build/infra/elab/$*_ -F $(RTL_F) 2>&1 | tee build/infra/elab/$*.log

# RAM test in four states: memories start unknown, and the macro models'
# unknown read data after a write stays unknown instead of turning random
TESTS += $(RAM_SHAPES:%=ram_%_4state)

run-ram_%_4state: rtl/common/sp_ram_1rw.sv $(MACRO_MODELS) dv/unit/ram/tb_ram.sv \
                  dv/unit/ram/tb_ram_shapes.sv
	$(POPPY) sim --top tb_ram_shapes --seed $(SEED) rtl/common/sp_ram_1rw.sv -F $(MACROS_F) \
	  dv/unit/ram/tb_ram.sv dv/unit/ram/tb_ram_shapes.sv +seed=$(SEED) +shape=$*
