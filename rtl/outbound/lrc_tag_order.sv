// Read ticket slots: per-ID lists, tag lists per ticket, expiry and the oldest-ready pick.
module lrc_tag_order
  import lrc_pkg::*;
  import lrc_outbound_pkg::*;
#(
    parameter lrc_config_t CFG = LRC_DEFAULT_CONFIG,
    parameter int unsigned SLOTS = 64,
    parameter int unsigned EARLY = 8,  // cycles taken off the deadline for the pick
    parameter int unsigned FIT_MARGIN = 8,  // load to last R beat, less the beats, plus the fit lag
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
    input  logic                              release_valid,        // a release is handled
    input  logic         [TAG_INDEX_BITS-1:0] release_tag,          // from a register
    input  logic                              release_matched,      // it met the lookahead
    // verilator lint_off UNUSEDSIGNAL
    // Status, EP, lower address, length and ring position are read.
    input  cpl_release_t                      release_info,
    // verilator lint_on UNUSEDSIGNAL
    // release lookahead
    input  logic                              next_valid,
    // verilator lint_off UNUSEDSIGNAL
    // Tag, status and lower address are read.
    input  cpl_release_t                      next_info,
    // verilator lint_on UNUSEDSIGNAL
    input  ring_lines_t                       next_lines,
    input  logic                              next_load,
    input  logic                              next_done,            // the table's verdict
    input  logic                              held_ready,           // resolved, no late release
    // offer to the planner
    output logic                              offer_valid,
    output logic                              offer_ready,
    output logic                              offer_hint,           // a ready pick, from registers
    output logic         [     SLOT_BITS-1:0] offer_slot,
    output read_ticket_t                      offer_ticket,
    output logic         [              31:0] offer_deadline,
    output logic                              offer_expired,
    output logic                              offer_first_valid,    // its first piece is taken
    output logic                              offer_first_phantom,
    output logic         [TAG_INDEX_BITS-1:0] offer_first_tag,
    // load straight from the release that completes a ticket
    output logic                              direct_valid,
    output logic         [     SLOT_BITS-1:0] direct_slot,
    output axi_id_t                           direct_id,
    output logic         [TAG_INDEX_BITS-1:0] direct_tag,
    output logic         [              31:0] direct_deadline,
    output ring_lines_t                       direct_lines,
    output logic                              direct_confirm,       // the release is the one resolved
    input  logic                              direct_take,
    // the request in the planner
    input  logic                              busy_valid,
    input  logic                              busy_waiting,         // held until it turns ready
    input  logic         [     SLOT_BITS-1:0] busy_slot,
    input  logic         [               8:0] busy_piece,
    input  logic                              busy_decided,
    input  logic                              busy_cur_valid,
    input  logic                              busy_look_valid,
    input  logic         [TAG_INDEX_BITS-1:0] busy_look_tag,
    output logic                              busy_lost,            // expired with a tag open
    output logic                              busy_walked,
    output logic                              busy_walk_wait,
    output logic                              busy_ready,
    input  logic         [TAG_INDEX_BITS-1:0] link_from,
    output logic         [TAG_INDEX_BITS-1:0] link_to,
    input  logic                              pass_valid,
    input  logic         [TAG_INDEX_BITS-1:0] pass_tag,
    input  logic                              retire_valid,
    input  logic         [     SLOT_BITS-1:0] retire_slot,
    // pieces of the slots and their changes in this cycle, for the planner's reads
    output logic         [     SLOTS-1:0][8:0] taken,
    output logic         [     SLOTS-1:0][8:0] real_pieces,
    output logic         [     SLOTS-1:0]      all_taken,
    output logic         [     SLOTS-1:0][TAG_INDEX_BITS-1:0] first_tag,
    output logic         [     SLOT_BITS-1:0] tail,
    output logic         [     SLOT_BITS-1:0] take_slot,
    output logic         [               8:0] take_taken,
    output logic         [               8:0] take_real_pieces,
    output logic                              take_fills,           // the take completes the ticket's pieces
    output logic                              take_first,           // the first real piece of its ticket
    // timeouts decided at expiry
    output logic                              report_valid,
    output logic                              walk_timeout_valid,
    output logic         [TAG_INDEX_BITS-1:0] walk_timeout_tag,
    output logic                              lost_abandon,         // the read being cut has expired
    output logic                              empty
);

  localparam int unsigned NUM_TAGS = CFG.num_tags;
  localparam int unsigned NP_BASE = CFG.num_tags - CFG.np_write_tags;
  localparam int unsigned OFFSET_SLACK = 64 - ANSWER_MARGIN;  // timeout_offset less the timeout

  typedef logic [SLOT_BITS-1:0] slot_t;
  typedef logic [TAG_INDEX_BITS-1:0] tag_t;

  // ===========================================================================
  // SLOTS
  // ===========================================================================
  logic [SLOTS-1:0] from_tags;  // answered from completions
  logic [SLOTS-1:0] live;  // accepted, last beat not yet planned
  logic [SLOTS-1:0] head;  // no older request of the same ID is live
  logic [SLOTS-1:0] expired;
  axi_id_t [SLOTS-1:0] ids;
  logic [SLOTS-1:0][31:0] deadline;
  logic [8:0] open_tags[SLOTS];
  logic linked;  // the new ticket follows an older one of its ID
  slot_t linked_slot;
  logic accept;
  logic [9:0] early;
  logic [31:0] budget;
  logic [1:0][SLOTS-1:0] candidates;
  logic [3:0][SLOTS-1:0] pick_sets;
  logic [3:0][SLOTS-1:0] oldest;
  logic pick_valid;
  logic pick_ready;
  slot_t pick_slot;
  logic walk_act;  // the walker times out walk_tag this cycle
  tag_t walk_tag;
  logic busy_has_next;  // retire_slot is busy_slot, so these follow the planner
  slot_t busy_next;

  assign accept = ticket_valid && ticket_ready;
  assign empty  = live == '0;

  // A read expires before the timeout by its own beats and the answer
  // pipeline, so that its timeout is reported by the time it is due and its
  // answer leaves the whole answer margin to the reads queued ahead of it.
  assign early  = 10'(ticket.beats) + 10'(EARLY + OFFSET_SLACK);
  assign budget = timeout_offset - 32'(early);

  // picks 0, 2 and 3 are over ready requests, pick 1 over every request
  lrc_id_order #(
      .SLOTS(SLOTS),
      .PICKS(4)
  ) u_list (
      .clk            (clk),
      .rst_n          (rst_n),
      .now            (now),
      .in_valid       (ticket_valid),
      .in_ready       (ticket_ready),
      .in_id          (ticket.id),
      .in_time        (ticket.accepted),
      .in_budget      (budget),
      .in_slot        (tail),
      .in_linked      (linked),
      .in_previous    (linked_slot),
      .out_valid      (retire_valid),
      .out_slot       (retire_slot),
      .out_has_next   (busy_has_next),
      .out_next       (busy_next),
      .live           (live),
      .head           (head),
      .expired        (expired),
      .id             (ids),
      .deadline       (deadline),
      .pick_candidates(pick_sets),
      .pick_oldest    (oldest)
  );

  // ===========================================================================
  // PIECES OF THE LATEST TICKET
  // ===========================================================================
  slot_t                latest;
  tag_t                 latest_tag;
  logic  [         8:0] latest_taken;
  logic  [         8:0] latest_real;
  logic  [         8:0] latest_beats;
  logic  [         8:0] latest_target;
  logic  [         8:0] base_taken;
  logic  [         8:0] base_real;
  logic  [         8:0] base_beats;
  logic  [         8:0] sum_beats;
  logic                 take_real;

  tag_t  [NUM_TAGS-1:0] next_tag;
  slot_t                tag_slot                                    [NUM_TAGS];
  logic  [NUM_TAGS-1:0] owned;  // the tag counts against its ticket
  logic  [NUM_TAGS-1:0] first_mark;  // taken as the first real piece of its ticket

  // A piece can be taken in the cycle its ticket is accepted.
  assign take_slot  = accept ? tail : latest;
  assign base_taken = accept ? '0 : latest_taken;
  assign base_real  = accept ? '0 : latest_real;
  assign base_beats = accept ? '0 : latest_beats;
  assign sum_beats  = base_beats + 9'(take_beats);
  assign take_real  = take_valid && !take_phantom;
  assign take_fills = take_valid && sum_beats >= (accept ? ticket.beats : latest_target);
  assign take_first = take_real && base_real == '0;
  assign take_taken = base_taken + 9'd1;
  assign take_real_pieces = base_real + 9'(take_real);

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

  // The first-tag mark is kept per tag, so that a release or the lookahead
  // reads it beside the tag's slot rather than through the slot's first tag.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_mark <= '0;
    end else if (take_real) begin
      first_mark[take_tag] <= take_first;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owned <= '0;
    end else begin
      if (pass_valid) begin
        owned[pass_tag] <= 1'b0;
      end
      if (walk_act) begin
        owned[walk_tag] <= 1'b0;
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
      taken[tail]       <= '0;
      real_pieces[tail] <= '0;
    end
    if (take_valid) begin
      taken[take_slot]       <= base_taken + 9'd1;
      real_pieces[take_slot] <= base_real + 9'(take_real);
      if (take_first) begin
        first_tag[take_slot] <= take_tag;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      from_tags <= '0;
      all_taken <= '0;
      for (int s = 0; s < SLOTS; s++) begin
        open_tags[s] <= '0;
      end
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        open_tags[s] <= ((accept && tail == slot_t'(s)) ? 9'd0 : open_tags[s]) +
            9'(take_real && take_slot == slot_t'(s)) - 9'(done_hit && done_slot == slot_t'(s));
      end

      if (accept) begin
        from_tags[tail] <= ticket.answer == ANSWER_TAGS;
        all_taken[tail] <= ticket.answer != ANSWER_TAGS;
      end
      if (take_fills) begin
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
      ready[s] = !from_tags[s] || drain_active || expired[s] ||
                 (all_taken[s] && open_tags[s] == '0);
    end
  end

  // ===========================================================================
  // LOAD RULE
  // ===========================================================================
  logic [SLOTS-1:0] oldest_open;  // oldest ticket not loaded, or held waiting
  logic [SLOTS-1:0] fit;
  logic [SLOTS-1:0] ready_fit;

  lrc_tag_order_fit #(
      .SLOTS (SLOTS),
      .MARGIN(FIT_MARGIN)
  ) u_fit (
      .clk        (clk),
      .rst_n      (rst_n),
      .now        (now),
      .accept     (accept),
      .tail       (tail),
      .beats      (ticket.beats),
      .deadline   (deadline),
      .oldest_open(oldest_open),
      .expired    (expired),
      .fit        (fit)
  );

  assign ready_fit  = ready & fit;

  assign busy_ready = ready[busy_slot];
  assign link_to    = next_tag[link_from];

  // ===========================================================================
  // PREDECESSORS
  // ===========================================================================
  // The ID list links each slot to its successor only, so the slot ahead of
  // each one is kept here as the list gives it at acceptance.
  slot_t previous[SLOTS];

  always_ff @(posedge clk) begin
    if (linked) begin
      previous[tail] <= linked_slot;
    end
  end

  // ===========================================================================
  // PICK
  // ===========================================================================
  // Oldest first in three registered steps: the candidates, the runner-up
  // (ready_first), the pick. The pick and the runner-up are the first two of
  // the ready candidates as seen one cycle earlier. While a ready pick waits
  // for the planner, an older candidate takes its place through the runner-up
  // and the registered swap flag, so a read that has been eligible for three
  // cycles is never passed.
  //
  // A read behind its own ID is a ready candidate once the read ahead of it
  // is one, or is a ready request in the planner. A chain of ready reads of
  // one ID thus queues behind its head before the head is loaded. A pick whose
  // predecessor is the planner request is held and offered in the cycle that
  // request retires.
  logic [SLOTS-1:0] idle_heads;
  logic [SLOTS-1:0] busy_next_one;  // successor of the planner request
  logic [SLOTS-1:0] successor;  // of a ready planner request
  logic [SLOTS-1:0] follows;  // behind a ready candidate or planner request
  logic [SLOTS-1:0] ready_first;
  logic [SLOTS-1:0] head_first;
  logic [SLOTS-1:0] pick_one;  // the ready pick, decoded
  logic [SLOTS-1:0] busy_one;
  logic             pick_behind;
  logic             offer_taken;
  logic             hold;
  logic             keep;  // hold without a swap
  logic             swap;  // ready_first is older than the ready pick
  logic             new_first;  // the best new candidate is older than ready_first
  logic             new_pick;  // the best new candidate is older than the pick

  always_comb begin
    idle_heads    = head;
    busy_one      = '0;
    busy_next_one = '0;
    if (busy_valid) begin
      idle_heads[busy_slot] = 1'b0;
      busy_one[busy_slot]   = 1'b1;
      if (busy_has_next) begin
        busy_next_one[busy_next] = 1'b1;
      end
    end
    successor = busy_ready ? busy_next_one : '0;
    for (int s = 0; s < SLOTS; s++) begin
      follows[s] = live[s] && !head[s] && candidates[0][previous[s]];
    end
    follows  = follows | successor;
    pick_one = '0;
    if (pick_valid && pick_ready) begin
      pick_one[pick_slot] = 1'b1;
    end
  end

  assign pick_behind = pick_valid && busy_valid && busy_has_next && busy_ready && busy_next == pick_slot;

  // B, the best new candidate; C, the better of B and ready_first; E, the
  // better of B and the pick
  assign pick_sets[0] = candidates[0] & ~(ready_first | pick_one | busy_one);
  assign pick_sets[1] = candidates[1];
  assign pick_sets[2] = (candidates[0] | ready_first) & ~(pick_one | busy_one);
  assign pick_sets[3] = (candidates[0] | pick_one) & ~(ready_first | busy_one);

  assign new_first = oldest[2] != '0 && (oldest[2] & ready_first) == '0;
  assign new_pick = oldest[3] != '0 && (oldest[3] & pick_one) == '0;

  // The planner can also take a ready offer in place of a waiting request it
  // has not started. That is not seen here, so the offer is held one cycle
  // longer and dropped as busy.
  assign offer_taken = offer_valid && (!busy_valid || retire_valid);
  assign hold = offer_ready && (offer_valid ? !offer_taken : pick_behind);
  assign keep = offer_ready && !swap && (offer_valid ? !offer_taken : pick_behind);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      candidates  <= '0;
      ready_first <= '0;
      head_first  <= '0;
      swap        <= 1'b0;
    end else begin
      candidates[0] <= (idle_heads | follows) & ready_fit;
      candidates[1] <= idle_heads | busy_next_one | (busy_waiting ? busy_one : '0);
      head_first    <= oldest[1];

      // the pick moves on, is swapped out or stays
      if (!hold) begin
        ready_first <= oldest[0];
        swap        <= ready_first != '0 && new_first;
      end else if (swap) begin
        ready_first <= oldest[3];
        swap        <= new_first;
      end else begin
        ready_first <= oldest[2];
        swap        <= new_first && new_pick;
      end
    end
  end

  assign oldest_open = head_first;

  logic  ready_found;
  slot_t ready_slot;
  logic  head_found;
  slot_t head_slot;
  slot_t next_slot;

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

  assign next_slot = ready_found ? ready_slot : head_slot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_valid <= 1'b0;
      pick_ready <= 1'b0;
      pick_slot  <= '0;
    end else if (!keep) begin
      pick_valid <= ready_found || head_found;
      pick_ready <= ready_found;
      pick_slot  <= next_slot;
    end
  end

  // ===========================================================================
  // EXPIRY
  // ===========================================================================
  logic  [SLOTS-1:0] settled;
  logic  [SLOTS-1:0] reported;
  slot_t             walk_slot;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      settled[s] = all_taken[s] && open_tags[s] == '0;
    end
  end

  lrc_tag_order_expiry #(
      .CFG  (CFG),
      .SLOTS(SLOTS)
  ) u_expiry (
      .clk               (clk),
      .rst_n             (rst_n),
      .drain_active      (drain_active),
      .accept            (accept),
      .tail              (tail),
      .accept_all        (ticket.answer != ANSWER_TAGS),
      .take_valid        (take_valid),
      .take_real         (take_real),
      .take_slot         (take_slot),
      .take_tag          (take_tag),
      .take_taken        (take_taken),
      .take_real_pieces  (take_real_pieces),
      .take_fills        (take_fills),
      .take_first        (take_first),
      .pass_valid        (pass_valid),
      .pass_tag          (pass_tag),
      .live              (live),
      .from_tags         (from_tags),
      .expired           (expired),
      .all_taken         (all_taken),
      .settled           (settled),
      .taken             (taken),
      .real_pieces       (real_pieces),
      .first_tag         (first_tag),
      .next_tag          (next_tag),
      .owned             (owned),
      .busy_valid        (busy_valid),
      .busy_slot         (busy_slot),
      .busy_piece        (busy_piece),
      .busy_decided      (busy_decided),
      .busy_cur_valid    (busy_cur_valid),
      .busy_look_valid   (busy_look_valid),
      .busy_look_tag     (busy_look_tag),
      .busy_lost         (busy_lost),
      .link_from         (link_from),
      .retire_valid      (retire_valid),
      .retire_slot       (retire_slot),
      .busy_walked       (busy_walked),
      .busy_walk_wait    (busy_walk_wait),
      .reported          (reported),
      .report_valid      (report_valid),
      .walk_act          (walk_act),
      .walk_tag          (walk_tag),
      .walk_slot         (walk_slot),
      .walk_timeout_valid(walk_timeout_valid),
      .walk_timeout_tag  (walk_timeout_tag)
  );

  // A read that expires while lrc_axi_out still cuts it takes the rest of its
  // pieces as phantoms from the next cycle on. The walk and the planner free
  // its complete tags a few cycles after the expiry, and lrc_axi_out must not
  // take them back as real pieces of the same read.
  assign lost_abandon = expired[latest] && !all_taken[latest];

  // ===========================================================================
  // FIRST BEAT AT THE RELEASE
  // ===========================================================================
  slot_t release_slot;
  logic  release_first_tag;
  logic  release_good;
  tag_t  coming_tag;
  slot_t coming_slot;
  logic  coming_owned;
  logic  coming_lines_ok;
  ring_lines_t coming_first;

  assign release_slot = tag_slot[release_tag];
  assign release_first_tag = owned[release_tag] && release_tag < tag_t'(NP_BASE) && first_mark[release_tag];

  assign coming_tag = tag_t'(next_info.hdr.tag);
  assign coming_slot = tag_slot[coming_tag];

  lrc_tag_order_first #(
      .CFG  (CFG),
      .SLOTS(SLOTS)
  ) u_first (
      .clk           (clk),
      .rst_n         (rst_n),
      .accept        (accept),
      .tail          (tail),
      .ticket_lower  (ticket.address[6:0]),
      .release_valid (release_valid),
      .release_info  (release_info),
      .release_first (release_first_tag),
      .release_slot  (release_slot),
      .release_good  (release_good),
      .next_slot     (coming_slot),
      .next_first_mark(first_mark[coming_tag]),
      .next_lower    (next_info.hdr.lower_address),
      .next_lines    (next_lines),
      .next_lines_ok (coming_lines_ok),
      .next_first    (coming_first)
  );

  // RELEASE LOOKAHEAD
  // The completion next in line is resolved a cycle ahead: its slot, whether
  // it ends the slot's last open tag, and the lines of the slot's first beat.
  // The release cycle reads the slot's own flags by the registered slot, so
  // that nothing from the release port reaches the ring read.
  slot_t       held_slot;
  tag_t        held_tag;
  logic        held_pred;
  ring_lines_t held_lines;
  logic        held_touched;

  assign coming_owned = owned[coming_tag] && !(take_real && take_tag == coming_tag) &&
                      !(pass_valid && pass_tag == coming_tag) && !(walk_act && walk_tag == coming_tag);

  assign held_touched = (take_real && take_tag == held_tag) || (pass_valid && pass_tag == held_tag) ||
                        (walk_act && walk_tag == held_tag) || (accept && tail == held_slot) ||
                        (release_valid && !release_matched &&
                         (release_tag == held_tag || release_slot == held_slot));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_pred <= 1'b0;
    end else if (next_load) begin
      held_pred <= next_valid && coming_owned && next_done && next_info.hdr.cpl_status == CPL_SC &&
                   coming_lines_ok;
    end else if (held_touched) begin
      held_pred <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (next_load) begin
      held_slot  <= coming_slot;
      held_tag   <= coming_tag;
      held_lines <= coming_first;
    end
  end

  // DIRECT LOAD
  // Taken only when nothing else is ready, so the oldest-ready rule holds.
  // The ring read leaves on the resolved slot alone, and the release only
  // confirms the load.
  logic nothing_ready;

  assign nothing_ready = (ready_fit & idle_heads) == '0 && candidates[0] == '0 && ready_first == '0 &&
                         !(pick_valid && pick_ready);
  assign direct_valid = held_ready && held_pred && head[held_slot] && from_tags[held_slot] &&
                        all_taken[held_slot] && open_tags[held_slot] == 9'd1 && !expired[held_slot] &&
                        !reported[held_slot] && fit[held_slot] && !drain_active && nothing_ready;
  assign direct_confirm = release_matched && done_hit && release_good;
  assign direct_slot = held_slot;
  assign direct_id = ids[held_slot];
  assign direct_tag = first_tag[held_slot];
  assign direct_deadline = deadline[held_slot];
  assign direct_lines = held_lines;

  // ===========================================================================
  // OFFER
  // ===========================================================================
  // The acceptance time is not stored, because it is already in the deadline.
  logic    direct_q;
  axi_id_t pick_id;

  assign pick_id = ids[pick_slot];

  lrc_tag_order_fields #(
      .SLOTS(SLOTS)
  ) u_fields (
      .clk         (clk),
      .rst_n       (rst_n),
      .ticket      (ticket),
      .accept      (accept),
      .tail        (tail),
      .keep        (keep),
      .direct_take (direct_take),
      .direct_slot (held_slot),
      .next_slot   (next_slot),
      .pick_slot   (pick_slot),
      .pick_id     (pick_id),
      .offer_ticket(offer_ticket),
      .direct_q    (direct_q)
  );

  // The pick is a few cycles old, so it is checked again against the slot.
  assign offer_slot = pick_slot;
  assign offer_valid    = pick_valid && (head[pick_slot] || (pick_behind && retire_valid)) && !direct_q &&
                          !(pick_ready && !fit[pick_slot]) &&
                          !(busy_valid && busy_slot == pick_slot) &&
                          !(retire_valid && retire_slot == pick_slot);
  assign offer_ready = pick_ready && ready_fit[pick_slot];
  assign offer_hint = pick_valid && pick_ready;

  assign offer_deadline = deadline[pick_slot];
  assign offer_expired = expired[pick_slot];
  assign offer_first_valid = taken[pick_slot] != '0;
  assign offer_first_phantom = real_pieces[pick_slot] == '0;
  assign offer_first_tag = first_tag[pick_slot];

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

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) retire_valid |-> busy_valid && busy_slot == retire_slot);

  // the age order picks at most one slot
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $onehot0(
      ready_first
  ) && $onehot0(
      head_first
  ));

  // a ready offer is never picked a second time behind itself
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      pick_valid && pick_ready |-> !ready_first[pick_slot]);

  // the fields from the register file or bypass belong to the offered slot
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      offer_valid |-> (offer_ticket.answer == ANSWER_TAGS) == from_tags[pick_slot]);

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      done_hit |-> open_tags[done_slot] != '0 || (take_real && take_slot == done_slot));

  // a release that meets the lookahead completes what was resolved
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      direct_valid && release_matched |-> release_tag == held_tag && done_hit && done_slot == held_slot);

  // the first-tag mark of an owned tag agrees with its slot's first tag
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      owned[release_tag] |-> first_mark[release_tag] == (first_tag[release_slot] == release_tag));

  // the walk only times out tags of the slot it walks
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      walk_act |-> owned[walk_tag] && tag_slot[walk_tag] == walk_slot);

  // no real piece is taken for a read after its expiry is seen
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      lost_abandon |=> !take_real || accept);

  // a successor is held only while it waits behind the planner
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      pick_behind |-> busy_valid && !head[pick_slot]);

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      swap |-> ready_first != '0 && pick_valid && pick_ready);

  // the predecessors kept here agree with the ID list
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      busy_valid && busy_has_next |-> previous[busy_next] == busy_slot);

  for (genvar s = 0; s < SLOTS; s++) begin : g_previous_check
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        live[s] && !head[s] |-> live[previous[s]] && ids[previous[s]] == ids[s]);
  end

  // Expiry is the sign of a 32-bit difference from now, so a deadline lies
  // less than 2^31 cycles after its acceptance, and the difference must not
  // wrap while the slot waits past it.
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) accept |-> !budget[31]);

  for (genvar s = 0; s < SLOTS; s++) begin : g_expiry_check
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        expired[s] && !(retire_valid && retire_slot == slot_t'(s)) |=> expired[s]);
  end
`endif

endmodule
