# ============================================================================
# shn_llc_link_rx.sby : link to receive queue delivery proof
# ============================================================================

[tasks]
count
track_req
track_rsp
track_dat

[options]
mode prove
timeout 900

[engines]
abc pdr

[script]
count: read_slang -D FORMAL -I. --top shn_llc_link_rx_prop -G TRACK=0 shn_fifo.v shn_rr_arb.v shn_link_credit.v shn_llc_netport.v shn_llc_link_rx_prop.sv
track_req: read_slang -D FORMAL -I. --top shn_llc_link_rx_prop -G TRACK=3 shn_fifo.v shn_rr_arb.v shn_link_credit.v shn_llc_netport.v shn_llc_link_rx_prop.sv
track_rsp: read_slang -D FORMAL -I. --top shn_llc_link_rx_prop -G TRACK=4 shn_fifo.v shn_rr_arb.v shn_link_credit.v shn_llc_netport.v shn_llc_link_rx_prop.sv
track_dat: read_slang -D FORMAL -I. --top shn_llc_link_rx_prop -G TRACK=8 shn_fifo.v shn_rr_arb.v shn_link_credit.v shn_llc_netport.v shn_llc_link_rx_prop.sv
prep -top shn_llc_link_rx_prop

[files]
../rtl/include/shn_msg.vh
../rtl/common/shn_fifo.v
../rtl/common/shn_rr_arb.v
../rtl/common/shn_link_credit.v
../rtl/llc/shn_llc_netport.v
shn_llc_link_rx_prop.sv
