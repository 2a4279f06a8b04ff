# Layout of one build: synthesis to a netlist, then the stock OpenROAD flow
# with the router as its OpenROAD

LAYPNR ?= laypnr
PNR_THREADS ?= 4
PNR_DIR := build/pnr
PYTHON ?= python3

# PNR_HIER=1, the default, lays out a netlist in which every unit that the
# top instantiates keeps its own module and the ports of its RTL, so that the
# routed netlist can be proved unit by unit. Its netlist and run folder have a
# _hier suffix. PNR_HIER=0 lays out the flat netlist in folders of its own.
PNR_HIER ?= 1
PNR_HIER_UNITS := sp_dispatch sp_ordering sp_mdp sp_load_queue sp_store_queue \
                  sp_load_pipe sp_sta_pipe sp_dtlb sp_dcache sp_miss_unit \
                  sp_store_drain sp_atomic sp_prefetch
PNR_TOP := $(TOP)
PNR_PARAMS := $(PARAMS_$(BUILD))

# PNR_UNIT=store_queue lays out that unit alone, from the same config and SDC,
# with the build's parameters that it declares. The parts below it keep their
# borders, as the units do in the whole design, so that its routed netlist can
# be proved part by part. Its netlist and run folder have a _store_queue
# suffix.
PNR_UNIT ?=
PNR_PARTS_store_queue := sp_store_queue_data sp_store_queue_head sp_store_queue_cmpl \
                         sp_store_queue_count sp_store_queue_fwd
PNR_PARTS_load_queue := sp_load_queue_wait sp_load_queue_replay sp_load_queue_viol \
                        sp_load_queue_perf

# The units named in PNR_NESTED also keep the borders of their parts in the
# whole design's layout, so that the routed netlist proves them part by part.
# The pick of the load queue lies inside the replay and violation parts and
# is flattened into them.
PNR_NESTED_large := load_queue store_queue
PNR_NESTED ?= $(PNR_NESTED_$(BUILD))
$(foreach unit,$(PNR_NESTED),$(if $(PNR_PARTS_$(unit)),,$(error pnr: no parts of the unit $(unit))))
ifneq ($(PNR_UNIT),)
ifeq ($(PNR_PARTS_$(PNR_UNIT)),)
$(error pnr: no layout of the unit $(PNR_UNIT) alone)
endif
PNR_HIER := 1
PNR_NESTED :=
PNR_TOP := sp_$(PNR_UNIT)
PNR_HIER_UNITS := $(PNR_PARTS_$(PNR_UNIT))
param_name = $(firstword $(subst =, ,$(patsubst -G%,%,$(1))))
PNR_PARAMS := $(foreach param,$(PARAMS_$(BUILD)),$(if $(shell grep -Eqs \
  '^ *parameter int unsigned $(call param_name,$(param))\b' rtl/$(PNR_TOP).sv && echo y),$(param)))
endif
PNR_SUFFIX := $(if $(PNR_UNIT),_$(PNR_UNIT),$(if $(filter 1,$(PNR_HIER)),_hier))
PNR_NETLIST := $(PNR_DIR)/synth$(PNR_SUFFIX)/$(BUILD).v

PNR_KEPT_MODULES := $(PNR_HIER_UNITS) $(foreach unit,$(PNR_NESTED),$(PNR_PARTS_$(unit)))

# Each unit instance, and each part instance of a unit in PNR_NESTED, must be
# a module of the netlist with the ports of its RTL module, names and widths,
# checked against an elaboration by Yosys
PNR_PORT_CHECK = $(PYTHON) syn/unit_ports.py --top $(PNR_TOP) --units "$(PNR_HIER_UNITS)" \
  $(foreach unit,$(PNR_NESTED),--parts "sp_$(unit) $(PNR_PARTS_$(unit))") \
  $(patsubst -G%,--param %,$(PNR_PARAMS)) -F $(RTL_F) -F $(MACROS_F)

