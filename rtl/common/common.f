lrc_rst_sync.sv
lrc_reset_seen.sv
lrc_fifo.sv
lrc_secded_pkg.sv
lrc_secded_enc.sv
lrc_secded_dec.sv
lrc_secded_line.sv
lrc_ram.sv
lrc_regfile.sv
lrc_crc32_lane.sv
lrc_dllp_crc.sv
lrc_ring_pairs.sv
lrc_ring.sv
