// Read answer engine: read tickets per ID, tag data from the completion ring, AXI R.
module lrc_tag_read
  import lrc_pkg::*;
  import lrc_outbound_pkg::*;
#(
    parameter lrc_config_t CFG = LRC_DEFAULT_CONFIG,
    localparam int unsigned TAG_INDEX_BITS = $clog2(CFG.num_tags)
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
    // verilator lint_off UNUSEDSIGNAL
    // Status, EP, lower address and ring position are read.
    input  cpl_release_t                      release_info,     // with complete_valid
    // verilator lint_on UNUSEDSIGNAL
    // tag state, registered one cycle after query_tag
    output logic         [TAG_INDEX_BITS-1:0] query_tag,
    input  logic                              tag_complete,
    input  logic         [               2:0] tag_status,
    input  logic                              tag_is_config,
    input  logic                              tag_split,
    input  logic         [              12:0] tag_base0,
    input  logic         [              12:0] tag_base1,
    input  logic         [               4:0] tag_first_dw,
    input  logic         [               5:0] tag_length,
    output logic                              consume_valid,
    output logic         [TAG_INDEX_BITS-1:0] consume_tag,
    output logic                              timeout_valid,
    output logic         [TAG_INDEX_BITS-1:0] timeout_tag,
    output logic                              timeout_event,
    output logic                              abandon,
    // completion ring
    output line_read_t                        ring_read,
    input  logic                              ring_read_ready,
    input  line_data_t                        ring_data,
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

  typedef enum logic [1:0] {
    SOURCE_RING  = 2'd0,
    SOURCE_ONES  = 2'd1,
    SOURCE_LOCAL = 2'd2
  } source_e;

  typedef struct packed {
    axi_id_t                   id;
    logic                      last;
    logic [1:0]                resp;
    source_e                   source;
    logic                      two_lines;
    logic [4:0]                shift;
    logic [31:0]               local_data;
    logic                      finish;
    logic [TAG_INDEX_BITS-1:0] tag;
  } plan_t;

  typedef struct packed {
    axi_id_t    id;
    beat_t      data;
    logic [1:0] resp;
    logic       last;
  } r_beat_t;

  // ===========================================================================
  // TICKET SLOTS
  // ===========================================================================
  logic                              offer_valid;
  logic                              offer_ready;
  logic         [     SLOT_BITS-1:0] offer_slot;
  read_ticket_t                      offer_ticket;
  logic         [              31:0] offer_deadline;
  logic                              offer_expired;
  logic                              offer_first_valid;
  logic                              offer_first_phantom;
  logic         [TAG_INDEX_BITS-1:0] offer_first_tag;
  logic                              busy_ready;
  logic                              busy_all_taken;
  logic         [               8:0] busy_taken;
  logic         [               8:0] busy_real;
  logic         [TAG_INDEX_BITS-1:0] busy_first_tag;
  logic         [TAG_INDEX_BITS-1:0] link_to;
  logic                              slots_empty;
  logic                              req_valid;
  logic         [     SLOT_BITS-1:0] req_slot;
  logic                              planned;
  logic                              last_beat;
  logic                              order_pop;
  logic                              cur_valid;  // tag of the current piece known
  logic                              cur_phantom;
  logic         [TAG_INDEX_BITS-1:0] cur_tag;
  logic                              look_valid;  // tag of the next piece known
  logic                              look_phantom;
  logic         [TAG_INDEX_BITS-1:0] look_tag;
  logic         [               8:0] piece_index;
  logic                              tag_active;
  logic                              second_pending;
  logic                              pass_valid;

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
      .offer_valid        (offer_valid),
      .offer_ready        (offer_ready),
      .offer_slot         (offer_slot),
      .offer_ticket       (offer_ticket),
      .offer_deadline     (offer_deadline),
      .offer_expired      (offer_expired),
      .offer_first_valid  (offer_first_valid),
      .offer_first_phantom(offer_first_phantom),
      .offer_first_tag    (offer_first_tag),
      .busy_valid         (req_valid),
      .busy_slot          (req_slot),
      .busy_ready         (busy_ready),
      .busy_all_taken     (busy_all_taken),
      .busy_taken         (busy_taken),
      .busy_real          (busy_real),
      .busy_first_tag     (busy_first_tag),
      .link_from          (cur_tag),
      .link_to            (link_to),
      .pass_valid         (pass_valid),
      .pass_tag           (cur_tag),
      .retire_valid       (planned && last_beat),
      .retire_slot        (req_slot),
      .empty              (slots_empty)
  );

  // ===========================================================================
  // CURRENT REQUEST
  // ===========================================================================
  // verilator lint_off UNUSEDSIGNAL
  // The acceptance time is spent in the deadline.
  read_ticket_t        req;
  // verilator lint_on UNUSEDSIGNAL
  logic         [31:0] req_deadline;
  logic                req_expired;
  logic                req_failed;  // timed out or drained, the rest is SLVERR
  logic                req_reported;
  logic         [ 8:0] beat_index;
  logic         [11:0] beat_address;
  logic         [11:0] next_address;
  logic         [12:0] beat_bytes;
  logic         [12:0] wrap_size;
  logic         [12:0] wrap_base;
  logic                tag_boundary;
  logic                load;
  logic                started;
  logic                parked_ready;
  logic                switch_req;
  logic                go;
  logic                fast;  // the release completes the waiting tag
  logic                fast_second;
  logic         [12:0] fast_base;

  // A request that is not ready yet waits in the planner, so that its first
  // beat follows the release at once. It gives way to a ready one until it
  // has started.
  assign last_beat    = beat_index == req.beats - 9'd1;
  assign started      = beat_index != '0 || tag_active || second_pending;
  assign parked_ready = busy_ready || req_expired || req_failed || drain.drain || fast;
  assign go           = started || parked_ready;
  assign switch_req   = req_valid && !started && !parked_ready && offer_ready;
  assign load         = offer_valid && (!req_valid || (planned && last_beat) || switch_req);

  always_comb begin
    beat_bytes   = 13'd1 << req.size;
    wrap_size    = 13'(req.beats) << req.size;
    wrap_base    = {1'b0, req.address} & ~(wrap_size - 13'd1);
    next_address = beat_address;
    tag_boundary = last_beat;
    if (req.burst == AXI_BURST_INCR) begin
      next_address = 12'(({1'b0, beat_address} & ~(beat_bytes - 13'd1)) + beat_bytes);
      tag_boundary = tag_boundary || next_address[11:7] != beat_address[11:7];
    end else if (req.burst == AXI_BURST_WRAP) begin
      next_address = 12'({1'b0, beat_address} + beat_bytes);
      if ({1'b0, next_address} == wrap_base + wrap_size) begin
        next_address = wrap_base[11:0];
        tag_boundary = 1'b1;
      end
      tag_boundary = tag_boundary || next_address[11:7] != beat_address[11:7];
    end else begin
      tag_boundary = 1'b1;
    end
  end

  // ===========================================================================
  // TAG DECISION
  // ===========================================================================
  typedef enum logic [1:0] {
    MODE_WAIT  = 2'd0,
    MODE_DATA  = 2'd1,
    MODE_ERROR = 2'd2
  } mode_e;

  mode_e                      tag_mode;
  logic  [               1:0] tag_resp;
  logic                       tag_finish;
  mode_e                      decide_mode;
  logic  [               1:0] decide_resp;
  logic                       decide_finish;
  logic                       decide_timeout;
  mode_e                      mode;
  logic  [               1:0] mode_resp;
  logic                       mode_finish;

  // The table registers its answers, so it is asked one cycle ahead: for the
  // tag about to become current, or for the next piece's tag once the current
  // one has started and its fields are held here. A tag that follows a
  // one-beat tag waits one cycle for its answer.
  logic                       query_valid;
  logic  [TAG_INDEX_BITS-1:0] queried_tag;
  logic                       fields_valid;

  always_comb begin
    if (load) begin
      query_tag = offer_first_tag;
    end else if (!cur_valid) begin
      query_tag = (piece_index == '0) ? busy_first_tag : link_to;
    end else if (tag_active && look_valid) begin
      query_tag = look_tag;
    end else begin
      query_tag = cur_tag;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      query_valid <= 1'b0;
      queried_tag <= '0;
    end else begin
      query_valid <= 1'b1;
      queried_tag <= query_tag;
    end
  end

  assign fields_valid = query_valid && queried_tag == cur_tag;

  // FIRST BEAT AT THE RELEASE
  // A one-piece request held in the planner starts its first beat in the
  // cycle the release completes its tag, instead of waiting a cycle for the
  // slot to turn ready. The ring line is taken from the release itself.

  assign fast_second = !tag_first_dw[4] && release_info.hdr.lower_address[6];
  assign fast_base = 13'(release_info.ring_pos) - (fast_second ? 13'd16 : 13'(tag_first_dw));
  assign fast = req_valid && !started && req.answer == ANSWER_TAGS && cur_valid && !cur_phantom &&
                fields_valid && !tag_complete && tag_status == CPL_SC && busy_all_taken && busy_taken == 9'd1 &&
                busy_real == 9'd1 && complete_valid && complete_tag == cur_tag &&
                release_info.hdr.cpl_status == CPL_SC && !release_info.hdr.ep && !req_expired &&
                !req_failed && !drain.drain;

  always_comb begin
    decide_mode    = MODE_WAIT;
    decide_resp    = AXI_RESP_OKAY;
    decide_finish  = 1'b0;
    decide_timeout = 1'b0;
    if (cur_valid) begin
      if (cur_phantom) begin
        decide_mode = MODE_ERROR;
        decide_resp = AXI_RESP_SLVERR;
      end else if (!fields_valid) begin
        decide_mode = MODE_WAIT;
      end else if (tag_complete) begin
        decide_finish = 1'b1;
        if (req_failed || drain.drain) begin
          decide_mode = MODE_ERROR;
          decide_resp = AXI_RESP_SLVERR;
        end else if (tag_status == CPL_SC) begin
          decide_mode = MODE_DATA;
        end else begin
          decide_mode = MODE_ERROR;
          decide_resp = (tag_is_config && (tag_status == CPL_UR || tag_status == CPL_CRS))
                        ? AXI_RESP_OKAY : AXI_RESP_SLVERR;
        end
      end else if (fast) begin
        decide_mode   = MODE_DATA;
        decide_finish = 1'b1;
      end else if (req_expired || req_failed || drain.drain) begin
        decide_mode    = MODE_ERROR;
        decide_resp    = AXI_RESP_SLVERR;
        decide_timeout = 1'b1;
      end
    end
  end

  assign mode        = tag_active ? tag_mode : decide_mode;
  assign mode_resp   = tag_active ? tag_resp : decide_resp;
  assign mode_finish = tag_active ? tag_finish : decide_finish;

  // ===========================================================================
  // RING LINES FOR A DATA BEAT
  // ===========================================================================
  typedef struct packed {
    logic [8:0] first_line;
    logic       two_lines;
    logic [4:0] shift;
  } lines_t;

  function automatic lines_t ring_lines(input logic half, input logic [12:0] base0,
                                        input logic [12:0] base1, input logic split,
                                        input logic [4:0] first_dw, input logic [5:0] length);
    lines_t        lines;
    logic   [12:0] q;
    logic   [ 5:0] last_dw;
    logic   [ 4:0] low_lane;
    logic   [ 4:0] high_lane;
    // verilator lint_off UNUSEDSIGNAL
    // Only the line number is compared.
    logic   [12:0] low_position;
    logic   [12:0] high_position;
    // verilator lint_on UNUSEDSIGNAL
    last_dw = 6'(first_dw) + length - 6'd1;
    if (half && split) begin
      q = base1 + 13'd16;
    end else begin
      q = base0 + (half ? 13'd16 : 13'd0);
    end
    if (!half) begin
      low_lane  = first_dw[4] ? 5'd0 : first_dw;
      high_lane = last_dw >= 6'd16 ? 5'd15 : last_dw[4:0];
    end else begin
      low_lane  = first_dw[4] ? {1'b0, first_dw[3:0]} : 5'd0;
      high_lane = 5'(last_dw - 6'd16);
    end
    low_position     = q + 13'(low_lane);
    high_position    = q + 13'(high_lane);
    lines.first_line = low_position[12:4];
    lines.two_lines  = high_position[12:4] != low_position[12:4];
    lines.shift      = q[4:0] - {lines.first_line[0], 4'd0};
    return lines;
  endfunction

  // The ring fields of a tag are held from its first beat on, because the
  // table is asked for the next tag meanwhile.
  typedef struct packed {
    logic [12:0] base0;
    logic [12:0] base1;
    logic        split;
    logic [4:0]  first_dw;
    logic [5:0]  length;
  } ring_fields_t;

  ring_fields_t       stored;
  ring_fields_t       fast_fields;
  ring_fields_t       held;
  lines_t             stored_lines;
  lines_t             fast_lines;
  lines_t             held_lines;
  logic         [8:0] first_line;
  logic               two_lines;
  logic         [4:0] shift;

  assign stored = '{
          base0: tag_base0,
          base1: tag_base1,
          split: tag_split,
          first_dw: tag_first_dw,
          length: tag_length
      };
  assign fast_fields = '{
          base0: fast_second ? tag_base0 : fast_base,
          base1: fast_base,
          split: fast_second,
          first_dw: tag_first_dw,
          length: tag_length
      };

  assign stored_lines = ring_lines(
      beat_address[6], stored.base0, stored.base1, stored.split, stored.first_dw, stored.length
  );
  assign fast_lines = ring_lines(
      beat_address[6],
      fast_fields.base0,
      fast_fields.base1,
      fast_fields.split,
      fast_fields.first_dw,
      fast_fields.length
  );
  assign held_lines = ring_lines(
      beat_address[6], held.base0, held.base1, held.split, held.first_dw, held.length
  );

  // The fast first beat of an unsplit tag starts at the release's first DW,
  // so its line is taken straight from the release position.
  always_comb begin
    if (tag_active) begin
      first_line = held_lines.first_line;
      two_lines  = held_lines.two_lines;
      shift      = held_lines.shift;
    end else if (fast) begin
      first_line = fast_second ? stored_lines.first_line : release_info.ring_pos[12:4];
      two_lines  = fast_lines.two_lines;
      shift      = fast_lines.shift;
    end else begin
      first_line = stored_lines.first_line;
      two_lines  = stored_lines.two_lines;
      shift      = stored_lines.shift;
    end
  end

  // ===========================================================================
  // PLANNER
  // ===========================================================================
  logic [$clog2(CREDITS+1)-1:0] credits;
  logic r_take;
  logic can_plan;
  logic ring_issue;
  plan_t plan;

  logic plan_push;

  // The second line of a beat is read on the credit taken by its first.
  assign can_plan = req_valid && go && (credits != '0 || second_pending) &&
                    (req.answer != ANSWER_TAGS || mode != MODE_WAIT);

  // A beat enters the flight queue with its first ring read, so its data
  // never arrives ahead of it even when the second read waits.
  always_comb begin
    ring_issue      = 1'b0;
    ring_read.valid = 1'b0;
    ring_read.line  = first_line;
    planned         = 1'b0;
    plan_push       = 1'b0;
    if (can_plan) begin
      if (req.answer == ANSWER_TAGS && mode == MODE_DATA) begin
        ring_read.valid = 1'b1;
        ring_read.line  = second_pending ? first_line + 9'd1 : first_line;
        ring_issue      = ring_read_ready;
        planned         = ring_read_ready && (second_pending || !two_lines);
        plan_push       = ring_read_ready && !second_pending;
      end else begin
        planned   = 1'b1;
        plan_push = 1'b1;
      end
    end
  end

  always_comb begin
    plan            = '0;
    plan.id         = req.id;
    plan.last       = last_beat;
    plan.local_data = req.local_data;
    plan.tag        = cur_tag;
    plan.two_lines  = two_lines;
    plan.shift      = shift;
    case (req.answer)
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
      end
    endcase
  end

  assign order_pop = planned && req.answer == ANSWER_TAGS && tag_boundary;

  // A tag stops counting for its request at its first beat. It can be freed
  // by a timeout there and taken again before the request passes it.
  assign pass_valid = !tag_active && req.answer == ANSWER_TAGS && (planned || ring_issue) &&
                      !cur_phantom;
  assign timeout_valid = can_plan && req.answer == ANSWER_TAGS && !tag_active && decide_timeout &&
                         !cur_phantom;
  assign timeout_tag = cur_tag;

  // An expired request whose remaining pieces never got a tag tells the
  // read path to finish it without TLPs, so its answer need not wait for tags.
  assign abandon = req_valid && req.answer == ANSWER_TAGS && !cur_valid &&
                   piece_index >= busy_taken && !busy_all_taken &&
                   (req_expired || req_failed || drain.drain);
  assign timeout_event = can_plan && req.answer == ANSWER_TAGS && !tag_active && cur_valid &&
                         (decide_timeout || cur_phantom) && req_expired && !req_reported &&
                         !drain.drain;

  // A bad ring line in a burst still being planned fails the rest of it,
  // so the planner reads no more ring lines for it.
  logic ring_fail;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid      <= 1'b0;
      req_failed     <= 1'b0;
      req_reported   <= 1'b0;
      req_expired    <= 1'b0;
      tag_active     <= 1'b0;
      second_pending <= 1'b0;
      beat_index     <= '0;
      beat_address   <= '0;
      req_slot       <= '0;
      piece_index    <= '0;
      cur_valid      <= 1'b0;
      cur_phantom    <= 1'b0;
      look_valid     <= 1'b0;
      look_phantom   <= 1'b0;
      look_tag       <= '0;
      req            <= '0;
      req_deadline   <= '0;
      tag_mode       <= MODE_WAIT;
      tag_resp       <= AXI_RESP_OKAY;
      tag_finish     <= 1'b0;
      held           <= '0;
    end else begin
      req_expired <= load ? offer_expired : req_valid && $signed(now - req_deadline) >= 0;
      if (ring_issue && two_lines && !second_pending) begin
        second_pending <= 1'b1;
      end else if (planned) begin
        second_pending <= 1'b0;
      end
      if (timeout_valid || ring_fail) begin
        req_failed <= 1'b1;
      end
      if (timeout_event) begin
        req_reported <= 1'b1;
      end
      if (planned && req.answer == ANSWER_TAGS && tag_boundary) begin
        tag_active <= 1'b0;
      end else if (!tag_active && req.answer == ANSWER_TAGS && (planned || ring_issue)) begin
        tag_active <= 1'b1;
        tag_mode   <= decide_mode;
        tag_resp   <= decide_resp;
        tag_finish <= decide_finish;
        held       <= fast ? fast_fields : stored;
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
        req_reported <= 1'b0;
        beat_index   <= '0;
        beat_address <= offer_ticket.address;
      end

      // piece tags, the first one loaded with the request when already taken
      if (load) begin
        piece_index <= '0;
        cur_valid   <= offer_first_valid;
        cur_phantom <= offer_first_phantom;
        look_valid  <= 1'b0;
      end else if (order_pop) begin
        piece_index <= piece_index + 9'd1;
        cur_valid   <= look_valid;
        cur_phantom <= look_phantom;
        look_valid  <= 1'b0;
      end else if (req_valid && !cur_valid && piece_index < busy_taken) begin
        cur_valid   <= 1'b1;
        cur_phantom <= piece_index >= busy_real;
      end else if (req_valid && cur_valid && !look_valid && piece_index + 9'd1 < busy_taken) begin
        look_valid   <= 1'b1;
        look_phantom <= piece_index + 9'd1 >= busy_real;
        look_tag     <= link_to;
      end
    end
  end

  // tag of the current piece
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_tag <= '0;
    end else if (load) begin
      cur_tag <= offer_first_tag;
    end else if (order_pop) begin
      if (look_valid) begin
        cur_tag <= look_tag;
      end
    end else if (req_valid && !cur_valid && piece_index < busy_taken) begin
      cur_tag <= (piece_index == '0) ? busy_first_tag : link_to;
    end
  end

  // ===========================================================================
  // IN FLIGHT
  // ===========================================================================
  plan_t flight_head;
  logic flight_valid;
  logic flight_pop;
  logic line_held;
  beat_t first_data;
  logic first_bad;
  logic lines_ready;
  logic ring_bad;
  beat_t window_low;
  beat_t window_high;
  r_beat_t assembled;

  lrc_fifo #(
      .T    (plan_t),
      .DEPTH(CREDITS)
  ) u_flight (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (plan_push),
      // verilator lint_off PINCONNECTEMPTY
      // the beat credits keep this queue from filling
      .in_ready (),
      // verilator lint_on PINCONNECTEMPTY
      .in_data  (plan),
      .out_valid(flight_valid),
      .out_ready(flight_pop),
      .out_data (flight_head),
      // verilator lint_off PINCONNECTEMPTY
      // the fill level is not needed
      .count    ()
      // verilator lint_on PINCONNECTEMPTY
  );

  always_comb begin
    lines_ready = 1'b1;
    window_low  = ring_data.data;
    window_high = ring_data.data;
    ring_bad    = ring_data.uncorrectable != '0;
    if (flight_head.source == SOURCE_RING) begin
      if (flight_head.two_lines) begin
        lines_ready = line_held && ring_data.valid;
        window_low  = first_data;
        ring_bad    = ring_bad || first_bad;
      end else begin
        lines_ready = ring_data.valid;
      end
    end
  end

  assign flight_pop = flight_valid && lines_ready;

  // BAD LINE IN A BURST
  // Beats of a burst leave in plan order, so a bad line fails every later
  // beat up to RLAST, whether it is in flight already or planned later.
  logic                         burst_bad;
  logic                         head_bad;
  logic                         last_in;
  logic                         last_out;
  logic [$clog2(CREDITS+1)-1:0] lasts_in_flight;

  assign head_bad  = flight_pop && flight_head.source == SOURCE_RING && ring_bad;
  assign last_in   = plan_push && plan.last;
  assign last_out  = flight_pop && flight_head.last;
  assign ring_fail = head_bad && !flight_head.last && lasts_in_flight == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_bad       <= 1'b0;
      lasts_in_flight <= '0;
    end else begin
      if (last_in && !last_out) begin
        lasts_in_flight <= lasts_in_flight + 1'b1;
      end else if (last_out && !last_in) begin
        lasts_in_flight <= lasts_in_flight - 1'b1;
      end
      if (last_out) begin
        burst_bad <= 1'b0;
      end else if (head_bad) begin
        burst_bad <= 1'b1;
      end
    end
  end

  always_comb begin
    logic [2*DW_PER_BEAT-1:0][31:0] window;
    window         = {window_high, window_low};
    assembled      = '0;
    assembled.id   = flight_head.id;
    assembled.last = flight_head.last;
    assembled.resp = flight_head.resp;
    case (flight_head.source)
      SOURCE_RING: begin
        for (int j = 0; j < DW_PER_BEAT; j++) begin
          assembled.data[32*j+:32] = window[5'(j)+flight_head.shift];
        end
        if (ring_bad) begin
          assembled.data = '1;
          assembled.resp = AXI_RESP_SLVERR;
        end
      end
      SOURCE_LOCAL: assembled.data = {DW_PER_BEAT{flight_head.local_data}};
      default: assembled.data = '1;
    endcase
    if (burst_bad) begin
      assembled.data = '1;
      assembled.resp = AXI_RESP_SLVERR;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_held <= 1'b0;
    end else if (flight_pop) begin
      line_held <= 1'b0;
    end else if (ring_data.valid && flight_valid && flight_head.source == SOURCE_RING &&
                 flight_head.two_lines) begin
      line_held <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (ring_data.valid && !line_held) begin
      first_data <= ring_data.data;
      first_bad  <= ring_data.uncorrectable != '0;
    end
  end

  assign consume_valid = flight_pop && flight_head.finish;
  assign consume_tag   = flight_head.tag;

  // ===========================================================================
  // R OUTPUT
  // ===========================================================================
  r_beat_t out_head;

  lrc_fifo #(
      .T    (r_beat_t),
      .DEPTH(CREDITS)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (flight_pop),
      // verilator lint_off PINCONNECTEMPTY
      // the beat credits keep this queue from filling
      .in_ready (),
      // verilator lint_on PINCONNECTEMPTY
      .in_data  (assembled),
      .out_valid(r_valid),
      .out_ready(r_ready),
      .out_data (out_head),
      // verilator lint_off PINCONNECTEMPTY
      // the fill level is not needed
      .count    ()
      // verilator lint_on PINCONNECTEMPTY
  );

  assign r_take = r_valid && r_ready;
  assign r_id   = out_head.id;
  assign r_data = out_head.data;
  assign r_resp = out_head.resp;
  assign r_last = out_head.last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credits <= ($clog2(CREDITS + 1))'(CREDITS);
    end else begin
      credits <= credits - ($clog2(CREDITS + 1))'(plan_push) + ($clog2(CREDITS + 1))'(r_take);
    end
  end

  assign idle = !req_valid && slots_empty && credits == ($clog2(CREDITS + 1))'(CREDITS);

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

  // ring data only arrives for the beat at the head
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      ring_data.valid |-> flight_valid && flight_head.source == SOURCE_RING);

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      r_valid && !r_ready |=> r_valid && $stable(
      out_head
  ));

  // no interleaving: a new ID only after RLAST
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      r_take && !r_last |=> !r_valid || r_id == $past(
      r_id
  ));

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) order_valid |-> order_ready);

  // the fast line is the one the stored bases give
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      fast && !fast_second |-> fast_lines.first_line == release_info.ring_pos[12:4]);

  // a current tag is named to the table before it is used
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      !cur_valid && req_valid && piece_index < busy_taken && !load && !order_pop |=>
      cur_valid && fields_valid);
`endif

endmodule
