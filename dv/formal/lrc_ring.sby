[tasks]
pointers
data

[options]
timeout 600
pointers: mode prove
pointers: depth 1
data: mode bmc
data: depth 5

[engines]
pointers: smtbmc bitwuzla
data: smtbmc yices

[script]
pointers: read_slang -DFORMAL lrc_reset_seen.sv lrc_pkg.sv lrc_secded_pkg.sv lrc_secded_enc.sv lrc_secded_dec.sv lrc_ram.sv lrc_ring.sv lrc_ring_formal.sv --top lrc_ring_formal -G CHECK_DATA=0
data: read_slang -DFORMAL lrc_reset_seen.sv lrc_pkg.sv lrc_secded_pkg.sv lrc_secded_enc.sv lrc_secded_dec.sv lrc_ram.sv lrc_ring.sv lrc_ring_formal.sv --top lrc_ring_formal -G CHECK_DATA=1
prep -top lrc_ring_formal

[files]
../../rtl/common/lrc_reset_seen.sv
../../rtl/lrc_pkg.sv
../../rtl/common/lrc_secded_pkg.sv
../../rtl/common/lrc_secded_enc.sv
../../rtl/common/lrc_secded_dec.sv
../../rtl/common/lrc_ram.sv
../../rtl/common/lrc_ring.sv
lrc_ring_formal.sv
