lrc_transmit_pkg.sv
lrc_tx_queue.sv
lrc_tx_posted_data.sv
lrc_tx_out_fifo.sv
lrc_tx_tl_issue.sv
lrc_tx_tl.sv
lrc_axi_in_write.sv
lrc_axi_in_data.sv
lrc_axi_in_read.sv
lrc_axi_in_cpl.sv
lrc_axi_in.sv
