# ============================================================================
# shn_llc_shr.sby : Inv fan-out and ack count proof
# ============================================================================

[tasks]
ack
cover

[options]
ack: mode prove
ack: depth 3
cover: mode cover
cover: depth 14
timeout 900

[engines]
smtbmc yices

[script]
ack: read_slang -D FORMAL -I. --blackboxed-module shn_ram_1r1w --top shn_llc_shr_prop shn_ram_1r1w.v shn_ram_1r1w_lw.v shn_fifo.v shn_llc_shr.v shn_llc_trk_ent.v shn_llc_shr_prop.sv
cover: read_slang -D FORMAL -I. --blackboxed-module shn_ram_1r1w --top shn_llc_shr_prop -G COVER=1 shn_ram_1r1w.v shn_ram_1r1w_lw.v shn_fifo.v shn_llc_shr.v shn_llc_trk_ent.v shn_llc_shr_prop.sv
prep -top shn_llc_shr_prop
flatten
memory_map
techmap
opt -fast
setundef -anyseq

[files]
../rtl/include/shn_msg.vh
../rtl/include/shn_cfg.vh
../rtl/include/shn_core.vh
../rtl/include/shn_age.vh
../rtl/include/shn_gran.vh
../rtl/common/shn_ram_1r1w.v
../rtl/common/shn_ram_1r1w_lw.v
../rtl/common/shn_fifo.v
../rtl/llc/shn_llc_shr.v
../rtl/llc/shn_llc_trk_ent.v
shn_llc_shr_prop.sv
