// Packer: TLPs from the stream buffer and DLLPs into link beats, with the two LCRC lanes.
module lrc_dl_tx_pack
  import lrc_pkg::*;
#(
    parameter int unsigned SLOT_DWS = 64,
    localparam int unsigned SLOT_POS_BITS = $clog2(SLOT_DWS)
) (
    input logic clk,
    input logic rst_n,
    input logic link_reset,
    input logic kill,  // drop the TLP side
    input logic tlp_enable,  // TLPs may start
    // stream buffer from the read position on
    input logic [DW_PER_BEAT-1:0][31:0] window,
    input logic [DW_PER_BEAT-1:0] window_bad,
    input logic [SLOT_POS_BITS:0] available,  // loaded DWs
    output logic [4:0] consume,
    // descriptors in stream order
    input logic desc_push,
    input logic [10:0] desc_length,
    input seq_t desc_seq,
    input logic desc_dead,
    output logic [3:0] desc_count,
    input logic last_open,  // the newest descriptor's TLP has not fully arrived
    // DLLPs, DW 0 at [31:0]
    input logic dllp_valid,
    input logic [63:0] dllp_data,
    output logic dllp_pop,
    // link transmit
    output logic link_tx_valid,
    input logic link_tx_ready,
    output link_beat_t link_tx,
    // events
    output logic tlp_end,  // a TLP ended in the issued beat
    output logic nullified,  // a TLP was nullified for bad data
    output logic idle  // no TLP held or queued
);

  localparam int unsigned DW_BITS = 32;
  localparam int unsigned DESC_DEPTH = 8;
  localparam int unsigned OUT_DEPTH = 5;
  localparam int unsigned LANES = 2;
  localparam logic [5:0] BEAT_DWS = 6'd16;

  typedef logic [5:0] slot_t;  // 0 to 16 DW positions in a beat

  typedef struct packed {
    logic dead;
    seq_t seq;
    logic [10:0] length;
  } desc_t;

  typedef struct packed {
    logic        valid;
    logic [15:0] mask;
    logic        first;
    logic        last;
    seq_t        seq;
  } lane_feed_t;

  typedef struct packed {
    link_beat_t beat;
    logic [1:0] crc_needed;  // per stop slot: a TLP that takes an LCRC
    logic [1:0] crc_lane;
  } stage_t;

  // ===========================================================================
  // DESCRIPTOR QUEUE
  // ===========================================================================
  // A small queue with a view of its two oldest entries, which lrc_fifo does
  // not offer; the packer can start two TLPs in one beat.
  desc_t       desc_entry [DESC_DEPTH];
  logic  [2:0] desc_read;
  logic  [2:0] desc_write;
  desc_t       head;
  desc_t       next;
  logic  [1:0] desc_pops;

  assign head = desc_entry[desc_read];
  assign next = desc_entry[desc_read+3'd1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_read  <= '0;
      desc_write <= '0;
      desc_count <= '0;
    end else if (link_reset || kill) begin
      desc_read  <= '0;
      desc_write <= '0;
      desc_count <= '0;
    end else begin
      desc_read  <= desc_read + 3'(desc_pops);
      desc_write <= desc_write + 3'(desc_push);
      desc_count <= desc_count + 4'(desc_push) - 4'(desc_pops);
    end
  end

  always_ff @(posedge clk) begin
    if (desc_push) begin
      desc_entry[desc_write] <= '{dead: desc_dead, seq: desc_seq, length: desc_length};
    end
  end

  // ===========================================================================
  // LOADED DWS
  // ===========================================================================
  slot_t have;

  assign have = (available >= (SLOT_POS_BITS + 1)'(DW_PER_BEAT)) ? BEAT_DWS : slot_t'(available);

  // ===========================================================================
  // BEAT LAYOUT
  // ===========================================================================
  // The first TLP of a beat either continues from the last beat at DW 0 or
  // starts after a DLLP, and a DLLP follows a continuing TLP. At most two
  // starts, two stops and two TLPs touch a beat.
  logic         held;  // a TLP continues from the last beat
  logic  [10:0] held_left;  // its DWs still to send, LCRC included
  seq_t         held_seq;
  logic         held_dead;
  logic         held_bad;
  logic         held_lane;
  logic         next_lane;  // lane of the next TLP to start
  logic  [ 3:0] in_flight;
  logic  [ 3:0] out_count;
  logic         credit;
  logic         tlp_ok;

  logic         issue;
  logic         dllp_place;
  slot_t        dllp_pos;
  logic         first_place;
  logic         first_start;
  logic         first_end;
  slot_t        first_pos;
  slot_t        first_count;
  logic  [10:0] first_length;
  seq_t         first_seq;
  logic         first_dead;
  logic         first_lane;
  logic         second_place;
  logic         second_end;
  slot_t        second_pos;
  slot_t        second_count;
  logic  [10:0] second_length;
  seq_t         second_seq;
  logic         second_dead;
  slot_t        cursor;

  logic         head_ready;  // the oldest descriptor may start
  logic         next_ready;

  assign credit = out_count + in_flight < 4'(OUT_DEPTH);
  assign tlp_ok = tlp_enable && !kill && !link_reset;
  assign head_ready = desc_count != '0 && !(last_open && desc_count == 4'd1);
  assign next_ready = desc_count >= 4'd2 && !(last_open && desc_count == 4'd2);

  always_comb begin
    issue = 1'b0;
    dllp_place = 1'b0;
    dllp_pos = '0;
    first_place = 1'b0;
    first_start = 1'b0;
    first_end = 1'b0;
    first_pos = '0;
    first_count = '0;
    first_length = head.length;
    first_seq = head.seq;
    first_dead = head.dead;
    first_lane = next_lane;
    second_place = 1'b0;
    second_end = 1'b0;
    second_pos = '0;
    second_count = '0;
    second_length = head.length;
    second_seq = head.seq;
    second_dead = head.dead;
    desc_pops = '0;
    cursor = '0;

    if (held && !kill) begin
      first_length = held_left;
      first_seq = held_seq;
      first_dead = held_dead;
      first_lane = held_lane;
      if (held_left > 11'(BEAT_DWS)) begin
        first_place = have == BEAT_DWS;
        first_count = BEAT_DWS;
      end else begin
        first_count = slot_t'(held_left) - 1'b1;
        first_place = have >= first_count;
        first_end = 1'b1;
        cursor = slot_t'(held_left);
        if (first_place && dllp_valid && cursor <= BEAT_DWS - 6'd2) begin
          dllp_place = 1'b1;
          dllp_pos = cursor;
          cursor = cursor + 6'd2;
        end
        if (first_place && tlp_ok && head_ready && cursor < BEAT_DWS) begin
          second_length = head.length;
          second_end = head.length <= 11'(BEAT_DWS - cursor);
          second_count = second_end ? slot_t'(head.length) - 1'b1 : BEAT_DWS - cursor;
          second_pos = cursor;
          second_place = !(second_end && dllp_place) && have >= first_count + second_count;
          desc_pops = 2'(second_place);
        end
      end
      issue = first_place;
    end else begin
      if (dllp_valid) begin
        dllp_place = 1'b1;
        cursor = 6'd2;
      end
      if (tlp_ok && head_ready) begin
        first_start = 1'b1;
        first_pos   = cursor;
        first_end   = head.length <= 11'(BEAT_DWS - cursor);
        first_count = first_end ? slot_t'(head.length) - 1'b1 : BEAT_DWS - cursor;
        first_place = have >= first_count;
        if (first_place && first_end && !dllp_place && next_ready) begin
          cursor = cursor + slot_t'(head.length);
          if (cursor < BEAT_DWS) begin
            second_length = next.length;
            second_seq = next.seq;
            second_dead = next.dead;
            second_end = next.length <= 11'(BEAT_DWS - cursor);
            second_count = second_end ? slot_t'(next.length) - 1'b1 : BEAT_DWS - cursor;
            second_pos = cursor;
            second_place = have >= first_count + second_count;
          end
        end
        desc_pops = 2'(first_place) + 2'(second_place);
      end
      first_start = first_start && first_place;
      issue = dllp_place || first_place;
    end

    if (!credit) begin
      issue = 1'b0;
      dllp_place = 1'b0;
      first_place = 1'b0;
      first_start = 1'b0;
      second_place = 1'b0;
      desc_pops = '0;
    end
  end

  assign dllp_pop = dllp_place;
  assign consume = issue ? 5'(first_place ? first_count : '0) + 5'(second_place ? second_count : '0)
      : '0;

  // ===========================================================================
  // BEAT DATA
  // ===========================================================================
  logic  [DW_PER_BEAT-1:0][DW_BITS-1:0] beat_dw;
  logic                                 first_bad;
  logic                                 second_bad;
  logic  [           15:0]              first_mask;
  logic  [           15:0]              second_mask;
  logic  [            1:0]              second_shift;
  slot_t                                first_lcrc;
  slot_t                                second_lcrc;
  logic                                 first_nullify;
  logic                                 second_nullify;
  logic                                 first_bad_total;

  assign second_shift = 2'(second_pos - first_count);
  assign first_lcrc   = first_pos + first_count;
  assign second_lcrc  = second_pos + second_count;

  always_comb begin
    dw_index_t first_source;
    dw_index_t second_source;
    first_bad   = 1'b0;
    second_bad  = 1'b0;
    first_mask  = '0;
    second_mask = '0;
    for (int unsigned dw = 0; dw < DW_PER_BEAT; dw++) begin
      beat_dw[dw]   = '0;
      first_source  = dw_index_t'(dw) - dw_index_t'(first_pos);
      second_source = dw_index_t'(dw) - dw_index_t'(second_shift);
      if (first_place && slot_t'(dw) >= first_pos && slot_t'(dw) < first_lcrc) begin
        beat_dw[dw] = window[first_source];
        first_mask[dw] = !(first_start && slot_t'(dw) == first_pos);
      end
      if (second_place && slot_t'(dw) >= second_pos && slot_t'(dw) < second_lcrc) begin
        beat_dw[dw] = window[second_source];
        second_mask[dw] = slot_t'(dw) != second_pos;
      end
      if (dllp_place && slot_t'(dw) == dllp_pos) begin
        beat_dw[dw] = dllp_data[31:0];
      end
      if (dllp_place && slot_t'(dw) == dllp_pos + 6'd1) begin
        beat_dw[dw] = dllp_data[63:32];
      end
      if (first_place && slot_t'(dw) < first_count) begin
        first_bad = first_bad || window_bad[dw];
      end
      if (second_place && slot_t'(dw) >= first_count && slot_t'(dw) < first_count + second_count) begin
        second_bad = second_bad || window_bad[dw];
      end
    end
  end

  assign first_bad_total = first_bad || (held && held_bad);
  assign first_nullify   = first_dead || first_bad_total;
  assign second_nullify  = second_dead || second_bad;

  // ===========================================================================
  // MARKERS
  // ===========================================================================
  link_beat_t beat;
  logic [1:0] crc_needed;
  logic [1:0] crc_lane;
  lane_feed_t [LANES-1:0] feed;

  always_comb begin
    logic        [2:0] start_valid;
    dw_index_t   [2:0] start_at;
    logic        [2:0] start_is_dllp;
    logic        [2:0] stop_valid;
    dw_index_t   [2:0] stop_at;
    logic        [2:0] stop_tlp;
    logic        [2:0] stop_nullify;
    logic        [2:0] stop_lane;
    int unsigned       taken;

    beat = '0;
    beat.data = beat_dw;
    crc_needed = '0;
    crc_lane = '0;

    start_valid = {second_place, first_start, dllp_place};
    start_at = {dw_index_t'(second_pos), dw_index_t'(first_pos), dw_index_t'(dllp_pos)};
    start_is_dllp = 3'b001;

    // a continuing TLP ends before the DLLP, a starting one after it
    if (held) begin
      stop_valid = {second_place && second_end, dllp_place, first_place && first_end};
      stop_at = {dw_index_t'(second_lcrc), dw_index_t'(dllp_pos + 6'd1), dw_index_t'(first_lcrc)};
      stop_tlp = 3'b101;
      stop_nullify = {second_nullify, 1'b0, first_nullify};
      stop_lane = {!first_lane, 1'b0, first_lane};
    end else begin
      stop_valid = {second_place && second_end, first_place && first_end, dllp_place};
      stop_at = {dw_index_t'(second_lcrc), dw_index_t'(first_lcrc), dw_index_t'(dllp_pos + 6'd1)};
      stop_tlp = 3'b110;
      stop_nullify = {second_nullify, first_nullify, 1'b0};
      stop_lane = {!first_lane, first_lane, 1'b0};
    end

    taken = 0;
    for (int unsigned event_index = 0; event_index < 3; event_index++) begin
      if (start_valid[event_index] && taken < 2) begin
        beat.start[taken] = 1'b1;
        beat.start_dw[taken] = start_at[event_index];
        beat.start_dllp[taken] = start_is_dllp[event_index];
        taken++;
      end
    end

    taken = 0;
    for (int unsigned event_index = 0; event_index < 3; event_index++) begin
      if (stop_valid[event_index] && taken < 2) begin
        beat.stop[taken] = 1'b1;
        beat.stop_dw[taken] = stop_at[event_index];
        beat.stop_bad[taken] = stop_tlp[event_index] && stop_nullify[event_index];
        crc_needed[taken] = stop_tlp[event_index];
        crc_lane[taken] = stop_lane[event_index];
        taken++;
      end
    end
  end

  // LCRC lane inputs: header and payload DWs, framing and LCRC slots left out
  always_comb begin
    feed = '0;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      if (first_place && first_lane == 1'(lane)) begin
        feed[lane].valid = 1'b1;
        feed[lane].mask  = first_mask;
        feed[lane].first = first_start;
        feed[lane].last  = first_end;
        feed[lane].seq   = first_seq;
      end
      if (second_place && first_lane != 1'(lane)) begin
        feed[lane].valid = 1'b1;
        feed[lane].mask  = second_mask;
        feed[lane].first = 1'b1;
        feed[lane].last  = second_end;
        feed[lane].seq   = second_seq;
      end
    end
  end

  // ===========================================================================
  // HELD TLP AND LANE ORDER
  // ===========================================================================
  logic odd_starts;

  assign odd_starts = first_start ^ second_place;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held      <= 1'b0;
      held_left <= '0;
      held_bad  <= 1'b0;
      held_dead <= 1'b0;
      held_lane <= 1'b0;
      held_seq  <= '0;
      next_lane <= 1'b0;
    end else if (link_reset || kill) begin
      held     <= 1'b0;
      held_bad <= 1'b0;
    end else if (issue) begin
      next_lane <= next_lane ^ odd_starts;
      if (second_place && !second_end) begin
        held      <= 1'b1;
        held_left <= second_length - 11'(BEAT_DWS - second_pos);
        held_seq  <= second_seq;
        held_dead <= second_dead;
        held_bad  <= second_bad;
        held_lane <= !first_lane;
      end else if (first_place && !first_end) begin
        held      <= 1'b1;
        held_left <= first_length - 11'(BEAT_DWS - first_pos);
        held_seq  <= first_seq;
        held_dead <= first_dead;
        held_bad  <= first_bad_total;
        held_lane <= first_lane;
      end else begin
        held     <= 1'b0;
        held_bad <= 1'b0;
      end
    end
  end

  assign idle = !held && desc_count == '0;

  // ===========================================================================
  // PIPELINE AND LCRC LANES
  // ===========================================================================
  // The beat waits two cycles beside the lanes, then takes its LCRC. The
  // output queue has room for every beat in flight, so nothing here stalls.
  stage_t                       packed_stage;
  logic                         packed_valid;
  logic                         wait_valid;
  logic                         insert_valid;
  lane_feed_t [LANES-1:0]       packed_feed;
  logic                         lane_abandon;
  logic       [LANES-1:0]       lane_crc_valid;
  logic       [LANES-1:0][31:0] lane_crc;
  logic       [      2:0]       queue_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      packed_valid <= 1'b0;
      packed_feed  <= '0;
    end else if (link_reset) begin
      packed_valid <= 1'b0;
      packed_feed  <= '0;
    end else begin
      packed_valid <= issue;
      packed_feed  <= issue ? feed : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      packed_stage <= '{beat: beat, crc_needed: crc_needed, crc_lane: crc_lane};
    end
  end

  // A kill drops the held TLP at the next edge. Its lane is taking the last
  // beat packed for it in that cycle, so the lane drops it at the same edge.
  assign lane_abandon = link_reset || kill;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    lrc_crc32_lane #(
        .ECRC(1'b0)
    ) u_lcrc (
        .clk       (clk),
        .rst_n     (rst_n),
        .in_valid  (packed_feed[lane].valid),
        .in_data   (packed_stage.beat.data),
        .in_dw_mask(packed_feed[lane].mask),
        .in_first  (packed_feed[lane].first),
        .in_last   (packed_feed[lane].last),
        .in_seq    (packed_feed[lane].seq),
        .in_abandon(lane_abandon),
        .out_valid (lane_crc_valid[lane]),
        .out_crc   (lane_crc[lane])
    );
  end

  lrc_dl_tx_insert #(
      .DEPTH(OUT_DEPTH)
  ) u_insert (
      .clk              (clk),
      .rst_n            (rst_n),
      .link_reset       (link_reset),
      .packed_valid     (packed_valid),
      .packed_beat      (packed_stage.beat),
      .packed_crc_needed(packed_stage.crc_needed),
      .packed_crc_lane  (packed_stage.crc_lane),
      .lane_crc_valid   (lane_crc_valid),
      .lane_crc         (lane_crc),
      .link_tx_valid    (link_tx_valid),
      .link_tx_ready    (link_tx_ready),
      .link_tx          (link_tx),
      .wait_valid       (wait_valid),
      .insert_valid     (insert_valid),
      .queue_count      (queue_count)
  );

  assign out_count = 4'(queue_count);
  assign in_flight = 4'(packed_valid) + 4'(wait_valid) + 4'(insert_valid);

  assign tlp_end = issue && ((first_place && first_end) || (second_place && second_end));
  assign nullified = issue && ((first_place && first_end && first_bad_total)
      || (second_place && second_end && second_bad));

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

  // at most two starts and two stops, and they are ordered by DW
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      issue && !held |-> 2'(dllp_place) + 2'(first_start) + 2'(second_place) <= 2'd2);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      issue |-> 2'(dllp_place) + 2'(first_place && first_end) + 2'(second_place && second_end)
          <= 2'd2);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      link_tx_valid && link_tx.start == 2'b11 |-> link_tx.start_dw[0] < link_tx.start_dw[1]);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      link_tx_valid && link_tx.stop == 2'b11 |-> link_tx.stop_dw[0] < link_tx.stop_dw[1]);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      link_tx_valid |-> link_tx.start != 2'b10);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      link_tx_valid |-> link_tx.stop != 2'b10);
  // the second TLP of a beat sits one or three DWs past its stream data
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      issue && second_place |-> second_pos - first_count == 6'd1 || second_pos - first_count == 6'd3);
  // a TLP in progress never waits for its data
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || link_reset || kill)
      held && credit |-> issue);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) desc_count <= 4'(DESC_DEPTH));
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      desc_push |-> desc_count < 4'(DESC_DEPTH));
`endif

endmodule
