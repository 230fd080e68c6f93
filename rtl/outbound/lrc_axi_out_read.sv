// Outbound read path: AR pacing, window decode, ECAM decode and 128-byte read pieces.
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
    input  logic                              abandon,
    // tags and tickets
    input  logic                              rd_tag_valid,
    input  logic         [TAG_INDEX_BITS-1:0] rd_tag,
    input  logic                              np_tag_valid,
    input  logic         [TAG_INDEX_BITS-1:0] np_tag,
    input  logic                              take_ready,
    output logic                              take_valid,
    output logic                              take_np,
    output logic                              take_phantom,
    output tag_info_t                         take_info,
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
  // AR REGISTER AND PACING
  // ===========================================================================
  logic               ar_held;
  logic [ID_BITS-1:0] ar_id;
  logic [       63:0] ar_address;
  logic [        7:0] ar_len;
  logic [        2:0] ar_size;
  logic [        1:0] ar_burst;
  logic [       31:0] ar_time;
  logic               ar_advance;
  logic [        8:0] since_accept;  // saturates at 256
  logic               pace_ok;
  logic               ar_take;

  assign pace_ok  = since_accept >= ({1'b0, s_axi_req.ar.len} + 9'd1);
  assign ar_ready = rst_n && (!ar_held || ar_advance) && pace_ok;
  assign ar_take  = s_axi_req.ar_valid && ar_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_held      <= 1'b0;
      since_accept <= 9'd256;
    end else begin
      if (ar_take) begin
        ar_held <= 1'b1;
      end else if (ar_advance) begin
        ar_held <= 1'b0;
      end
      if (ar_take) begin
        since_accept <= 9'd1;
      end else if (since_accept != 9'd256) begin
        since_accept <= since_accept + 9'd1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ar_take) begin
      ar_id      <= ID_BITS'(s_axi_req.ar.id);
      ar_address <= s_axi_req.ar.addr;
      ar_len     <= s_axi_req.ar.len;
      ar_size    <= s_axi_req.ar.size;
      ar_burst   <= s_axi_req.ar.burst;
      ar_time    <= now;
    end
  end

  // ===========================================================================
  // WINDOW DECODE
  // ===========================================================================
  logic                                 window_hit;
  window_kind_e                         window_kind;
  logic         [NUM_WINDOWS-1:0]       window_select;
  logic         [NUM_WINDOWS-1:0][51:0] offset_page;

  lrc_axi_out_window u_window (
      .clk        (clk),
      .rst_n      (rst_n),
      .settings   (settings),
      .address    (ar_address),
      .hit        (window_hit),
      .kind       (window_kind),
      .select     (window_select),
      .offset_page(offset_page)
  );

  logic                           gen_valid;
  logic                           gen_pop;
  logic         [    ID_BITS-1:0] gen_id;
  logic         [           63:0] gen_address;
  logic         [            8:0] gen_beats;
  logic         [            2:0] gen_size;
  logic         [            1:0] gen_burst;
  logic         [           31:0] gen_time;
  logic                           gen_hit;
  window_kind_e                   gen_kind;
  logic         [NUM_WINDOWS-1:0] gen_select;

  assign ar_advance = ar_held && (!gen_valid || gen_pop);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gen_valid <= 1'b0;
    end else if (ar_advance) begin
      gen_valid <= 1'b1;
    end else if (gen_pop) begin
      gen_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (ar_advance) begin
      gen_id      <= ar_id;
      gen_address <= ar_address;
      gen_beats   <= {1'b0, ar_len} + 9'd1;
      gen_size    <= ar_size;
      gen_burst   <= ar_burst;
      gen_time    <= ar_time;
      gen_hit     <= window_hit;
      gen_kind    <= window_kind;
      gen_select  <= window_select;
    end
  end

  // ===========================================================================
  // TRANSLATION AND ROUTE
  // ===========================================================================
  logic   [51:0] page_offset;
  logic   [51:0] page;
  // verilator lint_off UNUSEDSIGNAL
  // Only the page offset and the ECAM fields are read.
  logic   [63:0] translated;
  // verilator lint_on UNUSEDSIGNAL
  logic   [ 7:0] ecam_bus;
  logic   [ 4:0] ecam_device;
  logic   [ 2:0] ecam_function;
  logic          one_dw;
  route_e        route;
  logic          cfg_type1;

  always_comb begin
    page_offset = '0;
    for (int i = 0; i < NUM_WINDOWS; i++) begin
      if (gen_select[i]) begin
        page_offset = offset_page[i];
      end
    end
  end

  assign page = gen_address[63:12] + page_offset;
  assign translated = {page, gen_address[11:0]};
  assign ecam_bus = translated[27:20];
  assign ecam_device = translated[19:15];
  assign ecam_function = translated[14:12];
  assign one_dw        = gen_beats == 9'd1 && gen_size <= 3'd2 &&
                         ({1'b0, gen_address[1:0]} + (3'd1 << gen_size)) <= 3'd4;
  assign cfg_type1 = ecam_bus != settings.secondary_bus;

  always_comb begin
    route = ROUTE_MISS;
    if (drain.drain) begin
      route = ROUTE_SLVERR;
    end else if (!gen_hit) begin
      route = ROUTE_MISS;
    end else if (gen_kind == WIN_MEM) begin
      route = ROUTE_MEM;
    end else if (!one_dw) begin
      route = ROUTE_SLVERR;
    end else if (gen_kind == WIN_IO) begin
      route = ROUTE_NP;
    end else if (ecam_bus == settings.primary_bus) begin
      route = (ecam_device == '0 && ecam_function == '0) ? ROUTE_LOCAL : ROUTE_ABSENT;
    end else if (ecam_bus == settings.secondary_bus) begin
      route = (ecam_device == '0) ? ROUTE_NP : ROUTE_ABSENT;
    end else if (ecam_bus > settings.secondary_bus && ecam_bus <= settings.subordinate_bus) begin
      route = ROUTE_NP;
    end else begin
      route = ROUTE_ABSENT;
    end
  end

  // ===========================================================================
  // PIECE GENERATOR
  // ===========================================================================
  logic        started;  // pieces of this AR already taken
  logic        phantom_mode;  // drain arrived halfway through the AR
  logic [11:0] walk_address;
  logic [ 8:0] walk_left;
  logic [11:0] cur;
  logic [ 8:0] left;
  logic [12:0] beat_bytes;
  logic [12:0] aligned_cur;
  logic [12:0] block_end;
  logic [12:0] wrap_size;
  logic [12:0] wrap_base;
  logic [12:0] wrap_end;
  logic [12:0] limit;
  logic [12:0] span_beats;
  logic [ 8:0] piece_beats;
  logic [12:0] piece_end;
  // verilator lint_off UNUSEDSIGNAL
  // The last byte stays inside the page.
  logic [12:0] piece_last;
  // verilator lint_on UNUSEDSIGNAL
  logic [11:0] next_cur;
  logic [ 5:0] piece_length;
  logic [ 3:0] first_mask;
  logic [ 3:0] last_mask;
  logic [ 3:0] first_be;
  logic [ 3:0] last_be;
  logic        last_piece;

  assign cur  = started ? walk_address : gen_address[11:0];
  assign left = started ? walk_left : gen_beats;

  always_comb begin
    beat_bytes  = 13'd1 << gen_size;
    aligned_cur = {1'b0, cur} & ~(beat_bytes - 13'd1);
    block_end   = {1'b0, cur[11:7], 7'd0} + 13'd128;
    wrap_size   = 13'(gen_beats) << gen_size;
    wrap_base   = {1'b0, gen_address[11:0]} & ~(wrap_size - 13'd1);
    wrap_end    = wrap_base + wrap_size;
    limit       = block_end;
    if (gen_burst == AXI_BURST_WRAP && wrap_end < block_end) begin
      limit = wrap_end;
    end
    span_beats = (limit - aligned_cur) >> gen_size;
    if (gen_burst == AXI_BURST_FIXED) begin
      piece_beats = 9'd1;
    end else if (span_beats < 13'(left)) begin
      piece_beats = span_beats[8:0];
    end else begin
      piece_beats = left;
    end
    piece_end  = aligned_cur + (13'(piece_beats) << gen_size);
    piece_last = piece_end - 13'd1;
    if (gen_burst == AXI_BURST_FIXED) begin
      next_cur = cur;
    end else if (gen_burst == AXI_BURST_WRAP && piece_end == wrap_end) begin
      next_cur = wrap_base[11:0];
    end else begin
      next_cur = piece_end[11:0];
    end
    piece_length = 6'(piece_last[11:2] - {1'b0, cur[11:2]}) + 6'd1;
    first_mask   = 4'hF << cur[1:0];
    last_mask    = 4'hF >> (2'd3 - piece_last[1:0]);
    if (piece_length == 6'd1) begin
      first_be = first_mask & last_mask;
      last_be  = 4'h0;
    end else begin
      first_be = first_mask;
      last_be  = last_mask;
    end
    last_piece = piece_beats == left;
  end

  // ===========================================================================
  // ISSUE
  // ===========================================================================
  local_state_e                      local_state;
  logic         [              31:0] local_data;
  logic                              out_free;
  logic                              issue;
  logic                              tag_ok;
  logic         [TAG_INDEX_BITS-1:0] issue_tag;
  logic         [      TAG_BITS-1:0] wire_tag;
  tlp_hdr_t                          header;

  assign out_free     = !tlp_valid || tlp_ready;
  assign wants_np_tag = gen_valid && route == ROUTE_NP && !started;
  assign issue_tag    = (route == ROUTE_NP) ? np_tag : rd_tag;
  always_comb begin
    wire_tag                     = '0;
    wire_tag[TAG_INDEX_BITS-1:0] = issue_tag;
    wire_tag[8]                  = settings.ten_bit_tag_enable;
  end

  always_comb begin
    tag_ok = 1'b0;
    case (route)
      ROUTE_MEM: tag_ok = rd_tag_valid;
      ROUTE_NP:  tag_ok = np_tag_valid;
      default:   tag_ok = 1'b0;
    endcase
    if (phantom_mode) begin
      tag_ok = 1'b1;
    end
    tag_ok = tag_ok && take_ready;
  end

  always_comb begin
    header              = '0;
    header.requester_id = settings.requester_id;
    header.tag          = wire_tag;
    header.first_be     = first_be;
    header.last_be      = last_be;
    header.length       = 10'(piece_length);
    if (gen_kind == WIN_MEM) begin
      header.fmt_type = (page[51:20] == '0) ? FT_MRD32 : FT_MRD64;
      header.address  = {page, cur[11:2], 2'b00};
    end else if (gen_kind == WIN_IO) begin
      header.fmt_type = FT_IORD;
      header.address  = {32'h0, translated[31:2], 2'b00};
    end else begin
      header.fmt_type     = cfg_type1 ? FT_CFGRD1 : FT_CFGRD0;
      header.target_id    = {ecam_bus, ecam_device, ecam_function};
      header.cfg_register = translated[11:2];
    end
  end

  // The ticket leaves before the first piece, so the answer side holds the
  // request (and its deadline) even while no tag is free.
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
        gen_pop      = issue && (last_piece || route == ROUTE_NP);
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
    ticket.address    = gen_address[11:0];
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

  assign take_valid   = issue;
  assign take_np      = route == ROUTE_NP && !phantom_mode;
  assign take_phantom = phantom_mode;

  always_comb begin
    take_info               = '0;
    take_info.kind          = (route == ROUTE_NP) ? KIND_NP_READ : KIND_MEM_READ;
    take_info.is_config     = gen_kind == WIN_CFG;
    take_info.lower_address = cur[6:0];
    take_info.byte_count    = 8'(piece_end - {1'b0, cur});
    take_info.length        = piece_length;
    take_info.beats         = 8'(piece_beats);
    if (route == ROUTE_NP) begin
      take_info.byte_count = 8'd4;
      take_info.length     = 6'd1;
      take_info.beats      = 8'd1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started      <= 1'b0;
      ticket_sent  <= 1'b0;
      phantom_mode <= 1'b0;
      walk_address <= '0;
      walk_left    <= '0;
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
          started      <= 1'b1;
          walk_address <= next_cur;
          walk_left    <= left - piece_beats;
        end
        if ((ticket_sent || (ticket_valid && ticket_ready)) && (drain.drain || abandon)) begin
          phantom_mode <= 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // TLP REGISTER
  // ===========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tlp_valid <= 1'b0;
    end else if (issue && !phantom_mode) begin
      tlp_valid <= 1'b1;
    end else if (tlp_ready) begin
      tlp_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (issue && !phantom_mode) begin
      tlp.hdr  <= header;
      tlp.sop  <= 1'b1;
      tlp.eop  <= 1'b1;
      tlp.data <= '0;
      tlp.bad  <= 1'b0;
    end
  end

  // ===========================================================================
  // LOCAL CONFIGURATION ACCESS
  // ===========================================================================
  assign cfg_valid              = local_state == LOCAL_REQUEST;
  assign cfg_access.valid       = cfg_valid;
  assign cfg_access.write       = 1'b0;
  assign cfg_access.dw_index    = translated[11:2];
  assign cfg_access.byte_enable = first_be;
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

  assign busy = ar_held || gen_valid || tlp_valid;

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

  // pieces stay inside one 128-byte block
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      issue |-> piece_beats != '0 && (piece_end - {1'b0, cur}) <= 13'd128);

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      take_valid && !take_phantom && !take_np |-> rd_tag_valid);
`endif

endmodule
