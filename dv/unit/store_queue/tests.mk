# Store queue unit tests: the large build's queue with two pipes, and the
# smallest legal queue with one pipe
SQ_UNIT_SOURCES := rtl/sp_lsu_pkg.sv rtl/common/sp_prio_pick.sv rtl/common/sp_onehot_enc.sv \
                   rtl/sp_store_queue_fwd.sv rtl/sp_store_queue_count.sv rtl/sp_store_queue.sv \
                   dv/unit/store_queue/tb_store_queue.sv

TESTS += unit_store_queue unit_store_queue_min
TEST_PREREQS += build/unit_store_queue/Vtb_store_queue build/unit_store_queue_min/Vtb_store_queue

build/unit_store_queue/Vtb_store_queue: $(SQ_UNIT_SOURCES) $(VLT_WAIVERS)
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) --Mdir $(@D) -o Vtb_store_queue \
	  --top-module tb_store_queue -GSQ_ENTRIES=56 -GLD_PIPES=2 $(SQ_UNIT_SOURCES)

build/unit_store_queue_min/Vtb_store_queue: $(SQ_UNIT_SOURCES) $(VLT_WAIVERS)
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) --Mdir $(@D) -o Vtb_store_queue \
	  --top-module tb_store_queue -GSQ_ENTRIES=12 -GLD_PIPES=1 $(SQ_UNIT_SOURCES)

run-unit_store_queue: build/unit_store_queue/Vtb_store_queue
	$< $(VERILATOR_RUN_FLAGS) +seed=$(SEED)

run-unit_store_queue_min: build/unit_store_queue_min/Vtb_store_queue
	$< $(VERILATOR_RUN_FLAGS) +seed=$(SEED)
