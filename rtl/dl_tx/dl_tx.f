lrc_dl_tx_frame.sv
lrc_dl_tx_lines.sv
lrc_dl_tx_buffer.sv
lrc_dl_tx_insert.sv
lrc_dl_tx_pack.sv
lrc_dl_tx_dllp.sv
lrc_dl_tx_replay.sv
lrc_dl_tx.sv
