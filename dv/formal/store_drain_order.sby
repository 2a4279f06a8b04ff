[tasks]
cover
induction

[options]
cover: mode cover
cover: depth 16
induction: mode prove
induction: depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang --top sp_store_drain_formal -G WC_ENTRIES=2 sp_lsu_pkg.sv sp_store_drain.sv sp_store_drain_formal.sv
prep -top sp_store_drain_formal
memory_map
opt -fast
setundef -undriven -anyseq

[files]
rtl/sp_lsu_pkg.sv
rtl/sp_store_drain.sv
dv/formal/sp_store_drain_formal.sv
