// Read answer engine: read tickets per ID, tag data from the completion ring, AXI R.
module lrc_tag_read
  import lrc_pkg::*;
  import lrc_outbound_pkg::*;
#(
    parameter lrc_config_t CFG = LRC_DEFAULT_CONFIG,
    localparam int unsigned TAG_INDEX_BITS = $clog2(CFG.num_tags),
    localparam int unsigned POS_BITS = cpl_position_bits(CFG.cpl_ring_bytes)
) (
    input  logic                              clk,
    input  logic                              rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // Only drain is read.
    input  drain_t                            drain,
    // verilator lint_on UNUSEDSIGNAL
    input  logic         [              31:0] now,
    input  logic         [              31:0] timeout_offset,
    // tickets and tags in AR order
    input  logic                              ticket_valid,
    output logic                              ticket_ready,
    input  read_ticket_t                      ticket,
    input  logic                              order_valid,
    output logic                              order_ready,
    input  logic                              order_phantom,
    input  logic         [TAG_INDEX_BITS-1:0] order_tag,
    input  logic         [               7:0] order_beats,
    input  logic                              complete_valid,
    input  logic         [TAG_INDEX_BITS-1:0] complete_tag,
    input  logic                              release_valid,   // a release is handled
    input  logic         [TAG_INDEX_BITS-1:0] release_tag,
    input  logic                              release_matched,
    input  cpl_release_t                      release_info,
    // release lookahead
    input  logic                              next_valid,
    input  cpl_release_t                      next_info,
    input  ring_lines_t                       next_lines,
    input  logic                              next_load,
    input  logic                              next_done,
    input  logic                              held_ready,
    // tag state, registered one cycle after query_tag
    output logic         [TAG_INDEX_BITS-1:0] query_tag,
    input  logic                              tag_complete,
    input  logic         [               2:0] tag_status,
    input  logic                              tag_is_config,
    input  logic                              tag_crs_vendor,
    input  logic                              tag_split,
    input  logic         [      POS_BITS-1:0] tag_base0,
    input  logic         [      POS_BITS-1:0] tag_base1,
    input  logic         [               4:0] tag_first_dw,
    input  logic         [               5:0] tag_length,
    output logic                              consume_valid,
    output logic         [TAG_INDEX_BITS-1:0] consume_tag,
    output logic                              timeout_valid,        // the planner's, a cycle after its decision
    output logic         [TAG_INDEX_BITS-1:0] timeout_tag,
    output logic                              walk_timeout_valid,
    output logic         [TAG_INDEX_BITS-1:0] walk_timeout_tag,
    output logic                              timeout_event,
    output logic                              abandon,
    // completion ring
    output pair_read_t                        ring_read,
    input  pair_data_t                        ring_data,
    // AXI R
    output logic                              r_valid,
    input  logic                              r_ready,
    output axi_id_t                           r_id,
    output beat_t                             r_data,
    output logic         [               1:0] r_resp,
    output logic                              r_last,
    output logic                              idle
);

  localparam int unsigned CREDITS = 4;
  localparam int unsigned TICKETS = 64;
  localparam int unsigned SLOT_BITS = $clog2(TICKETS);

  // ===========================================================================
  // TICKET SLOTS
  // ===========================================================================
  logic                              offer_valid;
  logic                              offer_ready;
  logic                              offer_hint;
  logic         [     SLOT_BITS-1:0] offer_slot;
  read_ticket_t                      offer_ticket;
  logic         [              31:0] offer_deadline;
  logic                              offer_expired;
  logic                              offer_first_valid;
  logic                              offer_first_phantom;
  logic         [TAG_INDEX_BITS-1:0] offer_first_tag;
  logic                              direct_valid;
  logic         [     SLOT_BITS-1:0] direct_slot;
  axi_id_t                           direct_id;
  logic         [TAG_INDEX_BITS-1:0] direct_tag;
  logic         [              31:0] direct_deadline;
  ring_lines_t                       direct_lines;
  logic                              direct_confirm;
  logic                              direct_take;
  logic                              busy_valid;
  logic                              busy_waiting;
  logic                              busy_load;
  logic         [     SLOT_BITS-1:0] busy_slot;
  logic         [               8:0] busy_piece;
  logic                              busy_decided;
  logic                              busy_ready;
  logic                              busy_all_taken;
  logic         [               8:0] busy_taken;
  logic         [               8:0] busy_real;
  logic         [TAG_INDEX_BITS-1:0] busy_first_tag;
  logic                              busy_walked;
  logic                              busy_walk_wait;
  logic                              busy_lost;
  logic                              busy_cur_valid;
  logic                              busy_look_valid;
  logic         [TAG_INDEX_BITS-1:0] busy_look_tag;
  logic         [TAG_INDEX_BITS-1:0] cur_tag;
  logic         [TAG_INDEX_BITS-1:0] link_to;
  logic                              pass_valid;
  logic                              retire_valid;
  logic                              slots_empty;
  logic                              lost_abandon;
  logic         [TICKETS-1:0][8:0]   slot_taken;
  logic         [TICKETS-1:0][8:0]   slot_real;
  logic         [TICKETS-1:0]        slot_all_taken;
  logic         [TICKETS-1:0][TAG_INDEX_BITS-1:0] slot_first_tag;
  logic         [     SLOT_BITS-1:0] tail;
  logic         [     SLOT_BITS-1:0] take_slot;
  logic         [               8:0] take_taken;
  logic         [               8:0] take_real_pieces;
  logic                              take_fills;
  logic                              take_first;

  assign order_ready = 1'b1;

  lrc_tag_order #(
      .CFG  (CFG),
      .SLOTS(TICKETS)
  ) u_order (
      .clk                (clk),
      .rst_n              (rst_n),
      .drain_active       (drain.drain),
      .now                (now),
      .timeout_offset     (timeout_offset),
      .ticket_valid       (ticket_valid),
      .ticket_ready       (ticket_ready),
      .ticket             (ticket),
      .take_valid         (order_valid),
      .take_phantom       (order_phantom),
      .take_tag           (order_tag),
      .take_beats         (order_beats),
      .complete_valid     (complete_valid),
      .complete_tag       (complete_tag),
      .release_valid      (release_valid),
      .release_tag        (release_tag),
      .release_matched    (release_matched),
      .release_info       (release_info),
      .next_valid         (next_valid),
      .next_info          (next_info),
      .next_lines         (next_lines),
      .next_load          (next_load),
      .next_done          (next_done),
      .held_ready         (held_ready),
      .offer_valid        (offer_valid),
      .offer_ready        (offer_ready),
      .offer_hint         (offer_hint),
      .offer_slot         (offer_slot),
      .offer_ticket       (offer_ticket),
      .offer_deadline     (offer_deadline),
      .offer_expired      (offer_expired),
      .offer_first_valid  (offer_first_valid),
      .offer_first_phantom(offer_first_phantom),
      .offer_first_tag    (offer_first_tag),
      .direct_valid       (direct_valid),
      .direct_slot        (direct_slot),
      .direct_id          (direct_id),
      .direct_tag         (direct_tag),
      .direct_deadline    (direct_deadline),
      .direct_lines       (direct_lines),
      .direct_confirm     (direct_confirm),
      .direct_take        (direct_take),
      .busy_valid         (busy_valid),
      .busy_waiting       (busy_waiting),
      .busy_slot          (busy_slot),
      .busy_piece         (busy_piece),
      .busy_decided       (busy_decided),
      .busy_cur_valid     (busy_cur_valid),
      .busy_look_valid    (busy_look_valid),
      .busy_look_tag      (busy_look_tag),
      .busy_lost          (busy_lost),
      .busy_walked        (busy_walked),
      .busy_walk_wait     (busy_walk_wait),
      .busy_ready         (busy_ready),
      .link_from          (cur_tag),
      .link_to            (link_to),
      .pass_valid         (pass_valid),
      .pass_tag           (cur_tag),
      .retire_valid       (retire_valid),
      .retire_slot        (busy_slot),
      .taken              (slot_taken),
      .real_pieces        (slot_real),
      .all_taken          (slot_all_taken),
      .first_tag          (slot_first_tag),
      .tail               (tail),
      .take_slot          (take_slot),
      .take_taken         (take_taken),
      .take_real_pieces   (take_real_pieces),
      .take_fills         (take_fills),
      .take_first         (take_first),
      .report_valid       (timeout_event),
      .walk_timeout_valid (walk_timeout_valid),
      .walk_timeout_tag   (walk_timeout_tag),
      .lost_abandon       (lost_abandon),
      .empty              (slots_empty)
  );

  // PLANNER SLOT READS
  // The planner's slot is read into registers by the slot it holds next.
  lrc_tag_order_reads #(
      .SLOTS         (TICKETS),
      .TAG_INDEX_BITS(TAG_INDEX_BITS),
      .CHOICES       (3)
  ) u_busy_reads (
      .clk             (clk),
      .rst_n           (rst_n),
      .taken           (slot_taken),
      .real_pieces     (slot_real),
      .all_taken       (slot_all_taken),
      .first_tag       (slot_first_tag),
      .accept          (ticket_valid && ticket_ready),
      .tail            (tail),
      .accept_all      (ticket.answer != ANSWER_TAGS),
      .take_valid      (order_valid),
      .take_slot       (take_slot),
      .take_taken      (take_taken),
      .take_real_pieces(take_real_pieces),
      .take_fills      (take_fills),
      .take_first      (take_first),
      .take_tag        (order_tag),
      .slot            ({busy_slot, offer_slot, direct_slot}),
      .choose          ({busy_load, direct_take}),
      .read_taken      (busy_taken),
      .read_real       (busy_real),
      .read_all        (busy_all_taken),
      .read_first_tag  (busy_first_tag)
  );

  // ===========================================================================
  // PLANNER
  // ===========================================================================
  logic                            plan_timeout_valid;
  logic       [TAG_INDEX_BITS-1:0] plan_timeout_tag;
  logic                            plan_abandon;
  logic                            credit_free;
  logic                            credits_full;
  logic                            ring_fail;
  logic                            plan_push;
  beat_plan_t                      plan;

  lrc_tag_read_plan #(
      .CFG      (CFG),
      .SLOT_BITS(SLOT_BITS)
  ) u_plan (
      .clk                (clk),
      .rst_n              (rst_n),
      .drain_active       (drain.drain),
      .now                (now),
      .offer_valid        (offer_valid),
      .offer_ready        (offer_ready),
      .offer_hint         (offer_hint),
      .offer_slot         (offer_slot),
      .offer_ticket       (offer_ticket),
      .offer_deadline     (offer_deadline),
      .offer_expired      (offer_expired),
      .offer_first_valid  (offer_first_valid),
      .offer_first_phantom(offer_first_phantom),
      .offer_first_tag    (offer_first_tag),
      .direct_valid       (direct_valid),
      .direct_slot        (direct_slot),
      .direct_id          (direct_id),
      .direct_tag         (direct_tag),
      .direct_deadline    (direct_deadline),
      .direct_lines       (direct_lines),
      .direct_confirm     (direct_confirm),
      .direct_take        (direct_take),
      .req_valid          (busy_valid),
      .req_waiting        (busy_waiting),
      .req_load           (busy_load),
      .req_slot           (busy_slot),
      .piece_index        (busy_piece),
      .tag_active         (busy_decided),
      .cur_valid          (busy_cur_valid),
      .look_valid         (busy_look_valid),
      .look_tag           (busy_look_tag),
      .busy_ready         (busy_ready),
      .busy_all_taken     (busy_all_taken),
      .busy_taken         (busy_taken),
      .busy_real          (busy_real),
      .busy_first_tag     (busy_first_tag),
      .busy_walked        (busy_walked),
      .busy_walk_wait     (busy_walk_wait),
      .busy_lost          (busy_lost),
      .link_to            (link_to),
      .cur_tag            (cur_tag),
      .pass_valid         (pass_valid),
      .retire_valid       (retire_valid),
      .abandon            (plan_abandon),
      .query_tag          (query_tag),
      .tag_complete       (tag_complete),
      .tag_status         (tag_status),
      .tag_is_config      (tag_is_config),
      .tag_crs_vendor     (tag_crs_vendor),
      .tag_split          (tag_split),
      .tag_base0          (tag_base0),
      .tag_base1          (tag_base1),
      .tag_first_dw       (tag_first_dw),
      .tag_length         (tag_length),
      .timeout_valid      (plan_timeout_valid),
      .timeout_tag        (plan_timeout_tag),
      .ring_read          (ring_read),
      .credit_free        (credit_free),
      .ring_fail          (ring_fail),
      .plan_push          (plan_push),
      .plan               (plan)
  );

  // PLANNER TIMEOUT PORT
  // The planner's timeout reaches the table a cycle after its decision, so
  // the decision ends in a register. A release of the tag in the decision
  // cycle is taken as a completion, and the timeout then frees the tag.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timeout_valid <= 1'b0;
      timeout_tag   <= '0;
    end else begin
      timeout_valid <= plan_timeout_valid;
      if (plan_timeout_valid) begin
        timeout_tag <= plan_timeout_tag;
      end
    end
  end

  assign abandon = plan_abandon || lost_abandon;

  // ===========================================================================
  // R OUTPUT
  // ===========================================================================
  lrc_tag_read_out #(
      .CFG    (CFG),
      .CREDITS(CREDITS)
  ) u_out (
      .clk          (clk),
      .rst_n        (rst_n),
      .plan_push    (plan_push),
      .plan         (plan),
      .credit_free  (credit_free),
      .credits_full (credits_full),
      .ring_fail    (ring_fail),
      .consume_valid(consume_valid),
      .consume_tag  (consume_tag),
      .ring_data    (ring_data),
      .r_valid      (r_valid),
      .r_ready      (r_ready),
      .r_id         (r_id),
      .r_data       (r_data),
      .r_resp       (r_resp),
      .r_last       (r_last)
  );

  assign idle = !busy_valid && slots_empty && credits_full;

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

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) order_valid |-> order_ready);

  // the planner's registered slot reads agree with the arrays
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      busy_valid |-> busy_taken == slot_taken[busy_slot] && busy_real == slot_real[busy_slot] &&
      busy_all_taken == slot_all_taken[busy_slot] && busy_first_tag == slot_first_tag[busy_slot]);

  // a piece belongs to the walk or to the planner, never to both
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      walk_timeout_valid && timeout_valid |-> walk_timeout_tag != timeout_tag);
`endif

endmodule
