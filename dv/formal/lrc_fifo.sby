[tasks]
depth4
depth5

[options]
timeout 600
mode prove

[engines]
abc pdr

[script]
depth4: read_slang -DFORMAL lrc_reset_seen.sv lrc_fifo.sv lrc_fifo_formal.sv --top lrc_fifo_formal -G DEPTH=4
depth5: read_slang -DFORMAL lrc_reset_seen.sv lrc_fifo.sv lrc_fifo_formal.sv --top lrc_fifo_formal -G DEPTH=5
prep -top lrc_fifo_formal

[files]
../../rtl/common/lrc_reset_seen.sv
../../rtl/common/lrc_fifo.sv
lrc_fifo_formal.sv