# Netlist and eqcheck stages from the same script and libraries as make synth
$(PNR_NETLIST): $(RTL_SOURCES) tools/synth.tcl tools/synth_summary.awk syn/constraints.sdc
	@mkdir -p $(@D)
	@test -d $(ASAP7_LIB_DIR) || { echo "pnr: no ASAP7 libraries in $(ASAP7_LIB_DIR)"; exit 1; }
	rm -rf $(@D)/$(BUILD)_stages
	SYNTH_LIBS="$(addprefix $(ASAP7_LIB_DIR)/asap7sc7p5t_,$(SYNTH_CELL_LIBS)) \
	  $(SYNTH_MACRO_NAMES:%=$(ASAP7_LIB_DIR)/%.lib)" \
	SYNTH_DONT_USE="*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*" \
	SYNTH_MACROS="$(SYNTH_MACRO_NAMES)" SYNTH_SDC=syn/constraints.sdc \
	SYNTH_THREADS=$(PNR_THREADS) SYNTH_PATHS="$(SYNTH_PATHS)" TMPDIR=/tmp \
	SYNTH_NETLIST=$@.tmp SYNTH_STAGES=$(@D)/$(BUILD)_stages \
	$(if $(PNR_SUFFIX),SYNTH_UNITS="$(PNR_KEPT_MODULES)" SYNTH_UNIT_PORTS=1) SYNTH_TOP=$(PNR_TOP) \
	  $(GATESYN) tools/synth.tcl $(@D) $(RTL_F) $(patsubst -G%,%,$(PNR_PARAMS)) \
	  > $(@D)/$(BUILD).log 2>&1 || { tail -20 $(@D)/$(BUILD).log; exit 1; }
	awk -f tools/synth_summary.awk $(@D)/$(BUILD).log > $(@D)/$(BUILD).summary
	$(if $(PNR_SUFFIX),$(PNR_PORT_CHECK) --map $(@D)/$(BUILD).units $@.tmp)
	mv $@.tmp $@

# Ties and feedthrough buffers that drive unit outputs, drivers of outputs
# that nothing reads, and gates that only unused unit inputs read, kept
# through the layout so that every unit border keeps its drivers
PNR_BORDER_KEEP := $(PNR_NETLIST:.v=.keep.tcl)
$(PNR_BORDER_KEEP): $(PNR_NETLIST) syn/border_drivers.py
	$(PYTHON) syn/border_drivers.py --top $(PNR_TOP) --keep $@.tmp --check $<
	mv $@.tmp $@

.PHONY: pnr-netlist
pnr-netlist: $(PNR_NETLIST) $(if $(PNR_SUFFIX),$(PNR_BORDER_KEEP))

# The stock flow, stopped at its final report (the GDS merge is not run). Each
# build has a run folder of its own, build/pnr/flow$(PNR_SUFFIX)_$(BUILD), so
# that a layout of one build does not clear another's. The copied netlist and
# SDC are passed with -o so that a second call resumes at the first stage that
# is out of date. A change to the SDC's comments alone keeps the run.
# PNR_ROUTED_REPAIR=1 adds a timing repair on the extracted routes after
# detailed routing (tools/routed_repair.tcl).
PNR_ROUTED_REPAIR ?= $(PNR_HIER)
PNR_FLOW_DIR := $(abspath $(PNR_DIR)/flow$(PNR_SUFFIX)_$(BUILD))
PNR_RESULTS := $(PNR_FLOW_DIR)/results/asap7/$(PNR_TOP)/base
PNR_REPORTS := $(PNR_FLOW_DIR)/reports/asap7/$(PNR_TOP)/base
PNR_LOGS := $(PNR_FLOW_DIR)/logs/asap7/$(PNR_TOP)/base
PNR_FLOW_ARGS := -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath syn/config.mk) \
  $(if $(PNR_UNIT),DESIGN_NAME=$(PNR_TOP) DESIGN_NICKNAME=$(PNR_TOP)) \
  WORK_HOME=$(PNR_FLOW_DIR) OPENROAD_EXE=$(shell command -v $(LAYPNR)) \
  SYNTH_NETLIST_FILES=$(abspath $(PNR_NETLIST)) NUM_CORES=$(PNR_THREADS) \
  -o $(PNR_RESULTS)/1_2_yosys.v -o $(PNR_RESULTS)/1_2_yosys.sdc \
  $(if $(PNR_SUFFIX),OPENROAD_HIERARCHICAL=1 POST_SYNTH_TCL=$(abspath tools/keep_modules.tcl) \
    PRE_FLOORPLAN_TCL=$(abspath tools/keep_unit_outputs.tcl) \
    BORDER_KEEP_TCL=$(abspath $(PNR_BORDER_KEEP))) \
  $(if $(filter 1,$(PNR_ROUTED_REPAIR)),POST_DETAIL_ROUTE_TCL=$(abspath tools/routed_repair.tcl))

