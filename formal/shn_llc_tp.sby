# ============================================================================
# shn_llc_tp.sby : tag pipeline line state and ownership proof
# ============================================================================

[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 20
cover: mode cover
cover: depth 20
timeout 900

[engines]
bmc: smtbmc yices
cover: smtbmc yices

[script]
read_slang -D FORMAL -I. --top shn_llc_tp_prop shn_ram_1r1w.v shn_llc_tp.v shn_llc_tp_stage.v shn_llc_tp_tags.v shn_llc_tp_t2.v shn_llc_tp_t3.v shn_llc_tp_dec.v shn_llc_tp_dec_req.v shn_llc_tp_dec_upd.v shn_llc_tp_prop.sv
prep -top shn_llc_tp_prop
flatten
memory_map
opt -fast
techmap
opt -fast
setundef -undriven -anyseq

[files]
../rtl/include/shn_msg.vh
../rtl/include/shn_cfg.vh
../rtl/include/shn_state.vh
../rtl/include/shn_data.vh
../rtl/include/shn_core.vh
../rtl/include/shn_gran.vh
../rtl/include/shn_entry.vh
../rtl/include/shn_tp_bundle.vh
../rtl/common/shn_ram_1r1w.v
../rtl/llc/shn_llc_tp.v
../rtl/llc/shn_llc_tp_stage.v
../rtl/llc/shn_llc_tp_tags.v
../rtl/llc/shn_llc_tp_t2.v
../rtl/llc/shn_llc_tp_t3.v
../rtl/llc/shn_llc_tp_dec.v
../rtl/llc/shn_llc_tp_dec_req.v
../rtl/llc/shn_llc_tp_dec_upd.v
shn_llc_tp_prop.sv
