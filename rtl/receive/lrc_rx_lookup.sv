// Completion lookups formed one beat ahead of lrc_rx_tl and registered toward the tag tracker.
module lrc_rx_lookup
  import lrc_pkg::*;
  import lrc_receive_pkg::*;
(
    input  logic              clk,
    input  logic              rst_n,
    input  logic              flush,
    // the stream beat that lrc_rx_tl receives in the next cycle
    input  logic              rx_valid,
    input  rx_stream_t        rx_stream,
    // lookups of the headers that complete in that beat
    output cpl_lookup_t [2:0] cpl_lookup
);

  typedef logic [3:0][31:0] hdr_dws_t;

  // ===========================================================================
  // SEGMENTS
  // ===========================================================================
  // verilator lint_off UNUSEDSIGNAL
  // only the headers and their completion slots are needed here
  logic                                     open;
  logic     [SEGMENTS-1:0]                  seg_present;
  logic     [SEGMENTS-1:0]                  seg_stop;
  logic     [SEGMENTS-1:0]                  seg_stop_slot;
  logic     [SEGMENTS-1:0][            4:0] seg_first;
  logic     [SEGMENTS-1:0][            4:0] seg_end;
  logic     [SEGMENTS-1:0][            4:0] seg_count;
  logic     [SEGMENTS-1:0][TLP_DW_BITS-1:0] seg_offset;
  logic     [SEGMENTS-1:0]                  seg_hdr_event;
  logic     [SEGMENTS-1:0]                  seg_short;
  // verilator lint_on UNUSEDSIGNAL
  hdr_dws_t [SEGMENTS-1:0]                  seg_hdr;
  logic     [SEGMENTS-1:0]                  seg_is_cpl;
  logic     [SEGMENTS-1:0][            1:0] seg_slot;

  lrc_rx_segments u_segments (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (flush),
      .rx_valid     (rx_valid),
      .rx_stream    (rx_stream),
      .open         (open),
      .seg_present  (seg_present),
      .seg_stop     (seg_stop),
      .seg_stop_slot(seg_stop_slot),
      .seg_first    (seg_first),
      .seg_end      (seg_end),
      .seg_count    (seg_count),
      .seg_offset   (seg_offset),
      .seg_hdr      (seg_hdr),
      .seg_hdr_event(seg_hdr_event),
      .seg_short    (seg_short),
      .seg_is_cpl   (seg_is_cpl),
      .seg_slot     (seg_slot)
  );

  // ===========================================================================
  // LOOKUP REGISTER
  // ===========================================================================
  // verilator lint_off UNUSEDSIGNAL
  // only the completion fields of a decoded header are looked up
  tlp_hdr_t hdr;
  // verilator lint_on UNUSEDSIGNAL
  cpl_lookup_t [2:0] lookup_next;

  always_comb begin
    hdr = '0;
    lookup_next = '0;
    for (int seg = 0; seg < SEGMENTS; seg++) begin
      hdr = hdr_decode(seg_hdr[seg]);
      if (seg_is_cpl[seg] && !flush) begin
        lookup_next[seg_slot[seg]].valid = 1'b1;
        lookup_next[seg_slot[seg]].tag = hdr.tag;
        lookup_next[seg_slot[seg]].requester_id = hdr.requester_id;
        lookup_next[seg_slot[seg]].byte_count = hdr.byte_count;
        lookup_next[seg_slot[seg]].lower_address = hdr.lower_address;
        lookup_next[seg_slot[seg]].length = hdr_has_data(hdr.fmt_type) ? hdr_length_dw(hdr.length) :
            '0;
        lookup_next[seg_slot[seg]].cpl_status = hdr.cpl_status;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpl_lookup <= '0;
    end else begin
      cpl_lookup <= lookup_next;
    end
  end

endmodule
