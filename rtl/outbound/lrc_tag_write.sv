// Write answer engine: write tickets per ID, early and completion B, write deadlines.
module lrc_tag_write
  import lrc_pkg::*;
  import lrc_outbound_pkg::*;
#(
    parameter lrc_config_t CFG = LRC_DEFAULT_CONFIG,
    parameter int unsigned SLOTS = 32,
    localparam int unsigned TAG_INDEX_BITS = $clog2(CFG.num_tags),
    localparam int unsigned SLOT_BITS = $clog2(SLOTS)
) (
    input logic clk,
    input logic rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // Only drain is read.
    input drain_t drain,
    // verilator lint_on UNUSEDSIGNAL
    input logic [31:0] now,
    input logic [31:0] timeout_offset,
    input logic ticket_valid,
    output logic ticket_ready,
    input axi_id_t ticket_id,
    input logic [31:0] ticket_time,
    input logic [8:0] ticket_beats,
    input logic done_valid,
    output logic done_ready,
    input write_done_t done,
    // parked writes leaving lrc_axi_out, in AW order among themselves
    input logic np_valid,
    input logic np_discard,
    input logic [TAG_INDEX_BITS-1:0] np_tag,
    output logic park_expire,  // the park head leaves without a tag
    // tag state
    input logic complete_valid,
    input logic [TAG_INDEX_BITS-1:0] complete_tag,
    input logic complete_ok,  // SC without EP
    output logic [TAG_INDEX_BITS-1:0] query_tag,
    input logic tag_complete,
    output logic consume_valid,
    output logic [TAG_INDEX_BITS-1:0] consume_tag,
    output logic timeout_valid,
    output logic [TAG_INDEX_BITS-1:0] timeout_tag,
    input logic report_held,  // the read side reports this cycle
    output logic timeout_event,
    output logic stall_event,  // a deadline passed before the data left
    // AXI B
    output logic b_valid,
    input logic b_ready,
    output axi_id_t b_id,
    output logic [1:0] b_resp,
    output logic idle
);

  localparam int unsigned NP_TAGS = CFG.np_write_tags;
  localparam int unsigned NP_BASE = CFG.num_tags - NP_TAGS;
  localparam int unsigned NP_INDEX_BITS = (NP_TAGS > 1) ? $clog2(NP_TAGS) : 1;

  localparam int unsigned DRAIN_BEAT_CYCLES = 2;  // drain budget per W beat still to take
  localparam int unsigned OFFSET_SLACK = 64 - ANSWER_MARGIN;  // timeout_offset less the timeout

  typedef logic [SLOT_BITS-1:0] slot_t;
  typedef logic [TAG_INDEX_BITS-1:0] tag_t;

  typedef struct packed {
    logic discard;
    tag_t tag;
  } np_entry_t;

  function automatic logic [NP_INDEX_BITS-1:0] np_index(input tag_t t);
    return NP_INDEX_BITS'(t - tag_t'(NP_BASE));
  endfunction

  // ===========================================================================
  // SLOTS
  // ===========================================================================
  logic [1:0] resp[SLOTS];  // from the done event
  tag_t tag[SLOTS];
  logic [SLOTS-1:0] live;
  logic [SLOTS-1:0] head;
  logic [SLOTS-1:0] expired;
  axi_id_t [SLOTS-1:0] id;
  logic [SLOTS-1:0] done_seen;
  logic [SLOTS-1:0] parked;
  logic [SLOTS-1:0] has_tag;
  logic [SLOTS-1:0] discard;
  logic [SLOTS-1:0] reported;
  logic [SLOTS-1:0] contenders;
  logic [SLOTS-1:0] oldest;

  slot_t tail;
  logic accept;
  logic answer;
  slot_t answer_slot;
  logic answer_has_next;
  slot_t next_slot;
  logic [31:0] budget;

  assign accept = ticket_valid && ticket_ready;

  // A write expires at the timeout, so that containment follows within its
  // own budget. A stalled write is answered by the drain only after
  // containment and its remaining W beats, so a long one expires earlier.
  logic [10:0] drain_cycles;
  logic [10:0] early;

  assign drain_cycles = 11'(DRAIN_BEAT_CYCLES) * 11'(ticket_beats) + 11'(CONTAIN_CYCLES);
  assign early = (drain_cycles > 11'(OFFSET_SLACK)) ? drain_cycles : 11'(OFFSET_SLACK);
  assign budget = timeout_offset - 32'(early);

  lrc_id_order #(
      .SLOTS(SLOTS),
      .PICKS(1)
  ) u_list (
      .clk            (clk),
      .rst_n          (rst_n),
      .now            (now),
      .in_valid       (ticket_valid),
      .in_ready       (ticket_ready),
      .in_id          (ticket_id),
      .in_time        (ticket_time),
      .in_budget      (budget),
      .in_slot        (tail),
      // verilator lint_off PINCONNECTEMPTY
      // writes keep no predecessor
      .in_linked      (),
      .in_previous    (),
      // verilator lint_on PINCONNECTEMPTY
      .out_valid      (answer),
      .out_slot       (answer_slot),
      .out_has_next   (answer_has_next),
      .out_next       (next_slot),
      .live           (live),
      .head           (head),
      .expired        (expired),
      .id             (id),
      // verilator lint_off PINCONNECTEMPTY
      // only the expiry is needed
      .deadline       (),
      // verilator lint_on PINCONNECTEMPTY
      .pick_candidates(contenders),
      .pick_oldest    (oldest)
  );

  // ===========================================================================
  // DONE EVENTS AND PARKED TAGS
  // ===========================================================================
  // Done events follow AW order, so the slots wait for them in a queue.
  // lrc_axi_out sends a ticket only after the done event of its write is
  // queued, or at its deadline, so a done event waits here for its ticket.
  logic  order_valid;
  slot_t done_slot;
  logic  done_take;

  assign done_ready = order_valid;
  assign done_take  = done_valid && done_ready;

  lrc_fifo #(
      .T    (slot_t),
      .DEPTH(SLOTS)
  ) u_order (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (accept),
      // verilator lint_off PINCONNECTEMPTY
      // one entry per live slot
      .in_ready (),
      // verilator lint_on PINCONNECTEMPTY
      .in_data  (tail),
      .out_valid(order_valid),
      .out_ready(done_valid),
      .out_data (done_slot),
      // verilator lint_off PINCONNECTEMPTY
      // the fill level is not needed
      .count    ()
      // verilator lint_on PINCONNECTEMPTY
  );

  // A parked write can take its tag before or after its done event, so the
  // two queues are joined in order.
  logic      park_valid;
  slot_t     park_slot;
  np_entry_t np_in;
  np_entry_t np_head;
  logic      np_head_valid;
  logic      pair;

  assign np_in.discard = np_discard;
  assign np_in.tag     = np_tag;
  assign pair          = park_valid && np_head_valid;

  lrc_fifo #(
      .T    (slot_t),
      .DEPTH(SLOTS)
  ) u_parked (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (done_take && done.parked),
      // verilator lint_off PINCONNECTEMPTY
      // one entry per live slot
      .in_ready (),
      // verilator lint_on PINCONNECTEMPTY
      .in_data  (done_slot),
      .out_valid(park_valid),
      .out_ready(pair),
      .out_data (park_slot),
      // verilator lint_off PINCONNECTEMPTY
      // the fill level is not needed
      .count    ()
      // verilator lint_on PINCONNECTEMPTY
  );

  lrc_fifo #(
      .T    (np_entry_t),
      .DEPTH(SLOTS)
  ) u_np (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (np_valid),
      // verilator lint_off PINCONNECTEMPTY
      // one entry per live slot
      .in_ready (),
      // verilator lint_on PINCONNECTEMPTY
      .in_data  (np_in),
      .out_valid(np_head_valid),
      .out_ready(pair),
      .out_data (np_head),
      // verilator lint_off PINCONNECTEMPTY
      // the fill level is not needed
      .count    ()
      // verilator lint_on PINCONNECTEMPTY
  );

  // PARK DEADLINE
  // A parked write still without a tag at its deadline has not reached the
  // link, so it is sent out of the park without one and answered SLVERR. The
  // request is registered, and it is raised only while no tag take is in
  // flight, so the park head is still this write when it arrives.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      park_expire <= 1'b0;
    end else begin
      park_expire <= park_valid && !np_head_valid && !np_valid && expired[park_slot];
    end
  end

  // Completed NP tags and their status. A tag can complete before its write
  // is bound to a slot, so completion is kept per tag and cleared when the
  // tag is taken. A non-posted tag ends with its only completion.
  logic [NP_TAGS-1:0] np_done;
  logic [NP_TAGS-1:0] np_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      np_done <= '0;
      np_ok   <= '0;
    end else begin
      if (np_valid && !np_discard) begin
        np_done[np_index(np_tag)] <= 1'b0;
      end
      if (complete_valid && complete_tag >= tag_t'(NP_BASE)) begin
        np_done[np_index(complete_tag)] <= 1'b1;
        np_ok[np_index(complete_tag)]   <= complete_ok;
      end
    end
  end

  // ===========================================================================
  // READY
  // ===========================================================================
  logic [SLOTS-1:0] tag_done;
  logic [SLOTS-1:0] ready;
  logic [SLOTS-1:0] answerable;  // ready and reported if expired, whatever the ID order
  logic [SLOTS-1:0] eligible;

  // An expired write is reported before it is answered, so the report is
  // never lost to an answer in the same cycle.
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      tag_done[s] = np_done[np_index(tag[s])];
      ready[s] = done_seen[s] &&
                 (!parked[s] || (has_tag[s] && (discard[s] || tag_done[s] || expired[s] ||
                                               drain.drain)));
      answerable[s] = live[s] && ready[s] && (!expired[s] || reported[s]);
      eligible[s] = answerable[s] && head[s];
    end
  end

  // ===========================================================================
  // PICK
  // ===========================================================================
  // Oldest first in two registered steps: the candidates, then the one with
  // no older candidate. The answered slot is masked out of both steps and its
  // same-ID successor is added to the second, so B can leave every cycle.
  logic [SLOTS-1:0] candidates;
  logic [SLOTS-1:0] first;
  logic [SLOTS-1:0] answer_mask;
  logic [SLOTS-1:0] successor;
  logic             out_free;

  assign out_free    = !b_valid || b_ready;
  assign answer      = (first & eligible) != '0 && out_free;
  assign answer_mask = answer ? first : '0;

  always_comb begin
    answer_slot = '0;
    for (int s = 0; s < SLOTS; s++) begin
      if (first[s]) begin
        answer_slot = answer_slot | slot_t'(s);
      end
    end
  end

  always_comb begin
    successor = '0;
    if (answer && answer_has_next) begin
      successor[next_slot] = answerable[next_slot];
    end
  end

  assign contenders = (candidates & ~answer_mask) | successor;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      candidates <= '0;
      first      <= '0;
    end else begin
      candidates <= eligible & ~answer_mask;
      first      <= oldest;
    end
  end

  // ===========================================================================
  // ANSWER
  // ===========================================================================
  logic [1:0] answer_resp;

  assign query_tag   = tag[answer_slot];
  assign consume_tag = tag[answer_slot];
  assign timeout_tag = tag[answer_slot];

  // A B loaded in a drain is SLVERR whatever its done event said, because the
  // drain discards posted writes still queued behind it. Only a B already on
  // the channel keeps its response.
  always_comb begin
    answer_resp   = resp[answer_slot];
    consume_valid = 1'b0;
    timeout_valid = 1'b0;
    if (parked[answer_slot]) begin
      if (discard[answer_slot]) begin
        answer_resp = AXI_RESP_SLVERR;
      end else if (tag_done[answer_slot]) begin
        consume_valid = answer;
        answer_resp   = np_ok[np_index(tag[answer_slot])] ? AXI_RESP_OKAY : AXI_RESP_SLVERR;
      end else begin
        timeout_valid = answer;
        answer_resp   = AXI_RESP_SLVERR;
      end
    end
    if (drain.drain) begin
      answer_resp = AXI_RESP_SLVERR;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid <= 1'b0;
      b_id    <= '0;
      b_resp  <= AXI_RESP_OKAY;
    end else if (answer) begin
      b_valid <= 1'b1;
      b_id    <= id[answer_slot];
      b_resp  <= answer_resp;
    end else if (b_ready) begin
      b_valid <= 1'b0;
    end
  end

  // ===========================================================================
  // DEADLINE REPORTS
  // ===========================================================================
  // One expired write is reported per cycle, lowest slot first. Candidates
  // are registered, and the slot reported now is masked out of the next set.
  logic [SLOTS-1:0] report_candidates;
  logic [SLOTS-1:0] report_mask;

  always_comb begin
    report_mask = '0;
    for (int s = SLOTS - 1; s >= 0; s--) begin
      if (report_candidates[s]) begin
        report_mask    = '0;
        report_mask[s] = !report_held;
      end
    end
  end

  assign timeout_event = report_mask != '0;

  // A write without its done event at the deadline still holds W data that
  // cannot leave, so only containment can answer it.
  assign stall_event   = (report_mask & ~done_seen) != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      report_candidates <= '0;
    end else begin
      report_candidates <= live & expired & ~reported & ~report_mask;
    end
  end

  // ===========================================================================
  // SLOT STATE
  // ===========================================================================
  always_ff @(posedge clk) begin
    if (done_take) begin
      resp[done_slot] <= done.resp;
    end
    if (pair) begin
      tag[park_slot] <= np_head.tag;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_seen <= '0;
      parked    <= '0;
      has_tag   <= '0;
      discard   <= '0;
      reported  <= '0;
    end else begin
      reported <= reported | report_mask;

      // W done and tag
      if (done_take) begin
        done_seen[done_slot] <= 1'b1;
        parked[done_slot]    <= done.parked;
      end
      if (pair) begin
        has_tag[park_slot] <= 1'b1;
        discard[park_slot] <= np_head.discard;
      end

      // accept
      if (accept) begin
        done_seen[tail] <= 1'b0;
        parked[tail]    <= 1'b0;
        has_tag[tail]   <= 1'b0;
        discard[tail]   <= 1'b0;
        reported[tail]  <= 1'b0;
      end
    end
  end

  assign idle = live == '0 && !b_valid;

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
      b_valid && !b_ready |=> b_valid && $stable(
      b_id
  ) && $stable(
      b_resp
  ));

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $onehot0(first));

  // the answer keeps AW order within its ID and is reported first when late
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      answer |-> head[answer_slot] && (!expired[answer_slot] || reported[answer_slot]));

  // the park answers an expiry with a discarded take in the same cycle
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      park_expire |-> park_valid && !np_head_valid && np_valid && np_discard);

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      consume_valid |-> tag_complete);

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      pair |-> live[park_slot] && !has_tag[park_slot]);

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      timeout_event |-> !report_held);
`endif

endmodule
