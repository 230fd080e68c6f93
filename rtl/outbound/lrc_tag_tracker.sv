// Tag and completion tracker: tags, completion ring reservation, timeouts, AXI R and B per ID.
module lrc_tag_tracker
  import lrc_pkg::*;
  import lrc_outbound_pkg::*;
#(
    parameter lrc_config_t CFG = LRC_DEFAULT_CONFIG,
    parameter type axi_req_t = lrc_pkg::axi_req_t,
    parameter type axi_resp_t = lrc_pkg::axi_resp_t,
    localparam int unsigned TAG_INDEX_BITS = $clog2(CFG.num_tags),
    localparam int unsigned POS_BITS = cpl_position_bits(CFG.cpl_ring_bytes)
) (
    input logic clk,
    input logic rst_n,
    input settings_t settings,
    input drain_t drain,
    // AXI subordinate B and R
    // verilator lint_off UNUSEDSIGNAL
    // Only BREADY and RREADY are read here.
    input axi_req_t s_axi_req,
    // verilator lint_on UNUSEDSIGNAL
    output axi_resp_t s_axi_resp,  // b, b_valid, r, r_valid driven here
    // NP TLPs leaving lrc_tx_tl, and timed-out tags it must cancel
    input logic np_sent_valid,
    input logic [TAG_BITS-1:0] np_sent_tag,
    input logic np_cancel_valid,
    input logic [TAG_BITS-1:0] np_cancel_tag,
    output logic [CFG.num_tags-1:0] tag_expired,
    // completion checks for lrc_rx_tl, one cycle from lookup to match
    input cpl_lookup_t [2:0] cpl_lookup,
    output cpl_match_t [2:0] cpl_match,
    // completions released in order by lrc_order
    input logic cpl_release_valid,
    output logic cpl_release_ready,
    input cpl_release_t cpl_release,
    // completions as they are queued, two cycles ahead of their release
    input cpl_ahead_t [1:0] cpl_ahead,
    // completion ring read, the ring sits in lrc_rx_tl
    output pair_read_t cpl_ring_read,
    input pair_data_t cpl_ring_data,
    output ring_ptr_t cpl_ring_free_ptr,
    // status
    output logic outbound_answered,
    output logic [TAG_INDEX_BITS:0] quarantine_count,
    output err_report_t err,
    output logic write_stalled,  // containment trigger
    // free tags offered to lrc_axi_out
    output logic rd_tag_valid,
    output logic [TAG_INDEX_BITS-1:0] rd_tag,
    output logic np_tag_valid,
    output logic [TAG_INDEX_BITS-1:0] np_tag,
    output logic rd_take_ready,
    input logic rd_take_valid,
    input logic rd_take_np,
    input logic rd_take_phantom,
    input tag_info_t rd_take_info,
    input logic [8:0] rd_next_pieces,  // reserved by the next cycle's piece
    input logic wr_take_valid,
    input logic wr_take_discard,
    input tag_info_t wr_take_info,
    // response tickets from lrc_axi_out
    input logic read_ticket_valid,
    output logic read_ticket_ready,
    input read_ticket_t read_ticket,
    input logic write_ticket_valid,
    output logic write_ticket_ready,
    input axi_id_t write_ticket_id,
    input logic [31:0] write_ticket_time,
    input logic [8:0] write_ticket_beats,
    input logic write_done_valid,
    output logic write_done_ready,
    input write_done_t write_done,
    output logic reissue_valid,
    input logic reissue_ready,
    output logic [TAG_INDEX_BITS-1:0] reissue_tag,
    output logic read_abandon,
    output logic park_expire,
    output logic [31:0] now,
    input logic outbound_busy
);

  // ===========================================================================
  // DRAIN
  // ===========================================================================
  // Registered here, so that no path runs from the drain port into the
  // tracker. Every use below takes a registered copy.
  drain_t drain_q;
  logic   offer_flush;  // drain_q.link_reset, for the tag offers alone

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_q <= '0;
    end else begin
      drain_q <= drain;
    end
  end

  // The tag offers take the link reset from a flop of their own, because
  // drain_q.link_reset reaches them through the buffer tree of the whole
  // flush. The copy is set at reset, which keeps synthesis from merging it
  // with drain_q and only holds the offers in a cycle that has no free tag.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_flush <= 1'b1;
    end else begin
      offer_flush <= drain.link_reset;
    end
  end

  // ===========================================================================
  // TIME BASE
  // ===========================================================================
  // A request must start its answer by acceptance plus the timeout plus 64,
  // less its own beats and twice the pipeline margin.
  logic [31:0] timeout_cycles;
  logic [32:0] offset_sum;
  logic [31:0] timeout_offset;

  assign timeout_cycles = (settings.cpl_timeout_cycles == '0) ? DEFAULT_TIMEOUT
                                                              : settings.cpl_timeout_cycles;
  assign offset_sum = 33'(timeout_cycles) + 33'd64;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now            <= '0;
      timeout_offset <= '0;
    end else begin
      now <= now + 32'd1;
      if (offset_sum > 33'(ANSWER_MARGIN)) begin
        timeout_offset <= 32'(offset_sum - 33'(ANSWER_MARGIN));
      end else begin
        timeout_offset <= '0;
      end
    end
  end

  // ===========================================================================
  // RELEASE LOOKAHEAD
  // ===========================================================================
  logic                             table_ready;
  logic                             rel_valid;
  logic        [TAG_INDEX_BITS-1:0] rel_tag;
  cpl_release_t                     rel_info;
  logic                             rel_matched;
  logic                             next_valid;
  cpl_release_t                     next_info;
  ring_lines_t                      next_lines;
  logic                             next_load;
  logic                             next_done;
  logic                             held_ready;

  lrc_tag_ahead #(
      .CFG(CFG)
  ) u_ahead (
      .clk              (clk),
      .rst_n            (rst_n),
      .flush            (drain_q.drain || drain_q.link_reset),
      .cpl_ahead        (cpl_ahead),
      .cpl_release_valid(cpl_release_valid),
      .cpl_release_ready(cpl_release_ready),
      .cpl_release      (cpl_release),
      .table_ready      (table_ready),
      .rel_valid        (rel_valid),
      .rel_tag          (rel_tag),
      .rel_info         (rel_info),
      .rel_matched      (rel_matched),
      .next_valid       (next_valid),
      .next_info        (next_info),
      .next_lines       (next_lines),
      .next_load        (next_load),
      .held_ready       (held_ready)
  );

  // ===========================================================================
  // TAG TABLE
  // ===========================================================================
  logic        [TAG_INDEX_BITS-1:0] r_query_tag;
  logic                             r_complete;
  logic        [               2:0] r_status;
  logic                             r_is_config;
  logic                             r_crs_vendor;
  logic                             r_split;
  logic        [      POS_BITS-1:0] r_base0;
  logic        [      POS_BITS-1:0] r_base1;
  logic        [               4:0] r_first_dw;
  logic        [               5:0] r_length;
  logic        [TAG_INDEX_BITS-1:0] b_query_tag;
  logic                             b_complete;
  logic                             r_consume_valid;
  logic        [TAG_INDEX_BITS-1:0] r_consume_tag;
  logic                             r_consume_now;
  logic        [TAG_INDEX_BITS-1:0] r_consume_tag_now;
  logic                             r_timeout_valid;
  logic        [TAG_INDEX_BITS-1:0] r_timeout_tag;
  logic                             r_timeout_event;
  logic                             r_walk_timeout_valid;
  logic        [TAG_INDEX_BITS-1:0] r_walk_timeout_tag;
  logic                             b_consume_valid;
  logic        [TAG_INDEX_BITS-1:0] b_consume_tag;
  logic                             b_timeout_valid;
  logic        [TAG_INDEX_BITS-1:0] b_timeout_tag;
  logic                             b_consume_now;
  logic        [TAG_INDEX_BITS-1:0] b_consume_tag_now;
  logic                             b_timeout_now;
  logic        [TAG_INDEX_BITS-1:0] b_timeout_tag_now;
  logic                             b_timeout_event;
  logic                             table_rd_tag_valid;
  logic                             table_np_tag_valid;
  err_report_t                      table_err;
  logic                             order_ready;
  logic                             complete_valid;
  logic        [TAG_INDEX_BITS-1:0] complete_tag;
  logic                             complete_ok;

  lrc_tag_table #(
      .CFG(CFG)
  ) u_table (
      .clk              (clk),
      .rst_n            (rst_n),
      .settings         (settings),
      .drain            (drain_q),
      .offer_flush      (offer_flush),
      .rd_tag_valid     (table_rd_tag_valid),
      .rd_tag           (rd_tag),
      .np_tag_valid     (table_np_tag_valid),
      .np_tag           (np_tag),
      .rd_take_valid    (rd_take_valid),
      .rd_take_np       (rd_take_np),
      .rd_take_phantom  (rd_take_phantom),
      .rd_take_info     (rd_take_info),
      .rd_next_pieces   (rd_next_pieces),
      .wr_take_valid    (wr_take_valid),
      .wr_take_discard  (wr_take_discard),
      .wr_take_info     (wr_take_info),
      .np_sent_valid    (np_sent_valid),
      .np_sent_tag      (np_sent_tag),
      .np_cancel_valid  (np_cancel_valid),
      .np_cancel_tag    (np_cancel_tag),
      .tag_expired      (tag_expired),
      .cpl_lookup       (cpl_lookup),
      .cpl_match        (cpl_match),
      .cpl_release_valid(rel_valid),
      .cpl_release_ready(table_ready),
      .cpl_release      (rel_info),
      .cpl_release_tag  (rel_tag),
      .ahead_tag        (TAG_INDEX_BITS'(next_info.hdr.tag)),
      .ahead_hdr        (next_info.hdr),
      .ahead_done       (next_done),
      .reissue_valid    (reissue_valid),
      .reissue_ready    (reissue_ready),
      .reissue_tag      (reissue_tag),
      .r_query_tag      (r_query_tag),
      .r_complete       (r_complete),
      .r_status         (r_status),
      .r_is_config      (r_is_config),
      .r_crs_vendor     (r_crs_vendor),
      .r_split          (r_split),
      .r_base0          (r_base0),
      .r_base1          (r_base1),
      .r_first_dw       (r_first_dw),
      .r_length         (r_length),
      .b_query_tag      (b_query_tag),
      .b_complete       (b_complete),
      .r_consume_valid  (r_consume_valid),
      .r_consume_tag    (r_consume_tag),
      .r_timeout_valid  (r_timeout_valid),
      .r_timeout_tag    (r_timeout_tag),
      .r_walk_timeout_valid(r_walk_timeout_valid),
      .r_walk_timeout_tag  (r_walk_timeout_tag),
      .b_consume_valid  (b_consume_valid),
      .b_consume_tag    (b_consume_tag),
      .b_timeout_valid  (b_timeout_valid),
      .b_timeout_tag    (b_timeout_tag),
      .complete_valid   (complete_valid),
      .complete_tag     (complete_tag),
      .complete_ok      (complete_ok),
      .cpl_ring_free_ptr(cpl_ring_free_ptr),
      .quarantine_count (quarantine_count),
      .err              (table_err)
  );

  assign rd_tag_valid  = table_rd_tag_valid;
  assign np_tag_valid  = table_np_tag_valid;
  assign rd_take_ready = order_ready;

  // ===========================================================================
  // READ ANSWERS
  // ===========================================================================
  logic          r_valid;
  // verilator lint_off UNUSEDSIGNAL
  // IDs are carried at the widest width and cut to the bus width here.
  axi_id_t       r_id;
  // verilator lint_on UNUSEDSIGNAL
  beat_t         r_data;
  logic    [1:0] r_resp;
  logic          r_last;
  logic          read_idle;

  lrc_tag_read #(
      .CFG(CFG)
  ) u_read (
      .clk           (clk),
      .rst_n         (rst_n),
      .drain         (drain_q),
      .now           (now),
      .timeout_offset(timeout_offset),
      .ticket_valid  (read_ticket_valid),
      .ticket_ready  (read_ticket_ready),
      .ticket        (read_ticket),
      .order_valid   (rd_take_valid),
      .order_ready   (order_ready),
      .order_phantom (rd_take_phantom),
      .order_tag     (rd_take_np ? np_tag : rd_tag),
      .order_beats   (rd_take_info.beats),
      .complete_valid(complete_valid),
      .complete_tag  (complete_tag),
      .release_valid  (rel_valid),
      .release_tag    (rel_tag),
      .release_matched(rel_matched),
      .release_info   (rel_info),
      .next_valid     (next_valid),
      .next_info      (next_info),
      .next_lines     (next_lines),
      .next_load      (next_load),
      .next_done      (next_done),
      .held_ready     (held_ready),
      .query_tag     (r_query_tag),
      .tag_complete  (r_complete),
      .tag_status    (r_status),
      .tag_is_config (r_is_config),
      .tag_crs_vendor(r_crs_vendor),
      .tag_split     (r_split),
      .tag_base0     (r_base0),
      .tag_base1     (r_base1),
      .tag_first_dw  (r_first_dw),
      .tag_length    (r_length),
      .consume_valid (r_consume_now),
      .consume_tag   (r_consume_tag_now),
      .timeout_valid (r_timeout_valid),
      .timeout_tag   (r_timeout_tag),
      .walk_timeout_valid(r_walk_timeout_valid),
      .walk_timeout_tag  (r_walk_timeout_tag),
      .timeout_event (r_timeout_event),
      .abandon       (read_abandon),
      .ring_read     (cpl_ring_read),
      .ring_data     (cpl_ring_data),
      .r_valid       (r_valid),
      .r_ready       (s_axi_req.r_ready),
      .r_id          (r_id),
      .r_data        (r_data),
      .r_resp        (r_resp),
      .r_last        (r_last),
      .idle          (read_idle)
  );

  // ===========================================================================
  // WRITE ANSWERS
  // ===========================================================================
  logic          b_valid;
  // verilator lint_off UNUSEDSIGNAL
  // cut to the bus width like r_id
  axi_id_t       b_id;
  // verilator lint_on UNUSEDSIGNAL
  logic    [1:0] b_resp;
  logic          write_idle;

  lrc_tag_write #(
      .CFG(CFG)
  ) u_write (
      .clk           (clk),
      .rst_n         (rst_n),
      .drain         (drain_q),
      .now           (now),
      .timeout_offset(timeout_offset),
      .ticket_valid  (write_ticket_valid),
      .ticket_ready  (write_ticket_ready),
      .ticket_id     (write_ticket_id),
      .ticket_time   (write_ticket_time),
      .ticket_beats  (write_ticket_beats),
      .done_valid    (write_done_valid),
      .done_ready    (write_done_ready),
      .done          (write_done),
      .np_valid      (wr_take_valid),
      .np_discard    (wr_take_discard),
      .np_tag        (np_tag),
      .park_expire   (park_expire),
      .complete_valid(complete_valid),
      .complete_tag  (complete_tag),
      .complete_ok   (complete_ok),
      .query_tag     (b_query_tag),
      .tag_complete  (b_complete),
      .consume_valid (b_consume_now),
      .consume_tag   (b_consume_tag_now),
      .timeout_valid (b_timeout_now),
      .timeout_tag   (b_timeout_tag_now),
      .report_held   (r_timeout_event),
      .timeout_event (b_timeout_event),
      .stall_event   (write_stalled),
      .b_valid       (b_valid),
      .b_ready       (s_axi_req.b_ready),
      .b_id          (b_id),
      .b_resp        (b_resp),
      .idle          (write_idle)
  );

  // ANSWER ENDS
  // Data consumed on R and the ends of parked writes follow RREADY and BREADY
  // in the same cycle, so they reach the table a cycle later. Their tags are
  // complete, or are timed out as after a planner timeout.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_consume_valid <= 1'b0;
      r_consume_tag   <= '0;
      b_consume_valid <= 1'b0;
      b_consume_tag   <= '0;
      b_timeout_valid <= 1'b0;
      b_timeout_tag   <= '0;
    end else begin
      r_consume_valid <= r_consume_now && !drain_q.link_reset;
      r_consume_tag   <= r_consume_tag_now;
      b_consume_valid <= b_consume_now && !drain_q.link_reset;
      b_consume_tag   <= b_consume_tag_now;
      b_timeout_valid <= b_timeout_now && !drain_q.link_reset;
      b_timeout_tag   <= b_timeout_tag_now;
    end
  end

  // ===========================================================================
  // AXI RESPONSE AND STATUS
  // ===========================================================================
  always_comb begin
    s_axi_resp         = '0;
    s_axi_resp.r_valid = r_valid;
    s_axi_resp.r.id    = $bits(s_axi_resp.r.id)'(r_id);
    s_axi_resp.r.data  = r_data;
    s_axi_resp.r.resp  = r_resp;
    s_axi_resp.r.last  = r_last;
    s_axi_resp.b_valid = b_valid;
    s_axi_resp.b.id    = $bits(s_axi_resp.b.id)'(b_id);
    s_axi_resp.b.resp  = b_resp;
  end

  assign outbound_answered = read_idle && write_idle && !outbound_busy;

  always_comb begin
    err                      = table_err;
    err.set[ERR_CPL_TIMEOUT] = r_timeout_event || b_timeout_event;
  end

  // ===========================================================================
  // ASSERTIONS
  // ===========================================================================
