# ============================================================================
# shn_llc_vbuf.sby : victim buffer and write-pending table proof
# ============================================================================

[options]
mode bmc
depth 12
timeout 900

[engines]
abc bmc3

[script]
read_slang -D FORMAL -I. --blackboxed-module shn_ram_1r1w --top shn_llc_vbuf_prop shn_ram_1r1w.v shn_ram_1r1w_lw.v shn_llc_vbuf.v shn_llc_vbuf_prop.sv
prep -top shn_llc_vbuf_prop
flatten
techmap
opt -fast
setundef -anyseq

[files]
../rtl/include/shn_msg.vh
../rtl/common/shn_ram_1r1w.v
../rtl/common/shn_ram_1r1w_lw.v
../rtl/llc/shn_llc_vbuf.v
shn_llc_vbuf_prop.sv
