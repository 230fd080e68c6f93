lrc_outbound_pkg.sv
lrc_axi_out_window.sv
lrc_axi_out_match.sv
lrc_axi_out_ar_match.sv
lrc_axi_out_aw_match.sv
lrc_axi_out_decode.sv
lrc_axi_out_piece.sv
lrc_axi_out_read.sv
lrc_axi_out_ticket.sv
lrc_axi_out_write_data.sv
lrc_axi_out_write.sv
lrc_axi_out_park.sv
lrc_axi_out.sv
lrc_id_order.sv
lrc_tag_table_free.sv
lrc_tag_table_lookup.sv
lrc_tag_table_release.sv
lrc_tag_table_records.sv
lrc_tag_table_decide.sv
lrc_tag_table_finish.sv
lrc_tag_table_query.sv
lrc_tag_table.sv
lrc_tag_order_reads.sv
lrc_tag_order_expiry.sv
lrc_tag_order_fields.sv
lrc_tag_order_fit.sv
lrc_tag_order_first.sv
lrc_tag_order.sv
lrc_tag_read_plan.sv
lrc_tag_read_out.sv
lrc_tag_read.sv
lrc_tag_write.sv
lrc_tag_ahead.sv
lrc_tag_tracker.sv
