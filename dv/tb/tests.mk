# Top-level tests of sp_lsu: one simulator build per parameter set, tests chosen by plusargs

TB_SOURCES := dv/tb/tb_pkg.sv dv/tb/tb_walker.sv dv/tb/tb_l2.sv dv/tb/tb_core.sv dv/tb/tb_xcheck.sv \
              dv/tb/tb_top.sv
TB_DEPS := $(TB_SOURCES) $(wildcard dv/tb/tb_tests*.svh) dv/tb/tb_cover.sv dv/model/sp_ref_model.c \
           dv/model/sp_ref_model.h dv/tb/tests.mk $(RTL_SOURCES)

# The axiomatic checker joins the build, and tb_core may call it, only where
# its source is in the tree
AXIOM_C := $(wildcard dv/model/sp_axiom.c)
TB_AXIOM_DEFINE := $(if $(AXIOM_C),+define+SP_AXIOM)
TB_DEPS += $(AXIOM_C) $(wildcard dv/model/sp_axiom.h)

# The single-node core model sends fences unless FENCES=0, which drops them
# at dispatch and counts them. The multi-node testbench sends them only with
# FENCES=1.
FENCES ?=
TB_FENCE_ARG := $(if $(filter 1,$(FENCES)),+fences)$(if $(filter 0,$(FENCES)),+nofences)

# Every test build carries line and user coverage, so that make coverage
# merges the data of the test runs instead of building and running again.
# TB_COVERAGE=0 leaves it out, for builds that only need a verdict.
TB_COVERAGE ?= 1
TB_COVERAGE_FLAGS := $(if $(filter 1,$(TB_COVERAGE)),--coverage-line --coverage-user \
                     dv/coverage/coverage.vlt)
TB_DEPS += dv/coverage/coverage.vlt

# The design is linted by make lint; here only the testbench's own warnings are
# left out, because it uses constructs the RTL rules forbid (delays, queues).
# The run-time code is compiled at -O1 and the start-up code at -O0, because
# the start-up code holds one call per coverage point, and -O1 on it made the
# build with coverage much slower. The precompiled header is left out as for
# every simulator build; here the build took the same CPU time without it.
TB_MAKE_VARS := OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1 $(VERILATOR_NO_PCH)
# Eight groups each of fast and of start-up code keep every compile short, and
# let a planted-fault copy take the groups that its fault leaves unchanged
# from the compiler cache. Note that the simulator does not group at all when
# a group would get fewer than about four files, and every file compiled on
# its own costs about 3 s of header parsing.
TB_OUTPUT_GROUPS ?= 8
TB_VERILATOR_FLAGS := --cc --exe --main --timing --timescale 1ns/1ps --assert --x-assign unique \
                      --x-initial unique $(VLT_WAIVERS) -Wno-fatal -Wno-lint -Wno-style \
                      -j 2 --output-groups $(TB_OUTPUT_GROUPS)

# The simulator writes the C++ and its makefile, and the compile runs in a make
# of our own. Under a parallel make it takes its slots from the caller's job
# pool, so that the compiles of all builds in CI share the pool's cores and
# memory. A build made alone, or in a planted-fault copy, runs two compiles.
TB_BUILD_JOBS = $(if $(findstring --jobserver-auth,$(MAKEFLAGS)),,-j2)
tb_compile = $(MAKE) --no-print-directory -C $(@D) -f $(1).mk $(TB_BUILD_JOBS) $(TB_MAKE_VARS) \
               >> $(@D)/build.log 2>&1 || { tail -40 $(@D)/build.log; exit 1; }

# A build whose parameter set names SNOOP_ENTRIES passes it on to sp_lsu

TOP_DIRECTED := corner_split3 corner_late_sta corner_split_tlb dr2_drain_wrap dr6_std_race \
                dr6_fill_race dr6_walk_race reset_mid backpressure split_fault cold_miss \
                merge_miss evict_wb upgrade fb_exhaust wc_coalesce bank_drain tlbi_walk \
                target_lat4 target_lat5 target_mdp random_ord fence_latency fence_table \
                fence_drain fence_flush rcsc mdp_flush mdp_pair mdp_clear mdp_flush_storm ax_single \
                amo_ops amo_load sc_fail_load sc_no_lr lr_replace resv_keep lrsc_pair \
                sc_flush_sweep amo_flush_sweep lr_flush_sweep atomic_fault ax_atomic \
                coh_hold_amo coh_hold_store coh_hold_lrsc \
                sta_park_pass sta_park_full sta_park_flush sta_park_tlbi sta_park_split \
                fb_full_issue wb_full_fill split_tlb_forward
