// Proof harness for lrc_tag_table: exclusive tag ownership, quarantine and expiry state.
module lrc_tag_table_formal
  import lrc_pkg::*;
  import lrc_outbound_pkg::*;
#(
    parameter bit SEND_AT_TIMEOUT = 1'b1,  // a tag may be sent in the cycle it times out
    localparam int unsigned CHOICE_BITS = 48
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic [CHOICE_BITS-1:0] choice
);

  // The configuration rules bind the whole root port, not the table alone,
  // so the proof keeps a table of 8 tags and a 1 KB ring.
  function automatic lrc_config_t table_config();
    lrc_config_t cfg;
    cfg                = LRC_FORMAL_CONFIG;
    cfg.num_tags       = 8;
    cfg.np_write_tags  = 2;
    cfg.cpl_ring_bytes = 1024;
    cfg.cpl_hdr_depth  = 8;
    return cfg;
  endfunction

  localparam lrc_config_t CFG = table_config();
  localparam int unsigned NUM_TAGS = CFG.num_tags;
  localparam int unsigned READ_TAGS = NUM_TAGS - CFG.np_write_tags;
  localparam int unsigned TAG_INDEX_BITS = $clog2(NUM_TAGS);
  localparam int unsigned OFFER_BOUND = 4;  // cycles from a free read tag to its offer
  localparam int unsigned NP_OFFER_BOUND = 2;
  localparam int unsigned FINISH_PORTS = 4;

  typedef logic [TAG_INDEX_BITS-1:0] tag_t;

  typedef enum logic [1:0] {
    TAG_FREE    = 2'd0,
    TAG_TAKEN   = 2'd1,
    TAG_EXPIRED = 2'd2,  // timed out before it was sent
    TAG_HELD    = 2'd3   // timed out after it was sent, waiting for its completion
  } tag_state_e;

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
  // SHADOW TAG STATE
  // ===========================================================================
  tag_state_e           state   [NUM_TAGS];
  logic                 sent    [NUM_TAGS];
  logic                 complete[NUM_TAGS];
  logic       [NUM_TAGS-1:0] held;
  logic       [NUM_TAGS-1:0] expired;
  logic       [NUM_TAGS-1:0] busy;

  always_comb begin
    for (int tag = 0; tag < NUM_TAGS; tag++) begin
      held[tag]    = state[tag] == TAG_HELD;
      expired[tag] = state[tag] == TAG_EXPIRED;
      busy[tag]    = state[tag] != TAG_FREE;
    end
  end

  // ===========================================================================
  // ENVIRONMENT
  // ===========================================================================
  // lrc_axi_out takes tags, lrc_tx_tl sends and cancels, the receive side
  // releases completions, and the answer engines consume and time out. Every
  // completion has a status other than SC, so it ends its tag without data.
  logic                                   rd_tag_valid;
  tag_t                                   rd_tag;
  logic                                   np_tag_valid;
  tag_t                                   np_tag;
  logic                                   rd_take_valid;
  logic                                   rd_take_np;
  logic                                   rd_take_phantom;
  tag_info_t                              rd_take_info;
  logic                                   wr_take_valid;
  tag_info_t                              wr_take_info;
  logic                                   np_sent_valid;
  logic                  [TAG_BITS-1:0]   np_sent_tag;
  logic                                   np_cancel_valid;
  logic                  [TAG_BITS-1:0]   np_cancel_tag;
  logic                  [NUM_TAGS-1:0]   tag_expired;
  cpl_lookup_t           [2:0]            cpl_lookup;
  cpl_match_t            [2:0]            cpl_match;
  logic                                   cpl_release_valid;
  logic                                   cpl_release_ready;
  cpl_release_t                           cpl_release;
  logic                                   reissue_valid;
  tag_t                                   reissue_tag;
  logic                  [FINISH_PORTS-1:0] finish_valid;
  tag_t                  [FINISH_PORTS-1:0] finish_tag;
  logic                                   complete_valid;
  tag_t                                   complete_tag;
  ring_ptr_t                              cpl_ring_free_ptr;
  logic                  [TAG_INDEX_BITS:0] quarantine_count;
  err_report_t                            err;
  settings_t                              settings;
  drain_t                                 drain;

  // TAKES
  logic [1:0] take_kind;  // none, read, I/O or configuration read, I/O or configuration write
  logic       read_take;
  logic       np_read_take;
  logic       np_write_take;
  tag_info_t  info;

  assign take_kind     = choice[1:0];
  assign read_take     = take_kind == 2'd1 && rd_tag_valid && !choice[2];
  assign np_read_take  = take_kind == 2'd2 && np_tag_valid;
  assign np_write_take = take_kind == 2'd3 && np_tag_valid;

  always_comb begin
    info               = '0;
    info.kind          = np_write_take ? KIND_NP_WRITE : np_read_take ? KIND_NP_READ : KIND_MEM_READ;
    info.length        = 6'(choice[4:3]) + 6'd1;  // short, so the ring reservation never binds
    info.byte_count    = 8'd4;
    info.first_piece   = 1'b1;  // one piece per read
    info.last_piece    = 1'b1;
    info.read_pieces   = 9'd1;
    rd_take_valid      = read_take || np_read_take || (take_kind == 2'd1 && choice[2]);
    rd_take_np         = np_read_take;
    rd_take_phantom    = take_kind == 2'd1 && choice[2];
    rd_take_info       = info;
    wr_take_valid      = np_write_take;
    wr_take_info       = info;
  end

  // SENT AND CANCELLED
  tag_t sent_pick;
  tag_t cancel_pick;
  logic sent_go;
  logic cancel_go;

  assign sent_pick       = choice[10:8];
  assign cancel_pick     = choice[14:12];
  assign sent_go         = choice[11] &&
      ((state[sent_pick] == TAG_TAKEN && !sent[sent_pick]) || state[sent_pick] == TAG_EXPIRED) &&
      (SEND_AT_TIMEOUT || !((finish_valid[1] && finish_tag[1] == sent_pick) ||
                            (finish_valid[3] && finish_tag[3] == sent_pick)));
  assign cancel_go       = choice[15] && state[cancel_pick] == TAG_EXPIRED &&
      !(sent_go && sent_pick == cancel_pick);
  assign np_sent_valid   = sent_go;
  assign np_sent_tag     = TAG_BITS'(sent_pick);
  assign np_cancel_valid = cancel_go;
  assign np_cancel_tag   = TAG_BITS'(cancel_pick);

  // RELEASES
  tag_t release_pick;
  logic release_take;

  assign release_pick      = choice[18:16];
  assign cpl_release_valid = choice[19] &&
      ((state[release_pick] == TAG_TAKEN && sent[release_pick]) || state[release_pick] == TAG_HELD);
  assign release_take      = cpl_release_valid && cpl_release_ready;

  always_comb begin
    cpl_release                = '0;
    cpl_release.hdr.fmt_type   = FT_CPL;
    cpl_release.hdr.tag        = TAG_BITS'(release_pick);
    cpl_release.hdr.cpl_status = (choice[21:20] == 2'd0) ? CPL_UR :
                                 (choice[21:20] == 2'd1) ? CPL_CA : CPL_CRS;
  end

  // CONSUMES AND TIMEOUTS
  // Ports 0 and 2 consume a complete tag, ports 1 and 3 time a tag out. No
  // two ports name the same tag in one cycle.
  always_comb begin
    for (int port = 0; port < FINISH_PORTS; port++) begin
      finish_tag[port]   = choice[22+port*4+:TAG_INDEX_BITS];
      finish_valid[port] = choice[25+port*4] && state[finish_tag[port]] == TAG_TAKEN &&
          (port[0] || complete[finish_tag[port]]);
      for (int other = 0; other < port; other++) begin
        if (finish_valid[other] && finish_tag[other] == finish_tag[port]) begin
          finish_valid[port] = 1'b0;
        end
      end
    end
  end

  // DRAIN AND LINK RESET
  // Drain ends only through a one-cycle link reset, as lrc_err sequences it.
  logic drain_level;
  logic link_reset;

  assign link_reset = drain_level && choice[46];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drain_level <= 1'b0;
    end else if (link_reset) begin
      drain_level <= choice[47];
    end else if (!drain_level) begin
      drain_level <= &choice[45:40];  // rare in simulation
    end
  end

  always_comb begin
    settings         = '0;
    drain            = '0;
    drain.drain      = drain_level;
    drain.link_reset = link_reset;
    cpl_lookup       = '0;
  end

  // ===========================================================================
  // UNIT
  // ===========================================================================
  lrc_tag_table #(
      .CFG(CFG)
  ) u_table (
      .clk              (clk),
      .rst_n            (rst_n),
      .settings         (settings),
      .drain            (drain),
      .offer_flush      (link_reset),
      .rd_tag_valid     (rd_tag_valid),
      .rd_tag           (rd_tag),
      .np_tag_valid     (np_tag_valid),
      .np_tag           (np_tag),
      .rd_take_valid    (rd_take_valid),
      .rd_take_np       (rd_take_np),
      .rd_take_phantom  (rd_take_phantom),
      .rd_take_info     (rd_take_info),
      .rd_next_pieces   (9'd1),
      .wr_take_valid    (wr_take_valid),
      .wr_take_discard  (1'b0),
      .wr_take_info     (wr_take_info),
      .np_sent_valid    (np_sent_valid),
      .np_sent_tag      (np_sent_tag),
      .np_cancel_valid  (np_cancel_valid),
      .np_cancel_tag    (np_cancel_tag),
      .tag_expired      (tag_expired),
      .cpl_lookup       (cpl_lookup),
      .cpl_match        (cpl_match),
      .cpl_release_valid(cpl_release_valid),
      .cpl_release_ready(cpl_release_ready),
      .cpl_release      (cpl_release),
      .cpl_release_tag  (release_pick),
      .ahead_tag        ('0),
      .ahead_hdr        ('0),
      .ahead_done       (),
      .reissue_valid    (reissue_valid),
      .reissue_ready    (1'b1),
      .reissue_tag      (reissue_tag),
      .r_query_tag      ('0),
      .r_complete       (),
      .r_status         (),
      .r_is_config      (),
      .r_split          (),
      .r_base0          (),
      .r_base1          (),
      .r_first_dw       (),
      .r_length         (),
      .b_query_tag      ('0),
      .b_complete       (),
      .r_consume_valid  (finish_valid[0]),
      .r_consume_tag    (finish_tag[0]),
      .r_timeout_valid  (finish_valid[1]),
      .r_timeout_tag    (finish_tag[1]),
      // the walk's timeout port joins the planner's in the same per-tag term
      .r_walk_timeout_valid(1'b0),
      .r_walk_timeout_tag  ('0),
      .b_consume_valid  (finish_valid[2]),
      .b_consume_tag    (finish_tag[2]),
      .b_timeout_valid  (finish_valid[3]),
      .b_timeout_tag    (finish_tag[3]),
      .complete_valid   (complete_valid),
      .complete_tag     (complete_tag),
      .complete_ok      (),
      .cpl_ring_free_ptr(cpl_ring_free_ptr),
      .quarantine_count (quarantine_count),
      .err              (err)
  );

  // ===========================================================================
  // SHADOW UPDATE
  // ===========================================================================
  // A release is applied before a timeout of the same cycle, and a tag sent
  // in the cycle it times out counts as sent.
  tag_t take_tag;

  assign take_tag = read_take ? rd_tag : np_tag;

  always_ff @(posedge clk) begin
    if (!rst_n || link_reset) begin
      for (int tag = 0; tag < NUM_TAGS; tag++) begin
        state[tag]    <= TAG_FREE;
        sent[tag]     <= 1'b0;
        complete[tag] <= 1'b0;
      end
    end else begin
      for (int tag = 0; tag < NUM_TAGS; tag++) begin
        logic       released;
        logic       timed_out;
        logic       consumed;
        logic       sent_now;
        logic       done;
        released  = release_take && release_pick == tag_t'(tag);
        sent_now  = sent_go && sent_pick == tag_t'(tag);
        timed_out = (finish_valid[1] && finish_tag[1] == tag_t'(tag)) ||
                    (finish_valid[3] && finish_tag[3] == tag_t'(tag));
        consumed  = (finish_valid[0] && finish_tag[0] == tag_t'(tag)) ||
                    (finish_valid[2] && finish_tag[2] == tag_t'(tag));
        done      = complete[tag] || (released && sent[tag]);
        case (state[tag])
          TAG_TAKEN: begin
            if (released && sent[tag]) begin
              complete[tag] <= 1'b1;
            end
            if (sent_now) begin
              sent[tag] <= 1'b1;
            end
            if (consumed) begin
              state[tag] <= TAG_FREE;
            end else if (timed_out) begin
              state[tag] <= done ? TAG_FREE : (sent[tag] || sent_now) ? TAG_HELD : TAG_EXPIRED;
            end
          end
          TAG_EXPIRED: begin
            if (sent_now) begin
              state[tag] <= TAG_HELD;
              sent[tag]  <= 1'b1;
            end else if (cancel_go && cancel_pick == tag_t'(tag)) begin
              state[tag] <= TAG_FREE;
            end
          end
          TAG_HELD: begin
            if (released) begin
              state[tag] <= TAG_FREE;
            end
          end
          default: begin
          end
        endcase
        if ((read_take || np_read_take || np_write_take) && take_tag == tag_t'(tag)) begin
          state[tag]    <= TAG_TAKEN;
          sent[tag]     <= 1'b0;
          complete[tag] <= 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // PROGRESS SHADOW
  // ===========================================================================
  // Cycles in a row with a free tag of a pool and no tag offered from it
  logic       free_read_tag;
  logic       free_np_tag;
  logic [2:0] offer_wait;
  logic [2:0] np_offer_wait;

  always_comb begin
    free_read_tag = 1'b0;
    free_np_tag   = 1'b0;
    for (int tag = 0; tag < NUM_TAGS; tag++) begin
      if (tag < READ_TAGS && !busy[tag]) begin
        free_read_tag = 1'b1;
      end
      if (tag >= READ_TAGS && !busy[tag]) begin
        free_np_tag = 1'b1;
      end
    end
  end

  // A link reset starts the count again, as a reset does.
  always_ff @(posedge clk) begin
    if (!rst_n || link_reset || rd_tag_valid || !free_read_tag) begin
      offer_wait <= '0;
    end else if (offer_wait != '1) begin
      offer_wait <= offer_wait + 1'b1;
    end
    if (!rst_n || link_reset || np_tag_valid || !free_np_tag) begin
      np_offer_wait <= '0;
    end else if (np_offer_wait != '1) begin
      np_offer_wait <= np_offer_wait + 1'b1;
    end
  end

  // ===========================================================================
  // PROPERTIES
  // ===========================================================================
  // Every property is one expression. The prover takes their conjunction as
  // one assertion on the present state. Simulation asserts the same
  // conjunction at the clock edge and each property again in implication form.
  typedef struct packed {
    logic read_offer_free;
    logic np_offer_free;
    logic quarantine_match;
    logic expired_match;
    logic read_offer_progress;
    logic np_offer_progress;
    logic [NUM_TAGS-1:0] tag_match;
    logic [NUM_TAGS-1:0] pool_match;
    logic fifo_shape;
    logic np_next_match;
    logic reset_clears;
  } checks_t;

  checks_t holds;

  assign holds.read_offer_free     = !rd_tag_valid || (!busy[rd_tag] && rd_tag < tag_t'(READ_TAGS));
  assign holds.np_offer_free       = !np_tag_valid || (!busy[np_tag] && np_tag >= tag_t'(READ_TAGS));
  assign holds.quarantine_match    = quarantine_count == (TAG_INDEX_BITS + 1)'($countones(held));
  assign holds.expired_match       = tag_expired == expired;
  assign holds.read_offer_progress = offer_wait < 3'(OFFER_BOUND);
  assign holds.np_offer_progress   = np_offer_wait < 3'(NP_OFFER_BOUND);

  // INVARIANTS
  // These tie the table's per-tag flags, its free read tag FIFO and the next
  // non-posted tag to the shadow state, so that the conjunction is inductive.
  localparam int unsigned FIFO_DEPTH = READ_TAGS;

  logic settled;  // the cycle after the first one out of reset

  always_ff @(posedge clk) settled <= rst_n && !link_reset;

  // LINK RESET
  // The cycle after a link reset no tag is allocated, expired or
  // quarantined, and no ring space is reserved.
  logic after_link_reset;
  logic table_empty;

  always_ff @(posedge clk) after_link_reset <= rst_n && link_reset;

  always_comb begin
    table_empty = tag_expired == '0 && quarantine_count == '0 && u_table.reserved_dw == '0;
    for (int tag = 0; tag < NUM_TAGS; tag++) begin
      if (u_table.allocated[tag] || u_table.quarantined[tag]) begin
        table_empty = 1'b0;
      end
    end
  end

  assign holds.reset_clears = !after_link_reset || table_empty;

  // The FIFO wraps at its depth, which is not a power of two.
  function automatic logic [2:0] wrap_index(input logic [3:0] index);
    return (index >= 4'(FIFO_DEPTH)) ? 3'(index - 4'(FIFO_DEPTH)) : 3'(index);
  endfunction

  function automatic logic [2:0] occurrences(input tag_t tag);
    logic [2:0] found;
    found = '0;
    for (int slot = 0; slot < FIFO_DEPTH; slot++) begin
      if (3'(slot) < u_table.u_free_tags.u_free.count &&
          u_table.u_free_tags.u_free.entries[wrap_index(4'(u_table.u_free_tags.u_free.read_index) + 4'(slot))] == tag) begin
        found = found + 1'b1;
      end
    end
    return found;
  endfunction

  for (genvar tag = 0; tag < NUM_TAGS; tag++) begin : g_tag
    logic flags_ok;

    always_comb begin
      case (state[tag])
        TAG_FREE: flags_ok = !u_table.quarantined[tag] && !u_table.expired[tag];
        TAG_TAKEN: flags_ok = !u_table.quarantined[tag] && !u_table.expired[tag] &&
            u_table.sent[tag] == sent[tag] && u_table.complete[tag] == complete[tag];
        TAG_EXPIRED: flags_ok = u_table.expired[tag] && !u_table.quarantined[tag] &&
            !u_table.sent[tag] && !u_table.complete[tag];
        default: flags_ok = u_table.quarantined[tag] && !u_table.expired[tag] &&
            u_table.sent[tag] && !u_table.complete[tag];
      endcase
    end

    assign holds.tag_match[tag] = u_table.allocated[tag] == busy[tag] && flags_ok;
    if (tag < READ_TAGS) begin : g_read
      assign holds.pool_match[tag] = busy[tag] ?
          (!u_table.to_free[tag] && occurrences(tag_t'(tag)) == '0) :
          (3'(u_table.to_free[tag]) + occurrences(tag_t'(tag)) == 3'd1);
    end else begin : g_np
      assign holds.pool_match[tag] = u_table.to_free[tag] == !busy[tag] &&
          occurrences(tag_t'(tag)) == '0;
    end
  end

  assign holds.fifo_shape = u_table.u_free_tags.u_free.count <= 3'(FIFO_DEPTH) &&
      u_table.u_free_tags.u_free.read_index < 3'(FIFO_DEPTH) &&
      u_table.u_free_tags.u_free.write_index ==
          wrap_index(4'(u_table.u_free_tags.u_free.read_index) + 4'(u_table.u_free_tags.u_free.count)) &&
      u_table.u_free_tags.u_free.out_valid == (u_table.u_free_tags.u_free.count != '0) &&
      (!u_table.u_free_tags.u_free.in_ready || u_table.u_free_tags.u_free.count != 3'(FIFO_DEPTH));
  assign holds.np_next_match = (!u_table.np_next_valid ||
      (u_table.np_next >= tag_t'(READ_TAGS) && u_table.to_free[u_table.np_next])) &&
      (!settled || u_table.np_next_valid == |u_table.to_free[NUM_TAGS-1:READ_TAGS]) &&
      np_offer_wait <= 3'(settled);

`ifdef FORMAL
  always_comb begin
    if (rst_n) begin
      assert (&holds);
    end
  end
`else
  assert property (@(posedge clk) !rst_n || &holds) else $error("holds %b", holds);
  assert property (@(posedge clk) disable iff (!rst_n) rd_tag_valid |-> !busy[rd_tag] && rd_tag < tag_t'(READ_TAGS));
  assert property (@(posedge clk) disable iff (!rst_n) np_tag_valid |-> !busy[np_tag] && np_tag >= tag_t'(READ_TAGS));
  assert property (@(posedge clk) disable iff (!rst_n) quarantine_count == (TAG_INDEX_BITS + 1)'($countones(held)));
  assert property (@(posedge clk) disable iff (!rst_n) tag_expired == expired);
  assert property (@(posedge clk) disable iff (!rst_n) link_reset |=> table_empty);
  assert property (@(posedge clk) disable iff (!rst_n || link_reset)
      (free_read_tag && !rd_tag_valid) [* OFFER_BOUND] |-> !(free_read_tag && !rd_tag_valid));
  assert property (@(posedge clk) disable iff (!rst_n || link_reset)
      (free_np_tag && !np_tag_valid) [* NP_OFFER_BOUND] |-> !(free_np_tag && !np_tag_valid));

  // SIMULATION COUNT
  int unsigned compared = 0;

  always @(posedge clk) begin
    if (rst_n && (read_take || np_read_take || np_write_take)) begin
      compared <= compared + 1;
    end
  end

  final $display("formal_sim checks %0d", compared);
`endif

endmodule
