# ============================================================================
# shn_llc_trk_hold.sby : tracker hold lookup proof
# ============================================================================

[tasks]
trk8
trk9

[options]
mode prove
timeout 900

[engines]
abc pdr

[script]
trk8: read_slang -D FORMAL -I. --top shn_llc_trk_hold_prop shn_llc_trk_hold.v shn_llc_trk_hold_prop.sv
trk9: read_slang -D FORMAL -I. --top shn_llc_trk_hold_prop -G NUM_TRACKERS=9 -G LINE_BYTES=128 -G NUM_SETS=1 shn_llc_trk_hold.v shn_llc_trk_hold_prop.sv
prep -top shn_llc_trk_hold_prop

[files]
../rtl/include/shn_msg.vh
../rtl/include/shn_cfg.vh
../rtl/llc/shn_llc_trk_hold.v
shn_llc_trk_hold_prop.sv