# With the borders kept, the routed netlist for the proofs is 6_final_joined.v:
# unit inputs that their unit never reads, and that the layout left on a net
# without a driver or with another source, joined to the net of their signal,
# and outputs of a unit with parts that nothing in the top reads, joined to
# the part output behind them (syn/border_joins.py). Every unit output of the
# joined netlist must have its driver.
PNR_ROUTED := $(PNR_RESULTS)/$(if $(PNR_SUFFIX),6_final_joined.v,6_final.v)

.PHONY: pnr pnr-flow
pnr: pnr-flow
	$(PYTHON) syn/pnr_report.py $(PNR_FLOW_DIR) $(PNR_TOP)
	$(if $(PNR_SUFFIX),$(PNR_PORT_CHECK) --map $(PNR_RESULTS)/6_final.units $(PNR_RESULTS)/6_final.v)
	$(if $(PNR_SUFFIX),$(PYTHON) syn/border_joins.py --top $(PNR_TOP) --synthesized $(PNR_NETLIST) \
	  -o $(PNR_ROUTED).tmp $(PNR_RESULTS)/6_final.v)
	$(if $(PNR_SUFFIX),$(PYTHON) syn/border_drivers.py --top $(PNR_TOP) --check $(PNR_ROUTED).tmp)
	$(if $(PNR_SUFFIX),mv $(PNR_ROUTED).tmp $(PNR_ROUTED))

pnr-flow: $(PNR_NETLIST) $(if $(PNR_SUFFIX),$(PNR_BORDER_KEEP)) syn/config.mk syn/constraints.sdc syn/boundary.tcl syn/clock_tree.tcl syn/corner_report.tcl \
          tools/keep_modules.tcl tools/keep_unit_outputs.tcl tools/routed_repair.tcl
	@command -v $(LAYPNR) > /dev/null || { echo "pnr: $(LAYPNR) not found"; exit 1; }
	@test -f $(FLOW_HOME)/Makefile || { echo "pnr: no OpenROAD-flow-scripts in FLOW_HOME"; exit 1; }
	@mkdir -p $(PNR_RESULTS) $(PNR_LOGS)
	@if ! cmp -s $(PNR_NETLIST) $(PNR_RESULTS)/1_2_yosys.v \
	    || ! cmp -s <(grep -v '^ *#' syn/constraints.sdc) \
	                <(grep -v '^ *#' $(PNR_RESULTS)/1_2_yosys.sdc 2> /dev/null) \
	    $(if $(PNR_SUFFIX),|| ! cmp -s $(PNR_BORDER_KEEP) $(PNR_RESULTS)/border_keep.tcl); then \
	  echo "pnr: new netlist, constraints or kept cells, starting the flow afresh"; \
	  rm -rf $(PNR_FLOW_DIR); mkdir -p $(PNR_RESULTS) $(PNR_LOGS); \
	  cp $(PNR_NETLIST) $(PNR_RESULTS)/1_2_yosys.v; \
	  cp syn/constraints.sdc $(PNR_RESULTS)/1_2_yosys.sdc; \
	  $(if $(PNR_SUFFIX),cp $(PNR_BORDER_KEEP) $(PNR_RESULTS)/border_keep.tcl;) \
	fi
	$(MAKE) --no-print-directory $(PNR_FLOW_ARGS) $(PNR_LOGS)/6_report.log

