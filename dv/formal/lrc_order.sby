[options]
timeout 600
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL lrc_reset_seen.sv lrc_pkg.sv lrc_receive_pkg.sv lrc_order.sv lrc_order_formal.sv --top lrc_order_formal
prep -top lrc_order_formal
memory_map
opt -fast

[files]
../../rtl/common/lrc_reset_seen.sv
../../rtl/lrc_pkg.sv
../../rtl/receive/lrc_receive_pkg.sv
../../rtl/receive/lrc_order.sv
lrc_order_formal.sv
