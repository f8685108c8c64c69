# ============================================================================
# shn_llc_trk_iss.sby : tracker issue progress proof
# ============================================================================

[tasks]
pick
spacing
wait
once

[options]
mode prove
pick: timeout 900
wait: timeout 900
once: timeout 900
spacing: depth 3
spacing: timeout 900

[engines]
pick: abc pdr
wait: abc pdr
once: abc pdr
spacing: smtbmc yices

[script]
pick: read_slang -D FORMAL -I. --top shn_llc_trk_iss_prop -G CHECK=13 shn_llc_trk_age.v shn_llc_trk_iss.v shn_llc_trk_iss_prop.sv
wait: read_slang -D FORMAL -I. --top shn_llc_trk_iss_prop -G CHECK=48 shn_llc_trk_age.v shn_llc_trk_iss.v shn_llc_trk_iss_prop.sv
once: read_slang -D FORMAL -I. --top shn_llc_trk_iss_prop -G CHECK=64 shn_llc_trk_age.v shn_llc_trk_iss.v shn_llc_trk_iss_prop.sv
spacing: read_slang -D FORMAL -I. --top shn_llc_trk_iss_prop -G CHECK=2 shn_llc_trk_age.v shn_llc_trk_iss.v shn_llc_trk_iss_prop.sv
prep -top shn_llc_trk_iss_prop

[files]
../rtl/include/shn_msg.vh
../rtl/include/shn_cfg.vh
../rtl/include/shn_core.vh
../rtl/include/shn_age.vh
../rtl/llc/shn_llc_trk_age.v
../rtl/llc/shn_llc_trk_iss.v
shn_llc_trk_iss_prop.sv
