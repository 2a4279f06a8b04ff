# Protocol model checks, run with "make model" (outside CI)

RUMUR ?= rumur
MODEL_CC ?= gcc
MODEL_CFLAGS := -std=c11 -O2 -mcx16
MODEL_LIBS := -lpthread
MODEL_TIMEOUT ?= 300
MODEL_THREADS ?= 2
MODEL_BUILD := build/model
MODEL_CASES := $(wildcard dv/tests/cases/protocol/*.txt)

# Each run is a model source and the constants that set its size.
MODEL_RUNS := coherence coherence_holds coherence_atomics coherence_lone_hold \
              coherence_resets line_pipe line_pipe_one_way line_pipe_three_ways \
              line_pipe_storm line_pipe_victims line_pipe_hold_bound \
              line_pipe_hold_behind_installs

coherence_SOURCE := model/coherence.m
coherence_CONSTANTS := ANY_EVICTION=false
coherence_holds_SOURCE := model/coherence.m
coherence_holds_CONSTANTS := DEPENDENT_WRITES=true ANY_EVICTION=false \
                             RESET_BUDGET=0
coherence_atomics_SOURCE := model/coherence.m
coherence_atomics_CONSTANTS := ATOMIC_WRITES=true DEPENDENT_WRITES=true \
                               ANY_EVICTION=false RESET_BUDGET=0
coherence_lone_hold_SOURCE := model/coherence.m
coherence_lone_hold_CONSTANTS := WAY_COUNT=2 LONE_WRITER=true \
                                 DEPENDENT_WRITES=true ANY_EVICTION=false
coherence_resets_SOURCE := model/coherence.m
coherence_resets_CONSTANTS := WAY_COUNT=2 DEPENDENT_WRITES=true \
                              ANY_EVICTION=false
line_pipe_SOURCE := model/line_pipe.m
line_pipe_CONSTANTS :=
line_pipe_one_way_SOURCE := model/line_pipe.m
line_pipe_one_way_CONSTANTS := WAY_COUNT=1
line_pipe_three_ways_SOURCE := model/line_pipe.m
line_pipe_three_ways_CONSTANTS := WAY_COUNT=3 LINE_COUNT=3 FILL_COUNT=1 \
                                CHECK_PROGRESS=false
line_pipe_storm_SOURCE := model/line_pipe.m
line_pipe_storm_CONSTANTS := SNOOP_STORM=true CHECK_PROGRESS=false
line_pipe_victims_SOURCE := model/line_pipe.m
line_pipe_victims_CONSTANTS := LINE_COUNT=3 FILL_COUNT=1 CHECK_HOLD=false \
                               CHECK_PROGRESS=false
line_pipe_hold_bound_SOURCE := model/line_pipe.m
line_pipe_hold_bound_CONSTANTS := LINE_COUNT=3 FILL_COUNT=1 HOLD_CYCLES=14 \
                                  CHECK_PROGRESS=false

# Runs that must stop with a given error. A removal switches off one rule
# whose counterexample has no case file. A known failure has every rule in
# place and stands for an open issue of the design. Any other error, or none,
# fails the run.
MODEL_REMOVALS := line_pipe_no_snoop_read_port line_pipe_no_victim_read_port \
                  line_pipe_no_held_victim line_pipe_no_drain_turn \
                  line_pipe_no_held_over_installs
MODEL_KNOWN_FAILURES :=

line_pipe_no_snoop_read_port_SOURCE := model/line_pipe.m
line_pipe_no_snoop_read_port_CONSTANTS := RULE_SNOOP_READ_PORT=false
line_pipe_no_snoop_read_port_ERROR := line leaves the cache without the last store
line_pipe_no_victim_read_port_SOURCE := model/line_pipe.m
line_pipe_no_victim_read_port_CONSTANTS := RULE_VICTIM_READ_PORT=false \
  LINE_COUNT=3 FILL_COUNT=1 CHECK_HOLD=false CHECK_PROGRESS=false
line_pipe_no_victim_read_port_ERROR := line leaves the cache without the last store
line_pipe_no_held_victim_SOURCE := model/line_pipe.m
line_pipe_no_held_victim_CONSTANTS := RULE_HELD_NOT_VICTIM=false WAY_COUNT=1
line_pipe_no_held_victim_ERROR := a held line stays owned until its write performs
line_pipe_no_drain_turn_SOURCE := model/line_pipe.m
line_pipe_no_drain_turn_CONSTANTS := RULE_DRAIN_TURN=false LINE_COUNT=3 \
  FILL_COUNT=1 CHECK_HOLD=false CHECK_PROGRESS=false
line_pipe_no_drain_turn_ERROR := drain kept out of P0 behind more than FILL_COUNT installs

line_pipe_no_held_over_installs_SOURCE := model/line_pipe.m
line_pipe_no_held_over_installs_CONSTANTS := RULE_HELD_OVER_INSTALLS=false \
  LINE_COUNT=3 FILL_COUNT=1 CHECK_PROGRESS=false
line_pipe_no_held_over_installs_ERROR := hold expired before its write performed

line_pipe_hold_behind_installs_SOURCE := model/line_pipe.m
line_pipe_hold_behind_installs_CONSTANTS := LINE_COUNT=3 FILL_COUNT=1 \
                                            CHECK_PROGRESS=false

# Shell helper: copy a model and set constants given as NAME=VALUE. A name
# the model does not define is an error, so a renamed constant cannot turn
# a run into a copy of another.
MODEL_EDIT = model_edit() { \
  edit_source=$$1; edit_target=$$2; shift 2; \
  cp $$edit_source $$edit_target || return 1; \
  for edit_pair in "$$@"; do \
    edit_name=$${edit_pair%%=*}; edit_setting=$${edit_pair\#*=}; \
    grep -q "^  $$edit_name : [A-Za-z0-9]*;" $$edit_target \
      || { echo "$$edit_source has no constant $$edit_name"; return 1; }; \
    sed -i "s/^  $$edit_name : [A-Za-z0-9]*;/  $$edit_name : $$edit_setting;/" $$edit_target; \
  done; }

.PHONY: model model-check model-cases model-failures

model: model-check model-cases model-failures

model-check: $(addprefix $(MODEL_BUILD)/,$(addsuffix .pass,$(MODEL_RUNS)))

model-failures: $(addprefix $(MODEL_BUILD)/,$(addsuffix .fail,$(MODEL_REMOVALS) \
                  $(MODEL_KNOWN_FAILURES)))

# A run passes only when the verifier finished and reported no error. A
# time-out or a crash fails it.
define MODEL_RUN
$(MODEL_BUILD)/$(1).pass: $$($(1)_SOURCE) model/model.mk
	@mkdir -p $(MODEL_BUILD)
	@rm -f $$@
	@$$(MODEL_EDIT); model_edit $$< $(MODEL_BUILD)/$(1).m $$($(1)_CONSTANTS)
	$(RUMUR) --quiet --threads $(MODEL_THREADS) --output $(MODEL_BUILD)/$(1).c $(MODEL_BUILD)/$(1).m
	$(MODEL_CC) $(MODEL_CFLAGS) -o $(MODEL_BUILD)/$(1) $(MODEL_BUILD)/$(1).c $(MODEL_LIBS)
	@status=0; \
	timeout $(MODEL_TIMEOUT) $(MODEL_BUILD)/$(1) > $(MODEL_BUILD)/$(1).log 2>&1 || status=$$$$?; \
	if [ $$$$status -eq 124 ]; then \
	  echo "model $(1): FAIL, time-out after $(MODEL_TIMEOUT) s"; exit 1; fi; \
	if [ $$$$status -ne 0 ] || ! grep -q 'No error found' $(MODEL_BUILD)/$(1).log; then \
	  echo "model $(1): FAIL (exit $$$$status), see $(MODEL_BUILD)/$(1).log"; exit 1; fi; \
	echo "model $(1): pass, $$$$(grep -o '[0-9]* states, [0-9]* rules fired in [0-9]*s' $(MODEL_BUILD)/$(1).log)"
	@touch $$@
endef

$(foreach run,$(MODEL_RUNS),$(eval $(call MODEL_RUN,$(run))))

# $(2) says in the message which kind of run it is
define MODEL_FAIL
$(MODEL_BUILD)/$(1).fail: $$($(1)_SOURCE) model/model.mk
	@mkdir -p $(MODEL_BUILD)
	@rm -f $$@
	@$$(MODEL_EDIT); model_edit $$< $(MODEL_BUILD)/$(1).m $$($(1)_CONSTANTS)
	$(RUMUR) --quiet --threads $(MODEL_THREADS) --output $(MODEL_BUILD)/$(1).c $(MODEL_BUILD)/$(1).m
	$(MODEL_CC) $(MODEL_CFLAGS) -o $(MODEL_BUILD)/$(1) $(MODEL_BUILD)/$(1).c $(MODEL_LIBS)
	@status=0; \
	timeout $(MODEL_TIMEOUT) $(MODEL_BUILD)/$(1) > $(MODEL_BUILD)/$(1).log 2>&1 || status=$$$$?; \
	if [ $$$$status -eq 124 ]; then \
	  echo "model $(1): FAIL, time-out after $(MODEL_TIMEOUT) s"; exit 1; fi; \
	if [ $$$$status -eq 0 ] || ! grep -q 'error(s) found' $(MODEL_BUILD)/$(1).log \
	   || ! grep -qF '$$($(1)_ERROR)' $(MODEL_BUILD)/$(1).log; then \
	  echo "model $(1): FAIL, expected \"$$($(1)_ERROR)\", see $(MODEL_BUILD)/$(1).log"; exit 1; fi; \
	echo "model $(1): $(2), \"$$($(1)_ERROR)\" after $$$$(grep -o '[0-9]* states, [0-9]* rules fired in [0-9]*s' $(MODEL_BUILD)/$(1).log)"
	@touch $$@
endef

$(foreach run,$(MODEL_REMOVALS),$(eval $(call MODEL_FAIL,$(run),error without its rule)))
$(foreach run,$(MODEL_KNOWN_FAILURES),$(eval $(call MODEL_FAIL,$(run),known failure)))

# Every protocol case names the rule whose removal produced it, and the
# size it was found at. The run switches that rule off and must report the
# case's error, which shows that the model's checks can fail and that the
# case still reproduces.
model-cases: $(MODEL_CASES) $(wildcard model/*.m)
	@mkdir -p $(MODEL_BUILD)/cases
	@$(MODEL_EDIT); \
	failed=0; \
	for case in $(MODEL_CASES); do \
	  name=$$(basename $$case .txt); \
	  model=$$(sed -n 's/^model: //p' $$case); \
	  rule=$$(sed -n 's/^rule-removed: //p' $$case); \
	  constants=$$(sed -n 's/^constants: //p' $$case); \
	  expected=$$(sed -n 's/^model-error: //p' $$case); \
	  out=$(MODEL_BUILD)/cases/$$name; \
	  if [ ! -f model/$$model.m ] || [ -z "$$rule" ] || [ -z "$$expected" ]; then \
	    echo "case $$name: FAIL, missing model, rule-removed or model-error"; \
	    failed=1; continue; fi; \
	  if ! model_edit model/$$model.m $$out.m $$rule=false $$constants \
	     || ! $(RUMUR) --quiet --threads 1 --output $$out.c $$out.m \
	     || ! $(MODEL_CC) $(MODEL_CFLAGS) -o $$out $$out.c $(MODEL_LIBS); then \
	    echo "case $$name: FAIL, build"; failed=1; continue; fi; \
	  status=0; \
	  timeout $(MODEL_TIMEOUT) $$out > $$out.log 2>&1 || status=$$?; \
	  if [ $$status -eq 124 ]; then \
	    echo "case $$name: FAIL, time-out"; failed=1; \
	  elif [ $$status -ne 0 ] && grep -q 'error(s) found' $$out.log \
	       && grep -qF "$$expected" $$out.log; then \
	    echo "case $$name: reproduced without $$rule"; \
	  else \
	    echo "case $$name: FAIL, expected \"$$expected\", see $$out.log"; failed=1; \
	  fi; \
	done; \
	[ $$failed -eq 0 ]
