// Receive decode stage: splits the beat, gathers its headers and feeds the ECRC lanes.
module lrc_rx_parse
  import lrc_pkg::*;
  import lrc_receive_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       flush,
    input  logic                       rx_valid,
    // verilator lint_off UNUSEDSIGNAL
    // TLP DWs follow from the start and stop positions, tlp_dw is not needed
    input  rx_stream_t                 rx_stream,
    // verilator lint_on UNUSEDSIGNAL
    input  rx_verdict_t                rx_verdict,
    // the split beat, registered at the input of the check stage
    output segment_t    [SEGMENTS-1:0] segment,
    // ECRC lane results, CRC_LATENCY cycles after a TLP's last beat
    output logic        [   LANES-1:0] ecrc_valid,
    output logic        [   LANES-1:0] ecrc_good
);

  typedef logic [3:0][31:0] hdr_dws_t;

  // ===========================================================================
  // SEGMENTS
  // ===========================================================================
  logic                                     open;  // a TLP continues into this beat
  logic     [SEGMENTS-1:0]                  seg_present;
  logic     [SEGMENTS-1:0]                  seg_stop;
  logic     [SEGMENTS-1:0]                  seg_stop_slot;
  logic     [SEGMENTS-1:0][            4:0] seg_first;
  logic     [SEGMENTS-1:0][            4:0] seg_end;  // one past the last TLP DW
  logic     [SEGMENTS-1:0][            4:0] seg_count;
  logic     [SEGMENTS-1:0][TLP_DW_BITS-1:0] seg_offset;
  hdr_dws_t [SEGMENTS-1:0]                  seg_hdr;
  logic     [SEGMENTS-1:0]                  seg_hdr_event;
  logic     [SEGMENTS-1:0]                  seg_short;
  // verilator lint_off UNUSEDSIGNAL
  // completions are looked up by lrc_dl_rx, only their slots are kept here
  logic     [SEGMENTS-1:0]                  seg_is_cpl;
  // verilator lint_on UNUSEDSIGNAL
  logic     [SEGMENTS-1:0][            1:0] seg_slot;
  verdict_e [SEGMENTS-1:0]                  seg_verdict;
  logic     [SEGMENTS-1:0][            1:0] seg_lane;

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

  always_comb begin
    for (int seg = 0; seg < SEGMENTS; seg++) begin
      seg_verdict[seg] = seg_stop[seg] ? rx_verdict.kind[seg_stop_slot[seg]] : VERDICT_GOOD;
    end
  end

  // ===========================================================================
  // ECRC LANE CHOICE
  // ===========================================================================
  // A carried TLP keeps its lane, and the starts of a beat take the next ones.
  logic [1:0] open_lane;
  logic [1:0] next_lane;
  logic [1:0] starts;

  function automatic logic [1:0] lane_step(input logic [1:0] lane, input logic [1:0] steps);
    logic [2:0] sum;
    sum = {1'b0, lane} + {1'b0, steps};
    return (sum >= 3'd3) ? 2'(sum - 3'd3) : sum[1:0];
  endfunction

  always_comb begin
    seg_lane = '0;
    seg_lane[SEG_CARRY] = (rx_valid && open) ? open_lane : '0;
    for (int start = 0; start < 2; start++) begin
      if (rx_valid && rx_stream.start[start]) begin
        seg_lane[int'(SEG_FIRST)+start] = lane_step(next_lane, 2'(start));
      end
    end
  end

  assign starts = 2'(rx_stream.start[0]) + 2'(rx_stream.start[1]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_lane <= '0;
      next_lane <= '0;
    end else if (flush) begin
      open_lane <= '0;
      next_lane <= '0;
    end else if (rx_valid) begin
      for (int seg = 0; seg < SEGMENTS; seg++) begin
        if (seg_present[seg] && !seg_stop[seg]) begin
          open_lane <= seg_lane[seg];
        end
      end
      next_lane <= lane_step(next_lane, starts);
    end
  end

  // ===========================================================================
  // SEGMENTS OUT
  // ===========================================================================
  always_comb begin
    for (int seg = 0; seg < SEGMENTS; seg++) begin
      segment[seg].present = seg_present[seg];
      segment[seg].hdr_event = seg_hdr_event[seg];
      segment[seg].short_tlp = seg_short[seg];
      segment[seg].stop = seg_stop[seg];
      segment[seg].verdict = seg_verdict[seg];
      segment[seg].first_pos = seg_first[seg];
      segment[seg].count = seg_count[seg];
      segment[seg].offset = seg_offset[seg];
      segment[seg].lane = seg_lane[seg];
      segment[seg].lookup_slot = seg_slot[seg];
      segment[seg].hdr_wire = seg_hdr[seg];
      if (!hdr_is_4dw(seg_hdr[seg][0][7:0])) begin
        segment[seg].hdr_wire[127:96] = '0;
      end
    end
  end

  // ===========================================================================
  // ECRC LANES
  // ===========================================================================
  // Each lane runs over the whole TLP with its digest, so a good TLP always
  // leaves the same residue and the digest never has to be located.
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    logic        in_valid;
    logic [15:0] in_mask;
    logic        in_first;
    logic        in_last;

    always_comb begin
      in_valid = 1'b0;
      in_mask  = '0;
      in_first = 1'b0;
      in_last  = 1'b0;
      for (int seg = 0; seg < SEGMENTS; seg++) begin
        if (seg_present[seg] && seg_lane[seg] == 2'(lane) &&
            (seg_count[seg] != '0 || (seg_stop[seg] && seg_offset[seg] != '0))) begin
          in_valid = 1'b1;
          in_first = seg_offset[seg] == '0;
          in_last  = seg_stop[seg];
          for (int position = 0; position < 16; position++) begin
            in_mask[position] = 5'(position) >= seg_first[seg] && 5'(position) < seg_end[seg];
          end
        end
      end
      if (flush) begin
        in_valid = 1'b0;
      end
    end

    lrc_rx_ecrc u_lane (
        .clk       (clk),
        .rst_n     (rst_n),
        .in_valid  (in_valid),
        .in_data   (rx_stream.data),
        .in_dw_mask(in_mask),
        .in_first  (in_first),
        .in_last   (in_last),
        .in_abandon(flush),
        .out_valid (ecrc_valid[lane]),
        .out_good  (ecrc_good[lane])
    );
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

  // one verdict per TLP: verdicts ride exactly on the stops
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      rx_valid |-> rx_verdict.valid == rx_stream.stop);
`endif

endmodule