# Equivalence of the routed netlist with the RTL. eqcheck refuses inputs in
# its working folder, so they go one folder below it. Out-of-range reads of
# the store queue (56 entries on the large build, 12 on min) are x in the
# reference, hence golden_x: dont_care.
EQCHECK ?= eqcheck
# PNR_EQ_NETLIST=synth takes the synthesized netlist instead, in a folder of
# its own, as a smaller first step beside the routed one
PNR_EQ_NETLIST ?= routed
PNR_EQ_INPUT_routed := $(PNR_ROUTED)
PNR_EQ_INPUT_synth := $(PNR_NETLIST)
PNR_EQ_INPUT := $(PNR_EQ_INPUT_$(PNR_EQ_NETLIST))
# PNR_EQ_RESET names the reset input, which is then held low for one cycle
# before the comparison, so that a pass holds from reset only. The run goes
# to a folder of its own beside the one without.
PNR_EQ_RESET ?=
PNR_EQ_DIR := $(PNR_DIR)/eq$(if $(filter synth,$(PNR_EQ_NETLIST)),_synth)$(if $(PNR_EQ_RESET),_reset)$(PNR_SUFFIX)_$(BUILD)
PNR_EQ_WALL ?= 3600
# Memory budget in GB, unset by default. On a shared machine it keeps eqcheck
# from growing until the system stops it (or the layout beside it).
PNR_EQ_RSS ?=
PNR_EQ_LIBS := $(addprefix $(ASAP7_LIB_DIR)/asap7sc7p5t_,$(SYNTH_CELL_LIBS)) \
               $(SYNTH_MACRO_NAMES:%=$(ASAP7_LIB_DIR)/%.lib)
comma := ,
empty :=
space := $(empty) $(empty)
PNR_EQ_LIB_LIST := $(subst $(space),$(comma) ,$(foreach lib,$(PNR_EQ_LIBS),'$(lib)'))

.PHONY: pnr-equiv
pnr-equiv: $(PNR_EQ_INPUT) $(PNR_NETLIST)
	@test -n "$(PNR_EQ_INPUT)" || { echo "pnr-equiv: PNR_EQ_NETLIST is routed or synth"; exit 1; }
	@command -v $(EQCHECK) > /dev/null || { echo "pnr-equiv: $(EQCHECK) not found"; exit 1; }
	rm -rf $(PNR_EQ_DIR)
	mkdir -p $(PNR_EQ_DIR)/in
	$(GATESYN) ref --top $(TOP) $(PARAMS_$(BUILD)) $(addprefix --lib ,$(PNR_EQ_LIBS)) \
	  $(addprefix --blackbox ,$(SYNTH_MACRO_NAMES)) --threads $(PNR_THREADS) \
	  -o $(PNR_EQ_DIR)/in/ref.v --findings $(PNR_EQ_DIR)/ref.findings \
	  -F $(RTL_F) -F $(MACROS_F) > $(PNR_EQ_DIR)/ref.log 2>&1
	cp $(PNR_EQ_INPUT) $(PNR_EQ_DIR)/in/$(PNR_EQ_NETLIST).v
	cp -r $(PNR_NETLIST:.v=_stages) $(PNR_EQ_DIR)/in/stages
	printf '%s\n' \
	  "input_paths:" \
	  "  - ['in/ref.v', 'in/ref.v.boxes']" \
	  "  - ['in/$(PNR_EQ_NETLIST).v', 'in/ref.v.boxes']" \
	  "verilog_design1_top: '$(TOP)'" \
	  "verilog_design2_top: '$(TOP)'" \
	  "liberty_files: [$(PNR_EQ_LIB_LIST)]" \
	  "mode: replace" \
	  "golden_x: dont_care" \
	  "coarse_cells: true" \
	  "clock: ['i_clk']" \
	  "hints: ['in/stages']" \
	  $(if $(PNR_EQ_RESET),"reset: {$(PNR_EQ_RESET): 0}" "reset_cycles: 1") \
	  "budget_wall_s: $(PNR_EQ_WALL)" \
	  $(if $(PNR_EQ_RSS),"budget_rss_gb: $(PNR_EQ_RSS)") \
	  "threads: $(PNR_THREADS)" \
	  "report_json: report.json" \
	  "log_file: eqcheck.log" > $(PNR_EQ_DIR)/job.yaml
	rc=0; cd $(PNR_EQ_DIR) && $(EQCHECK) --config job.yaml > run.log 2>&1 || rc=$$?; \
	  tail -5 run.log; \
	  case $$rc in 0) echo "pnr-equiv: equivalent";; 1) echo "pnr-equiv: NOT equivalent";; \
	    2) echo "pnr-equiv: undecided";; *) echo "pnr-equiv: could not run (exit $$rc)";; esac; \
	  exit $$rc

