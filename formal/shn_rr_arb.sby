# ============================================================================
# shn_rr_arb.sby : round-robin grant and progress proof
# ============================================================================

[tasks]
n4
n5

[options]
mode prove
timeout 900

[engines]
abc pdr

[script]
n4: read_slang -D FORMAL --top shn_rr_arb_prop -G N=4 shn_rr_arb.v shn_rr_arb_prop.sv
n5: read_slang -D FORMAL --top shn_rr_arb_prop -G N=5 shn_rr_arb.v shn_rr_arb_prop.sv
prep -top shn_rr_arb_prop

[files]
../rtl/common/shn_rr_arb.v
shn_rr_arb_prop.sv
