# Multi-node tests: two or four sp_lsu nodes over one L2 model, judged by the
# reference model per node and by the axiomatic checker on shared words

MULTI_SOURCES := dv/tb/tb_pkg.sv dv/tb/tb_walker.sv dv/tb/tb_l2.sv dv/tb/tb_core.sv \
                 dv/multi/tb_multi.sv
AXIOM_C := dv/model/sp_axiom.c
MULTI_DEPS := $(MULTI_SOURCES) dv/multi/tb_multi_tests.svh dv/model/sp_ref_model.c \
              dv/model/sp_ref_model.h $(AXIOM_C) dv/model/sp_axiom.h dv/multi/tests.mk \
              $(RTL_SOURCES)
MULTI_DEPS += dv/multi/tb_multi_tests_cex.svh
MULTI_DEPS += dv/multi/tb_multi_tests_pins.svh
MULTI_DEPS += dv/multi/tb_multi_tests_pf.svh
MULTI_DEPS += dv/multi/tb_multi_tests_starve.svh
MULTI_DEPS += dv/multi/tb_multi_tests_snoopstream.svh
MULTI_DEPS += dv/multi/tb_multi_tests_flood.svh
MULTI_DEPS += dv/multi/tb_multi_tests_setfill.svh
MULTI_DEPS += dv/multi/tb_multi_tests_held.svh

# A build whose parameter set names SNOOP_ENTRIES passes it on to each node

# Builds as build:nodes
MULTI_BUILDS := large:2 small:2 min:2 max:2 large:4 min:4 large_soak:2

# The soaks run builds without coverage, and a seed can give other stimulus
# timing on a two-node build with coverage, so the failing seeds they found
# on the large build run on a large build of their own without it
PARAMS_large_soak = $(PARAMS_large)

MULTI_TESTS := hot_word snoop_before_compack snoop_hits_writeback stale_putm \
               upgrade_after_losing_copy evict_during_upgrade reset_requester_during_snoop \
               reset_mid acquire_snoop release_drain store_line snoop_burst \
               snoop_queue_full install_snoop snoop_shared_states snoop_shared_fill
MULTI_TESTS_FOUR := hot_word store_line snoop_burst snoop_queue_full
MULTI_ATOMIC_TESTS := sc_after_snoop sc_after_evict hold_expiry sc_in_window amo_contend \
                      lr_sc_contend held_snoop_pass reset_holder_parked snoop_shared_hold
MULTI_ATOMIC_TESTS_FOUR := amo_contend lr_sc_contend held_snoop_pass reset_holder_parked amo_storm \
                           reset_requester_parked
# Two load pipes, so that two loads can write back in one cycle
MULTI_TWO_PIPE_TESTS := mark_same_cycle

build/multi_%/Vtb_multi: $(MULTI_DEPS)
	@mkdir -p $(@D)
	gcc -O2 -Wall -c dv/model/sp_ref_model.c -o $(@D)/sp_ref_model.o
	gcc -O2 -Wall -Idv/model -c $(AXIOM_C) -o $(@D)/sp_axiom.o
	$(VERILATOR) $(TB_VERILATOR_FLAGS) --Mdir $(@D) -o Vtb_multi --top-module tb_multi -Idv/tb \
	  -Idv/multi +define+SP_AXIOM $(PARAMS_$(word 1,$(subst _n, ,$*))) \
	  -GNODES=$(word 2,$(subst _n, ,$*)) -F $(RTL_F) -F $(MACROS_F) $(MULTI_SOURCES) \
	  $(abspath $(@D))/sp_ref_model.o $(abspath $(@D))/sp_axiom.o \
	  > $(@D)/build.log 2>&1 || { tail -40 $(@D)/build.log; exit 1; }
	$(call tb_compile,Vtb_multi)

