// Outbound read path: AR pacing, shared decode stage and 128-byte read pieces.
module lrc_axi_out_read
  import lrc_pkg::*;
  import lrc_outbound_pkg::*;
#(
    parameter lrc_config_t CFG = LRC_DEFAULT_CONFIG,
    parameter type axi_req_t = lrc_pkg::axi_req_t,
    localparam int unsigned TAG_INDEX_BITS = $clog2(CFG.num_tags)
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  settings_t                         settings,
    // verilator lint_off UNUSEDSIGNAL
    // Only drain is read here, and only the channels of this path in s_axi_req.
    input  drain_t                            drain,
    input  logic         [              31:0] now,
    input  axi_req_t                          s_axi_req,
    // verilator lint_on UNUSEDSIGNAL
    output logic                              ar_ready,
    input  logic                              read_done,     // RLAST taken by the host
    input  logic                              abandon,
    // tags and tickets
    input  logic                              rd_tag_valid,
    input  logic         [TAG_INDEX_BITS-1:0] rd_tag,
    input  logic                              np_tag_valid,
    input  logic         [TAG_INDEX_BITS-1:0] np_tag,
    input  logic                              take_ready,
    input  logic                              park_take,     // the park takes a tag this cycle
    output logic                              take_valid,
    output logic                              take_np,
    output logic                              take_phantom,
    output tag_info_t                         take_info,
    output logic         [               8:0] next_pieces,   // reserved by the next cycle's piece
    output logic                              ticket_valid,
    input  logic                              ticket_ready,
    output read_ticket_t                      ticket,
    output logic                              wants_np_tag,
    // NP TLP toward the NP arbiter
    output logic                              tlp_valid,
    input  logic                              tlp_ready,
    output tlp_beat_t                         tlp,
    // local configuration access
    output logic                              cfg_valid,
    input  logic                              cfg_ready,
    output cfg_access_t                       cfg_access,
    input  cfg_answer_t                       cfg_answer,
    output logic                              busy
);

  typedef enum logic [1:0] {
    LOCAL_IDLE = 2'd0,
    LOCAL_REQUEST = 2'd1,
    LOCAL_WAIT = 2'd2,
    LOCAL_DONE = 2'd3
  } local_state_e;

  // ===========================================================================
  // PACING
  // ===========================================================================
  // An AR of L beats is taken only L + PACE_EXTRA or more cycles after the
  // previous one, unless no read is owed to the host. The decision is made one
  // cycle ahead from the AR that waits on the port, whose fields AXI keeps
  // stable, so ar_ready comes from flops. The flag is set ahead of any AR once
  // PACE_FULL cycles have passed or no read is owed, because every length fits
  // then. Otherwise an AR waits one cycle for its length, and the decode stage
  // takes that cycle back (see its waiting copy).
  localparam int unsigned PACE_EXTRA = 0;  // cycles added to every AR
  localparam int unsigned PACE_FULL = 256 + PACE_EXTRA;  // any length fits from here
  localparam int unsigned SINCE_BITS = $clog2(PACE_FULL + 1);
  localparam int unsigned OWED_BITS = 8;  // above the read slots of lrc_tag_tracker

  logic [SINCE_BITS-1:0] since_accept;  // saturates at PACE_FULL
  logic [SINCE_BITS-1:0] since_next;
  logic [SINCE_BITS-1:0] pace_need;  // AR on offer: its length less one, plus PACE_EXTRA
  logic [ OWED_BITS-1:0] reads_owed;  // ARs taken whose RLAST has not been taken
  logic                  none_owed_next;
  logic                  pace_ready;
  logic                  request_ready;
  logic                  ar_take;

  assign ar_ready  = request_ready && pace_ready;
  assign ar_take   = s_axi_req.ar_valid && ar_ready;
  assign pace_need = SINCE_BITS'(s_axi_req.ar.len) + SINCE_BITS'(PACE_EXTRA);

  always_comb begin
    since_next = since_accept;
    if (ar_take) begin
      since_next = SINCE_BITS'(1);
    end else if (since_accept != SINCE_BITS'(PACE_FULL)) begin
      since_next = since_accept + SINCE_BITS'(1);
    end
  end

  assign none_owed_next = !ar_take &&
      (reads_owed == '0 || (reads_owed == OWED_BITS'(1) && read_done));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_accept <= SINCE_BITS'(PACE_FULL);
      reads_owed   <= '0;
      pace_ready   <= 1'b0;
    end else begin
      since_accept <= since_next;
      if (ar_take && !read_done) begin
        reads_owed <= reads_owed + OWED_BITS'(1);
      end else if (read_done && !ar_take) begin
        reads_owed <= reads_owed - OWED_BITS'(1);
      end
      pace_ready <= since_next == SINCE_BITS'(PACE_FULL) || none_owed_next ||
                    (s_axi_req.ar_valid && !ar_take && since_next > pace_need);
    end
  end

  // ===========================================================================
  // AR DECODE
  // ===========================================================================
  logic        dec_valid;
  logic        dec_ready;
  decoded_t    dec;
  read_shape_t dec_shape;
  logic        decode_busy;

  lrc_axi_out_decode #(
      .axi_req_t(axi_req_t),
      .WRITE    (1'b0)
  ) u_decode (
      .clk          (clk),
      .rst_n        (rst_n),
      .settings     (settings),
      .now          (now),
      .s_axi_req    (s_axi_req),
      .request_valid(s_axi_req.ar_valid && pace_ready),
      .request_ready(request_ready),
      .decoded_valid(dec_valid),
      .decoded_ready(dec_ready),
      .decoded      (dec),
      .shape        (dec_shape),
      .busy         (decode_busy)
  );

  // ===========================================================================
  // READ COMMAND
  // ===========================================================================
  // Translation and route come registered from the decode stage, and the
  // first piece is worked out beside them, so the issue cycle only selects.
  logic                       gen_valid;
  logic                       gen_pop;
  logic                       gen_load;
  logic         [ID_BITS-1:0] gen_id;
  logic         [       11:0] gen_address;
  logic         [        8:0] gen_beats;
  logic         [        2:0] gen_size;
  logic         [        1:0] gen_burst;
  logic         [       31:0] gen_time;
  window_kind_e               gen_kind;
  route_e                     gen_route;
  logic         [       51:0] gen_page;
  logic                       gen_above_4g;
  tlp_hdr_t                   gen_np_header;
  read_shape_t                gen_shape;
  route_e                     route;

  assign dec_ready = !gen_valid || gen_pop;
  assign gen_load  = dec_valid && dec_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gen_valid <= 1'b0;
    end else if (gen_load) begin
      gen_valid <= 1'b1;
    end else if (gen_pop) begin
      gen_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (gen_load) begin
      gen_id        <= dec.command.id;
      gen_address   <= dec.command.address[11:0];
      gen_beats     <= {1'b0, dec.command.len} + 9'd1;
      gen_size      <= dec.command.size;
      gen_burst     <= dec.command.burst;
      gen_time      <= dec.command.accepted;
      gen_kind      <= dec.kind;
      gen_route     <= dec.route;
      gen_page      <= dec.page;
      gen_above_4g  <= dec.above_4g;
      gen_np_header <= np_header(dec, 1'b0, settings.requester_id);
      gen_shape     <= dec_shape;
    end
  end

  assign route = drain.drain ? ROUTE_SLVERR : gen_route;

  // ===========================================================================
  // PIECE REGISTER
  // ===========================================================================
  // The piece on offer is held in flops. While it waits for its tag and the
  // output, the piece after it is computed from its next address, and the
  // register moves on at the issue.
  logic        started;  // pieces of this AR already taken
  logic        phantom_mode;  // drain arrived halfway through the AR
  logic        issue;
  read_piece_t first_piece;
  read_piece_t next_piece;
  read_piece_t piece;

  logic [8:0] read_pieces;  // upper bound for the whole AR
  logic [8:0] dec_pieces;

  lrc_axi_out_piece u_first_piece (
      .address  (dec.command.address[11:0]),
      .left     ({1'b0, dec.command.len} + 9'd1),
      .walk_last(dec_shape.walk_last),
      .shape    (dec_shape),
      .piece    (first_piece)
  );

  lrc_axi_out_piece u_next_piece (
      .address  (piece.next_address),
      .left     (piece.next_left),
      .walk_last(piece.next_walk_last),
      .shape    (gen_shape),
      .piece    (next_piece)
  );

  always_ff @(posedge clk) begin
    if (gen_load) begin
      piece <= first_piece;
    end else if (issue) begin
      piece <= next_piece;
    end
  end

  // Pieces of the AR, counted by 128-byte blocks. A wrap that starts inside
  // a block visits it twice, so two are added, which may be one too many.
  always_comb begin
    if (dec_shape.fixed) begin
      dec_pieces = {1'b0, dec.command.len} + 9'd1;
    end else if (dec_shape.wrap) begin
      dec_pieces = 9'(dec_shape.wrap_last[11:7] - dec_shape.wrap_base[11:7]) + 9'd2;
    end else begin
      dec_pieces = 9'(dec_shape.walk_last[14:7] - {3'd0, dec.command.address[11:7]}) + 9'd1;
    end
  end

  always_ff @(posedge clk) begin
    if (gen_load) begin
      read_pieces <= dec_pieces;
    end
  end

  // ===========================================================================
  // ISSUE
  // ===========================================================================
  local_state_e                      local_state;
  logic         [              31:0] local_data;
  logic                              out_free;
  logic                              tlp_room;
  logic                              tag_ok;
  logic         [TAG_INDEX_BITS-1:0] issue_tag;
  logic         [      TAG_BITS-1:0] wire_tag;
  tlp_hdr_t                          header;

  assign out_free     = tlp_room;
  assign wants_np_tag = gen_valid && route == ROUTE_NP && !started;
  assign issue_tag    = (route == ROUTE_NP) ? np_tag : rd_tag;
  always_comb begin
    wire_tag                     = '0;
    wire_tag[TAG_INDEX_BITS-1:0] = issue_tag;
    wire_tag[8]                  = settings.ten_bit_tag_enable;
  end

  // lrc_tag_tracker records one tag take per cycle, so a piece waits while
  // the park head takes its tag
  always_comb begin
    tag_ok = 1'b0;
    case (route)
      ROUTE_MEM: tag_ok = rd_tag_valid;
      ROUTE_NP:  tag_ok = np_tag_valid;
      default:   tag_ok = 1'b0;
    endcase
    if (phantom_mode) begin
      tag_ok = 1'b1;
    end else if (park_take) begin
      tag_ok = 1'b0;
    end
    tag_ok = tag_ok && take_ready;
  end

  always_comb begin
    if (gen_kind == WIN_MEM) begin
      header              = '0;
      header.requester_id = settings.requester_id;
      header.fmt_type     = gen_above_4g ? FT_MRD64 : FT_MRD32;
      header.address      = {gen_page, piece.address[11:2], 2'b00};
      header.length       = 10'(piece.length);
      header.last_be      = piece.last_be;
    end else begin
      header = gen_np_header;
    end
    header.tag      = wire_tag;
    header.first_be = piece.first_be;
  end

  // The ticket leaves before the first piece, so the answer side holds the
  // request (and its deadline) even while no tag is free. It never leaves
  // earlier than that cycle, and the next ticket waits for the last piece,
  // because lrc_tag_tracker counts every piece for the latest ticket and
  // starts an answer at the release only when its first piece is known.
  logic ticket_sent;
  logic tlp_route;

  assign tlp_route = ticket_sent || route == ROUTE_MEM || route == ROUTE_NP;

  always_comb begin
    issue        = 1'b0;
    gen_pop      = 1'b0;
    ticket_valid = 1'b0;
    if (gen_valid) begin
      if (tlp_route) begin
        ticket_valid = !ticket_sent;
        issue        = tag_ok && (phantom_mode || out_free) && (ticket_sent || ticket_ready);
        gen_pop      = issue && (piece.last || route == ROUTE_NP);
      end else if (route == ROUTE_LOCAL) begin
        ticket_valid = local_state == LOCAL_DONE;
        gen_pop      = ticket_valid && ticket_ready;
      end else begin
        ticket_valid = 1'b1;
        gen_pop      = ticket_ready;
      end
    end
  end

  always_comb begin
    ticket            = '0;
    ticket.id         = gen_id;
    ticket.beats      = gen_beats;
    ticket.size       = gen_size;
    ticket.burst      = gen_burst;
    ticket.address    = gen_address;
    ticket.local_data = local_data;
    ticket.accepted   = gen_time;
    case (route)
      ROUTE_MISS:   ticket.answer = ANSWER_DECERR;
      ROUTE_LOCAL:  ticket.answer = ANSWER_LOCAL;
      ROUTE_ABSENT: ticket.answer = ANSWER_ALL_ONES;
      ROUTE_SLVERR: ticket.answer = ANSWER_SLVERR;
      default:      ticket.answer = ANSWER_TAGS;
    endcase
  end

  // The pieces that the next cycle's piece must reserve, zero unless it is
  // the first of its read. lrc_tag_tracker registers its room compare from
  // this, so its offer reads only flops.
  logic started_next;

  always_comb begin
    started_next = started;
    if (gen_pop) begin
      started_next = 1'b0;
    end else if (issue) begin
      started_next = 1'b1;
    end
  end

  assign next_pieces  = started_next ? 9'd0 : gen_load ? dec_pieces : read_pieces;

  assign take_valid   = issue;
  assign take_np      = route == ROUTE_NP && !phantom_mode;
  assign take_phantom = phantom_mode;

  always_comb begin
    take_info               = '0;
    take_info.kind          = (route == ROUTE_NP) ? KIND_NP_READ : KIND_MEM_READ;
    take_info.is_config     = gen_kind == WIN_CFG;
    take_info.lower_address = piece.address[6:0];
    take_info.byte_count    = piece.byte_count;
    take_info.length        = piece.length;
    take_info.beats         = piece.beats;
    take_info.first_piece   = !started;
    take_info.last_piece    = piece.last;
    take_info.read_pieces   = read_pieces;
    if (route == ROUTE_NP) begin
      take_info.byte_count = 8'd4;
      take_info.length     = 6'd1;
      take_info.beats      = 8'd1;
      take_info.vendor_id  = gen_kind == WIN_CFG && gen_address[11:2] == '0 &&
                             piece.first_be[1:0] == 2'b11;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started      <= 1'b0;
      ticket_sent  <= 1'b0;
      phantom_mode <= 1'b0;
    end else begin
      if (gen_pop) begin
        started      <= 1'b0;
        ticket_sent  <= 1'b0;
        phantom_mode <= 1'b0;
      end else begin
        if (ticket_valid && ticket_ready) begin
          ticket_sent <= 1'b1;
        end
        if (issue) begin
          started <= 1'b1;
        end
        if ((ticket_sent || (ticket_valid && ticket_ready)) && (drain.drain || abandon)) begin
          phantom_mode <= 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // TLP QUEUE
  // ===========================================================================
  // Two entries with a registered room flag, so the issue does not wait for
  // np_ready in the same cycle and no path runs from np_ready to the take.
  tlp_beat_t issued;

  always_comb begin
    issued      = '0;
    issued.hdr  = header;
    issued.sop  = 1'b1;
    issued.eop  = 1'b1;
    issued.data = '0;
    issued.bad  = 1'b0;
  end

  lrc_fifo #(
      .T    (tlp_beat_t),
      .DEPTH(2)
  ) u_tlp (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (issue && !phantom_mode),
      .in_ready (tlp_room),
      .in_data  (issued),
      .out_valid(tlp_valid),
      .out_ready(tlp_ready),
      .out_data (tlp),
      // verilator lint_off PINCONNECTEMPTY
      // the fill level is not needed
      .count    ()
      // verilator lint_on PINCONNECTEMPTY
  );

  // ===========================================================================
  // LOCAL CONFIGURATION ACCESS
  // ===========================================================================
  assign cfg_valid              = local_state == LOCAL_REQUEST;
  assign cfg_access.valid       = cfg_valid;
  assign cfg_access.write       = 1'b0;
  assign cfg_access.dw_index    = gen_address[11:2];
  assign cfg_access.byte_enable = piece.first_be;
  assign cfg_access.wdata       = '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      local_state <= LOCAL_IDLE;
      local_data  <= '0;
    end else begin
      case (local_state)
        LOCAL_IDLE: begin
          if (gen_valid && route == ROUTE_LOCAL) begin
            local_state <= LOCAL_REQUEST;
          end
        end
        LOCAL_REQUEST: begin
          if (cfg_ready) begin
            local_state <= LOCAL_WAIT;
          end
        end
        LOCAL_WAIT: begin
          if (cfg_answer.valid) begin
            local_state <= LOCAL_DONE;
            local_data  <= cfg_answer.rdata;
          end
        end
        default: begin
          if (gen_pop) begin
            local_state <= LOCAL_IDLE;
          end
        end
      endcase
    end
  end

  assign busy = decode_busy || gen_valid || tlp_valid;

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

  // NP TLP held until taken
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      tlp_valid && !tlp_ready |=> tlp_valid && $stable(
      tlp
  ));

  // AR fields held while waiting, which the pacing relies on
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      s_axi_req.ar_valid && !ar_ready |=> $stable(
      s_axi_req.ar
  ));

  // pacing: L beats at least L + PACE_EXTRA cycles after the previous AR,
  // unless no read is owed
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      ar_take |-> since_accept > pace_need || reads_owed == '0);

  // every RLAST belongs to an AR taken earlier, and the count never wraps
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      read_done |-> reads_owed != '0);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) ar_take |-> reads_owed != '1);

  // pieces stay inside one 128-byte block
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      issue |-> piece.beats != '0 && piece.byte_count != '0 && piece.byte_count <= 8'd128 &&
      9'(piece.address[6:0]) + 9'(piece.byte_count) <= 9'd128);

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      take_valid && !take_phantom && !take_np |-> rd_tag_valid);

  // the piece count of an AR is never exceeded
  logic [8:0] pieces_taken;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pieces_taken <= '0;
    end else if (gen_pop) begin
      pieces_taken <= '0;
    end else if (issue) begin
      pieces_taken <= pieces_taken + 9'd1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      issue && gen_route == ROUTE_MEM |-> pieces_taken < read_pieces);
`endif

endmodule
