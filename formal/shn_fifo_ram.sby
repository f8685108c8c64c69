# ============================================================================
# shn_fifo_ram.sby : RAM FIFO order, loss, count and flag proof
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
depth4: read_slang -D FORMAL -D SYNTHESIS --top shn_fifo_ram_prop -G DEPTH=4 shn_ram_1r1w.v shn_fifo_ram.v shn_fifo_ram_prop.sv
depth3: read_slang -D FORMAL -D SYNTHESIS --top shn_fifo_ram_prop -G DEPTH=3 shn_ram_1r1w.v shn_fifo_ram.v shn_fifo_ram_prop.sv
prep -top shn_fifo_ram_prop
memory_map
opt -fast

[files]
../rtl/common/shn_ram_1r1w.v
../rtl/common/shn_fifo_ram.v
shn_fifo_ram_prop.sv