# Directed tests that need only some builds, as test:build
TOP_DIRECTED_SOME := late_sta_head:min late_sta_head:small miss_sleep:min miss_sleep:large \
                     coh_upgrade_flush:min drain_refused_fill:min drain_refused_fill:large
# Protocol-model counterexamples that need a set of two ways, as test:build
TOP_DIRECTED_CEX := hold_counter_own_install:min held_line_victim:min held_line_lru_victim:min
# Acknowledge-channel turns under snoops and a held-back CompAck, as test:build
TOP_DIRECTED_ACK := compack_wait:min compack_wait:large atomic_refused:min atomic_refused:large
# Walk slots for parked stores and fences behind LR and AMO, as test:build
TOP_DIRECTED_ORDER := sta_park_starve:large sta_park_starve:min fence_after_atomic:large \
                      fence_after_atomic:min
# Credits, tails and readies around dispatch, flush and reset, as test:build
TOP_DIRECTED_SPEC := spec_credits:large spec_credits:small spec_credits:min spec_reset:large \
                     spec_reset:small spec_reset:min
TOP_RANDOM := random:1 random:2 random:3 random_xlate:1 random_xlate:2 random_xlate:3 random_hot:1 random_hot:2 \
              random_atomic:1 random_atomic:2
# Random seeds that need only one build, as test:build:seed
TOP_RANDOM_SOME := random_xlate:large:28 random_xlate:large:112
# A soak seed whose flush of a faulting SC at the retire pointer, before its
# writeback, the core model once took for a cancel that clears the reservation
TOP_RANDOM_SOME += random_xlate:max:5038
# Tests run from another random initial state, as test:build:simulator seed
TOP_INIT := reset_mid:min:5 reset_mid:large:52

build/tb_%/Vtb_top: $(TB_DEPS)
	@mkdir -p $(@D)
	gcc -O2 -Wall -c dv/model/sp_ref_model.c -o $(@D)/sp_ref_model.o
	$(if $(AXIOM_C),gcc -O2 -Wall -Idv/model -c $(AXIOM_C) -o $(@D)/sp_axiom.o)
	$(VERILATOR) $(TB_VERILATOR_FLAGS) $(TB_COVERAGE_FLAGS) --Mdir $(@D) -o Vtb_top \
	  --top-module tb_top -Idv/tb \
	  $(TB_AXIOM_DEFINE) $(PARAMS_$*) -F $(RTL_F) -F $(MACROS_F) $(TB_SOURCES) \
	  $(abspath $(@D))/sp_ref_model.o $(if $(AXIOM_C),$(abspath $(@D))/sp_axiom.o) \
	  > $(@D)/build.log 2>&1 || { tail -40 $(@D)/build.log; exit 1; }
	$(call tb_compile,Vtb_top)

# One test: name, build, test plusarg, seed
define top_test
TESTS += $(1)
TEST_NEEDS_$(1) := build/tb_$(2)/Vtb_top
run-$(1): build/tb_$(2)/Vtb_top
	@mkdir -p build/tb_$(2)/$(1)
	cd build/tb_$(2)/$(1) && rm -f coverage.dat && ../Vtb_top +test=$(3) +seed=$(4) $(TB_FENCE_ARG) \
	  $(VERILATOR_RUN_FLAGS) +verilator+coverage+file+coverage.dat | tee run.log
	@grep -q '^PASS $(3):' build/tb_$(2)/$(1)/run.log
endef

# One test from another initial state: name, build, test plusarg, simulator seed
define top_test_init
TESTS += $(1)
TEST_NEEDS_$(1) := build/tb_$(2)/Vtb_top
run-$(1): build/tb_$(2)/Vtb_top
	@mkdir -p build/tb_$(2)/$(1)
	cd build/tb_$(2)/$(1) && rm -f coverage.dat && ../Vtb_top +test=$(3) +seed=1 $(TB_FENCE_ARG) \
	  +verilator+rand+reset+2 +verilator+seed+$(4) +verilator+coverage+file+coverage.dat | tee run.log
	@grep -q '^PASS $(3):' build/tb_$(2)/$(1)/run.log
endef

$(foreach b,$(BUILDS),$(eval TEST_PREREQS += build/tb_$(b)/Vtb_top))
$(foreach b,$(BUILDS),$(foreach t,$(TOP_DIRECTED),\
  $(eval $(call top_test,top_$(t)_$(b),$(b),$(t),1))))
