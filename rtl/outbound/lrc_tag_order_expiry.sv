// Expiry of read tickets: the timeout report and the walk over the tags of an expired ticket.
module lrc_tag_order_expiry
  import lrc_pkg::*;
#(
    parameter lrc_config_t CFG = LRC_DEFAULT_CONFIG,
    parameter int unsigned SLOTS = 64,
    localparam int unsigned TAG_INDEX_BITS = $clog2(CFG.num_tags),
    localparam int unsigned SLOT_BITS = $clog2(SLOTS)
) (
    input logic clk,
    input logic rst_n,
    input logic drain_active,
    input logic accept,
    input logic [SLOT_BITS-1:0] tail,
    input logic accept_all,  // the new ticket needs no tags
    // changes to slots and tags in this cycle
    input logic take_valid,
    input logic take_real,
    input logic [SLOT_BITS-1:0] take_slot,
    input logic [TAG_INDEX_BITS-1:0] take_tag,
    input logic [8:0] take_taken,  // the slot's counts after the take
    input logic [8:0] take_real_pieces,
    input logic take_fills,
    input logic take_first,
    input logic pass_valid,
    input logic [TAG_INDEX_BITS-1:0] pass_tag,
    // slot state
    input logic [SLOTS-1:0] live,
    input logic [SLOTS-1:0] from_tags,
    input logic [SLOTS-1:0] expired,
    input logic [SLOTS-1:0] all_taken,
    input logic [SLOTS-1:0] settled,  // all taken and none open
    input logic [SLOTS-1:0][8:0] taken,
    input logic [SLOTS-1:0][8:0] real_pieces,
    input logic [SLOTS-1:0][TAG_INDEX_BITS-1:0] first_tag,
    input logic [CFG.num_tags-1:0][TAG_INDEX_BITS-1:0] next_tag,
    input logic [CFG.num_tags-1:0] owned,
    // the request in the planner
    input logic busy_valid,
    input logic [SLOT_BITS-1:0] busy_slot,
    input logic [8:0] busy_piece,
    input logic busy_decided,
    input logic busy_cur_valid,
    input logic busy_look_valid,
    input logic [TAG_INDEX_BITS-1:0] busy_look_tag,
    output logic busy_lost,
    input logic [TAG_INDEX_BITS-1:0] link_from,
    input logic retire_valid,
    input logic [SLOT_BITS-1:0] retire_slot,
    output logic busy_walked,
    output logic busy_walk_wait,
    // reports and timeouts
    output logic [SLOTS-1:0] reported,
    output logic report_valid,
    output logic walk_act,  // the walker times out walk_tag this cycle
    output logic [TAG_INDEX_BITS-1:0] walk_tag,
    output logic [SLOT_BITS-1:0] walk_slot,
    output logic walk_timeout_valid,
    output logic [TAG_INDEX_BITS-1:0] walk_timeout_tag
);

  typedef logic [SLOT_BITS-1:0] slot_t;
  typedef logic [TAG_INDEX_BITS-1:0] tag_t;

  // ===========================================================================
  // REPORT
  // ===========================================================================
  // An expired ticket whose tags are not all complete is reported to lrc_err
  // at once, one per cycle, whatever the planner is doing. Its tags are timed
  // out by a walk along its piece chain, one piece per cycle, which can start
  // in the cycle of the report.
  logic  [SLOTS-1:0] lapsed;  // had a tag open in its first expired cycle
  logic  [SLOTS-1:0] lost;
  logic  [SLOTS-1:0] due;
  logic  [SLOTS-1:0] walked;
  logic  [SLOTS-1:0] walk_wanted;
  logic              due_found;
  slot_t             due_slot;
  logic              wanted_found;
  slot_t             wanted_slot;
  logic              walk_active;

  always_comb begin
    due_found    = 1'b0;
    due_slot     = '0;
    wanted_found = 1'b0;
    wanted_slot  = '0;
    for (int s = 0; s < SLOTS; s++) begin
      lost[s] = lapsed[s] || (expired[s] && !settled[s]);
      due[s] = live[s] && from_tags[s] && lost[s] && !reported[s] && !drain_active;
      walk_wanted[s] = live[s] && (reported[s] || due[s]) && !walked[s] &&
                       !(walk_active && walk_slot == slot_t'(s));
    end
    for (int s = SLOTS - 1; s >= 0; s--) begin
      if (due[s]) begin
        due_found = 1'b1;
        due_slot  = slot_t'(s);
      end
      if (walk_wanted[s]) begin
        wanted_found = 1'b1;
        wanted_slot  = slot_t'(s);
      end
    end
  end

  // A ticket keeps the verdict of its first expired cycle. A late completion
  // can settle it before its turn to be reported, and its answer must still
  // be SLVERR on every beat, so the planner gets the verdict as well.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lapsed <= '0;
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        if (accept && tail == slot_t'(s)) begin
          lapsed[s] <= 1'b0;
        end else if (expired[s] && !settled[s]) begin
          lapsed[s] <= 1'b1;
        end
      end
    end
  end

  assign busy_lost = lost[busy_slot];

  // ===========================================================================
  // WALK
  // ===========================================================================
  // A piece belongs to the walker unless the planner decided it already. The
  // planner learns from busy_walked which pieces the walker took. A walk that
  // finds itself behind the planner continues from the planner's own piece
  // and tags, because tags the planner has passed may be free and taken again,
  // which rewrites their links.
  logic [8:0] walk_index;
  logic       walk_tag_valid;
  tag_t       walk_prev;
  logic       walk_taken;
  logic       walk_real;
  logic       walk_planner;
  logic       walk_advance;
  logic       walk_end;
  logic       walk_next;

  // registered reads of the walked slot and tag
  logic [8:0] slot_taken;
  logic [8:0] slot_real;
  logic       slot_all;
  logic       tag_owned;

  assign walk_taken = walk_index < slot_taken;
  assign walk_real = walk_index < slot_real;
  assign walk_planner = busy_valid && busy_slot == walk_slot &&
                        (walk_index < busy_piece || (walk_index == busy_piece && busy_decided));
  assign walk_act = walk_active && walk_real && walk_tag_valid && tag_owned && !walk_planner;
  assign walk_advance = walk_active && walk_taken && (!walk_real || walk_tag_valid);
  assign walk_end     = slot_all &&
                        (walk_advance ? walk_index + 9'd1 >= slot_taken : !walk_taken);
  assign walk_next = !walk_active || walk_end || (retire_valid && retire_slot == walk_slot);

  // On the planner's own piece walk_planner is busy_decided, so walk_act is
  // written out here. This keeps the planner's piece off the walk_planner
  // compares on its way back to the ring read port.
  logic walk_holds;

  assign walk_holds = walk_real && walk_tag_valid && tag_owned;

  assign busy_walked = busy_valid && (walked[busy_slot] ||
                       (walk_active && walk_slot == busy_slot &&
                        (busy_piece < walk_index ||
                         (busy_piece == walk_index && walk_holds && !busy_decided))));

  // The planner waits while the walk sits on its piece, so that it never
  // decides a piece from a link the walk may have seen rewritten.
  assign busy_walk_wait = busy_valid && walk_active && walk_slot == busy_slot &&
                          busy_piece == walk_index && !walk_holds && !busy_decided;

  // NEXT SLOT AND TAG READS
  // The slot counts and the owned bit are read a cycle ahead by the slot and
  // tag that the walk holds next. The candidates are read side by side, and
  // the late walk and planner decisions only select among them. A take, a
  // pass or a walk timeout of this cycle goes around the arrays.
  logic [TAG_INDEX_BITS-1:0] slot_first;

  lrc_tag_order_reads #(
      .SLOTS         (SLOTS),
      .TAG_INDEX_BITS(TAG_INDEX_BITS),
      .CHOICES       (2)
  ) u_reads (
      .clk             (clk),
      .rst_n           (rst_n),
      .taken           (taken),
      .real_pieces     (real_pieces),
      .all_taken       (all_taken),
      .first_tag       (first_tag),
      .accept          (accept),
      .tail            (tail),
      .accept_all      (accept_all),
      .take_valid      (take_valid),
      .take_slot       (take_slot),
      .take_taken      (take_taken),
      .take_real_pieces(take_real_pieces),
      .take_fills      (take_fills),
      .take_first      (take_first),
      .take_tag        (take_tag),
      .slot            ({walk_slot, wanted_slot}),
      .choose          (walk_next),
      .read_taken      (slot_taken),
      .read_real       (slot_real),
      .read_all        (slot_all),
      .read_first_tag  (slot_first)
  );

  function automatic logic owned_after(input tag_t tag);
    if (take_real && take_tag == tag) begin
      return 1'b1;
    end
    return owned[tag] && !(pass_valid && pass_tag == tag) && !(walk_act && walk_tag == tag);
  endfunction

  tag_t tag_start;
  tag_t tag_jump;
  tag_t tag_link;
  tag_t tag_refill;

  assign tag_start  = first_tag[wanted_slot];
  assign tag_jump   = busy_decided ? busy_look_tag : link_from;
  assign tag_link   = next_tag[walk_tag];
  assign tag_refill = (walk_index == '0) ? slot_first : next_tag[walk_prev];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_owned <= 1'b0;
    end else begin
      if (walk_next) begin
        tag_owned <= owned_after(tag_start);
      end else if (walk_planner) begin
        tag_owned <= owned_after(tag_jump);
      end else if (walk_advance) begin
        tag_owned <= owned_after(tag_link);
      end else if (!walk_tag_valid && walk_real) begin
        tag_owned <= owned_after(tag_refill);
      end else begin
        tag_owned <= owned_after(walk_tag);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      report_valid       <= 1'b0;
      reported           <= '0;
      walked             <= '0;
      walk_active        <= 1'b0;
      walk_slot          <= '0;
      walk_index         <= '0;
      walk_tag_valid     <= 1'b0;
      walk_tag           <= '0;
      walk_prev          <= '0;
      walk_timeout_valid <= 1'b0;
      walk_timeout_tag   <= '0;
    end else begin
      report_valid <= due_found;
      if (due_found) begin
        reported[due_slot] <= 1'b1;
      end

      walk_timeout_valid <= walk_act;
      if (walk_act) begin
        walk_timeout_tag <= walk_tag;
      end
      if (walk_active && walk_end) begin
        walked[walk_slot] <= 1'b1;
      end
      if (walk_next) begin
        walk_active    <= wanted_found;
        walk_slot      <= wanted_slot;
        walk_index     <= '0;
        walk_tag_valid <= real_pieces[wanted_slot] != '0;
        walk_tag       <= tag_start;
      end else if (walk_planner) begin
        walk_index     <= busy_decided ? busy_piece + 9'd1 : busy_piece;
        walk_prev      <= link_from;
        walk_tag       <= tag_jump;
        walk_tag_valid <= busy_decided ? busy_look_valid : busy_cur_valid;
      end else if (walk_advance) begin
        walk_index <= walk_index + 9'd1;
        if (walk_real) begin
          walk_prev <= walk_tag;
        end
        walk_tag_valid <= walk_real && walk_index + 9'd1 < slot_real;
        walk_tag       <= tag_link;
      end else if (!walk_tag_valid && walk_real) begin
        walk_tag_valid <= 1'b1;
        walk_tag       <= tag_refill;
      end

      if (accept) begin
        reported[tail] <= 1'b0;
        walked[tail]   <= 1'b0;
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

  // one report per expired slot, and only for a slot answered from tags
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      due_found |-> live[due_slot] && from_tags[due_slot] && !reported[due_slot]);

  // a walk only covers a live slot
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) walk_act |-> live[walk_slot]);

  // the registered reads agree with the arrays they were read from
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      walk_active |-> slot_taken == taken[walk_slot] && slot_real == real_pieces[walk_slot] &&
      slot_all == all_taken[walk_slot] && slot_first == first_tag[walk_slot] && tag_owned == owned[walk_tag]);

  // the planner's walk flags follow walk_act
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      busy_valid && walk_active && walk_slot == busy_slot && busy_piece == walk_index |->
      busy_walked == (walked[busy_slot] || walk_act) &&
      busy_walk_wait == (!walk_act && !busy_decided));
`endif

endmodule
