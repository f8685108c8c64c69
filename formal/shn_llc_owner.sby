# ============================================================================
# shn_llc_owner.sby : owner engine forward and answer proof
# ============================================================================

[tasks]
forward
bound
count
answer
cover

[options]
~cover: mode prove
cover: mode cover
timeout 900
forward: depth 3
bound: depth 3
cover: depth 12

[engines]
forward: smtbmc yices
bound: smtbmc yices
count: abc pdr
answer: abc pdr
cover: smtbmc yices

[script]
forward: read_slang -D FORMAL -I. --top shn_llc_owner_prop -G CHECK=1 shn_fifo.v shn_llc_owner.v shn_llc_owner_prop.sv
bound: read_slang -D FORMAL -I. --top shn_llc_owner_prop -G CHECK=9 shn_fifo.v shn_llc_owner.v shn_llc_owner_prop.sv
count: read_slang -D FORMAL -I. --top shn_llc_owner_prop -G CHECK=2 shn_fifo.v shn_llc_owner.v shn_llc_owner_prop.sv
answer: read_slang -D FORMAL -I. --top shn_llc_owner_prop -G CHECK=4 shn_fifo.v shn_llc_owner.v shn_llc_owner_prop.sv
cover: read_slang -D FORMAL -I. --top shn_llc_owner_prop -G CHECK=16 shn_fifo.v shn_llc_owner.v shn_llc_owner_prop.sv
prep -top shn_llc_owner_prop
flatten
techmap
opt -fast
setundef -anyseq

[files]
../rtl/include/shn_msg.vh
../rtl/include/shn_cfg.vh
../rtl/include/shn_core.vh
../rtl/include/shn_state.vh
../rtl/include/shn_gran.vh
../rtl/common/shn_fifo.v
../rtl/llc/shn_llc_owner.v
shn_llc_owner_prop.sv
