# ============================================================================
# shn_llc_tp_dec.sby : T3 sharer row on Inv jobs proof
# ============================================================================

[options]
mode prove
depth 2
timeout 900

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -I. --top shn_llc_tp_dec_prop shn_llc_tp_dec.v shn_llc_tp_dec_req.v shn_llc_tp_dec_upd.v shn_llc_tp_dec_prop.sv
prep -top shn_llc_tp_dec_prop

[files]
../rtl/include/shn_msg.vh
../rtl/include/shn_cfg.vh
../rtl/include/shn_state.vh
../rtl/include/shn_data.vh
../rtl/include/shn_core.vh
../rtl/include/shn_gran.vh
../rtl/include/shn_entry.vh
../rtl/llc/shn_llc_tp_dec.v
../rtl/llc/shn_llc_tp_dec_req.v
../rtl/llc/shn_llc_tp_dec_upd.v
shn_llc_tp_dec_prop.sv