$(foreach t,$(TOP_DIRECTED_SOME),$(eval $(call top_test,top_$(subst :,_,$(t)),$(word 2,$(subst :, ,$(t))),$(word 1,$(subst :, ,$(t))),1)))
$(foreach t,$(TOP_DIRECTED_CEX),$(eval $(call top_test,top_$(subst :,_,$(t)),$(word 2,$(subst :, ,$(t))),$(word 1,$(subst :, ,$(t))),1)))
$(foreach t,$(TOP_DIRECTED_ACK),$(eval $(call top_test,top_$(subst :,_,$(t)),$(word 2,$(subst :, ,$(t))),$(word 1,$(subst :, ,$(t))),1)))
$(foreach t,$(TOP_DIRECTED_ORDER),$(eval $(call top_test,top_$(subst :,_,$(t)),$(word 2,$(subst :, ,$(t))),$(word 1,$(subst :, ,$(t))),1)))
$(foreach t,$(TOP_DIRECTED_SPEC),$(eval $(call top_test,top_$(subst :,_,$(t)),$(word 2,$(subst :, ,$(t))),$(word 1,$(subst :, ,$(t))),1)))
$(foreach b,$(BUILDS),$(foreach r,$(TOP_RANDOM),\
  $(eval $(call top_test,top_$(word 1,$(subst :, ,$(r)))_$(b)_s$(word 2,$(subst :, ,$(r))),$(b),$(word 1,$(subst :, ,$(r))),$(word 2,$(subst :, ,$(r)))))))
$(foreach r,$(TOP_RANDOM_SOME),$(eval $(call top_test,top_$(word 1,$(subst :, ,$(r)))_$(word 2,$(subst :, ,$(r)))_s$(word 3,$(subst :, ,$(r))),$(word 2,$(subst :, ,$(r))),$(word 1,$(subst :, ,$(r))),$(word 3,$(subst :, ,$(r))))))
$(eval $(call top_test,top_target_throughput_large,large,target_throughput,1))
$(foreach t,$(TOP_INIT),$(eval $(call top_test_init,top_$(word 1,$(subst :, ,$(t)))_$(word 2,$(subst :, ,$(t)))_init$(word 3,$(subst :, ,$(t))),$(word 2,$(subst :, ,$(t))),$(word 1,$(subst :, ,$(t))),$(word 3,$(subst :, ,$(t))))))

# Stride prefetcher: stream targets and functional cases on every build
TOP_PF := pf_stream_p8 pf_stream_p24 pf_stream_p64 pf_stream_p192 pf_stream_m64 pf_stream_4k pf_off \
          pf_sweep2 pf_random pf_streams8 pf_streams_many pf_perm_fault pf_xlate_off pf_toggle pf_asid \
          pf_budget pf_split pf_reset pf_mix
$(foreach b,$(BUILDS),$(foreach t,$(TOP_PF),$(eval $(call top_test,top_$(t)_$(b),$(b),$(t),1))))
# Event outputs, the enable falling against probe walks, streams after stops
# and streams that take over the table
TOP_PF_MORE := pf_events pf_toggle_walk pf_stop_resume pf_streams_rotate
$(foreach b,$(BUILDS),$(foreach t,$(TOP_PF_MORE),$(eval $(call top_test,top_$(t)_$(b),$(b),$(t),1))))

# Transfers in the first cycle after reset, retirement and flush in the
# completion cycle, forwarding deadlines, store-queue meetings and load marks
TOP_DIRECTED_EDGE := spec_first spec_fwd_deadline spec_mark_sweep meet_retire_cmpl \
                     meet_flush_retire meet_std_lookup meet_sta_lookup meet_sta_std \
                     meet_issue_flush
$(foreach b,large small min,$(foreach t,$(TOP_DIRECTED_EDGE),\
  $(eval $(call top_test,top_$(t)_$(b),$(b),$(t),1))))

# A test that must end on a named assertion of the design: it passes only when
# the run stops with a failure whose first error is that assertion, and fails
# when the run ends normally or on another error. Name, build, test plusarg,
# assertion.
define top_test_assert
TESTS += $(1)
TEST_NEEDS_$(1) := build/tb_$(2)/Vtb_top
run-$(1): build/tb_$(2)/Vtb_top
	@mkdir -p build/tb_$(2)/$(1)
	@cd build/tb_$(2)/$(1) && rm -f coverage.dat && rc=0 && \
	  { ../Vtb_top +test=$(3) +seed=1 $(TB_FENCE_ARG) $(VERILATOR_RUN_FLAGS) \
	      +verilator+coverage+file+coverage.dat > sim.log 2>&1 || rc=$$$$?; } && \
	  cat sim.log && first=$$$$(grep -m1 -E '%Error|^ERROR|^FAIL|^PASS' sim.log || true) && \
	  if [[ $$$$rc -ne 0 && $$$$first == *'Assertion failed'*$(4)* ]]; then \
	    echo "PASS $(3): the run stopped on $(4) with exit code $$$$rc"; \
	  else \
	    echo "FAIL $(3): expected the run to stop on $(4), exit code $$$$rc, first error: $$$$first"; \
	  fi | tee run.log
	@grep -q '^PASS $(3):' build/tb_$(2)/$(1)/run.log
