[tasks]
cover
induction

[options]
cover: mode cover
cover: depth 12
induction: mode prove
induction: depth 3

[engines]
cover: smtbmc yices
induction: smtbmc bitwuzla

[script]
read_slang --top sp_store_queue_formal -G SQ_ENTRIES=4 sp_lsu_pkg.sv sp_prio_pick.sv sp_onehot_enc.sv sp_store_queue_fwd.sv sp_store_queue_count.sv sp_store_queue_data.sv sp_store_queue_cmpl.sv sp_store_queue_head.sv sp_store_queue.sv sp_store_queue_formal.sv
prep -top sp_store_queue_formal
memory_map
opt -fast
setundef -undriven -anyseq

[files]
rtl/sp_lsu_pkg.sv
rtl/common/sp_prio_pick.sv
rtl/common/sp_onehot_enc.sv
rtl/sp_store_queue_fwd.sv
rtl/sp_store_queue_count.sv
rtl/sp_store_queue_data.sv
rtl/sp_store_queue_cmpl.sv
rtl/sp_store_queue_head.sv
rtl/sp_store_queue.sv
dv/formal/sp_store_queue_formal.sv
