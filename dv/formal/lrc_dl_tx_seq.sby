[options]
timeout 600
mode prove
depth 1

[engines]
smtbmc yices

[script]
read_slang -DFORMAL lrc_reset_seen.sv lrc_pkg.sv lrc_secded_pkg.sv lrc_secded_enc.sv lrc_secded_dec.sv lrc_secded_line.sv fakeram7_2048x39.sv lrc_ram.sv lrc_dl_tx_replay.sv lrc_dl_tx_seq_formal.sv --top lrc_dl_tx_seq_formal
prep -top lrc_dl_tx_seq_formal
cutpoint w:u_replay.u_index.rvalid w:u_replay.u_index.rdata w:u_replay.u_index.uncorrectable w:u_replay.u_index.ecc
opt_clean
memory_map
opt -fast

[files]
../../rtl/common/lrc_reset_seen.sv
../../rtl/lrc_pkg.sv
../../rtl/common/lrc_secded_pkg.sv
../../rtl/common/lrc_secded_enc.sv
../../rtl/common/lrc_secded_dec.sv
../../rtl/common/lrc_secded_line.sv
../../rtl/sim/fakeram7_2048x39.sv
../../rtl/common/lrc_ram.sv
../../rtl/dl_tx/lrc_dl_tx_replay.sv
lrc_dl_tx_seq_formal.sv