# Litmus cases, as one comma-separated plusarg
LITMUS_FILES := $(sort $(wildcard dv/tests/cases/litmus/*.lit))
MULTI_COMMA := ,
MULTI_EMPTY :=
MULTI_SPACE := $(MULTI_EMPTY) $(MULTI_EMPTY)
LITMUS_ARG := +litmus=$(subst $(MULTI_SPACE),$(MULTI_COMMA),$(abspath $(LITMUS_FILES)))
# The cases with LR, SC or AMO, which the litmus test above skips, run in a test of their own
LITMUS_ATOMIC_FILES := $(sort $(shell grep -l -E '^ *(lr|sc|amo)' $(LITMUS_FILES)))
LITMUS_ATOMIC_ARG := +litmus=$(subst $(MULTI_SPACE),$(MULTI_COMMA),$(abspath $(LITMUS_ATOMIC_FILES)))

# One test: name, build directory, test plusarg, seed, further plusargs
define multi_test
TESTS += $(1)
TEST_NEEDS_$(1) := build/multi_$(2)/Vtb_multi
run-$(1): build/multi_$(2)/Vtb_multi
	@mkdir -p build/multi_$(2)/$(1)
	cd build/multi_$(2)/$(1) && ../Vtb_multi +test=$(3) +seed=$(4) $(5) $(TB_FENCE_ARG) \
	  $(VERILATOR_RUN_FLAGS) | tee run.log
	@grep -q '^PASS $(3):' build/multi_$(2)/$(1)/run.log
endef

$(foreach b,$(MULTI_BUILDS),$(eval TEST_PREREQS += build/multi_$(subst :,_n,$(b))/Vtb_multi))
# Random runs: plain loads and stores under the names that have always run them,
# and the mix of fences, ordering classes and atomics under names of its own
$(foreach b,$(BUILDS),$(foreach t,random random_private,\
  $(eval $(call multi_test,top_multi_$(t)_$(b),$(b)_n2,$(t),1,+plain))))
$(foreach b,large min,$(eval $(call multi_test,top_multi_random_four_$(b),$(b)_n4,random,1,+plain)))
$(foreach b,$(BUILDS),$(foreach t,random random_private,\
  $(eval $(call multi_test,top_multi_$(t)_mixed_$(b),$(b)_n2,$(t),1))))
$(foreach b,large min,$(eval $(call multi_test,top_multi_random_mixed_four_$(b),$(b)_n4,random,1)))
$(foreach b,$(BUILDS),$(foreach t,$(MULTI_TESTS),\
  $(eval $(call multi_test,top_multi_$(t)_$(b),$(b)_n2,$(t),1))))
$(foreach b,large min,$(foreach t,$(MULTI_TESTS_FOUR) $(MULTI_ATOMIC_TESTS_FOUR),\
  $(eval $(call multi_test,top_multi_$(t)_four_$(b),$(b)_n4,$(t),1))))
$(foreach b,large min,$(foreach t,$(MULTI_ATOMIC_TESTS),\
  $(eval $(call multi_test,top_multi_$(t)_$(b),$(b)_n2,$(t),1))))
$(foreach b,large max,$(foreach t,$(MULTI_TWO_PIPE_TESTS),\
  $(eval $(call multi_test,top_multi_$(t)_$(b),$(b)_n2,$(t),1))))
# Write-back entries full of PutMs behind a Get that waits for the other node
$(foreach b,large min,$(eval $(call multi_test,top_multi_writeback_passes_$(b),$(b)_n2,writeback_passes,1)))
$(foreach s,554 568 715 724,$(eval $(call multi_test,top_multi_writeback_passes_min_s$(s),min_n2,writeback_passes,$(s))))
# Seeds of the four-node random run that need only one build
$(foreach s,202 215,$(eval $(call multi_test,top_multi_random_four_large_s$(s),large_n4,random,$(s),+plain)))
# Protocol-model counterexamples on two nodes
MULTI_CEX_TESTS := hold_counter_cross_nodes
$(foreach b,large min,$(foreach t,$(MULTI_CEX_TESTS),\
  $(eval $(call multi_test,top_multi_$(t)_$(b),$(b)_n2,$(t),1))))

# Upgrades of both nodes that would fill one set, each behind the other's GetS
$(foreach b,large min,$(eval $(call multi_test,top_multi_upgrade_pins_cross_$(b),$(b)_n2,upgrade_pins_cross,1)))
# Seeds of the cross-pin test that need only one build
$(foreach s,323 345,$(eval $(call multi_test,top_multi_upgrade_pins_cross_large_s$(s),large_soak_n2,upgrade_pins_cross,$(s))))

# Random initial states. Every other test starts from the simulator's reset
# seed 1, so one short test runs here under 200 reset seeds.
MULTI_RESET_SEEDS := $(shell seq 1 200)
define multi_reset_seeds_test
TESTS += $(1)
TEST_NEEDS_$(1) := build/multi_$(2)/Vtb_multi
run-$(1): build/multi_$(2)/Vtb_multi
	@mkdir -p build/multi_$(2)/$(1)
	@cd build/multi_$(2)/$(1) && rm -f run.log && failed=0 && \
	  for seed in $(MULTI_RESET_SEEDS); do \
	    if ! ../Vtb_multi +test=held_snoop_pass +seed=1 +verilator+rand+reset+2 \
	           +verilator+seed+$$$$seed > seed.log 2>&1 || ! grep -q '^PASS held_snoop_pass:' seed.log; then \
	      echo "reset seed $$$$seed: $$$$(grep -m1 -E 'Error|FAIL' seed.log)" | tee -a run.log; \
	      failed=$$$$((failed + 1)); \
	    fi; \
	  done; \
	  echo "reset seeds: $$$$failed of $(words $(MULTI_RESET_SEEDS)) runs failed" | tee -a run.log; \
	  [[ $$$$failed -eq 0 ]]
endef
$(foreach b,large min,$(eval $(call multi_reset_seeds_test,top_multi_reset_seeds_$(b),$(b)_n2)))
$(foreach b,$(BUILDS),$(eval $(call multi_test,top_multi_litmus_$(b),$(b)_n2,litmus,1,$(LITMUS_ARG) +fences)))
# The litmus runs are the longest of all tests
TESTS_FIRST += top_multi_litmus_%
# Four nodes run each case fewer times, because every run costs twice the cycles
$(foreach b,large min,$(eval $(call multi_test,top_multi_litmus_four_$(b),$(b)_n4,litmus,1,$(LITMUS_ARG) +fences +litmus_runs=40)))
$(foreach b,large min,$(eval $(call multi_test,top_multi_litmus_atomic_$(b),$(b)_n2,litmus,1,$(LITMUS_ATOMIC_ARG) +fences +atomics)))
$(foreach b,large min,$(eval $(call multi_test,top_multi_litmus_atomic_four_$(b),$(b)_n4,litmus,1,$(LITMUS_ATOMIC_ARG) +fences +atomics +litmus_runs=40)))

# The L2 model alone, against message-level nodes
L2_NODES_SOURCES := rtl/sp_lsu_pkg.sv dv/tb/tb_pkg.sv dv/tb/tb_l2.sv dv/multi/tb_l2_nodes.sv

build/multi_l2_n%/Vtb_l2_nodes: $(L2_NODES_SOURCES) dv/model/sp_ref_model.c \
                                dv/model/sp_ref_model.h dv/multi/tests.mk
	@mkdir -p $(@D)
	gcc -O2 -Wall -c dv/model/sp_ref_model.c -o $(@D)/sp_ref_model.o
	$(VERILATOR) $(TB_VERILATOR_FLAGS) --Mdir $(@D) -o Vtb_l2_nodes --top-module tb_l2_nodes \
	  -GNODES=$* $(L2_NODES_SOURCES) $(abspath $(@D))/sp_ref_model.o \
	  > $(@D)/build.log 2>&1 || { tail -40 $(@D)/build.log; exit 1; }
	$(call tb_compile,Vtb_l2_nodes)

define l2_nodes_test
TESTS += $(1)
TEST_PREREQS += build/multi_l2_n$(2)/Vtb_l2_nodes
TEST_NEEDS_$(1) := build/multi_l2_n$(2)/Vtb_l2_nodes
run-$(1): build/multi_l2_n$(2)/Vtb_l2_nodes
	@mkdir -p build/multi_l2_n$(2)/run
	cd build/multi_l2_n$(2)/run && ../Vtb_l2_nodes +seed=1 $(VERILATOR_RUN_FLAGS) | tee run.log
	@grep -q '^PASS l2_nodes:' build/multi_l2_n$(2)/run/run.log
endef

$(eval $(call l2_nodes_test,multi_l2_nodes,3))
$(eval $(call l2_nodes_test,multi_l2_nodes_four,4))

# Stride prefetcher against snoops and stores of another node
$(foreach b,$(BUILDS),$(eval $(call multi_test,top_multi_pf_snoop_$(b),$(b)_n2,pf_snoop,1)))
$(foreach b,$(BUILDS),$(eval $(call multi_test,top_multi_pf_snoop_meet_$(b),$(b)_n2,pf_snoop_meet,1)))
# The random mix of fences, classes and atomics with streams that the prefetcher follows
$(foreach b,$(BUILDS),$(eval $(call multi_test,top_multi_pf_random_mix_$(b),$(b)_n2,pf_random_mix,1)))

# Snoops and fills while installs keep one set busy
$(foreach b,large small min,$(foreach t,snoop_starve snoop_starve_store fill_order,\
  $(eval $(call multi_test,top_multi_$(t)_$(b),$(b)_n2,$(t),1))))
# A seed of the store form that shows the late snoop on the small build
$(eval $(call multi_test,top_multi_snoop_starve_store_small_s3,small_n2,snoop_starve_store,3))
# Soak seeds of the store form on which a node left alone after the other
# has finished stops retiring, with committed stores that never drain
$(foreach s,6000 6006,$(eval $(call multi_test,top_multi_snoop_starve_store_large_s$(s),large_soak_n2,snoop_starve_store,$(s))))

# Fills and snoops while the L2 keeps snooping the thrashed set
$(foreach b,large small min,$(foreach t,snoop_stream snoop_stream_aim,\
  $(eval $(call multi_test,top_multi_$(t)_$(b),$(b)_n2,$(t),1))))
# The stream at full rate, under which a load waits for as long as the snoops keep coming
$(foreach b,large small min,\
  $(eval $(call multi_test,top_multi_snoop_stream_full_$(b),$(b)_n2,snoop_stream,2,+rate_percent=100)))
# The slowest fill found on the large build
$(eval $(call multi_test,top_multi_snoop_stream_large_s110,large_n2,snoop_stream,110))
# L1 hits while snoops to lines of other sets arrive at full rate
$(foreach b,large small min,$(eval $(call multi_test,top_multi_snoop_flood_$(b),$(b)_n2,snoop_flood,1)))

# Fills of one set while a snoop to that set nearly always waits
$(foreach b,large small min,$(eval $(call multi_test,top_multi_snoop_set_$(b),$(b)_n2,snoop_set,1)))

# Held drains and atomics of one node while installs of their set keep coming
$(foreach b,large small min,\
  $(eval $(call multi_test,top_multi_hold_behind_installs_$(b),$(b)_n2,hold_behind_installs,1)))
# The same with AMOs alone, on the build where the first AMO waits at the retire pointer
$(eval $(call multi_test,top_multi_hold_behind_installs_amo_min,min_n2,hold_behind_installs,1,+amo_only))

# Soaks on two or four nodes, as in the single-node testbench. SOAK_TEST takes
# the names of the test list, each with its test and plusargs here.
SOAK_TEST ?= random
SOAK_BUILD ?= large
SOAK_NODES ?= 2
SOAK_FIRST ?= 1000
SOAK_COUNT ?= 100
SOAK_JOBS ?= 2
SOAK_TIMEOUT ?= $(TEST_TIMEOUT)
SOAK_ARGS ?=

SOAK_MULTI_random := random +plain
SOAK_MULTI_random_private := random_private +plain
SOAK_MULTI_random_mixed := random
SOAK_MULTI_random_private_mixed := random_private
SOAK_MULTI_litmus := litmus $(LITMUS_ARG) +fences
SOAK_MULTI_litmus_atomic := litmus $(LITMUS_ATOMIC_ARG) +fences +atomics
soak_multi_run = $(or $(SOAK_MULTI_$(SOAK_TEST)),$(SOAK_TEST))

.PHONY: soak-multi
soak-multi: build/multi_$(SOAK_BUILD)_n$(SOAK_NODES)/Vtb_multi
	dv/soak.sh $< $(firstword $(soak_multi_run)) $(SOAK_FIRST) $(SOAK_COUNT) $(SOAK_JOBS) \
	  $(SOAK_TIMEOUT) build/soak/multi_$(SOAK_BUILD)_n$(SOAK_NODES)/$(SOAK_TEST) \
	  $(wordlist 2,$(words $(soak_multi_run)),$(soak_multi_run)) $(TB_FENCE_ARG) $(SOAK_ARGS)
