[options]
timeout 600
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL lrc_reset_seen.sv lrc_pkg.sv lrc_secded_pkg.sv lrc_secded_enc.sv lrc_secded_dec.sv lrc_secded_line.sv lrc_ram.sv lrc_dl_tx_replay.sv lrc_dl_tx_replay_formal.sv --top lrc_dl_tx_replay_formal -G MIN_LENGTH=8
prep -top lrc_dl_tx_replay_formal
memory_map
opt -fast

[files]
../../rtl/common/lrc_reset_seen.sv
../../rtl/lrc_pkg.sv
../../rtl/common/lrc_secded_pkg.sv
../../rtl/common/lrc_secded_enc.sv
../../rtl/common/lrc_secded_dec.sv
../../rtl/common/lrc_secded_line.sv
../../rtl/common/lrc_ram.sv
../../rtl/dl_tx/lrc_dl_tx_replay.sv
lrc_dl_tx_replay_formal.sv