`ifndef SYNTHESIS
  logic reset_seen;

  lrc_reset_seen u_reset_seen (
      .clk  (clk),
      .rst_n(rst_n),
      .seen (reset_seen)
  );

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      s_axi_resp.r_valid && !s_axi_req.r_ready |=> s_axi_resp.r_valid && $stable(
      s_axi_resp.r
  ));

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      s_axi_resp.b_valid && !s_axi_req.b_ready |=> s_axi_resp.b_valid && $stable(
      s_axi_resp.b
  ));

  // every R burst and every B answers a ticket, and none answers twice
  logic [15:0] reads_open;
  logic [15:0] writes_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_open  <= '0;
      writes_open <= '0;
    end else begin
      reads_open <= reads_open + 16'(read_ticket_valid && read_ticket_ready) -
          16'(s_axi_resp.r_valid && s_axi_req.r_ready && s_axi_resp.r.last);
      writes_open <= writes_open + 16'(write_ticket_valid && write_ticket_ready) -
          16'(s_axi_resp.b_valid && s_axi_req.b_ready);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      s_axi_resp.r_valid && s_axi_req.r_ready && s_axi_resp.r.last |-> reads_open != '0);

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      s_axi_resp.b_valid && s_axi_req.b_ready |-> writes_open != '0);

  // a late release finds the table ready
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) rel_valid |-> table_ready);

  // deadlines are compared by the sign of a 32-bit difference
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !timeout_cycles[31]);

  // the offers' copy of the link reset, from the first cycle after reset
  logic offer_flush_known;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_flush_known <= 1'b0;
    end else begin
      offer_flush_known <= 1'b1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      offer_flush_known |-> offer_flush == drain_q.link_reset);

  // quarantined tags stay below the tag count
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      quarantine_count <= (TAG_INDEX_BITS + 1)'(CFG.num_tags));
`endif

endmodule