endef
$(foreach b,large small min,$(eval $(call top_test_assert,top_spec_bad_class_$(b),$(b),spec_bad_class,a_class_accepted)))

# More seeds of the prefetch tests with random timing, as test:build:seed
TOP_PF_SEEDS := pf_mix:large:2 pf_mix:large:3 pf_mix:min:2 pf_split:large:2 pf_split:min:2 \
                pf_toggle:large:2 pf_reset:min:2
$(foreach r,$(TOP_PF_SEEDS),$(eval $(call top_test,top_$(word 1,$(subst :, ,$(r)))_$(word 2,$(subst :, ,$(r)))_s$(word 3,$(subst :, ,$(r))),$(word 2,$(subst :, ,$(r))),$(word 1,$(subst :, ,$(r))),$(word 3,$(subst :, ,$(r))))))

# Sets with four lines per way: loads alone, loads with stores that drain
# into the set, and crossing loads whose halves fall in two such sets, as
# test:build:seed
TOP_THRASH := thrash_load:min:1 thrash_load:min:2 thrash_load:min:3
TOP_THRASH += thrash_store:min:1 thrash_store:min:2
TOP_THRASH += thrash_split:min:1 thrash_split:min:2 thrash_split:min:3
TOP_THRASH += thrash_load:large:1 thrash_load:large:2
TOP_THRASH += thrash_store:large:1
TOP_THRASH += thrash_load:small:1 thrash_load:small:2
TOP_THRASH += thrash_store:small:1
$(foreach r,$(TOP_THRASH),$(eval $(call top_test,top_$(word 1,$(subst :, ,$(r)))_$(word 2,$(subst :, ,$(r)))_s$(word 3,$(subst :, ,$(r))),$(word 2,$(subst :, ,$(r))),$(word 1,$(subst :, ,$(r))),$(word 3,$(subst :, ,$(r))))))

# The last free fill buffer and walk slot kept for the oldest load, as
# test:build
TOP_RESERVE := reserve_fill:min
TOP_RESERVE += reserve_fill:large
TOP_RESERVE += reserve_walk:min
TOP_RESERVE += reserve_walk:large
TOP_RESERVE += reserve_fill_odd:large
TOP_RESERVE += reserve_fill_odd:max
$(foreach t,$(TOP_RESERVE),$(eval $(call top_test,top_$(subst :,_,$(t)),$(word 2,$(subst :, ,$(t))),$(word 1,$(subst :, ,$(t))),1)))

# An atomic and committed stores of a set that loads keep installing into, as
# test:build
TOP_TURN := turn_atomic:min turn_atomic:small turn_atomic:large
TOP_TURN += turn_drain:min turn_drain:small turn_drain:large
$(foreach t,$(TOP_TURN),$(eval $(call top_test,top_$(subst :,_,$(t)),$(word 2,$(subst :, ,$(t))),$(word 1,$(subst :, ,$(t))),1)))

# Loads in every fill buffer they may take, against a drain and an atomic, as
# test:build
TOP_KEEP := keep_fill:min keep_fill:small keep_fill:large
$(foreach t,$(TOP_KEEP),$(eval $(call top_test,top_$(subst :,_,$(t)),$(word 2,$(subst :, ,$(t))),$(word 1,$(subst :, ,$(t))),1)))

# Soaks: one test under a range of seeds on one build, outside the test list.
# The seed sets both the test's random choices and the simulator's initial
# state. A build made with TB_COVERAGE=0 runs faster, but make coverage then
# finds no data for that build until it is made again with coverage.
SOAK_TEST ?= random
SOAK_BUILD ?= large
SOAK_FIRST ?= 1000
SOAK_COUNT ?= 100
SOAK_JOBS ?= 2
SOAK_TIMEOUT ?= $(TEST_TIMEOUT)
SOAK_ARGS ?=

.PHONY: soak-top
soak-top: build/tb_$(SOAK_BUILD)/Vtb_top
	dv/soak.sh $< $(SOAK_TEST) $(SOAK_FIRST) $(SOAK_COUNT) $(SOAK_JOBS) $(SOAK_TIMEOUT) \
	  build/soak/tb_$(SOAK_BUILD)/$(SOAK_TEST) $(TB_FENCE_ARG) $(SOAK_ARGS)
