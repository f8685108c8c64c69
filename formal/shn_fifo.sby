# ============================================================================
# shn_fifo.sby : FIFO order, loss and count proof
# ============================================================================

[tasks]
depth4
depth3

[options]
mode prove
timeout 900

[engines]
abc pdr

[script]
depth4: read_slang -D FORMAL --top shn_fifo_prop -G DEPTH=4 shn_fifo.v shn_fifo_prop.sv
depth3: read_slang -D FORMAL --top shn_fifo_prop -G DEPTH=3 shn_fifo.v shn_fifo_prop.sv
prep -top shn_fifo_prop

[files]
../rtl/common/shn_fifo.v
shn_fifo_prop.sv
