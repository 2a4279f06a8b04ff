# Formal proofs: one target per .sby file, running each of its tasks in turn.
# A task passes only when the tool reports PASS; a failed, unknown or
# unfinished proof, an unreached cover and a missing tool all fail the target.

SBY ?= sby
FORMAL_BUILD := build/formal
FORMAL_TIMEOUT ?= 1800

FORMAL_PROOFS := store_queue_fwd store_drain_order

# Tasks of each proof, in the order they run
FORMAL_TASKS_store_queue_fwd := cover induction
FORMAL_TASKS_store_drain_order := cover induction

REQUIRED_TOOLS += $(SBY) yosys yosys-smtbmc yices-smt2 bitwuzla

.PHONY: formal $(addprefix formal-,$(FORMAL_PROOFS))

formal: $(addprefix formal-,$(FORMAL_PROOFS))

$(addprefix formal-,$(FORMAL_PROOFS)): formal-%: dv/formal/%.sby
	@command -v $(SBY) > /dev/null || { echo "formal: $(SBY) not found"; exit 1; }
	@mkdir -p $(FORMAL_BUILD)
	@for task in $(FORMAL_TASKS_$*); do \
	  echo "formal $*: $$task"; \
	  timeout --kill-after=30 $(FORMAL_TIMEOUT) $(SBY) -f -d $(FORMAL_BUILD)/$*_$$task $< $$task \
	    > $(FORMAL_BUILD)/$*_$$task.log 2>&1; \
	  rc=$$?; \
	  grep -a -E 'summary|DONE' $(FORMAL_BUILD)/$*_$$task.log | grep -a -v 'Elapsed process'; \
	  if [ $$rc -ne 0 ] || ! grep -a -q 'DONE (PASS' $(FORMAL_BUILD)/$*_$$task.log; then \
	    echo "formal $*: $$task did not pass (exit $$rc), see $(FORMAL_BUILD)/$*_$$task.log"; \
	    exit 1; \
	  fi; \
	done

# The harnesses' concurrent assertions under random stimulus in the simulator
FORMAL_SIM_SOURCES_store_queue_fwd := rtl/sp_lsu_pkg.sv rtl/common/sp_prio_pick.sv \
    rtl/common/sp_onehot_enc.sv rtl/sp_store_queue_fwd.sv rtl/sp_store_queue_count.sv rtl/sp_store_queue_data.sv \
    rtl/sp_store_queue_cmpl.sv rtl/sp_store_queue_head.sv rtl/sp_store_queue.sv \
    dv/formal/sp_store_queue_formal.sv dv/formal/sp_store_queue_formal_tb.sv
FORMAL_SIM_SOURCES_store_drain_order := rtl/sp_lsu_pkg.sv rtl/sp_store_drain.sv \
    dv/formal/sp_store_drain_formal.sv dv/formal/sp_store_drain_formal_tb.sv
FORMAL_SIM_TOP_store_queue_fwd := sp_store_queue_formal_tb
FORMAL_SIM_TOP_store_drain_order := sp_store_drain_formal_tb

.PHONY: formal-sim $(addprefix formal-sim-,$(FORMAL_PROOFS))
formal-sim: $(addprefix formal-sim-,$(FORMAL_PROOFS))

$(addprefix formal-sim-,$(FORMAL_PROOFS)): formal-sim-%:
	@mkdir -p $(FORMAL_BUILD)/sim_$*
	$(VERILATOR) --binary --timing --assert -Wno-fatal -CFLAGS -O2 -j 4 --Mdir $(FORMAL_BUILD)/sim_$* \
	  -o V$* --top-module $(FORMAL_SIM_TOP_$*) $(FORMAL_SIM_SOURCES_$*) > $(FORMAL_BUILD)/sim_$*.log 2>&1
	$(FORMAL_BUILD)/sim_$*/V$* +verilator+seed+$(SEED)
