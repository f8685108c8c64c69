# ============================================================================
# shn_llc_netport.sby : netport credit, link-level and order proofs
# ============================================================================

[tasks]
credit_direct
credit_staged
credit_short
order_req
order_rsp
order_dat

[options]
mode prove
timeout 900
credit_short: expect fail

[engines]
abc pdr

[script]
credit_direct: read_slang -D FORMAL -I. --top shn_llc_netport_prop -G DELAY=0 -G MIN_LOW=1 shn_fifo.v shn_rr_arb.v shn_link_credit.v shn_llc_netport.v shn_llc_netport_prop.sv
credit_staged: read_slang -D FORMAL -I. --top shn_llc_netport_prop -G DELAY=1 -G MIN_LOW=3 shn_fifo.v shn_rr_arb.v shn_link_credit.v shn_llc_netport.v shn_llc_netport_prop.sv
credit_short: read_slang -D FORMAL -I. --top shn_llc_netport_prop -G DELAY=1 -G MIN_LOW=2 shn_fifo.v shn_rr_arb.v shn_link_credit.v shn_llc_netport.v shn_llc_netport_prop.sv
order_req: read_slang -D FORMAL -I. --top shn_llc_netport_prop -G TRACK=3 -G REQ_GEN_DEPTH=3 -G REQ_WB_DEPTH=2 -G RSP_IN_DEPTH=2 -G DAT_IN_DEPTH=2 shn_fifo.v shn_rr_arb.v shn_link_credit.v shn_llc_netport.v shn_llc_netport_prop.sv
order_rsp: read_slang -D FORMAL -I. --top shn_llc_netport_prop -G TRACK=4 -G REQ_GEN_DEPTH=3 -G REQ_WB_DEPTH=2 -G RSP_IN_DEPTH=3 -G DAT_IN_DEPTH=2 shn_fifo.v shn_rr_arb.v shn_link_credit.v shn_llc_netport.v shn_llc_netport_prop.sv
order_dat: read_slang -D FORMAL -I. --top shn_llc_netport_prop -G TRACK=8 -G REQ_GEN_DEPTH=3 -G REQ_WB_DEPTH=2 -G RSP_IN_DEPTH=2 -G DAT_IN_DEPTH=2 shn_fifo.v shn_rr_arb.v shn_link_credit.v shn_llc_netport.v shn_llc_netport_prop.sv
prep -top shn_llc_netport_prop

[files]
../rtl/include/shn_msg.vh
../rtl/common/shn_fifo.v
../rtl/common/shn_rr_arb.v
../rtl/common/shn_link_credit.v
../rtl/llc/shn_llc_netport.v
shn_llc_netport_prop.sv
