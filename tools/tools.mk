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
# They build on their own, so they wait for no shared build
$(foreach shape,$(RAM_SHAPES),$(eval TEST_NEEDS_ram_$(shape)_4state :=))

run-ram_%_4state: rtl/common/sp_ram_1rw.sv $(MACRO_MODELS) dv/unit/ram/tb_ram.sv \
                  dv/unit/ram/tb_ram_shapes.sv
	$(POPPY) sim --top tb_ram_shapes --seed $(SEED) rtl/common/sp_ram_1rw.sv -F $(MACROS_F) \
	  dv/unit/ram/tb_ram.sv dv/unit/ram/tb_ram_shapes.sv +seed=$(SEED) +shape=$*

# Whole-design synthesis of one build against the slow corner, with the SRAM
# macros as black boxes timed by their own libraries. Nothing is committed:
# the netlist-free log and the per-unit slack summary stay in build/synth.
ASAP7_LIB_DIR ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_CELL_LIBS := AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
                   OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib \
                   SIMPLE_RVT_SS_nldm_211120.lib.gz
SYNTH_MACRO_NAMES := fakeram7_256x32 fakeram7_128x64
SYNTH_THREADS ?= $(NPROC)
SYNTH_PATHS ?=

.PHONY: synth
synth: build/synth/$(BUILD).summary
	@cat $<
	@! grep -q '^FAIL' $<

build/synth/%.summary: $(RTL_SOURCES) tools/synth.tcl tools/synth_summary.awk syn/constraints.sdc
	@mkdir -p $(@D)
	@test -d $(ASAP7_LIB_DIR) || { echo "synth: no ASAP7 libraries in $(ASAP7_LIB_DIR)"; exit 1; }
	SYNTH_LIBS="$(addprefix $(ASAP7_LIB_DIR)/asap7sc7p5t_,$(SYNTH_CELL_LIBS)) \
	  $(SYNTH_MACRO_NAMES:%=$(ASAP7_LIB_DIR)/%.lib)" \
	SYNTH_DONT_USE="*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*" \
	SYNTH_MACROS="$(SYNTH_MACRO_NAMES)" SYNTH_SDC=syn/constraints.sdc \
	SYNTH_THREADS=$(SYNTH_THREADS) SYNTH_PATHS="$(SYNTH_PATHS)" TMPDIR=/tmp \
	  $(GATESYN) tools/synth.tcl $(@D) $(RTL_F) $(patsubst -G%,%,$(PARAMS_$*)) \
	  > $(@D)/$*.log 2>&1 || { tail -20 $(@D)/$*.log; exit 1; }
	awk -f tools/synth_summary.awk $(@D)/$*.log > $@

include tools/sim4.mk
include tools/pnr.mk
