// Saltpan-LSU design sources, package first and the top last
sp_lsu_pkg.sv
common/sp_prio_pick.sv
common/sp_onehot_enc.sv
common/sp_rr_arb.sv
common/sp_fifo.sv
common/sp_ram_1rw.sv
sp_agen.sv
sp_atomic_alu.sv
sp_atomic_resv.sv
sp_atomic.sv
sp_dcache.sv
sp_dcache_bank_queue.sv
sp_dcache_lp_victim.sv
sp_dcache_lp_drain_done.sv
sp_dcache_lp_atomic.sv
sp_dcache_lp_hold.sv
sp_dcache_lp_select.sv
sp_dcache_lp_lookup.sv
sp_dcache_line_pipe.sv
sp_dcache_state.sv
sp_dispatch.sv
sp_dtlb.sv
sp_load_pipe.sv
sp_load_pipe_align.sv
sp_load_pipe_result.sv
sp_load_pipe_wb.sv
sp_load_queue.sv
sp_load_queue_pick.sv
sp_load_queue_perf.sv
sp_load_queue_replay.sv
sp_load_queue_viol.sv
sp_load_queue_wait.sv
sp_mdp.sv
sp_miss_unit.sv
sp_miss_unit_alloc.sv
sp_miss_unit_install.sv
sp_miss_unit_snoop_queue.sv
sp_miss_unit_snoop.sv
sp_miss_unit_wb.sv
sp_miss_unit_req.sv
sp_miss_unit_ack.sv
sp_ordering.sv
sp_prefetch_window.sv
sp_prefetch_table.sv
sp_prefetch_queue.sv
sp_prefetch.sv
sp_sta_pipe.sv
sp_store_drain.sv
sp_store_queue.sv
sp_store_queue_cmpl.sv
sp_store_queue_count.sv
sp_store_queue_data.sv
sp_store_queue_fwd.sv
sp_store_queue_head.sv
sp_lsu.sv