# The routed netlist of a layout that keeps the units' borders, unit by unit
# and the top's own logic with every unit as a box (tools/unit_equiv.sh -n).
# The stages of the layout's own synthesis guide the search first. A job
# that they leave undecided runs again with those of UNIT_EQ_HINTS, the
# output folder of an earlier tools/unit_equiv.sh -S, which synthesizes each
# unit alone. UNIT_EQ_RESET names the reset, held for one cycle before the
# comparison. UNIT_EQ_JOBS proofs run at a time, each with PNR_THREADS
# threads.
UNIT_EQ_HINTS ?=
UNIT_EQ_JOBS ?= 1
UNIT_EQ_RESET ?=
.PHONY: pnr-equiv-units
pnr-equiv-units: $(PNR_EQ_INPUT)
	@test -n "$(PNR_SUFFIX)" || { echo "pnr-equiv-units: set PNR_HIER=1"; exit 1; }
	tools/unit_equiv.sh -b $(BUILD) -n $(PNR_EQ_INPUT) -T $(PNR_TOP) \
	  -o $(PNR_DIR)/eq_units$(if $(filter synth,$(PNR_EQ_NETLIST)),_synth)$(PNR_SUFFIX)_$(BUILD) \
	  -w $(UNIT_EQ_WALL) -t $(PNR_THREADS) -j $(UNIT_EQ_JOBS) $(if $(UNIT_EQ_RSS),-m $(UNIT_EQ_RSS)) \
	  $(addprefix -p ,$(PNR_NESTED)) -s $(PNR_NETLIST:.v=_stages) $(if $(UNIT_EQ_HINTS),-s $(UNIT_EQ_HINTS)) \
	  $(if $(UNIT_EQ_RESET),-r $(UNIT_EQ_RESET)) $(UNITS)

# GDS merge of a finished layout, by KLayout in the flow's own merge stage. The
# SRAM macros have no GDS in the platform, so their cells stay empty.
.PHONY: pnr-gds
pnr-gds: pnr-flow
	@command -v klayout > /dev/null || { echo "pnr-gds: klayout not found"; exit 1; }
	$(MAKE) --no-print-directory $(PNR_FLOW_ARGS) $(PNR_RESULTS)/6_final.gds
	@test -s $(PNR_RESULTS)/6_final.gds || { echo "pnr-gds: no 6_final.gds"; exit 1; }
	@! grep -n 'ERROR' $(PNR_LOGS)/6_1_merge.log
	@echo "pnr-gds: $(PNR_RESULTS)/6_final.gds"

# Each unit against its own netlist, for when the whole design is too large
# for one proof (tools/unit_equiv.sh; the glue of the top is not compared)
UNIT_EQ_WALL ?= 1800
UNIT_EQ_RSS ?=
.PHONY: unit-equiv
unit-equiv:
	tools/unit_equiv.sh -b $(BUILD) -w $(UNIT_EQ_WALL) -t $(PNR_THREADS) \
	  $(if $(UNIT_EQ_RSS),-m $(UNIT_EQ_RSS)) $(UNITS)

# Each named unit of the working tree against the same unit at revision OLD,
# RTL against RTL through the working tree's netlist
OLD ?= HEAD
RTL_EQ_OUT ?= build/rtl_equiv/$(BUILD)-$(subst $(eval) ,-,$(strip $(UNITS)))
.PHONY: rtl-equiv
rtl-equiv:
	tools/unit_equiv.sh -b $(BUILD) -O $(OLD) -o $(RTL_EQ_OUT) -w $(UNIT_EQ_WALL) \
	  -t $(PNR_THREADS) $(if $(UNIT_EQ_RSS),-m $(UNIT_EQ_RSS)) $(UNITS)
