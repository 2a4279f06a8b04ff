# Four-state runs of the top-level testbench and of the formal harnesses, and
# gate-level runs, in Poppy. None of them joins make test. make ci runs make
# sim4 on every core after coverage, and make gls runs alone, two at a time.

SIM4_BUILDS := large min
SIM4_DIR := build/sim4
SIM4_JOBS ?= 2
SIM4_TIMEOUT ?= 3600
SIM4_TESTS :=

# Testbench and models, with absolute paths because each test runs in a
# folder of its own for the files the testbench writes
SIM4_TB := $(addprefix $(CURDIR)/,$(TB_SOURCES) dv/model/sp_ref_model.c $(AXIOM_C))
SIM4_RTL := -F $(CURDIR)/$(RTL_F) -F $(CURDIR)/$(MACROS_F)
POPPY_TB_FLAGS := --top tb_top -I$(CURDIR)/dv/tb $(TB_AXIOM_DEFINE)

# One four-state test: name, build, test plusarg, seed, further plusargs
define sim4_test
SIM4_TESTS += $(1)
run-$(1): $(TB_DEPS)
	@mkdir -p $(SIM4_DIR)/$(1)
	cd $(SIM4_DIR)/$(1) && $(POPPY) sim $(POPPY_TB_FLAGS) --seed $(4) $(PARAMS_$(2)) $(SIM4_RTL) \
	  $(SIM4_TB) +test=$(3) +seed=$(4) $(5) $(TB_FENCE_ARG) | tee run.log
	@grep -q '^PASS $(3):' $(SIM4_DIR)/$(1)/run.log
endef

$(foreach b,$(SIM4_BUILDS),$(foreach t,$(TOP_DIRECTED),\
  $(eval $(call sim4_test,top_$(t)_$(b)_4state,$(b),$(t),1))))
$(foreach t,$(TOP_DIRECTED_SOME) $(TOP_DIRECTED_CEX) $(TOP_DIRECTED_ACK) $(TOP_DIRECTED_ORDER),\
  $(if $(filter $(lastword $(subst :, ,$(t))),$(SIM4_BUILDS)),\
  $(eval $(call sim4_test,top_$(subst :,_,$(t))_4state,$(lastword $(subst :, ,$(t))),$(firstword $(subst :, ,$(t))),1))))
$(foreach b,$(SIM4_BUILDS),$(eval $(call sim4_test,top_random_$(b)_s1_4state,$(b),random,1)))
$(foreach b,$(SIM4_BUILDS),\
  $(eval $(call sim4_test,top_reset_mid_strict_$(b)_4state,$(b),reset_mid,1,+x_strict)))

# Formal harnesses under random stimulus, with the sources, top and seed of
# make formal-sim. The first failed assertion ends the run. A run passes only
# when its status file reads "ran 0" and "finish TIME" (a $finish with no
# error) and the harness printed its pass line.
FORMAL_SIM4_TIMEOUT ?= 300

define sim4_formal
SIM4_TESTS += formal_$(1)_4state
run-formal_$(1)_4state: $(FORMAL_SIM_SOURCES_$(1))
	@mkdir -p $(SIM4_DIR)/formal_$(1)
	@rm -f $(SIM4_DIR)/formal_$(1)/status
	cd $(SIM4_DIR)/formal_$(1) && timeout --kill-after=10 $(FORMAL_SIM4_TIMEOUT) \
	  $(POPPY) sim --top $(FORMAL_SIM_TOP_$(1)) --seed $(SEED) --stop-after-errors 1 \
	  --status status --status-ended $(addprefix $(CURDIR)/,$(FORMAL_SIM_SOURCES_$(1))) | tee run.log
	@grep -q '^PASS $(FORMAL_SIM_TOP_$(1)):' $(SIM4_DIR)/formal_$(1)/run.log
	@[[ "$$$$(tr '\n' ' ' < $(SIM4_DIR)/formal_$(1)/status)" =~ ^'ran 0 finish '[0-9]+' '$$$$ ]] || \
	  { echo "formal_$(1)_4state: ended as $$$$(tr '\n' ' ' < $(SIM4_DIR)/formal_$(1)/status)"; exit 1; }
endef

$(foreach proof,$(FORMAL_PROOFS),$(eval $(call sim4_formal,$(proof))))

# One result: log, exit code and wall-clock seconds
define timed_run
	@mkdir -p $(@D)
	@start=$$(date +%s); rc=0; \
	  timeout --kill-after=30 $(SIM4_TIMEOUT) $(MAKE) --no-print-directory run-$* \
	  > $(@D)/$*.log 2>&1 || rc=$$?; \
	  echo $$(( $$(date +%s) - start )) > $(@D)/$*.seconds; echo $$rc > $@
endef

$(SIM4_DIR)/results/%.rc:
	$(timed_run)

