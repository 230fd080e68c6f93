// Address decode of AR or AW: request register, window match, translation and ECAM route.
module lrc_axi_out_decode
  import lrc_pkg::*;
  import lrc_outbound_pkg::*;
#(
    parameter type axi_req_t = lrc_pkg::axi_req_t,
    parameter bit WRITE = 1'b0,  // decode AW, else AR
    parameter int unsigned LIMIT = 2  // requests held here, 1 or 2
) (
    input  logic               clk,
    input  logic               rst_n,
    input  settings_t          settings,
    input  logic        [31:0] now,
    // verilator lint_off UNUSEDSIGNAL
    // Only the address channel of this path is read.
    input  axi_req_t           s_axi_req,
    // verilator lint_on UNUSEDSIGNAL
    input  logic               request_valid,
    output logic               request_ready,
    // matched request with its translation and route
    output logic               decoded_valid,
    input  logic               decoded_ready,
    output decoded_t           decoded,
    output read_shape_t        shape,          // burst shape, AR only
    output logic               busy
);

  // ===========================================================================
  // REQUEST REGISTER
  // ===========================================================================
  command_t request;
  logic     head_valid;
  logic     head_advance;
  command_t head;

  always_comb begin
    request = '0;
    if (WRITE) begin
      request.id      = ID_BITS'(s_axi_req.aw.id);
      request.address = s_axi_req.aw.addr;
      request.len     = s_axi_req.aw.len;
      request.size    = s_axi_req.aw.size;
      request.burst   = s_axi_req.aw.burst;
    end else begin
      request.id      = ID_BITS'(s_axi_req.ar.id);
      request.address = s_axi_req.ar.addr;
      request.len     = s_axi_req.ar.len;
      request.size    = s_axi_req.ar.size;
      request.burst   = s_axi_req.ar.burst;
    end
    request.accepted = now;
  end

  // Two entries, so that the ready toward AXI is a flop and the next request
  // can be taken while the register moves on. A request here has no ticket
  // yet while its deadline already runs, so the requests held here and in the
  // match register are limited to LIMIT.
  logic           fifo_ready;
  logic           room;
  logic     [1:0] held;
  logic     [1:0] held_next;
  logic     [1:0] request_count;
  logic           request_take;
  logic           decoded_take;

  // verilator lint_off UNUSEDSIGNAL
  // The acceptance cycle of the copy is replaced by the handshake cycle.
  command_t       waiting;  // copy of the AR that waits on the port
  // verilator lint_on UNUSEDSIGNAL
  logic           waiting_valid;
  logic           waiting_take;

  assign request_ready = fifo_ready && room;
  assign request_take  = request_valid && request_ready;
  assign decoded_take  = decoded_valid && decoded_ready;

  always_comb begin
    held_next = held;
    if (request_take && !decoded_take) begin
      held_next = held + 2'd1;
    end else if (decoded_take && !request_take) begin
      held_next = held - 2'd1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held <= '0;
      room <= 1'b0;
    end else begin
      held <= held_next;
      room <= held_next < 2'(LIMIT);
    end
  end

  lrc_fifo #(
      .T    (command_t),
      .DEPTH(2)
  ) u_request (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (request_valid && room && !waiting_valid),
      .in_ready (fifo_ready),
      .in_data  (request),
      .out_valid(head_valid),
      .out_ready(head_advance),
      .out_data (head),
      .count    (request_count)
  );

  // ===========================================================================
  // WAITING COPY
  // ===========================================================================
  // An AR that is not taken in its first cycle on the port is copied here,
  // and AXI holds its fields until the handshake. When it is taken, it skips
  // the request register and goes from this copy to the match register in the
  // handshake cycle, so the cycle it waited for its pacing is given back. The
  // decode stage of AR holds one request, so it is empty at every handshake.
  command_t compare;  // request on which the window compare runs

  if (!WRITE) begin : g_waiting
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        waiting_valid <= 1'b0;
      end else begin
        waiting_valid <= s_axi_req.ar_valid && !request_take;
      end
    end

    always_ff @(posedge clk) begin
      if (s_axi_req.ar_valid) begin
        waiting <= request;
      end
    end

    // The select is a flop, so the handshake only enables the match register
    always_comb begin
      compare = head;
      if (!head_valid) begin
        compare          = waiting;
        compare.accepted = now;
      end
    end
  end else begin : g_no_waiting
    assign waiting_valid = 1'b0;
    assign waiting       = '0;
    assign compare       = head;
  end

  assign waiting_take = request_take && waiting_valid;

  // ===========================================================================
  // BURST RULES
  // ===========================================================================
  // Bursts outside the AXI4 limits get SLVERR and make no TLP. A FIXED read
  // takes a tag per beat and could otherwise wait for tags that only its own
  // answer frees.
  localparam logic [2:0] MAX_SIZE = 3'($clog2(BYTES_PER_BEAT));

  logic [15:0] incr_end;  // byte after the burst as INCR, from the page start
  logic        wrap_aligned;
  logic        burst_legal;

  always_comb begin
    incr_end = {4'd0, compare.address[11:0] & ~12'((13'd1 << compare.size) - 13'd1)} +
               (16'({1'b0, compare.len} + 9'd1) << compare.size);
    wrap_aligned = (compare.address[5:0] & 6'((7'd1 << compare.size) - 7'd1)) == '0;
    case (compare.burst)
      AXI_BURST_FIXED: burst_legal = compare.len < 8'd16;
      AXI_BURST_INCR:  burst_legal = incr_end <= 16'h1000;
      AXI_BURST_WRAP:  burst_legal = wrap_aligned && compare.len inside {8'd1, 8'd3, 8'd7, 8'd15};
      default:         burst_legal = 1'b0;
    endcase
    if (compare.size > MAX_SIZE) begin
      burst_legal = 1'b0;
    end
  end

  // ===========================================================================
  // WINDOW MATCH
  // ===========================================================================
  logic                                 window_hit;
  window_kind_e                         window_kind;
  logic         [NUM_WINDOWS-1:0]       window_select;
  logic         [NUM_WINDOWS-1:0][51:0] offset_page;

  lrc_axi_out_window u_window (
      .clk        (clk),
      .rst_n      (rst_n),
      .settings   (settings),
      .address    (compare.address),
      .hit        (window_hit),
      .kind       (window_kind),
      .select     (window_select),
      .offset_page(offset_page)
  );

  command_t                       match_command;
  logic                           match_hit;
  logic                           match_legal;
  window_kind_e                   match_kind;
  logic         [NUM_WINDOWS-1:0] match_select;

  logic                           match_free;
  logic                           match_load;
  assign match_free   = !decoded_valid || decoded_ready;
  assign head_advance = head_valid && match_free;
  assign match_load   = (head_valid || waiting_valid) && match_free;

  // A waiting AR is loaded every cycle while the stage is free and becomes
  // valid with its handshake, so the last load carries the handshake cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decoded_valid <= 1'b0;
    end else if (head_advance || waiting_take) begin
      decoded_valid <= 1'b1;
    end else if (decoded_ready) begin
      decoded_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (match_load) begin
      match_command <= compare;
      match_hit     <= window_hit;
      match_legal   <= burst_legal;
      match_kind    <= window_kind;
      match_select  <= window_select;
    end
  end

  // ===========================================================================
  // READ SHAPE
  // ===========================================================================
  // Worked out beside the window compare, so the first piece of an AR starts
  // from registers. AXI wrap lengths are powers of two, so the smaller of the
  // wrap region and the 128-byte block is a mask as well.
  if (!WRITE) begin : g_shape
    read_shape_t        compare_shape;
    logic        [12:0] wrap_size;
    logic        [11:0] wrap_mask;
    logic        [14:0] burst_bytes;
    logic        [11:0] start;

    always_comb begin
      wrap_size                = 13'({1'b0, compare.len} + 9'd1) << compare.size;
      wrap_mask                = 12'(wrap_size - 13'd1);
      burst_bytes              = 15'({1'b0, compare.len} + 9'd1) << compare.size;
      start                    = compare.address[11:0] & ~{5'd0, 7'((8'd1 << compare.size) - 8'd1)};
      compare_shape            = '0;
      compare_shape.size       = compare.size;
      compare_shape.fixed      = compare.burst == AXI_BURST_FIXED;
      compare_shape.wrap       = compare.burst == AXI_BURST_WRAP;
      compare_shape.size_mask  = 7'((8'd1 << compare.size) - 8'd1);
      compare_shape.wrap_base  = compare.address[11:0] & ~wrap_mask;
      compare_shape.wrap_last  = compare_shape.wrap_base | wrap_mask;
      compare_shape.start_last = start - 12'd1;
      compare_shape.end_mask   = 7'h7F;
      compare_shape.walk_last  = {3'd0, start} + burst_bytes - 15'd1;
      if (compare_shape.fixed) begin
        compare_shape.end_mask  = compare_shape.size_mask;
        compare_shape.walk_last = '1;
      end else if (compare_shape.wrap) begin
        if (wrap_size < 13'd128) begin
          compare_shape.end_mask = wrap_mask[6:0];
        end
        compare_shape.walk_last = (start == compare_shape.wrap_base) ? {3'd0, compare_shape.wrap_last} : '1;
      end
    end

    always_ff @(posedge clk) begin
      if (match_load) begin
        shape <= compare_shape;
      end
    end
  end else begin : g_no_shape
    assign shape = '0;
  end

  // ===========================================================================
  // TRANSLATION AND ROUTE
  // ===========================================================================
  logic   [51:0] page_offset;
  logic   [51:0] page;
  logic   [ 7:0] ecam_bus;
  logic   [ 4:0] ecam_device;
  logic   [ 2:0] ecam_function;
  logic          one_dw;
  route_e        route;

  always_comb begin
    page_offset = '0;
    for (int i = 0; i < NUM_WINDOWS; i++) begin
      if (match_select[i]) begin
        page_offset = offset_page[i];
      end
    end
  end

  assign page = match_command.address[63:12] + page_offset;
  assign ecam_bus = page[15:8];
  assign ecam_device = page[7:3];
  assign ecam_function = page[2:0];
  assign one_dw        = match_command.len == 8'd0 && match_command.size <= 3'd2 &&
                         ({1'b0, match_command.address[1:0]} + (3'd1 << match_command.size)) <= 3'd4;

  always_comb begin
    route = ROUTE_MISS;
    if (!match_hit) begin
      route = ROUTE_MISS;
    end else if (!match_legal) begin
      route = ROUTE_SLVERR;
    end else if (match_kind == WIN_MEM) begin
      route = ROUTE_MEM;
    end else if (!one_dw) begin
      route = ROUTE_SLVERR;
    end else if (match_kind == WIN_IO) begin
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

  always_comb begin
    decoded          = '0;
    decoded.command  = match_command;
    decoded.route    = route;
    decoded.kind     = match_kind;
    decoded.page     = page;
    decoded.above_4g = page[51:20] != '0;
    decoded.type1    = ecam_bus != settings.secondary_bus;
  end

  assign busy = head_valid || decoded_valid;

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

  // the count of held requests matches the two stages
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      held <= 2'(LIMIT) && held == request_count + 2'(decoded_valid));

  // a decoded request is held until taken
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      decoded_valid && !decoded_ready |=> decoded_valid && $stable(
      decoded.command
  ));

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) decoded_valid |-> $onehot0(
      match_select
  ) && (match_hit == (match_select != '0)));

  // a waiting AR is taken only into an empty stage, with the fields it waited with
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      waiting_take |-> !head_valid && !decoded_valid);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      waiting_take |-> waiting.id == request.id && waiting.address == request.address &&
      waiting.len == request.len && waiting.size == request.size && waiting.burst == request.burst);

  // only a hit makes a TLP or a local access
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      decoded_valid && decoded.route != ROUTE_MISS && decoded.route != ROUTE_SLVERR |-> match_hit);

  // a burst that makes TLPs keeps the AXI4 limits
  logic [63:0] decoded_start;  // address aligned to the beat size
  logic [63:0] decoded_end;  // byte after the burst as INCR

  assign decoded_start = decoded.command.address & ~((64'd1 << decoded.command.size) - 64'd1);
  assign decoded_end = decoded_start + ((64'(decoded.command.len) + 64'd1) << decoded.command.size);

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      decoded_valid && decoded.route == ROUTE_MEM |->
      decoded.command.size <= MAX_SIZE &&
      ((decoded.command.burst == AXI_BURST_FIXED) ? decoded.command.len <= 8'd15 :
      (decoded.command.burst == AXI_BURST_WRAP) ? decoded.command.len inside {8'd1, 8'd3, 8'd7, 8'd15} &&
      decoded_start == decoded.command.address :
      decoded.command.burst == AXI_BURST_INCR && (decoded_end - 64'd1) >> 12 == decoded.command.address >> 12));
`endif

endmodule
