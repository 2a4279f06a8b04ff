# Replays of RV64 programs: traces from the emulator, run through the top testbench

REPLAY_PROGRAMS := copy sort list hash
REPLAY_BUILDS := large small min max
REPLAY_CASES := dv/tests/cases/rv64
REPLAY_RUNTIME := $(REPLAY_CASES)/start.S $(REPLAY_CASES)/rt.h

# Debian packages gcc-riscv64-unknown-elf and qemu-user
REQUIRED_TOOLS += riscv64-unknown-elf-gcc qemu-riscv64

build/replay/%.trace: dv/replay/rv64_trace.py $(REPLAY_RUNTIME) $(REPLAY_CASES)/%.c
	@mkdir -p $(@D)
	python3 dv/replay/rv64_trace.py --out $@ --work build/replay/$* \
	  $(REPLAY_CASES)/start.S $(REPLAY_CASES)/$*.c

# The top testbench's build rule does not list this file
$(foreach b,$(BUILDS),build/tb_$(b)/Vtb_top): dv/tb/tb_replay.svh

# One replay: program, build
define replay_test
TESTS += top_replay_$(1)_$(2)
TEST_NEEDS_top_replay_$(1)_$(2) := build/tb_$(2)/Vtb_top build/replay/$(1).trace
run-top_replay_$(1)_$(2): build/tb_$(2)/Vtb_top build/replay/$(1).trace
	@mkdir -p build/tb_$(2)/top_replay_$(1)_$(2)
	cd build/tb_$(2)/top_replay_$(1)_$(2) && ../Vtb_top +test=replay \
	  +trace=$(abspath build/replay/$(1).trace) +seed=1 $(VERILATOR_RUN_FLAGS) | tee run.log
	@grep -q '^PASS replay:' build/tb_$(2)/top_replay_$(1)_$(2)/run.log
endef

TEST_PREREQS += $(REPLAY_PROGRAMS:%=build/replay/%.trace)
$(foreach p,$(REPLAY_PROGRAMS),$(foreach b,$(REPLAY_BUILDS),\
  $(eval $(call replay_test,$(p),$(b)))))
