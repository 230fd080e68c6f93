// Read ticket slots: per-ID lists, tag lists per ticket and the oldest-ready pick.
module lrc_tag_order
  import lrc_pkg::*;
  import lrc_outbound_pkg::*;
#(
    parameter lrc_config_t CFG = LRC_DEFAULT_CONFIG,
    parameter int unsigned SLOTS = 64,
    parameter int unsigned EARLY = 8,  // cycles taken off the deadline for the pick
    localparam int unsigned TAG_INDEX_BITS = $clog2(CFG.num_tags),
    localparam int unsigned SLOT_BITS = $clog2(SLOTS)
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              drain_active,
    input  logic         [              31:0] now,
    input  logic         [              31:0] timeout_offset,
    // tickets and pieces in AR order
    input  logic                              ticket_valid,
    output logic                              ticket_ready,
    input  read_ticket_t                      ticket,
    input  logic                              take_valid,
    input  logic                              take_phantom,
    input  logic         [TAG_INDEX_BITS-1:0] take_tag,
    input  logic         [               7:0] take_beats,
    input  logic                              complete_valid,
    input  logic         [TAG_INDEX_BITS-1:0] complete_tag,
    // offer to the planner
    output logic                              offer_valid,
    output logic                              offer_ready,
    output logic         [     SLOT_BITS-1:0] offer_slot,
    output read_ticket_t                      offer_ticket,
    output logic         [              31:0] offer_deadline,
    // the request in the planner
    input  logic                              busy_valid,
    input  logic         [     SLOT_BITS-1:0] busy_slot,
    output logic                              busy_ready,
    output logic                              busy_all_taken,
    output logic         [               8:0] busy_taken,
    output logic         [               8:0] busy_real,
    output logic         [TAG_INDEX_BITS-1:0] busy_first_tag,
    input  logic         [TAG_INDEX_BITS-1:0] link_from,
    output logic         [TAG_INDEX_BITS-1:0] link_to,
    input  logic                              pass_valid,
    input  logic         [TAG_INDEX_BITS-1:0] pass_tag,
    input  logic                              retire_valid,
    input  logic         [     SLOT_BITS-1:0] retire_slot,
    output logic                              empty
);

  localparam int unsigned NUM_TAGS = CFG.num_tags;

  typedef logic [SLOT_BITS-1:0] slot_t;
  typedef logic [TAG_INDEX_BITS-1:0] tag_t;

  // ===========================================================================
  // SLOTS
  // ===========================================================================
  read_ticket_t tickets[SLOTS];
  logic [31:0] deadline[SLOTS];
  logic [SLOTS-1:0] live;  // accepted, last beat not yet planned
  logic [SLOTS-1:0] waiting;  // an older request of the same ID is live
  logic [SLOTS-1:0] id_tail;
  slot_t id_next[SLOTS];
  logic [SLOTS-1:0] has_next;
  logic [SLOTS-1:0] expired;
  logic [SLOTS-1:0] all_taken;
  logic [8:0] taken[SLOTS];
  logic [8:0] real_pieces[SLOTS];
  logic [8:0] open_tags[SLOTS];
  tag_t first_tag[SLOTS];
  logic [SLOTS-1:0] older[SLOTS];  // bit t: slot t was accepted before this one
  slot_t tail;
  logic tail_valid;
  logic accept;
  logic fill_valid;
  slot_t fill_slot;

  assign ticket_ready = tail_valid;
  assign accept       = ticket_valid && ticket_ready;
  assign empty        = live == '0;

  // FREE SLOTS
  // Every slot enters the free queue once after reset, then again when its
  // request retires.
  logic  filling;
  slot_t fill_count;

  assign fill_valid = filling || retire_valid;
  assign fill_slot  = retire_valid ? retire_slot : fill_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      filling    <= 1'b1;
      fill_count <= '0;
    end else if (filling && !retire_valid) begin
      fill_count <= fill_count + 1'b1;
      if (fill_count == slot_t'(SLOTS - 1)) begin
        filling <= 1'b0;
      end
    end
  end

  lrc_fifo #(
      .T    (slot_t),
      .DEPTH(SLOTS)
  ) u_free (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (fill_valid),
      // verilator lint_off PINCONNECTEMPTY
      // there are only as many slots as entries
      .in_ready (),
      // verilator lint_on PINCONNECTEMPTY
      .in_data  (fill_slot),
      .out_valid(tail_valid),
      .out_ready(accept),
      .out_data (tail),
      // verilator lint_off PINCONNECTEMPTY
      // the fill level is not needed
      .count    ()
      // verilator lint_on PINCONNECTEMPTY
  );

  // Same-ID tail of the new ticket
  logic  [SLOTS-1:0] match;
  slot_t             match_slot;
  logic              link;

  always_comb begin
    match_slot = '0;
    for (int s = 0; s < SLOTS; s++) begin
      match[s] = live[s] && id_tail[s] && tickets[s].id == ticket.id;
      if (match[s]) begin
        match_slot = match_slot | slot_t'(s);
      end
    end
  end

  // A tail retiring in the same cycle no longer holds the new ticket back.
  assign link = accept && match != '0 && !(retire_valid && retire_slot == match_slot);

  // ===========================================================================
  // PIECES OF THE LATEST TICKET
  // ===========================================================================
  slot_t                latest;
  tag_t                 latest_tag;
  logic  [         8:0] latest_taken;
  logic  [         8:0] latest_real;
  logic  [         8:0] latest_beats;
  logic  [         8:0] latest_target;
  slot_t                take_slot;
  logic  [         8:0] base_taken;
  logic  [         8:0] base_real;
  logic  [         8:0] base_beats;
  logic  [         8:0] sum_beats;
  logic                 take_real;

  tag_t                 next_tag                                    [NUM_TAGS];
  slot_t                tag_slot                                    [NUM_TAGS];
  logic  [NUM_TAGS-1:0] owned;  // the tag counts against its ticket

  // A piece can be taken in the cycle its ticket is accepted.
  assign take_slot  = accept ? tail : latest;
  assign base_taken = accept ? '0 : latest_taken;
  assign base_real  = accept ? '0 : latest_real;
  assign base_beats = accept ? '0 : latest_beats;
  assign sum_beats  = base_beats + 9'(take_beats);
  assign take_real  = take_valid && !take_phantom;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      latest        <= '0;
      latest_tag    <= '0;
      latest_taken  <= '0;
      latest_real   <= '0;
      latest_beats  <= '0;
      latest_target <= '0;
    end else begin
      if (accept) begin
        latest        <= tail;
        latest_taken  <= '0;
        latest_real   <= '0;
        latest_beats  <= '0;
        latest_target <= ticket.beats;
      end
      if (take_valid) begin
        latest_taken <= base_taken + 9'd1;
        latest_real  <= base_real + 9'(take_real);
        latest_beats <= sum_beats;
        if (take_real) begin
          latest_tag <= take_tag;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take_real) begin
      tag_slot[take_tag] <= take_slot;
      if (base_real != '0) begin
        next_tag[latest_tag] <= take_tag;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owned <= '0;
    end else begin
      if (pass_valid) begin
        owned[pass_tag] <= 1'b0;
      end
      if (take_real) begin
        owned[take_tag] <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // SLOT STATE
  // ===========================================================================
  logic  done_hit;
  slot_t done_slot;

  assign done_hit  = complete_valid && owned[complete_tag];
  assign done_slot = tag_slot[complete_tag];

  always_ff @(posedge clk) begin
    if (accept) begin
      tickets[tail]     <= ticket;
      deadline[tail]    <= ticket.accepted + timeout_offset - 32'(ticket.beats) - 32'(EARLY);
      taken[tail]       <= '0;
      real_pieces[tail] <= '0;
    end
    if (link) begin
      id_next[match_slot] <= tail;
    end
    if (take_valid) begin
      taken[take_slot]       <= base_taken + 9'd1;
      real_pieces[take_slot] <= base_real + 9'(take_real);
      if (take_real && base_real == '0) begin
        first_tag[take_slot] <= take_tag;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live      <= '0;
      waiting   <= '0;
      id_tail   <= '0;
      has_next  <= '0;
      expired   <= '0;
      all_taken <= '0;
      for (int s = 0; s < SLOTS; s++) begin
        open_tags[s] <= '0;
        older[s]     <= '0;
      end
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        expired[s] <= live[s] && $signed(now - deadline[s]) >= 0;
        open_tags[s] <= ((accept && tail == slot_t'(s)) ? 9'd0 : open_tags[s]) +
            9'(take_real && take_slot == slot_t'(s)) - 9'(done_hit && done_slot == slot_t'(s));
      end

      // retire
      if (retire_valid) begin
        live[retire_slot]    <= 1'b0;
        id_tail[retire_slot] <= 1'b0;
        if (has_next[retire_slot]) begin
          waiting[id_next[retire_slot]] <= 1'b0;
        end
      end

      // accept
      if (link) begin
        id_tail[match_slot]  <= 1'b0;
        has_next[match_slot] <= 1'b1;
      end
      if (accept) begin
        live[tail]      <= 1'b1;
        waiting[tail]   <= link;
        id_tail[tail]   <= 1'b1;
        has_next[tail]  <= 1'b0;
        expired[tail]   <= 1'b0;
        all_taken[tail] <= ticket.answer != ANSWER_TAGS;
        older[tail]     <= live;
        for (int s = 0; s < SLOTS; s++) begin
          older[s][tail] <= 1'b0;
        end
      end
      if (take_valid && sum_beats >= (accept ? ticket.beats : latest_target)) begin
        all_taken[take_slot] <= 1'b1;
      end

    end
  end

  // ===========================================================================
  // READY
  // ===========================================================================
  logic [SLOTS-1:0] ready;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      ready[s] = tickets[s].answer != ANSWER_TAGS || drain_active || expired[s] ||
                 (all_taken[s] && open_tags[s] == '0);
    end
  end

  assign busy_ready     = ready[busy_slot];
  assign busy_all_taken = all_taken[busy_slot];
  assign busy_taken     = taken[busy_slot];
  assign busy_real      = real_pieces[busy_slot];
  assign busy_first_tag = first_tag[busy_slot];
  assign link_to        = next_tag[link_from];

  // ===========================================================================
  // PICK
  // ===========================================================================
  // Oldest first in three registered steps: the candidates, the one with no
  // older candidate, its number.
  logic [SLOTS-1:0] ready_candidates;
  logic [SLOTS-1:0] head_candidates;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_candidates <= '0;
      head_candidates  <= '0;
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        head_candidates[s] <= live[s] && !waiting[s] && !(busy_valid && busy_slot == slot_t'(s));
        ready_candidates[s] <= live[s] && !waiting[s] && !(busy_valid && busy_slot == slot_t'(s)) &&
            ready[s];
      end
    end
  end

  logic [SLOTS-1:0] ready_first;
  logic [SLOTS-1:0] head_first;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_first <= '0;
      head_first  <= '0;
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        ready_first[s] <= ready_candidates[s] && (ready_candidates & older[s]) == '0;
        head_first[s]  <= head_candidates[s] && (head_candidates & older[s]) == '0;
      end
    end
  end

  logic  ready_found;
  slot_t ready_slot;
  logic  head_found;
  slot_t head_slot;

  always_comb begin
    ready_found = ready_first != '0;
    head_found  = head_first != '0;
    ready_slot  = '0;
    head_slot   = '0;
    for (int s = 0; s < SLOTS; s++) begin
      if (ready_first[s]) begin
        ready_slot = ready_slot | slot_t'(s);
      end
      if (head_first[s]) begin
        head_slot = head_slot | slot_t'(s);
      end
    end
  end

  logic  pick_valid;
  logic  pick_ready;
  slot_t pick_slot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_valid <= 1'b0;
      pick_ready <= 1'b0;
      pick_slot  <= '0;
    end else begin
      pick_valid <= ready_found || head_found;
      pick_ready <= ready_found;
      pick_slot  <= ready_found ? ready_slot : head_slot;
    end
  end

  // The pick is a few cycles old, so it is checked again against the slot.
  assign offer_slot = pick_slot;
  assign offer_valid    = pick_valid && live[pick_slot] && !waiting[pick_slot] &&
                          !(busy_valid && busy_slot == pick_slot) &&
                          !(retire_valid && retire_slot == pick_slot);
  assign offer_ready = pick_ready && ready[pick_slot];
  assign offer_ticket = tickets[pick_slot];
  assign offer_deadline = deadline[pick_slot];

  // ===========================================================================
  // ASSERTIONS
  // ===========================================================================
`ifndef SYNTHESIS
  // Assertions wait for the first reset, because the state before it is random.
  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $onehot0(match));

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      retire_valid |-> live[retire_slot]);

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) accept |-> !live[tail]);

  // the age order picks at most one slot
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $onehot0(
      ready_first
  ) && $onehot0(
      head_first
  ));

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      done_hit |-> open_tags[done_slot] != '0 || (take_real && take_slot == done_slot));
`endif

endmodule
