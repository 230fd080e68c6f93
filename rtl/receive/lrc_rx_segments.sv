// Receive beat split: the TLPs of a beat, their positions and their gathered headers.
module lrc_rx_segments
  import lrc_pkg::*;
  import lrc_receive_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic rx_valid,
    // verilator lint_off UNUSEDSIGNAL
    // TLP DWs follow from the start and stop positions, tlp_dw is not needed
    input rx_stream_t rx_stream,
    // verilator lint_on UNUSEDSIGNAL
    output logic open,  // a TLP continues from the last beat
    output logic [SEGMENTS-1:0] seg_present,
    output logic [SEGMENTS-1:0] seg_stop,
    output logic [SEGMENTS-1:0] seg_stop_slot,  // stop slot of the segment's end
    output logic [SEGMENTS-1:0][4:0] seg_first,
    output logic [SEGMENTS-1:0][4:0] seg_end,  // one past the last TLP DW
    output logic [SEGMENTS-1:0][4:0] seg_count,
    output logic [SEGMENTS-1:0][TLP_DW_BITS-1:0] seg_offset,
    output logic [SEGMENTS-1:0][3:0][31:0] seg_hdr,
    output logic [SEGMENTS-1:0] seg_hdr_event,
    output logic [SEGMENTS-1:0] seg_short,
    output logic [SEGMENTS-1:0] seg_is_cpl,
    output logic [SEGMENTS-1:0][1:0] seg_slot  // lookup slot of a completion
);

  typedef logic [3:0][31:0] hdr_dws_t;

  // ===========================================================================
  // CARRIED TLP
  // ===========================================================================
  logic     [TLP_DW_BITS-1:0] open_offset;
  hdr_dws_t                   open_hdr;

  // ===========================================================================
  // SEGMENTS
  // ===========================================================================
  always_comb begin
    logic stop_slot;
    stop_slot = 1'b0;
    seg_count = '0;
    seg_present = '0;
    seg_stop = '0;
    seg_stop_slot = '0;
    seg_first = '0;
    seg_end = '0;
    seg_offset = '0;

    // carried TLP takes the first stop
    if (rx_valid && open) begin
      seg_present[SEG_CARRY] = 1'b1;
      seg_stop[SEG_CARRY] = rx_stream.stop[0];
      seg_first[SEG_CARRY] = '0;
      seg_end[SEG_CARRY] = rx_stream.stop[0] ? {1'b0, rx_stream.stop_dw[0]} : 5'd16;
      seg_offset[SEG_CARRY] = open_offset;
    end

    // TLPs that start here take the stops left over
    for (int start = 0; start < 2; start++) begin
      if (rx_valid && rx_stream.start[start]) begin
        stop_slot = (open ? 1'b1 : 1'b0) ^ start[0];
        seg_present[int'(SEG_FIRST)+start] = 1'b1;
        seg_first[int'(SEG_FIRST)+start] = {1'b0, rx_stream.start_dw[start]} + 5'd1;
        if (rx_stream.stop[stop_slot] && !(open && start == 1)) begin
          seg_stop[int'(SEG_FIRST)+start] = 1'b1;
          seg_stop_slot[int'(SEG_FIRST)+start] = stop_slot;
          seg_end[int'(SEG_FIRST)+start] = {1'b0, rx_stream.stop_dw[stop_slot]};
        end else begin
          seg_end[int'(SEG_FIRST)+start] = 5'd16;
        end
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

  // LOOKUP SLOTS
  always_comb begin
    logic [1:0] slot;
    slot = '0;
    for (int seg = 0; seg < SEGMENTS; seg++) begin
      seg_slot[seg] = slot;
      if (seg_is_cpl[seg]) begin
        slot = slot + 1'b1;
      end
    end
  end

  // ===========================================================================
  // CARRY UPDATE
  // ===========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open <= 1'b0;
      open_offset <= '0;
    end else if (flush) begin
      open <= 1'b0;
      open_offset <= '0;
    end else if (rx_valid) begin
      open <= 1'b0;
      for (int seg = 0; seg < SEGMENTS; seg++) begin
        if (seg_present[seg] && !seg_stop[seg]) begin
          open <= 1'b1;
          open_offset <= seg_offset[seg] + TLP_DW_BITS'(seg_count[seg]);
        end
      end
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
  // ASSERTIONS
  // ===========================================================================
`ifndef SYNTHESIS
  logic reset_seen;

  lrc_reset_seen u_reset_seen (
      .clk  (clk),
      .rst_n(rst_n),
      .seen (reset_seen)
  );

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
