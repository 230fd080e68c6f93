// Data link transmit: sequence numbers, replay buffer, packer, LCRC and DLLPs.
module lrc_dl_tx
  import lrc_pkg::*;
#(
    parameter lrc_config_t CFG = LRC_DEFAULT_CONFIG
) (
    input  logic          clk,
    input  logic          rst_n,
    input  settings_t     settings,
    input  drain_t        drain,
    // TLPs from lrc_tx_tl
    input  logic          tlp_valid,
    output logic          tlp_ready,
    input  tlp_beat_t     tlp,
    // from lrc_dl_rx
    input  dl_state_e     dl_state,
    input  dllp_request_t dllp_request,
    input  acknak_t       acknak_received,
    output logic          initfc2_sent,     // to lrc_dl_rx, a whole InitFC2 set has left the packer
    // receive credits allocated so far, from lrc_rx_tl
    input  fc_credits_t   rx_credits,
    // link transmit
    output logic          link_tx_valid,
    input  logic          link_tx_ready,
    output link_beat_t    link_tx,
    // status and errors
    output logic          retrain_request,  // REPLAY_NUM rollover
    output logic          replay_empty,
    output err_report_t   err,
    output ecc_event_t    replay_ecc,
    output ecc_event_t    index_ecc
);

  localparam int unsigned LINES = CFG.replay_bytes / BYTES_PER_BEAT;
  localparam int unsigned POS_BITS = $clog2(LINES * DW_PER_BEAT) + 1;
  localparam int unsigned SLOTS = 8;  // stream buffer lines
  localparam int unsigned SLOT_DWS = SLOTS * DW_PER_BEAT;
  localparam int unsigned SLOT_POS_BITS = $clog2(SLOT_DWS);
  localparam int unsigned SLOT_BITS = $clog2(SLOTS);
  localparam int unsigned DESC_DEPTH = 8;

  typedef logic [POS_BITS-1:0] pos_t;

  // ===========================================================================
  // INPUT REGISTERS
  // ===========================================================================
  // Drain and settings are registered here first, so that no path runs from
  // those ports through the unit. The drain acts a cycle after lrc_err raises
  // it, as it does in every other unit.
  settings_t settings_q;
  drain_t    drain_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settings_q <= '0;
      drain_q    <= '0;
    end else begin
      settings_q <= settings;
      drain_q    <= drain;
    end
  end

  logic kill;

  assign kill = drain_q.drain || drain_q.link_reset;

  // ===========================================================================
  // ECC INJECTION PULSES
  // ===========================================================================
  // Taken from the port: the edge is registered here already, and the pulse
  // reaches the arming flop of the RAM wrapper through two gates.
  ecc_inject_t replay_inject_level;
  ecc_inject_t index_inject_level;
  ecc_inject_t replay_inject;
  ecc_inject_t index_inject;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      replay_inject_level <= '0;
      index_inject_level  <= '0;
    end else begin
      replay_inject_level <= settings.ecc_inject[RAM_REPLAY];
      index_inject_level  <= settings.ecc_inject[RAM_REPLAY_INDEX];
    end
  end

  assign replay_inject = settings.ecc_inject[RAM_REPLAY] & ~replay_inject_level;
  assign index_inject  = settings.ecc_inject[RAM_REPLAY_INDEX] & ~index_inject_level;

  // ===========================================================================
  // FRAMING
  // ===========================================================================
  logic         start_enable;
  seq_t         next_seq;
  pos_t         write_pos;
  pos_t         read_pos;
  pos_t         data_end;
  pos_t         ring_free;
  logic         outstanding_full;
  logic         chunk_room;
  logic  [ 3:0] desc_count;
  logic         index_busy;
  logic         chunk_valid;
  beat_t        chunk_data;
  logic  [ 4:0] chunk_count;
  logic         chunk_bad;
  logic         frame_desc_valid;
  logic  [10:0] frame_desc_length;
  seq_t         frame_desc_seq;
  logic         index_write;
  seq_t         index_seq;
  logic         index_dead;
  pos_t         index_end;
  logic         seq_advance;
  logic         frame_busy;
  logic         index_wanted;
  logic         index_urgent;
  logic         last_open;
  logic         frame_partial;
  pos_t         frame_partial_start;

  lrc_dl_tx_frame #(
      .POS_BITS(POS_BITS)
  ) u_frame (
      .clk             (clk),
      .rst_n           (rst_n),
      .kill            (kill),
      .tlp_valid       (tlp_valid),
      .tlp_ready       (tlp_ready),
      .tlp             (tlp),
      .start_enable    (start_enable),
      .next_seq        (next_seq),
      .write_pos       (write_pos),
      .ring_free       (ring_free),
      .outstanding_full(outstanding_full),
      .chunk_room      (chunk_room),
      .desc_room       (desc_count < 4'(DESC_DEPTH)),
      .index_busy      (index_busy),
      .chunk_valid     (chunk_valid),
      .chunk_data      (chunk_data),
      .chunk_count     (chunk_count),
      .chunk_bad       (chunk_bad),
      .desc_valid      (frame_desc_valid),
      .desc_length     (frame_desc_length),
      .desc_seq        (frame_desc_seq),
      .index_write     (index_write),
      .index_seq       (index_seq),
      .index_dead      (index_dead),
      .index_end       (index_end),
      .seq_advance     (seq_advance),
      .index_wanted    (index_wanted),
      .index_urgent    (index_urgent),
      .last_open       (last_open),
      .busy            (frame_busy),
      .partial         (frame_partial),
      .partial_start   (frame_partial_start)
  );

  // ===========================================================================
  // STREAM BUFFER AND REPLAY RING
  // ===========================================================================
  logic  [   SLOT_DWS-1:0][31:0] slot_data;
  logic  [   SLOT_DWS-1:0]       slot_bad;
  logic  [DW_PER_BEAT-1:0][31:0] window;
  logic  [DW_PER_BEAT-1:0]       window_bad;
  logic  [            4:0]       consume;
  logic                          replay_load;
  pos_t                          replay_start;
  logic                          replay_done;
  logic                          ring_clean;
  logic                          restoring;
  logic  [SLOT_POS_BITS:0]       loaded;
  logic                          place;
  logic  [  SLOT_BITS-1:0]       place_slot;
  beat_t                         place_data;
  logic  [            7:0]       place_bad;

  // LINE SLICES
  // The lines hold each buffer DW with its bad flag as a 33-bit word, split
  // into three slices of 11 bits that are laid out as one block.
  localparam int unsigned WORD_BITS = 33;
  localparam int unsigned SLICES = 3;
  localparam int unsigned SLICE_BITS = WORD_BITS / SLICES;

  typedef logic [WORD_BITS-1:0] word_t;

  word_t [DW_PER_BEAT-1:0] chunk_words;
  word_t [DW_PER_BEAT-1:0] place_words;
  word_t [   SLOT_DWS-1:0] slot_words;
  word_t [DW_PER_BEAT-1:0] window_words;

  always_comb begin
    for (int unsigned dw = 0; dw < DW_PER_BEAT; dw++) begin
      chunk_words[dw] = {chunk_bad, chunk_data[32*dw+:32]};
      place_words[dw] = {place_bad[dw/2], place_data[32*dw+:32]};
      window[dw] = window_words[dw][31:0];
      window_bad[dw] = window_words[dw][32];
    end
    for (int unsigned dw = 0; dw < SLOT_DWS; dw++) begin
      slot_data[dw] = slot_words[dw][31:0];
      slot_bad[dw]  = slot_words[dw][32];
    end
  end

  for (genvar slice = 0; slice < SLICES; slice++) begin : g_slice
    logic [DW_PER_BEAT-1:0][SLICE_BITS-1:0] slice_chunk;
    logic [DW_PER_BEAT-1:0][SLICE_BITS-1:0] slice_place;
    logic [   SLOT_DWS-1:0][SLICE_BITS-1:0] slice_slots;
    logic [DW_PER_BEAT-1:0][SLICE_BITS-1:0] slice_window;

    for (genvar dw = 0; dw < DW_PER_BEAT; dw++) begin : g_beat_dw
      assign slice_chunk[dw] = chunk_words[dw][SLICE_BITS*slice+:SLICE_BITS];
      assign slice_place[dw] = place_words[dw][SLICE_BITS*slice+:SLICE_BITS];
      assign window_words[dw][SLICE_BITS*slice+:SLICE_BITS] = slice_window[dw];
    end

    for (genvar dw = 0; dw < SLOT_DWS; dw++) begin : g_slot_dw
      assign slot_words[dw][SLICE_BITS*slice+:SLICE_BITS] = slice_slots[dw];
    end

    lrc_dl_tx_lines u_lines (
        .clk             (clk),
        .rst_n           (rst_n),
        .link_reset      (drain_q.link_reset),
        .kill            (kill),
        .chunk_valid     (chunk_valid),
        .chunk_words     (slice_chunk),
        .chunk_count     (chunk_count),
        .write_slot_pos  (write_pos[SLOT_POS_BITS-1:0]),
        .place           (place),
        .place_slot      (place_slot),
        .place_words     (slice_place),
        .consume         (consume),
        .partial         (frame_partial),
        .partial_slot_pos(frame_partial_start[SLOT_POS_BITS-1:0]),
        .replay_load     (replay_load),
        .replay_slot_pos (replay_start[SLOT_POS_BITS-1:0]),
        .replay_done     (replay_done),
        .slot_words      (slice_slots),
        .window          (slice_window)
    );
  end

  lrc_dl_tx_buffer #(
      .LINES(LINES),
      .SLOTS(SLOTS)
  ) u_buffer (
      .clk          (clk),
      .rst_n        (rst_n),
      .link_reset   (drain_q.link_reset),
      .kill         (kill),
      .chunk_valid  (chunk_valid),
      .chunk_count  (chunk_count),
      .chunk_room   (chunk_room),
      .write_pos    (write_pos),
      .partial      (frame_partial),
      .partial_start(frame_partial_start),
      .slot_data    (slot_data),
      .place        (place),
      .place_slot   (place_slot),
      .place_data   (place_data),
      .place_bad    (place_bad),
      .read_pos     (read_pos),
      .data_end     (data_end),
      .loaded       (loaded),
      .consume      (consume),
      .replay_load  (replay_load),
      .replay_start (replay_start),
      .replay_done  (replay_done),
      .clean        (ring_clean),
      .restoring    (restoring),
      .inject       (replay_inject),
      .ecc          (replay_ecc)
  );

  // ===========================================================================
  // SEQUENCE, ACK AND REPLAY CONTROL
  // ===========================================================================
  logic        tlp_end;
  logic        nullified;
  logic        pack_idle;
  logic        walk_push;
  logic [10:0] walk_length;
  seq_t        walk_seq;
  logic        walk_dead;

  lrc_dl_tx_replay #(
      .CFG  (CFG),
      .SLOTS(SLOTS)
  ) u_replay (
      .clk             (clk),
      .rst_n           (rst_n),
      .settings        (settings_q),
      .drain           (drain_q),
      .dl_state        (dl_state),
      .acknak_received (acknak_received),
      .next_seq        (next_seq),
      .outstanding_full(outstanding_full),
      .start_enable    (start_enable),
      .index_busy      (index_busy),
      .index_wanted    (index_wanted),
      .index_urgent    (index_urgent),
      .frame_busy      (frame_busy),
      .seq_advance     (seq_advance),
      .index_write     (index_write),
      .index_seq       (index_seq),
      .index_dead      (index_dead),
      .index_end       (index_end),
      .write_pos       (write_pos),
      .read_pos        (read_pos),
      .data_end        (data_end),
      .slot_data       (slot_data),
      .slot_bad        (slot_bad),
      .ring_clean      (ring_clean),
      .restoring       (restoring),
      .ring_free       (ring_free),
      .replay_load     (replay_load),
      .replay_start    (replay_start),
      .replay_done     (replay_done),
      .tlp_end         (tlp_end),
      .nullified       (nullified),
      .pack_idle       (pack_idle),
      .desc_count      (desc_count),
      .walk_push       (walk_push),
      .walk_length     (walk_length),
      .walk_seq        (walk_seq),
      .walk_dead       (walk_dead),
      .retrain_request (retrain_request),
      .replay_empty    (replay_empty),
      .err             (err),
      .index_inject    (index_inject),
      .index_ecc       (index_ecc)
  );

  // ===========================================================================
  // DLLPS
  // ===========================================================================
  logic        dllp_valid;
  logic [63:0] dllp_data;
  logic        dllp_pop;

  lrc_dl_tx_dllp u_dllp (
      .clk         (clk),
      .rst_n       (rst_n),
      .link_reset  (drain_q.link_reset),
      .settings    (settings_q),
      .dl_state    (dl_state),
      .dllp_request(dllp_request),
      .rx_credits  (rx_credits),
      .dllp_valid  (dllp_valid),
      .dllp_data   (dllp_data),
      .dllp_pop    (dllp_pop),
      .initfc2_sent(initfc2_sent)
  );

  // ===========================================================================
  // PACKER
  // ===========================================================================
  lrc_dl_tx_pack #(
      .SLOT_DWS(SLOT_DWS)
  ) u_pack (
      .clk          (clk),
      .rst_n        (rst_n),
      .link_reset   (drain_q.link_reset),
      .kill         (kill),
      .tlp_enable   (dl_state == DL_ACTIVE),
      .window       (window),
      .window_bad   (window_bad),
      .available    (loaded),
      .consume      (consume),
      .desc_push    (walk_push || frame_desc_valid),
      .desc_length  (walk_push ? walk_length : frame_desc_length),
      .desc_seq     (walk_push ? walk_seq : frame_desc_seq),
      .desc_dead    (walk_push && walk_dead),
      .desc_count   (desc_count),
      .last_open    (last_open),
      .dllp_valid   (dllp_valid),
      .dllp_data    (dllp_data),
      .dllp_pop     (dllp_pop),
      .link_tx_valid(link_tx_valid),
      .link_tx_ready(link_tx_ready),
      .link_tx      (link_tx),
      .tlp_end      (tlp_end),
      .nullified    (nullified),
      .idle         (pack_idle)
  );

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

  // packet open on link_tx after each beat
  logic      link_open;
  logic      beat_open;
  dw_index_t last_start;
  dw_index_t last_stop;

  assign last_start = link_tx.start[1] ? link_tx.start_dw[1] : link_tx.start_dw[0];
  assign last_stop = link_tx.stop[1] ? link_tx.stop_dw[1] : link_tx.stop_dw[0];
  assign beat_open  = (|link_tx.start) ? !(|link_tx.stop) || last_start > last_stop
      : link_open && !(|link_tx.stop);

  // A drain cuts the packet being sent, so the tracking restarts after it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_open <= 1'b0;
    end else if (kill) begin
      link_open <= 1'b0;
    end else if (link_tx_valid && link_tx_ready) begin
      link_open <= beat_open;
    end
  end

  // every line slice windows the buffer from its read position
  for (genvar slice = 0; slice < SLICES; slice++) begin : g_slice_check
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        g_slice[slice].u_lines.read_slot_pos == read_pos[SLOT_POS_BITS-1:0]);
  end

  // descriptors come from one source at a time
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      !(walk_push && frame_desc_valid));
  // the stream buffer never holds more than its lines
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      loaded <= (SLOT_POS_BITS + 1)'(SLOT_DWS));
  // a TLP fits the stream buffer before the packer may start it
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      tlp_valid && tlp_ready && tlp.sop && hdr_has_data(
      tlp.hdr.fmt_type
  ) |-> hdr_length_dw(
      tlp.hdr.length
  ) <= 11'(SLOT_DWS));
  // link handshake holds while not ready
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || kill)
      link_tx_valid && !link_tx_ready |=> link_tx_valid);
  // a started packet continues in every cycle the link takes a beat
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || kill)
      link_open && link_tx_ready |-> link_tx_valid);
`endif

endmodule