.PHONY: sim4 gls
sim4:
	@rm -rf $(SIM4_DIR)/results
	@command -v $(POPPY) > /dev/null || { echo "sim4: $(POPPY) not found"; exit 1; }
	@start=$$(date +%s); \
	  $(MAKE) --no-print-directory -j$(SIM4_JOBS) -k $(SIM4_TESTS:%=$(SIM4_DIR)/results/%.rc) || true; \
	  echo "sim4: $$(( $$(date +%s) - start )) s wall clock at -j$(SIM4_JOBS)"
	@for t in $(SIM4_TESTS); do \
	  printf '%-44s rc %-4s %5s s\n' $$t "$$(cat $(SIM4_DIR)/results/$$t.rc 2>/dev/null)" \
	    "$$(cat $(SIM4_DIR)/results/$$t.seconds 2>/dev/null)"; done
	@dv/run_tests.sh $(SIM4_DIR)/results /dev/null $(SIM4_TESTS)

# Netlist for the gate-level runs: the synthesis script of make synth, with
# the netlist written at the end
GLS_BUILD ?= large
GLS_DIR := build/gls

$(GLS_DIR)/%/sp_lsu.v: $(RTL_SOURCES) tools/synth.tcl syn/constraints.sdc
	@mkdir -p $(@D)
	@test -d $(ASAP7_LIB_DIR) || { echo "gls: no ASAP7 libraries in $(ASAP7_LIB_DIR)"; exit 1; }
	SYNTH_LIBS="$(addprefix $(ASAP7_LIB_DIR)/asap7sc7p5t_,$(SYNTH_CELL_LIBS)) \
	  $(SYNTH_MACRO_NAMES:%=$(ASAP7_LIB_DIR)/%.lib)" \
	SYNTH_DONT_USE="*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*" \
	SYNTH_MACROS="$(SYNTH_MACRO_NAMES)" SYNTH_SDC=syn/constraints.sdc \
	SYNTH_THREADS=$(SYNTH_THREADS) SYNTH_PATHS= TMPDIR=/tmp \
	  $(GATESYN) -e 'set argv {$(@D) $(RTL_F) $(patsubst -G%,%,$(PARAMS_$*))}' \
	  'source tools/synth.tcl' 'write_verilog $@.tmp' \
	  > $(@D)/synth.log 2>&1 || { tail -20 $(@D)/synth.log; exit 1; }
	mv $@.tmp $@

# Gate-level runs: the netlist from unknown values, with the kit's cell models
# (typical corner, no timing) and the SRAM macros' own models
ASAP7_CELL_MODELS ?= $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_TT_*.v)
GLS_TESTS :=

# One gate-level test: name, build, test plusarg, seed, further plusargs
define gls_test
GLS_TESTS += $(1)
run-$(1): $(GLS_DIR)/$(2)/sp_lsu.v $(TB_DEPS)
	@test -n "$(ASAP7_CELL_MODELS)" || { echo "gls: no ASAP7 cell models"; exit 1; }
	@mkdir -p $(GLS_DIR)/$(1)
	cd $(GLS_DIR)/$(1) && $(POPPY) sim $(POPPY_TB_FLAGS) -nospecify +define+TB_NETLIST --seed $(4) \
	  $(PARAMS_$(2)) $(CURDIR)/rtl/sp_lsu_pkg.sv $(CURDIR)/$(GLS_DIR)/$(2)/sp_lsu.v \
	  $(addprefix $(CURDIR)/,$(MACRO_MODELS)) $(ASAP7_CELL_MODELS) $(SIM4_TB) \
	  +test=$(3) +seed=$(4) $(5) $(TB_FENCE_ARG) | tee run.log
	@grep -q '^PASS $(3):' $(GLS_DIR)/$(1)/run.log
endef

$(eval $(call gls_test,top_target_lat4_$(GLS_BUILD)_gls,$(GLS_BUILD),target_lat4,1))
$(eval $(call gls_test,top_random_$(GLS_BUILD)_s1_gls,$(GLS_BUILD),random,1))
$(eval $(call gls_test,top_reset_mid_strict_$(GLS_BUILD)_gls,$(GLS_BUILD),reset_mid,1,+x_strict))

$(GLS_DIR)/results/%.rc:
	$(timed_run)

gls: $(GLS_DIR)/$(GLS_BUILD)/sp_lsu.v
	@rm -rf $(GLS_DIR)/results
	@command -v $(POPPY) > /dev/null || { echo "gls: $(POPPY) not found"; exit 1; }
	@$(MAKE) --no-print-directory -j$(SIM4_JOBS) -k $(GLS_TESTS:%=$(GLS_DIR)/results/%.rc) || true
	@for t in $(GLS_TESTS); do \
	  printf '%-44s rc %-4s %5s s\n' $$t "$$(cat $(GLS_DIR)/results/$$t.rc 2>/dev/null)" \
	    "$$(cat $(GLS_DIR)/results/$$t.seconds 2>/dev/null)"; done
	@dv/run_tests.sh $(GLS_DIR)/results /dev/null $(GLS_TESTS)
