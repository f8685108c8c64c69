# ============================================================================
# shn_llc_trk_age.sby : tracker age order and issue pick proof
# ============================================================================

[options]
mode prove
timeout 900

[engines]
abc pdr

[script]
read_slang -D FORMAL -I. --top shn_llc_trk_age_prop shn_llc_trk_age.v shn_llc_trk_age_prop.sv
prep -top shn_llc_trk_age_prop

[files]
../rtl/include/shn_age.vh
../rtl/llc/shn_llc_trk_age.v
shn_llc_trk_age_prop.sv
