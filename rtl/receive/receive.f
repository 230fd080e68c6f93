lrc_receive_pkg.sv
lrc_rx_check.sv
lrc_rx_segments.sv
lrc_rx_lookup.sv
lrc_rx_ecrc.sv
lrc_rx_parse.sv
lrc_rx_header.sv
lrc_rx_queue.sv
lrc_rx_append.sv
lrc_rx_posted_ring.sv
lrc_rx_cpl_ring.sv
lrc_rx_store.sv
lrc_rx_tl.sv
lrc_order.sv
