// Proof harness for the Tx SEQ stall of lrc_dl_tx at the product's 2048 index entries.
module lrc_dl_tx_seq_formal
  import lrc_pkg::*;
#(
    localparam int unsigned CHOICE_BITS = 40
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic [CHOICE_BITS-1:0] choice
);

  // The product's index size with a small ring. The index RAM is cut out in
  // the proof, so its data is free and only the sequence logic counts.
  function automatic lrc_config_t seq_config();
    lrc_config_t reduced;
    reduced                = LRC_FORMAL_CONFIG;
    reduced.replay_bytes   = 128;
    reduced.replay_entries = LRC_DEFAULT_CONFIG.replay_entries;
    return reduced;
  endfunction

  localparam lrc_config_t CFG = seq_config();
  localparam int unsigned ENTRIES = CFG.replay_entries;

  // ===========================================================================
  // RESET
  // ===========================================================================
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // ===========================================================================
  // ENVIRONMENT
  // ===========================================================================
  // TLPs start when the unit allows it and end one or more cycles later. ACK
  // and NAK numbers are free or near ACKD_SEQ. TLPs take no ring space, so
  // a replay request stops new TLPs and ends without a walk.
  settings_t settings;
  drain_t    drain;
  acknak_t   acknak;
  seq_t      next_seq;
  logic      outstanding_full;
  logic      start_enable;
  logic      index_busy;
  logic      frame_open;
  logic      start_take;
  logic      end_want;
  logic      end_take;
  logic      index_write;
  logic      index_dead;
  logic      seq_advance;
  logic      drain_level;
  logic      link_reset;
  seq_t      unacked;
  seq_t      ackd;
  seq_t      ack_distance;
  logic      ack_progress;

  assign link_reset = drain_level && choice[1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drain_level <= 1'b0;
    end else if (link_reset) begin
      drain_level <= choice[2];
    end else if (!drain_level) begin
      drain_level <= &choice[8:3];  // rare in simulation
    end
  end

  always_comb begin
    drain = '0;
    drain.drain = drain_level;
    drain.link_reset = link_reset;
    settings = '0;
    settings.replay_timer_limit = 16'(choice[10:9]);
    acknak = '0;
    acknak.valid = choice[11];
    acknak.nak = choice[12];
    acknak.seq = choice[13] ? choice[25:14] : ackd + seq_t'(choice[25:14] & 12'h00f);
  end

  assign start_take  = choice[26] && !frame_open && start_enable && !outstanding_full && !drain_level &&
      !(choice[28] && index_busy);
  assign end_want = (choice[27] && frame_open) || (choice[26] && choice[28] && !frame_open);
  assign end_take = choice[27] && frame_open && !index_busy && !drain_level;
  assign index_write = (start_take && choice[28]) || end_take;
  assign index_dead = choice[29] && choice[30];
  assign seq_advance = index_write && !index_dead;

  always_ff @(posedge clk) begin
    if (!rst_n || drain_level) begin
      frame_open <= 1'b0;
    end else if (start_take) begin
      frame_open <= !choice[28];
    end else if (end_take) begin
      frame_open <= 1'b0;
    end
  end

  // ===========================================================================
  // SHADOW COUNT
  // ===========================================================================
  assign ack_distance = acknak.seq - ackd;
  assign ack_progress = acknak.valid && !drain_level && ack_distance <= unacked && ack_distance != '0;

  always_ff @(posedge clk) begin
    if (!rst_n || link_reset) begin
      unacked <= '0;
      ackd    <= '1;
    end else begin
      unacked <= unacked + seq_t'(seq_advance) - (ack_progress ? ack_distance : '0);
      if (ack_progress) begin
        ackd <= acknak.seq;
      end
    end
  end

  // ===========================================================================
  // UNIT
  // ===========================================================================
  lrc_dl_tx_replay #(
      .CFG(CFG)
  ) u_replay (
      .clk             (clk),
      .rst_n           (rst_n),
      .settings        (settings),
      .drain           (drain),
      .dl_state        (DL_ACTIVE),
      .acknak_received (acknak),
      .next_seq        (next_seq),
      .outstanding_full(outstanding_full),
      .start_enable    (start_enable),
      .index_busy      (index_busy),
      .index_wanted    (end_want),
      .frame_busy      (frame_open),
      .seq_advance     (seq_advance),
      .index_write     (index_write),
      .index_seq       (next_seq),
      .index_dead      (index_dead),
      .index_end       ('0),
      .write_pos       ('0),
      .read_pos        ('0),
      .data_end        ('0),
      .slot_data       ('0),
      .slot_bad        ('0),
      .ring_clean      (choice[37]),
      .restoring       (1'b0),
      .ring_free       (),
      .replay_load     (),
      .replay_start    (),
      .replay_done     (),
      .tlp_end         (choice[38]),
      .nullified       (1'b0),
      .pack_idle       (choice[39]),
      .desc_count      ('0),
      .walk_push       (),
      .walk_length     (),
      .walk_seq        (),
      .walk_dead       (),
      .retrain_request (),
      .replay_empty    (),
      .err             (),
      .index_inject    ('0),
      .index_ecc       ()
  );

  // ===========================================================================
  // PROPERTIES
  // ===========================================================================
  function automatic seq_t purge_distance(input seq_t seq);
    return seq - u_replay.purged_seq;
  endfunction

  logic purge_lookup[2];

  for (genvar stage = 0; stage < 2; stage++) begin : g_stage
    assign purge_lookup[stage] = u_replay.lookup[stage].valid && !u_replay.lookup[stage].walk;
  end

  typedef struct packed {
    logic limit;
    logic count_match;
    logic ackd_match;
    logic held_limit;
    logic purge_order;
  } checks_t;

  checks_t holds;

  assign holds.limit = unacked <= seq_t'(ENTRIES - 1);
  assign holds.count_match = next_seq - ackd - 1'b1 == unacked;
  assign holds.ackd_match = u_replay.ackd_seq == ackd;

  // INVARIANTS
  // The purge lags ACKD_SEQ, and a TLP in the frame started below the limit.
  assign holds.held_limit = purge_distance(
      next_seq - 1'b1
  ) <= seq_t'(ENTRIES - 1) && (!frame_open || purge_distance(
      next_seq - 1'b1
  ) < seq_t'(ENTRIES - 1)) && purge_distance(
      ackd
  ) <= purge_distance(
      next_seq - 1'b1
  );
  assign holds.purge_order =
      (!u_replay.purge_pending || (u_replay.purge_seq == ackd && purge_distance(
      ackd
  ) != '0)) && (!purge_lookup[0] || (purge_distance(
      u_replay.lookup[0].seq
  ) != '0 && purge_distance(
      u_replay.lookup[0].seq
  ) <= purge_distance(
      ackd
  ))) && (!purge_lookup[1] || (purge_distance(
      u_replay.lookup[1].seq
  ) != '0 && purge_distance(
      u_replay.lookup[1].seq
  ) <= purge_distance(
      ackd
  ))) && (!(purge_lookup[0] && purge_lookup[1]) || purge_distance(
      u_replay.lookup[1].seq
  ) < purge_distance(
      u_replay.lookup[0].seq
  )) && (!u_replay.purge_pending || !purge_lookup[0] || purge_distance(
      u_replay.lookup[0].seq
  ) < purge_distance(
      ackd
  )) && (!u_replay.purge_pending || !purge_lookup[1] || purge_distance(
      u_replay.lookup[1].seq
  ) < purge_distance(
      ackd
  ));

`ifdef FORMAL
  always_comb begin
    if (rst_n) begin
      assert (&holds);
    end
  end
`else
  assert property (@(posedge clk) !rst_n || &holds)
  else $error("holds %b", holds);
  assert property (@(posedge clk) disable iff (!rst_n) unacked <= seq_t'(ENTRIES - 1));
  assert property (@(posedge clk) disable iff (!rst_n) next_seq - u_replay.ackd_seq - 1'b1 == unacked);

  // SIMULATION COUNT
  int unsigned compared = 0;

  always @(posedge clk) begin
    if (rst_n && seq_advance) begin
      compared <= compared + 1;
    end
  end

  final $display("formal_sim checks %0d", compared);
`endif

endmodule
