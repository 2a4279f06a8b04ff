# Load queue unit tests: the large build's queue with two pipes, and the
# smallest legal queue with one pipe
LQ_UNIT_SOURCES := rtl/sp_lsu_pkg.sv rtl/common/sp_prio_pick.sv rtl/common/sp_onehot_enc.sv \
                   rtl/sp_load_queue_pick.sv rtl/sp_load_queue_wait.sv rtl/sp_load_queue_viol.sv \
                   rtl/sp_load_queue_perf.sv rtl/sp_load_queue_replay.sv rtl/sp_load_queue.sv \
                   dv/unit/load_queue/tb_load_queue.sv

TESTS += unit_load_queue unit_load_queue_min
TEST_PREREQS += build/unit_load_queue/Vtb_load_queue build/unit_load_queue_min/Vtb_load_queue

build/unit_load_queue/Vtb_load_queue: $(LQ_UNIT_SOURCES) $(VLT_WAIVERS)
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) --Mdir $(@D) -o Vtb_load_queue \
	  --top-module tb_load_queue -GLQ_ENTRIES=72 -GLD_PIPES=2 $(LQ_UNIT_SOURCES)

build/unit_load_queue_min/Vtb_load_queue: $(LQ_UNIT_SOURCES) $(VLT_WAIVERS)
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) --Mdir $(@D) -o Vtb_load_queue \
	  --top-module tb_load_queue -GLQ_ENTRIES=16 -GLD_PIPES=1 $(LQ_UNIT_SOURCES)

TEST_NEEDS_unit_load_queue := build/unit_load_queue/Vtb_load_queue
TEST_NEEDS_unit_load_queue_min := build/unit_load_queue_min/Vtb_load_queue

run-unit_load_queue: build/unit_load_queue/Vtb_load_queue
	$< $(VERILATOR_RUN_FLAGS) +seed=$(SEED)

run-unit_load_queue_min: build/unit_load_queue_min/Vtb_load_queue
	$< $(VERILATOR_RUN_FLAGS) +seed=$(SEED)

# Mark timing through a real load pipe and the queue
LQ_MARK_SOURCES := rtl/sp_lsu_pkg.sv rtl/common/sp_prio_pick.sv rtl/common/sp_onehot_enc.sv \
                   rtl/sp_load_queue_pick.sv rtl/sp_load_queue_wait.sv rtl/sp_load_queue_viol.sv \
                   rtl/sp_load_queue_perf.sv rtl/sp_load_queue_replay.sv rtl/sp_load_queue.sv \
                   rtl/sp_agen.sv rtl/sp_load_pipe_align.sv rtl/sp_load_pipe_result.sv \
                   rtl/sp_load_pipe_wb.sv rtl/sp_load_pipe.sv dv/unit/load_queue/tb_load_mark.sv

TESTS += unit_load_mark
TEST_PREREQS += build/unit_load_mark/Vtb_load_mark

build/unit_load_mark/Vtb_load_mark: $(LQ_MARK_SOURCES) $(VLT_WAIVERS)
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) --Mdir $(@D) -o Vtb_load_mark \
	  --top-module tb_load_mark $(LQ_MARK_SOURCES)

TEST_NEEDS_unit_load_mark := build/unit_load_mark/Vtb_load_mark
run-unit_load_mark: build/unit_load_mark/Vtb_load_mark
	$< $(VERILATOR_RUN_FLAGS) +seed=$(SEED)
