// Read answer planner: one ticket at a time, beat by beat, with ring reads and tag decisions.
module lrc_tag_read_plan
  import lrc_pkg::*;
  import lrc_outbound_pkg::*;
#(
    parameter lrc_config_t CFG = LRC_DEFAULT_CONFIG,
    parameter int unsigned SLOT_BITS = 6,
    localparam int unsigned TAG_INDEX_BITS = $clog2(CFG.num_tags),
    localparam int unsigned POS_BITS = cpl_position_bits(CFG.cpl_ring_bytes)
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              drain_active,
    input  logic         [              31:0] now,
    // offer from the ticket slots
    input  logic                              offer_valid,
    input  logic                              offer_ready,
    input  logic                              offer_hint,           // the pick is ready, from registers
    input  logic         [     SLOT_BITS-1:0] offer_slot,
    // verilator lint_off UNUSEDSIGNAL
    // The acceptance time is spent in the deadline.
    input  read_ticket_t                      offer_ticket,
    // verilator lint_on UNUSEDSIGNAL
    input  logic         [              31:0] offer_deadline,
    input  logic                              offer_expired,
    input  logic                              offer_first_valid,
    input  logic                              offer_first_phantom,
    input  logic         [TAG_INDEX_BITS-1:0] offer_first_tag,
    // load straight from a release
    input  logic                              direct_valid,
    input  logic         [     SLOT_BITS-1:0] direct_slot,
    input  axi_id_t                           direct_id,
    input  logic         [TAG_INDEX_BITS-1:0] direct_tag,
    input  logic         [              31:0] direct_deadline,
    input  ring_lines_t                       direct_lines,
    input  logic                              direct_confirm,
    output logic                              direct_take,
    // the ticket in the planner
    output logic                              req_valid,
    output logic                              req_waiting,          // held, not started, not ready
    output logic                              req_load,             // the offer is loaded
    output logic         [     SLOT_BITS-1:0] req_slot,
    output logic         [               8:0] piece_index,
    output logic                              tag_active,           // current piece decided
    output logic                              cur_valid,
    output logic                              look_valid,
    output logic         [TAG_INDEX_BITS-1:0] look_tag,
    input  logic                              busy_ready,
    input  logic                              busy_all_taken,
    input  logic         [               8:0] busy_taken,
    input  logic         [               8:0] busy_real,
    input  logic         [TAG_INDEX_BITS-1:0] busy_first_tag,
    input  logic                              busy_walked,          // timed out at expiry
    input  logic                              busy_walk_wait,
    input  logic                              busy_lost,            // expired with a tag open
    input  logic         [TAG_INDEX_BITS-1:0] link_to,
    output logic         [TAG_INDEX_BITS-1:0] cur_tag,
    output logic                              pass_valid,
    output logic                              retire_valid,
    output logic                              abandon,
    // tag state, registered one cycle after query_tag
    output logic         [TAG_INDEX_BITS-1:0] query_tag,
    input  logic                              tag_complete,
    input  logic         [               2:0] tag_status,
    input  logic                              tag_is_config,
    input  logic                              tag_crs_vendor,       // CRS gives the Vendor ID value
    input  logic                              tag_split,
    input  logic         [      POS_BITS-1:0] tag_base0,
    input  logic         [      POS_BITS-1:0] tag_base1,
    input  logic         [               4:0] tag_first_dw,
    input  logic         [               5:0] tag_length,
    output logic                              timeout_valid,
    output logic         [TAG_INDEX_BITS-1:0] timeout_tag,
    // ring reads and planned beats
    output pair_read_t                        ring_read,
    input  logic                              credit_free,
    input  logic                              ring_fail,
    output logic                              plan_push,
    output beat_plan_t                        plan
);

  typedef enum logic [1:0] {
    MODE_WAIT  = 2'd0,
    MODE_DATA  = 2'd1,
    MODE_ERROR = 2'd2
  } mode_e;

  localparam int unsigned LINE_BITS = POS_BITS - DW_INDEX_BITS;
  localparam logic [8:0] LINE_MASK = cpl_line_mask(CFG.cpl_ring_bytes);
  localparam logic [31:0] CRS_VENDOR_DATA = 32'hFFFF_0001;  // Vendor ID 0001h, other bytes all-ones

  // ===========================================================================
  // CURRENT REQUEST
  // ===========================================================================
  // verilator lint_off UNUSEDSIGNAL
  // The acceptance time is spent in the deadline.
  read_ticket_t        req;
  read_ticket_t        req_now;
  // verilator lint_on UNUSEDSIGNAL
  logic         [31:0] req_deadline;
  logic                req_expired;
  logic                req_failed;  // timed out or drained, the rest is SLVERR
  logic         [ 8:0] beat_index;
  logic         [11:0] beat_address;
  logic         [11:0] address_now;
  logic         [11:0] next_address;
  logic         [12:0] wrap_next;  // reaches 1000h when the wrap region ends the page
  logic         [12:0] beat_bytes;
  logic         [12:0] wrap_size;
  logic         [12:0] wrap_base;
  logic                tag_boundary;
  logic                last_beat;
  logic                load;
  logic                started;
  logic                parked_ready;
  logic                switch_req;
  logic                go;
  logic                planned;
  logic                order_pop;
  logic                cur_phantom;
  logic                look_phantom;
  logic                ring_issue;
  logic                can_plan;
  logic                next_taken;  // the piece after the current one is taken

  // DIRECT LOAD STATE
  // A direct load is decided in the release cycle from the resolved slot and
  // plans its first beat in the next cycle (direct_fill), with the ticket
  // fields from the register file and the first beat's lines from the slot.
  // The tag's ring fields arrive from the table one cycle later
  // (held_pending), in time for the second beat.
  logic                direct_want;
  logic                direct_fill;
  logic                direct_beat;  // beat 0 of a direct load not yet planned
  ring_lines_t         direct_held;
  logic                held_pending;

  always_comb begin
    req_now     = req;
    address_now = beat_address;
    if (direct_fill) begin
      req_now     = offer_ticket;
      req_now.id  = req.id;
      address_now = offer_ticket.address;
    end
  end

  // A request that is not ready yet waits in the planner. It gives way to a
  // ready one, or to a direct load, until it has started.
  assign last_beat = beat_index == req_now.beats - 9'd1;
  assign started = beat_index != '0 || tag_active;
  assign parked_ready = busy_ready || req_expired || req_failed || drain_active;
  assign go = started || parked_ready;
  assign req_waiting = req_valid && !started && !parked_ready;
  assign switch_req = req_waiting && offer_ready;
  assign direct_want = direct_valid && (!req_valid || req_waiting) && credit_free && !drain_active;
  assign direct_take = direct_want && direct_confirm;
  assign load = offer_valid && !direct_want && (!req_valid || (planned && last_beat) || switch_req);
  assign req_load = load;

  always_comb begin
    beat_bytes   = 13'd1 << req_now.size;
    wrap_size    = 13'(req_now.beats) << req_now.size;
    wrap_base    = {1'b0, req_now.address} & ~(wrap_size - 13'd1);
    next_address = address_now;
    wrap_next    = {1'b0, address_now} + beat_bytes;
    tag_boundary = last_beat;
    if (req_now.burst == AXI_BURST_INCR) begin
      next_address = 12'(({1'b0, address_now} & ~(beat_bytes - 13'd1)) + beat_bytes);
      tag_boundary = tag_boundary || next_address[11:7] != address_now[11:7];
    end else if (req_now.burst == AXI_BURST_WRAP) begin
      next_address = wrap_next[11:0];
      if (wrap_next == wrap_base + wrap_size) begin
        next_address = wrap_base[11:0];
        tag_boundary = 1'b1;
      end
      tag_boundary = tag_boundary || next_address[11:7] != address_now[11:7];
    end else begin
      tag_boundary = 1'b1;
    end
  end

  // ===========================================================================
  // TAG DECISION
  // ===========================================================================
  mode_e                      tag_mode;
  logic  [               1:0] tag_resp;
  logic                       tag_finish;
  logic                       tag_vendor;
  mode_e                      decide_mode;
  logic  [               1:0] decide_resp;
  logic                       decide_finish;
  logic                       decide_timeout;
  logic                       decide_vendor;  // CRS answered with the Vendor ID value
  mode_e                      mode;
  logic  [               1:0] mode_resp;
  logic                       mode_finish;
  logic                       mode_vendor;

  // The table registers its answers, so it is asked one cycle ahead for the
  // tag that is current in the next cycle. Whether the current piece moves on
  // is known too late to pick the index, so once its answer is in hand the
  // next piece's tag is asked for (the look tag, or the link of the current
  // tag). A piece that then waits is asked for again until it moves, and the
  // piece behind it loses one cycle.
  //
  // The load decision comes too late in the cycle to pick the table's index,
  // so the offer's first tag is asked for whenever a load is likely, judged
  // from registers. A wrong guess costs a cycle, because an answer is used
  // only for the tag it was asked for.
  logic                       query_valid;
  logic  [TAG_INDEX_BITS-1:0] queried_tag;
  logic                       fields_valid;
  logic                       load_likely;
  logic                       cur_asked;  // the answer is for the current tag, from registers
  logic                       cur_waited;  // the current piece had its answer and did not move
  logic                       ahead;
  logic                       follow;
  logic                       link_written;  // the next piece is taken, so the link holds its tag
  logic                       asked_next;

  assign load_likely = !req_valid || (last_beat && req.answer != ANSWER_TAGS) ||
                       (cur_valid && ((req_waiting && offer_hint) || (last_beat && (tag_active || fields_valid))));
  assign ahead = tag_active ? (!held_pending || cur_asked) : (cur_asked && !cur_waited);
  assign follow = cur_valid ? (ahead && !look_valid) : (piece_index != '0);
  assign link_written = cur_valid ? next_taken : (piece_index < busy_taken);

  always_comb begin
    if (load_likely) begin
      query_tag = offer_first_tag;
    end else if (follow) begin
      // A link that was never written is not asked for, so that its flops
      // need no reset. The inverted tag never matches the current one.
      query_tag = link_written ? link_to : ~cur_tag;
    end else if (!cur_valid) begin
      query_tag = busy_first_tag;
    end else if (ahead) begin
      query_tag = look_tag;
    end else begin
      query_tag = cur_tag;
    end
  end

  // The compare behind fields_valid is kept off the index. Whether the tag
  // named now is current in the next cycle follows from the branch taken,
  // which misses only a chance match. The late pop and load select last.
  logic asked_if_pop;
  logic asked_if_stay;

  always_comb begin
    if (follow || !cur_valid) begin
      asked_if_pop  = cur_valid && !look_valid && next_taken;
      asked_if_stay = !cur_valid && req_valid && piece_index < busy_taken;
    end else begin
      asked_if_pop  = ahead;
      asked_if_stay = !ahead;
    end
    if (load_likely) begin
      asked_next = load;
    end else begin
      asked_next = !load && !direct_take && (order_pop ? asked_if_pop : asked_if_stay);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      query_valid <= 1'b0;
      queried_tag <= '0;
      cur_asked   <= 1'b0;
    end else begin
      query_valid <= 1'b1;
      queried_tag <= query_tag;
      cur_asked   <= asked_next;
    end
  end

  assign fields_valid = query_valid && queried_tag == cur_tag;

  // A piece timed out by the walker answers SLVERR without touching the
  // table, because its tag can be free and taken again by now.
  always_comb begin
    decide_mode    = MODE_WAIT;
    decide_resp    = AXI_RESP_OKAY;
    decide_finish  = 1'b0;
    decide_timeout = 1'b0;
    decide_vendor  = 1'b0;
    if (cur_valid) begin
      if (cur_phantom || busy_walked) begin
        decide_mode = MODE_ERROR;
        decide_resp = AXI_RESP_SLVERR;
      end else if (!fields_valid || busy_walk_wait) begin
        decide_mode = MODE_WAIT;
      end else if (tag_complete) begin
        decide_finish = 1'b1;
        if (req_failed || busy_lost || drain_active) begin
          decide_mode = MODE_ERROR;
          decide_resp = AXI_RESP_SLVERR;
        end else if (tag_status == CPL_SC) begin
          decide_mode = MODE_DATA;
        end else begin
          decide_mode = MODE_ERROR;
          decide_resp = (tag_is_config && (tag_status == CPL_UR || tag_status == CPL_CRS))
                        ? AXI_RESP_OKAY : AXI_RESP_SLVERR;
          decide_vendor = tag_is_config && tag_status == CPL_CRS && tag_crs_vendor;
        end
      end else if (req_expired || req_failed || drain_active) begin
        decide_mode    = MODE_ERROR;
        decide_resp    = AXI_RESP_SLVERR;
        decide_timeout = 1'b1;
      end
    end
  end

  assign mode        = tag_active ? tag_mode : decide_mode;
  assign mode_resp   = tag_active ? tag_resp : decide_resp;
  assign mode_finish = tag_active ? tag_finish : decide_finish;
  assign mode_vendor = tag_active ? tag_vendor : decide_vendor;

  // ===========================================================================
  // RING LINES FOR A DATA BEAT
  // ===========================================================================
  // Same result as ring_lines. The half and the lanes only add a carry to the
  // line number, so the line is an increment of the base line and two_lines
  // compares the two carries, which keeps the ring read port off a 13-bit add.
  // verilator lint_off UNUSEDSIGNAL
  // Only the carries of the lane sums are used.
  function automatic ring_lines_t ring_lines_short(
      input logic half, input logic [POS_BITS-1:0] base0, input logic [POS_BITS-1:0] base1,
      input logic split, input logic [4:0] first_dw, input logic [5:0] length);
    ring_lines_t                 result;
    logic        [ POS_BITS-1:0] base;
    logic        [LINE_BITS-1:0] line;
    logic        [          5:0] last_dw;
    logic        [          4:0] low_lane;
    logic        [          4:0] high_lane;
    logic        [          4:0] low_sum;
    logic        [          5:0] high_sum;
    last_dw = 6'(first_dw) + length - 6'd1;
    base    = (half && split) ? base1 : base0;
    if (!half) begin
      low_lane  = first_dw[4] ? 5'd0 : first_dw;
      high_lane = last_dw >= 6'd16 ? 5'd15 : last_dw[4:0];
    end else begin
      low_lane  = first_dw[4] ? {1'b0, first_dw[3:0]} : 5'd0;
      high_lane = 5'(last_dw - 6'd16);
    end
    low_sum          = {1'b0, base[3:0]} + low_lane;
    high_sum         = {2'b0, base[3:0]} + {1'b0, high_lane};
    line             = base[POS_BITS-1:4] + LINE_BITS'(half) + LINE_BITS'(low_sum[4]);
    result.line      = 9'(line);
    result.two_lines = high_sum[5:4] != {1'b0, low_sum[4]};
    result.shift     = {base[4] ^ half ^ result.line[0], base[3:0]};
    return result;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // The ring fields of a tag are held from its first beat on, as the lines of
  // both halves, because the table is asked for the next tag meanwhile.
  typedef struct packed {
    logic [POS_BITS-1:0] base0;
    logic [POS_BITS-1:0] base1;
    logic        split;
    logic [4:0]  first_dw;
    logic [5:0]  length;
  } ring_fields_t;

  ring_fields_t stored;
  ring_lines_t  stored_lines;
  ring_lines_t  stored_low;  // the stored tag's half 0
  ring_lines_t  stored_high;  // and its half 1
  ring_lines_t  held_low;
  ring_lines_t  held_high;
  ring_lines_t  lines;

  assign stored = '{
          base0: tag_base0,
          base1: tag_base1,
          split: tag_split,
          first_dw: tag_first_dw,
          length: tag_length
      };

  always_comb begin
    stored_low   = ring_lines_short(1'b0, stored.base0, stored.base1, stored.split, stored.first_dw,
                                    stored.length);
    stored_high  = ring_lines_short(1'b1, stored.base0, stored.base1, stored.split, stored.first_dw,
                                    stored.length);
    stored_lines = address_now[6] ? stored_high : stored_low;
  end

  always_comb begin
    if (direct_beat) begin
      lines = direct_held;
    end else if (tag_active && !held_pending) begin
      lines = address_now[6] ? held_high : held_low;
    end else begin
      lines = stored_lines;
    end
  end

  // ===========================================================================
  // PLANNER
  // ===========================================================================
  logic held_wait;

  // After a direct load the later beats of the first tag wait for its fields.
  assign held_wait = tag_active && held_pending && !fields_valid && !direct_beat;

  assign can_plan = req_valid && go && credit_free && !held_wait &&
                    (req_now.answer != ANSWER_TAGS || mode != MODE_WAIT);

  // A data beat reads both its ring lines in one access, in the cycle it
  // enters the flight queue.
  //
  // The read is written out as one AND of the terms of a data decision, with
  // the walk's late busy_walked and busy_walk_wait last, so that they do not
  // pass through the mode select on their way to the ring read port.
  logic decide_data;
  logic ring_go;

  assign decide_data = cur_valid && !cur_phantom && fields_valid && tag_complete &&
                       tag_status == CPL_SC && !req_failed && !busy_lost && !drain_active;
  assign ring_go = req_valid && go && credit_free && !held_wait && req_now.answer == ANSWER_TAGS &&
                   (tag_active ? tag_mode == MODE_DATA
                               : decide_data && !busy_walked && !busy_walk_wait);

  always_comb begin
    ring_issue       = 1'b0;
    ring_read.valid  = 1'b0;
    ring_read.line   = lines.line;
    ring_read.second = lines.two_lines;
    planned          = 1'b0;
    plan_push        = 1'b0;
    if (can_plan) begin
      planned   = 1'b1;
      plan_push = 1'b1;
    end
    if (ring_go) begin
      ring_read.valid = 1'b1;
      ring_issue      = 1'b1;
    end
  end

  always_comb begin
    plan            = '0;
    plan.id         = req_now.id;
    plan.last       = last_beat;
    plan.local_data = req_now.local_data;
    plan.tag        = TAG_BITS'(cur_tag);
    plan.two_lines  = lines.two_lines;
    plan.shift      = lines.shift;
    case (req_now.answer)
      ANSWER_DECERR: begin
        plan.source = SOURCE_ONES;
        plan.resp   = AXI_RESP_DECERR;
      end
      ANSWER_SLVERR: begin
        plan.source = SOURCE_ONES;
        plan.resp   = AXI_RESP_SLVERR;
      end
      ANSWER_ALL_ONES: begin
        plan.source = SOURCE_ONES;
        plan.resp   = AXI_RESP_OKAY;
      end
      ANSWER_LOCAL: begin
        plan.source = SOURCE_LOCAL;
        plan.resp   = AXI_RESP_OKAY;
      end
      default: begin
        plan.source = (mode == MODE_DATA) ? SOURCE_RING : SOURCE_ONES;
        plan.resp   = (mode == MODE_DATA) ? AXI_RESP_OKAY : mode_resp;
        plan.finish = tag_boundary && mode_finish;
        if (mode == MODE_ERROR && mode_vendor) begin
          plan.source     = SOURCE_LOCAL;
          plan.local_data = CRS_VENDOR_DATA;
        end
      end
    endcase
  end

  assign order_pop = planned && req_now.answer == ANSWER_TAGS && tag_boundary;
  assign next_taken = piece_index + 9'd1 < busy_taken;
  assign retire_valid = planned && last_beat;

  // A tag stops counting for its request at its first beat. It can be freed
  // by a timeout there and taken again before the request passes it. A direct
  // load passes its first tag in the cycle after the release.
  assign pass_valid = direct_fill || (!tag_active && req_now.answer == ANSWER_TAGS &&
                      (planned || ring_issue) && !cur_phantom && !busy_walked);
  assign timeout_valid = can_plan && req_now.answer == ANSWER_TAGS && !tag_active && decide_timeout &&
                         !cur_phantom;
  assign timeout_tag = cur_tag;

  // An expired request whose remaining pieces never got a tag tells the
  // read path to finish it without TLPs, so its answer need not wait for tags.
  assign abandon = req_valid && req_now.answer == ANSWER_TAGS && !cur_valid &&
                   piece_index >= busy_taken && !busy_all_taken &&
                   (req_expired || req_failed || drain_active);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid    <= 1'b0;
      req_failed   <= 1'b0;
      req_expired  <= 1'b0;
      tag_active   <= 1'b0;
      beat_index   <= '0;
      beat_address <= '0;
      req_slot     <= '0;
      piece_index  <= '0;
      cur_valid    <= 1'b0;
      cur_phantom  <= 1'b0;
      look_valid   <= 1'b0;
      look_phantom <= 1'b0;
      look_tag     <= '0;
      req          <= '0;
      req_deadline <= '0;
      tag_mode     <= MODE_WAIT;
      tag_resp     <= AXI_RESP_OKAY;
      tag_finish   <= 1'b0;
      tag_vendor   <= 1'b0;
      cur_waited   <= 1'b0;
      held_low     <= '0;
      held_high    <= '0;
      direct_fill  <= 1'b0;
      direct_beat  <= 1'b0;
      direct_held  <= '0;
      held_pending <= 1'b0;
    end else begin
      if (direct_take) begin
        req_expired <= 1'b0;
      end else if (load) begin
        req_expired <= offer_expired;
      end else begin
        req_expired <= req_valid && $signed(now - req_deadline) >= 0;
      end
      if (timeout_valid || ring_fail) begin
        req_failed <= 1'b1;
      end
      if (planned && req_now.answer == ANSWER_TAGS && tag_boundary) begin
        tag_active <= 1'b0;
      end else if (!tag_active && req_now.answer == ANSWER_TAGS && (planned || ring_issue)) begin
        tag_active <= 1'b1;
        tag_mode   <= decide_mode;
        tag_resp   <= decide_resp;
        tag_finish <= decide_finish;
        tag_vendor <= decide_vendor;
        held_low   <= stored_low;
        held_high  <= stored_high;
      end
      if (held_pending && fields_valid) begin
        held_low  <= stored_low;
        held_high <= stored_high;
      end
      if (held_pending && (fields_valid || order_pop)) begin
        held_pending <= 1'b0;
      end
      if (planned) begin
        direct_beat <= 1'b0;
      end
      direct_fill <= 1'b0;
      if (direct_fill) begin
        req          <= req_now;
        beat_address <= address_now;
      end
      if (planned) begin
        beat_index   <= beat_index + 9'd1;
        beat_address <= next_address;
        if (last_beat) begin
          req_valid <= 1'b0;
        end
      end
      if (load) begin
        req_valid    <= 1'b1;
        req_slot     <= offer_slot;
        req          <= offer_ticket;
        req_deadline <= offer_deadline;
        req_failed   <= 1'b0;
        beat_index   <= '0;
        beat_address <= offer_ticket.address;
      end

      // straight from the release, with the first tag decided as data
      if (direct_take) begin
        req_valid    <= 1'b1;
        req_slot     <= direct_slot;
        req          <= '0;
        req.id       <= direct_id;
        req_deadline <= direct_deadline;
        req_failed   <= 1'b0;
        beat_index   <= '0;
        tag_active   <= 1'b1;
        tag_mode     <= MODE_DATA;
        tag_resp     <= AXI_RESP_OKAY;
        tag_finish   <= 1'b1;
        tag_vendor   <= 1'b0;
        direct_fill  <= 1'b1;
        direct_beat  <= 1'b1;
        direct_held  <= direct_lines;
        held_pending <= 1'b1;
      end

      if (load || direct_take || planned) begin
        cur_waited <= 1'b0;
      end else if (cur_valid && fields_valid) begin
        cur_waited <= 1'b1;
      end

      // piece tags, the first one loaded with the request when already taken
      if (direct_take) begin
        piece_index <= '0;
        cur_valid   <= 1'b1;
        cur_phantom <= 1'b0;
        look_valid  <= 1'b0;
      end else if (load) begin
        piece_index <= '0;
        cur_valid   <= offer_first_valid;
        cur_phantom <= offer_first_phantom;
        look_valid  <= 1'b0;
      end else if (order_pop) begin
        piece_index <= piece_index + 9'd1;
        look_valid  <= 1'b0;
        if (look_valid) begin
          cur_valid   <= 1'b1;
          cur_phantom <= look_phantom;
        end else begin
          cur_valid   <= next_taken;
          cur_phantom <= piece_index + 9'd1 >= busy_real;
        end
      end else if (req_valid && !cur_valid && piece_index < busy_taken) begin
        cur_valid   <= 1'b1;
        cur_phantom <= piece_index >= busy_real;
      end else if (req_valid && cur_valid && !look_valid && next_taken) begin
        look_valid   <= 1'b1;
        look_phantom <= piece_index + 9'd1 >= busy_real;
        look_tag     <= link_to;
      end
    end
  end

  // tag of the current piece
  // Without a look tag a pop follows the link of the current tag at once, so a
  // read of one-beat pieces moves on in every cycle. Without a next piece the
  // old tag is kept, because its link is the one to follow later.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_tag <= '0;
    end else if (direct_take) begin
      cur_tag <= direct_tag;
    end else if (load) begin
      cur_tag <= offer_first_tag;
    end else if (order_pop) begin
      if (look_valid) begin
        cur_tag <= look_tag;
      end else if (next_taken) begin
        cur_tag <= link_to;
      end
    end else if (req_valid && !cur_valid && piece_index < busy_taken) begin
      cur_tag <= (piece_index == '0) ? busy_first_tag : link_to;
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

  // a current tag is named to the table before it is used
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      !cur_valid && req_valid && piece_index < busy_taken && !load && !order_pop && !direct_take |=>
      cur_valid && fields_valid);

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) cur_asked |-> fields_valid);

  // a piece that moves on with its answer in hand passes one to the next piece
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      order_pop && !last_beat && ahead && (look_valid || next_taken) |=> cur_valid && fields_valid);

  // a direct load finds the planner free, and its first beat leaves in the next cycle
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      direct_take |-> !req_valid || !started);

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      direct_fill |-> can_plan && plan_push && ring_read.valid && req_now.answer == ANSWER_TAGS);

  // the lines of a direct load are the ones the table gives for beat 0
  logic                      check_pending;
  logic                      check_half;
  logic [TAG_INDEX_BITS-1:0] check_tag;
  logic                      check_valid;
  logic                      check_at;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_pending <= 1'b0;
      check_half    <= 1'b0;
      check_tag     <= '0;
    end else begin
      check_pending <= direct_fill;
      if (direct_fill) begin
        check_half <= address_now[6];
        check_tag  <= cur_tag;
      end
    end
  end

  assign check_valid = (direct_fill && fields_valid) ||
                       (check_pending && query_valid && queried_tag == check_tag);
  assign check_at = direct_fill ? address_now[6] : check_half;

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) check_valid |-> ring_lines(
      check_at, 13'(stored.base0), 13'(stored.base1), stored.split, stored.first_dw, stored.length, LINE_MASK
  ) == direct_held);

  // the short line arithmetic agrees with ring_lines
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      stored_low == ring_lines(
      1'b0,
      13'(stored.base0),
      13'(stored.base1),
      stored.split,
      stored.first_dw,
      stored.length,
      LINE_MASK
  ) && stored_high == ring_lines(
      1'b1,
      13'(stored.base0),
      13'(stored.base1),
      stored.split,
      stored.first_dw,
      stored.length,
      LINE_MASK
  ));

  // ring lines stay inside the configured ring
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      ring_read.valid |-> (ring_read.line & ~LINE_MASK) == '0);

  // the ring read is a planned data beat
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      ring_go == (can_plan && req_now.answer == ANSWER_TAGS && mode == MODE_DATA));

  // The expiry compare takes the sign of now less the deadline, so an expiry
  // must hold until the request leaves.
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      req_valid && req_expired && !load && !direct_take && !(planned && last_beat) |=> req_expired);

  // a walked piece never reaches the table
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      busy_walked && cur_valid && !tag_active |-> !timeout_valid && !pass_valid && !ring_issue);
`endif

endmodule
