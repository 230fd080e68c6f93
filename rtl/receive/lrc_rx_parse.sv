// Receive decode stage: splits a beat into its TLPs, gathers headers, issues lookups and feeds the ECRC lanes.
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
    // completion lookups for the headers completing in this beat
    output cpl_lookup_t [         2:0] cpl_lookup,
    // the beat, registered, for the commit stage
    output logic                       beat_valid,
    output beat_t                      beat_data,
    output segment_t    [SEGMENTS-1:0] segment,
    // ECRC lane results, CRC_LATENCY cycles after a TLP's last beat
    output logic        [   LANES-1:0] ecrc_valid,
    output logic        [   LANES-1:0] ecrc_good
);

  typedef logic [3:0][31:0] hdr_dws_t;

  // ===========================================================================
  // CARRIED TLP
  // ===========================================================================
  logic                                        open;  // a TLP continues into the next beat
  logic     [TLP_DW_BITS-1:0]                  open_offset;
  hdr_dws_t                                    open_hdr;
  logic     [            1:0]                  open_lane;
  logic     [            1:0]                  next_lane;

  // ===========================================================================
  // SEGMENTS
  // ===========================================================================
  logic     [   SEGMENTS-1:0]                  seg_present;
  logic     [   SEGMENTS-1:0]                  seg_stop;
  verdict_e [   SEGMENTS-1:0]                  seg_verdict;
  logic     [   SEGMENTS-1:0][            4:0] seg_first;
  logic     [   SEGMENTS-1:0][            4:0] seg_end;  // one past the last TLP DW
  logic     [   SEGMENTS-1:0][            4:0] seg_count;
  logic     [   SEGMENTS-1:0][TLP_DW_BITS-1:0] seg_offset;
  logic     [   SEGMENTS-1:0][            1:0] seg_lane;
  hdr_dws_t [   SEGMENTS-1:0]                  seg_hdr;
  logic     [   SEGMENTS-1:0]                  seg_hdr_event;
  logic     [   SEGMENTS-1:0]                  seg_short;
  logic     [   SEGMENTS-1:0]                  seg_is_cpl;
  logic     [   SEGMENTS-1:0][            1:0] seg_slot;

  function automatic logic [1:0] lane_step(input logic [1:0] lane, input logic [1:0] steps);
    logic [2:0] sum;
    sum = {1'b0, lane} + {1'b0, steps};
    return (sum >= 3'd3) ? 2'(sum - 3'd3) : sum[1:0];
  endfunction

  always_comb begin
    logic [4:0] stop_end;
    logic stop_slot;
    stop_slot = 1'b0;
    seg_count = '0;
    seg_present = '0;
    seg_stop = '0;
    seg_verdict = '{default: VERDICT_GOOD};
    seg_first = '0;
    seg_end = '0;
    seg_offset = '0;
    seg_lane = '0;
    stop_end = '0;

    // carried TLP takes the first stop
    if (rx_valid && open) begin
      seg_present[SEG_CARRY] = 1'b1;
      seg_stop[SEG_CARRY] = rx_stream.stop[0];
      seg_verdict[SEG_CARRY] = rx_verdict.kind[0];
      seg_first[SEG_CARRY] = '0;
      seg_end[SEG_CARRY] = rx_stream.stop[0] ? {1'b0, rx_stream.stop_dw[0]} : 5'd16;
      seg_offset[SEG_CARRY] = open_offset;
      seg_lane[SEG_CARRY] = open_lane;
    end

    // TLPs that start here take the stops left over
    for (int start = 0; start < 2; start++) begin
      if (rx_valid && rx_stream.start[start]) begin
        stop_slot = (open ? 1'b1 : 1'b0) ^ start[0];
        seg_present[int'(SEG_FIRST)+start] = 1'b1;
        seg_first[int'(SEG_FIRST)+start] = {1'b0, rx_stream.start_dw[start]} + 5'd1;
        if (rx_stream.stop[stop_slot] && !(open && start == 1)) begin
          stop_end = {1'b0, rx_stream.stop_dw[stop_slot]};
          seg_stop[int'(SEG_FIRST)+start] = 1'b1;
          seg_verdict[int'(SEG_FIRST)+start] = rx_verdict.kind[stop_slot];
          seg_end[int'(SEG_FIRST)+start] = stop_end;
        end else begin
          seg_end[int'(SEG_FIRST)+start] = 5'd16;
        end
        seg_lane[int'(SEG_FIRST)+start] = lane_step(next_lane, 2'(start));
      end
    end

    for (int seg = 0; seg < SEGMENTS; seg++) begin
      seg_count[seg] = (seg_end[seg] > seg_first[seg]) ? seg_end[seg] - seg_first[seg] : '0;
    end
  end

  // ===========================================================================
  // HEADERS
  // ===========================================================================
  always_comb begin
    logic [2:0] hdr_dws;
    logic [TLP_DW_BITS-1:0] seen;
    for (int seg = 0; seg < SEGMENTS; seg++) begin
      for (int index = 0; index < 4; index++) begin
        logic [3:0] position;
        position = 4'(TLP_DW_BITS'(seg_first[seg]) + TLP_DW_BITS'(index) - seg_offset[seg]);
        if (TLP_DW_BITS'(index) < seg_offset[seg]) begin
          seg_hdr[seg][index] = open_hdr[index];
        end else begin
          seg_hdr[seg][index] = rx_stream.data[32*position+:32];
        end
      end
      seen = seg_offset[seg] + TLP_DW_BITS'(seg_count[seg]);
      hdr_dws = hdr_is_4dw(seg_hdr[seg][0][7:0]) ? 3'd4 : 3'd3;
      seg_hdr_event[seg] = seg_present[seg] && (
          (seg_offset[seg] < TLP_DW_BITS'(hdr_dws) && seen >= TLP_DW_BITS'(hdr_dws)) ||
          (seg_stop[seg] && seen < TLP_DW_BITS'(hdr_dws)));
      seg_short[seg] = seg_stop[seg] && seen < TLP_DW_BITS'(hdr_dws);
      seg_is_cpl[seg] = seg_hdr_event[seg] && !seg_short[seg] && hdr_is_cpl(seg_hdr[seg][0][7:0]);
    end
  end

  // ===========================================================================
  // COMPLETION LOOKUPS
  // ===========================================================================
  // verilator lint_off UNUSEDSIGNAL
  // only the completion fields of a decoded header are looked up
  tlp_hdr_t hdr;
  // verilator lint_on UNUSEDSIGNAL

  always_comb begin
    logic [1:0] slot;
    slot = '0;
    hdr = '0;
    cpl_lookup = '0;
    seg_slot = '0;
    for (int seg = 0; seg < SEGMENTS; seg++) begin
      hdr = hdr_decode(seg_hdr[seg]);
      seg_slot[seg] = slot;
      if (seg_is_cpl[seg]) begin
        cpl_lookup[slot].valid = 1'b1;
        cpl_lookup[slot].tag = hdr.tag;
        cpl_lookup[slot].requester_id = hdr.requester_id;
        cpl_lookup[slot].byte_count = hdr.byte_count;
        cpl_lookup[slot].lower_address = hdr.lower_address;
        cpl_lookup[slot].length = hdr_has_data(hdr.fmt_type) ? hdr_length_dw(hdr.length) : '0;
        cpl_lookup[slot].cpl_status = hdr.cpl_status;
        slot = slot + 1'b1;
      end
    end
  end

  // ===========================================================================
  // CARRY UPDATE
  // ===========================================================================
  logic [1:0] starts;
  assign starts = 2'(rx_stream.start[0]) + 2'(rx_stream.start[1]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open <= 1'b0;
      open_offset <= '0;
      open_lane <= '0;
      next_lane <= '0;
    end else if (flush) begin
      open <= 1'b0;
      open_offset <= '0;
      open_lane <= '0;
      next_lane <= '0;
    end else if (rx_valid) begin
      open <= 1'b0;
      for (int seg = 0; seg < SEGMENTS; seg++) begin
        if (seg_present[seg] && !seg_stop[seg]) begin
          open <= 1'b1;
          open_offset <= seg_offset[seg] + TLP_DW_BITS'(seg_count[seg]);
          open_lane <= seg_lane[seg];
        end
      end
      next_lane <= lane_step(next_lane, starts);
    end
  end

  always_ff @(posedge clk) begin
    for (int seg = 0; seg < SEGMENTS; seg++) begin
      if (rx_valid && seg_present[seg] && !seg_stop[seg]) begin
        open_hdr <= seg_hdr[seg];
      end
    end
  end

  // ===========================================================================
  // STAGE REGISTER
  // ===========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid <= 1'b0;
    end else begin
      beat_valid <= rx_valid && !flush;
    end
  end

  always_ff @(posedge clk) begin
    beat_data <= rx_stream.data;
    for (int seg = 0; seg < SEGMENTS; seg++) begin
      segment[seg].present <= seg_present[seg];
      segment[seg].hdr_event <= seg_hdr_event[seg];
      segment[seg].short_tlp <= seg_short[seg];
      segment[seg].stop <= seg_stop[seg];
      segment[seg].verdict <= seg_verdict[seg];
      segment[seg].first_pos <= seg_first[seg];
      segment[seg].count <= seg_count[seg];
      segment[seg].offset <= seg_offset[seg];
      segment[seg].lane <= seg_lane[seg];
      segment[seg].lookup_slot <= seg_slot[seg];
      segment[seg].hdr_wire <= seg_hdr[seg];
      if (!hdr_is_4dw(seg_hdr[seg][0][7:0])) begin
        segment[seg].hdr_wire[127:96] <= '0;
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
    logic [31:0] crc;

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

    lrc_crc32_lane #(
        .ECRC(1'b1)
    ) u_lane (
        .clk       (clk),
        .rst_n     (rst_n),
        .in_valid  (in_valid),
        .in_data   (rx_stream.data),
        .in_dw_mask(in_mask),
        .in_first  (in_first),
        .in_last   (in_last),
        .in_seq    ('0),
        .out_valid (ecrc_valid[lane]),
        .out_crc   (crc)
    );

    assign ecrc_good[lane] = crc == ECRC_RESIDUE;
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
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) rx_valid |-> $countones(
      seg_stop
  ) == $countones(
      rx_stream.stop
  ));
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      rx_valid && rx_stream.start[1] |-> rx_stream.start[0]);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      rx_valid && rx_stream.stop[1] |-> rx_stream.stop[0]);
  // a TLP never outgrows the largest header, payload and digest
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      open |-> open_offset <= TLP_DW_BITS'(4 + 1024 + 1));
`endif

endmodule
