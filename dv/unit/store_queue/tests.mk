# Store queue unit tests: the large build's queue with two pipes, and the
# smallest legal queue with one pipe
SQ_UNIT_SOURCES := rtl/sp_lsu_pkg.sv rtl/common/sp_prio_pick.sv rtl/common/sp_onehot_enc.sv \
                   rtl/sp_store_queue_fwd.sv rtl/sp_store_queue_count.sv rtl/sp_store_queue_data.sv rtl/sp_store_queue_cmpl.sv \
                   rtl/sp_store_queue_head.sv rtl/sp_store_queue.sv \
                   dv/unit/store_queue/tb_store_queue.sv

TESTS += unit_store_queue unit_store_queue_min
TEST_PREREQS += build/unit_store_queue/Vtb_store_queue build/unit_store_queue_min/Vtb_store_queue

build/unit_store_queue/Vtb_store_queue: $(SQ_UNIT_SOURCES) $(VLT_WAIVERS)
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) --Mdir $(@D) -o Vtb_store_queue \
	  --top-module tb_store_queue -GSQ_ENTRIES=56 -GLD_PIPES=2 $(SQ_UNIT_SOURCES)

build/unit_store_queue_min/Vtb_store_queue: $(SQ_UNIT_SOURCES) $(VLT_WAIVERS)
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) --Mdir $(@D) -o Vtb_store_queue \
	  --top-module tb_store_queue -GSQ_ENTRIES=12 -GLD_PIPES=1 $(SQ_UNIT_SOURCES)

TEST_NEEDS_unit_store_queue := build/unit_store_queue/Vtb_store_queue
TEST_NEEDS_unit_store_queue_min := build/unit_store_queue_min/Vtb_store_queue

run-unit_store_queue: build/unit_store_queue/Vtb_store_queue
	$< $(VERILATOR_RUN_FLAGS) +seed=$(SEED)

run-unit_store_queue_min: build/unit_store_queue_min/Vtb_store_queue
	$< $(VERILATOR_RUN_FLAGS) +seed=$(SEED)

# Store drain release and same-address order, at the largest and smallest
# write-combine buffers
SD_UNIT_SOURCES := rtl/sp_lsu_pkg.sv rtl/sp_store_drain.sv dv/unit/store_queue/tb_store_drain.sv

TESTS += unit_store_drain unit_store_drain_min

build/unit_store_drain/Vtb_store_drain: $(SD_UNIT_SOURCES) $(VLT_WAIVERS)
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) --Mdir $(@D) -o Vtb_store_drain \
	  --top-module tb_store_drain -GWC_ENTRIES=8 $(SD_UNIT_SOURCES)

build/unit_store_drain_min/Vtb_store_drain: $(SD_UNIT_SOURCES) $(VLT_WAIVERS)
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) --Mdir $(@D) -o Vtb_store_drain \
	  --top-module tb_store_drain -GWC_ENTRIES=2 $(SD_UNIT_SOURCES)

TEST_NEEDS_unit_store_drain :=
TEST_NEEDS_unit_store_drain_min :=

run-unit_store_drain: build/unit_store_drain/Vtb_store_drain
	$< $(VERILATOR_RUN_FLAGS) +seed=$(SEED)

run-unit_store_drain_min: build/unit_store_drain_min/Vtb_store_drain
	$< $(VERILATOR_RUN_FLAGS) +seed=$(SEED)

# Store-address pipe: permissions, alignment faults and causes of LR, SC and AMO,
# and stores parked on TLB misses
STA_UNIT_SOURCES := rtl/sp_lsu_pkg.sv rtl/sp_agen.sv rtl/sp_sta_pipe.sv dv/unit/store_queue/tb_sta_pipe.sv

TESTS += unit_sta_pipe

build/unit_sta_pipe/Vtb_sta_pipe: $(STA_UNIT_SOURCES) $(VLT_WAIVERS)
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) --Mdir $(@D) -o Vtb_sta_pipe \
	  --top-module tb_sta_pipe $(STA_UNIT_SOURCES)

TEST_NEEDS_unit_sta_pipe :=
run-unit_sta_pipe: build/unit_sta_pipe/Vtb_sta_pipe
	$< $(VERILATOR_RUN_FLAGS) +seed=$(SEED)
