// Receive framing: packets per beat, LCRC lane inputs, DLLP extraction and the stream.
module lrc_dl_rx_frame
  import lrc_pkg::*;
  import lrc_dl_rx_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        clear,          // link down or link reset
    input  logic                        tlp_enable,
    input  logic                        dllp_enable,
    input  logic                        link_rx_valid,
    input  link_beat_t                  link_rx,
    // to the LCRC lanes, one cycle after the beat
    output lane_input_t [NUM_LANES-1:0] lane_input,
    output beat_t                       lane_data,
    output logic                        lane_abandon,   // packets open after this beat are dropped
    // to the DLLP checks, two cycles after the beat
    output dllp_end_t   [ NUM_ENDS-1:0] dllp_end,
    // to the verdict stage, three cycles after the beat
    output logic                        stream_valid,
    output rx_stream_t                  stream,
    output tlp_end_t    [ NUM_ENDS-1:0] tlp_end
);

  localparam dw_index_t LAST_DW = dw_index_t'(DW_PER_BEAT - 1);

  function automatic logic [31:0] dword(input beat_t data, input dw_index_t index);
    return data[32*index+:32];
  endfunction

  // lane after the given one, modulo three
  function automatic lane_t lane_next(input lane_t lane);
    return (lane == lane_t'(NUM_LANES - 1)) ? '0 : lane + lane_t'(1);
  endfunction

  // DWs strictly between the framing DW and the LCRC DW of a TLP
  function automatic logic [15:0] content_mask(input dw_index_t first_dw, input logic opens,
                                               input dw_index_t last_dw, input logic ends);
    logic [15:0] mask;
    for (int k = 0; k < DW_PER_BEAT; k++) begin
      mask[k] = (k >= int'(first_dw) + int'(opens)) && (k + int'(ends) <= int'(last_dw));
    end
    return mask;
  endfunction

  // ===========================================================================
  // CYCLE 0: PACKETS OF THE BEAT
  // ===========================================================================
  // Packets touching a beat in DW order: the one continuing from the last
  // beat, then the two starts. The k-th stop slot closes the k-th of them.
  place_t                             open_q;
  place_t                             open_d;
  lane_t                              lane_base_q;
  lane_t                              lane_base_d;
  place_t      [NUM_PLACES-1:0]       place;
  logic        [NUM_PLACES-1:0][15:0] content;
  logic        [          15:0]       tlp_dw_d;
  lane_input_t [ NUM_LANES-1:0]       lane_input_d;

  always_comb begin
    // Only the sequence number is taken here, the rest of the STP token waits
    // for cycle 1 to keep the input paths short.
    // verilator lint_off UNUSEDSIGNAL
    logic        [31:0] framing;
    // verilator lint_on UNUSEDSIGNAL
    logic               stop_here;
    int unsigned        stop_slot;

    place             = '0;

    // continuing packet
    place[0]          = open_q;
    place[0].valid    = link_rx_valid && open_q.valid;
    place[0].opens    = 1'b0;
    place[0].ends     = link_rx.stop[0];
    place[0].first_dw = '0;
    place[0].last_dw  = link_rx.stop[0] ? link_rx.stop_dw[0] : LAST_DW;
    place[0].stop_bad = link_rx.stop_bad[0];
    place[0].rx_err   = link_rx.stop_rx_err[0];
    place[0].lane     = lane_base_q;

    // starting packets
    for (int s = 0; s < 2; s++) begin
      stop_slot = s + (place[0].valid ? 1 : 0);
      stop_here = (stop_slot < 2) ? link_rx.stop[stop_slot] : 1'b0;
      framing = dword(link_rx.data, link_rx.start_dw[s]);
      place[s+1].valid = link_rx_valid && link_rx.start[s];
      place[s+1].opens = 1'b1;
      place[s+1].ends = stop_here;
      place[s+1].dllp = link_rx.start_dllp[s];
      place[s+1].accept = link_rx.start_dllp[s] ? dllp_enable : tlp_enable;
      place[s+1].first_dw = link_rx.start_dw[s];
      place[s+1].last_dw = stop_here ? link_rx.stop_dw[stop_slot[0]] : LAST_DW;
      place[s+1].lane = (s == 0) ? lane_next(lane_base_q) : lane_next(lane_next(lane_base_q));
      place[s+1].seq = {framing[19:16], framing[31:24]};
      place[s+1].stop_bad = stop_here && link_rx.stop_bad[stop_slot[0]];
      place[s+1].rx_err = stop_here && link_rx.stop_rx_err[stop_slot[0]];
    end

    for (int p = 0; p < NUM_PLACES; p++) begin
      content[p] = content_mask(place[p].first_dw, place[p].opens, place[p].last_dw, place[p].ends);
    end
  end

  // delivered TLP DWs and lane inputs
  always_comb begin
    tlp_dw_d = '0;
    lane_input_d = '0;
    for (int p = 0; p < NUM_PLACES; p++) begin
      if (place[p].valid && !place[p].dllp) begin
        if (place[p].accept) begin
          tlp_dw_d |= content[p];
        end
        lane_input_d[place[p].lane].valid = 1'b1;
        lane_input_d[place[p].lane].first = place[p].opens;
        lane_input_d[place[p].lane].last  = place[p].ends;
        lane_input_d[place[p].lane].mask  = content[p];
        lane_input_d[place[p].lane].seq   = place[p].seq;
      end
    end
  end

  // packet left open at the end of the beat
  always_comb begin
    open_d = open_q;
    lane_base_d = lane_base_q;
    if (link_rx_valid) begin
      open_d.valid = 1'b0;
      for (int p = 0; p < NUM_PLACES; p++) begin
        if (place[p].valid && !place[p].ends) begin
          open_d = place[p];
          lane_base_d = place[p].lane;
        end
      end
    end
    if (clear) begin
      open_d.valid = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= '0;
      lane_base_q <= '0;
    end else begin
      open_q <= open_d;
      lane_base_q <= lane_base_d;
    end
  end

  // ===========================================================================
  // STAGE 1 REGISTERS
  // ===========================================================================
  logic                    s1_valid;
  beat_t                   s1_data;
  place_t [NUM_PLACES-1:0] s1_place;
  logic   [          15:0] s1_tlp_dw;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid     <= 1'b0;
      s1_place     <= '0;
      s1_tlp_dw    <= '0;
      lane_input   <= '0;
      lane_abandon <= 1'b0;
    end else begin
      s1_valid     <= link_rx_valid;
      s1_place     <= place;
      s1_tlp_dw    <= link_rx_valid ? tlp_dw_d : '0;
      lane_input   <= lane_input_d;
      lane_abandon <= clear;
    end
  end

  always_ff @(posedge clk) begin
    s1_data <= link_rx.data;
  end

  assign lane_data = s1_data;

  // ===========================================================================
  // CYCLE 1: LENGTHS, ENDING PACKETS AND STREAM MARKERS
  // ===========================================================================
  dw_count_t                   open_count_q;
  dw_count_t                   open_count_d;
  logic       [          31:0] open_dword_q;
  logic       [          31:0] open_dword_d;
  dw_count_t  [NUM_PLACES-1:0] total;
  tlp_end_t   [  NUM_ENDS-1:0] tlp_end_d;
  dllp_end_t  [  NUM_ENDS-1:0] dllp_end_d;
  rx_stream_t                  stream_d;
  logic                        stream_valid_d;

  always_comb begin
    logic [COUNT_BITS:0] sum;
    logic [4:0] in_beat;
    for (int p = 0; p < NUM_PLACES; p++) begin
      in_beat = 5'(s1_place[p].last_dw) - 5'(s1_place[p].first_dw) + 5'd1;
      sum = (s1_place[p].opens ? '0 : {1'b0, open_count_q}) + (COUNT_BITS + 1)'(in_beat);
      total[p] = sum[COUNT_BITS] ? '1 : sum[COUNT_BITS-1:0];
    end
  end

  always_comb begin
    open_count_d = open_count_q;
    open_dword_d = open_dword_q;
    if (s1_valid) begin
      for (int p = 0; p < NUM_PLACES; p++) begin
        if (s1_place[p].valid && !s1_place[p].ends) begin
          open_count_d = total[p];
          if (s1_place[p].opens) begin
            open_dword_d = dword(s1_data, s1_place[p].first_dw);
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_count_q <= '0;
    end else begin
      open_count_q <= open_count_d;
    end
  end

  always_ff @(posedge clk) begin
    open_dword_q <= open_dword_d;
  end

  // compact TLP and DLLP ends and TLP starts into slots in DW order
  always_comb begin
    int unsigned        tlp_ends;
    int unsigned        dllp_ends;
    int unsigned        starts;
    logic        [31:0] first_word;
    logic        [31:0] second_word;
    tlp_length_t        length;
    // The lane seed is not used after cycle 0, its flops are removed in synthesis.
    // verilator lint_off UNUSEDSIGNAL
    place_t             current;
    // verilator lint_on UNUSEDSIGNAL

    tlp_end_d = '0;
    dllp_end_d = '0;
    stream_d = '0;
    stream_d.data = s1_data;
    stream_d.tlp_dw = s1_tlp_dw;
    tlp_ends = 0;
    dllp_ends = 0;
    starts = 0;

    for (int p = 0; p < NUM_PLACES; p++) begin
      current = s1_place[p];
      first_word = current.opens ? dword(s1_data, current.first_dw) : open_dword_q;
      second_word = current.opens ? dword(s1_data, current.first_dw + 4'd1) : dword(s1_data, '0);

      // STP parity and frame CRC bits are not checked
      length = {first_word[14:8], first_word[7:4]};

      if (s1_valid && current.valid && current.accept && !current.dllp) begin
        if (current.opens && starts < 2) begin
          stream_d.start[starts] = 1'b1;
          stream_d.start_dw[starts] = current.first_dw;
          starts++;
        end
        if (current.ends && tlp_ends < NUM_ENDS) begin
          stream_d.stop[tlp_ends] = 1'b1;
          stream_d.stop_dw[tlp_ends] = current.last_dw;
          tlp_end_d[tlp_ends].valid = 1'b1;
          tlp_end_d[tlp_ends].lane = current.lane;
          tlp_end_d[tlp_ends].lcrc = dword(s1_data, current.last_dw);
          tlp_end_d[tlp_ends].seq = {first_word[19:16], first_word[31:24]};
          tlp_end_d[tlp_ends].framing_ok = first_word[3:0] == STP_NIBBLE
              && length >= tlp_length_t'(MIN_TLP_PACKET_DW)
              && total[p] == dw_count_t'(length);
          tlp_end_d[tlp_ends].stop_bad = current.stop_bad;
          tlp_end_d[tlp_ends].rx_err = current.rx_err;
          tlp_ends++;
        end
      end

      if (s1_valid && current.valid && current.accept && current.dllp && current.ends
          && dllp_ends < NUM_ENDS) begin
        dllp_end_d[dllp_ends].valid = 1'b1;
        dllp_end_d[dllp_ends].body = {second_word[15:0], first_word[31:16]};
        dllp_end_d[dllp_ends].crc = second_word[31:16];
        dllp_end_d[dllp_ends].framing_ok = total[p] == dw_count_t'(DLLP_PACKET_DW)
            && first_word[15:0] == {SDP_BYTE1, SDP_BYTE0};
        dllp_end_d[dllp_ends].stop_bad = current.stop_bad;
        dllp_end_d[dllp_ends].rx_err = current.rx_err;
        dllp_ends++;
      end
    end

    stream_valid_d = s1_valid && (|stream_d.tlp_dw || |stream_d.start || |stream_d.stop);
  end

  // ===========================================================================
  // STAGE 2 AND 3 REGISTERS
  // ===========================================================================
  logic                      s2_valid;
  rx_stream_t                s2_stream;
  tlp_end_t   [NUM_ENDS-1:0] s2_tlp_end;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid     <= 1'b0;
      s2_tlp_end   <= '0;
      dllp_end     <= '0;
      stream_valid <= 1'b0;
      tlp_end      <= '0;
    end else begin
      s2_valid     <= stream_valid_d;
      s2_tlp_end   <= tlp_end_d;
      dllp_end     <= dllp_end_d;
      stream_valid <= s2_valid;
      tlp_end      <= s2_tlp_end;
    end
  end

  always_ff @(posedge clk) begin
    s2_stream <= stream_d;
    stream    <= s2_stream;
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

  // link receive markers are packed from slot 0 and in DW order
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      link_rx_valid && link_rx.start[1] |-> link_rx.start[0]
          && link_rx.start_dw[0] < link_rx.start_dw[1]);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      link_rx_valid && link_rx.stop[1] |-> link_rx.stop[0]
          && link_rx.stop_dw[0] < link_rx.stop_dw[1]);

  // a start never falls inside an open packet
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      link_rx_valid && open_q.valid && link_rx.start[0] |-> link_rx.stop[0]
          && link_rx.stop_dw[0] < link_rx.start_dw[0]);

  // a packet never ends before it starts
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      place[1].valid && place[1].ends |-> place[1].last_dw >= place[1].first_dw);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      place[2].valid && place[2].ends |-> place[2].last_dw >= place[2].first_dw);

  // at most one packet stays open
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) link_rx_valid |-> $countones(
      {place[0].valid && !place[0].ends,
                                    place[1].valid && !place[1].ends,
                                    place[2].valid && !place[2].ends}
  ) <= 1);

  // every stream stop has its verdict record
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      stream_valid |-> stream.stop == {tlp_end[1].valid, tlp_end[0].valid});
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      !stream_valid |-> !tlp_end[0].valid && !tlp_end[1].valid);
`endif

endmodule
