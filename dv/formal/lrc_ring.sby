[tasks]
pointers
data
data_pairs

[options]
timeout 600
pointers: mode prove
pointers: depth 1
data: mode bmc
data: depth 5
data_pairs: mode bmc
data_pairs: depth 5

[engines]
pointers: smtbmc bitwuzla
data: smtbmc yices
data_pairs: smtbmc yices

[script]
pointers: read_slang -DFORMAL lrc_reset_seen.sv lrc_pkg.sv lrc_secded_pkg.sv lrc_secded_enc.sv lrc_secded_dec.sv lrc_secded_line.sv lrc_ram.sv lrc_regfile.sv lrc_ring_pairs.sv lrc_ring.sv lrc_ring_formal.sv --top lrc_ring_formal -G CHECK_DATA=0
data: read_slang -DFORMAL lrc_reset_seen.sv lrc_pkg.sv lrc_secded_pkg.sv lrc_secded_enc.sv lrc_secded_dec.sv lrc_secded_line.sv lrc_ram.sv lrc_regfile.sv lrc_ring_pairs.sv lrc_ring.sv lrc_ring_formal.sv --top lrc_ring_formal -G CHECK_DATA=1
data_pairs: read_slang -DFORMAL lrc_reset_seen.sv lrc_pkg.sv lrc_secded_pkg.sv lrc_secded_enc.sv lrc_secded_dec.sv lrc_secded_line.sv lrc_ram.sv lrc_regfile.sv lrc_ring_pairs.sv lrc_ring.sv lrc_ring_formal.sv --top lrc_ring_formal -G CHECK_DATA=1 -G PAIRS=1
prep -top lrc_ring_formal

[files]
../../rtl/common/lrc_reset_seen.sv
../../rtl/lrc_pkg.sv
../../rtl/common/lrc_secded_pkg.sv
../../rtl/common/lrc_secded_enc.sv
../../rtl/common/lrc_secded_dec.sv
../../rtl/common/lrc_secded_line.sv
../../rtl/common/lrc_ram.sv
../../rtl/common/lrc_regfile.sv
../../rtl/common/lrc_ring_pairs.sv
../../rtl/common/lrc_ring.sv
lrc_ring_formal.sv
