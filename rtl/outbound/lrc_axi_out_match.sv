// Request register, window match and match register of the AR or AW decode.
module lrc_axi_out_match
  import lrc_pkg::*;
  import lrc_outbound_pkg::*;
#(
    parameter bit WRITE = 1'b0,  // decode AW, else AR
    parameter int unsigned LIMIT = 2  // requests held here, 1 or 2
) (
    input  logic                clk,
    input  logic                rst_n,
    input  settings_t           settings,
    // verilator lint_off UNUSEDSIGNAL
    // The AW stage has no waiting copy and reads neither.
    input  logic         [31:0] now,
    input  logic                address_valid,  // AR on the port
    // verilator lint_on UNUSEDSIGNAL
    input  command_t            request,
    input  logic                request_valid,
    output logic                request_ready,
    // matched request, translated, before the route
    output logic                matched_valid,
    input  logic                matched_ready,
    output command_t            matched,
    output logic                matched_hit,
    output logic                matched_legal,
    output window_kind_e        matched_kind,
    output logic         [51:0] matched_page,   // translated 4 KB page
    output read_shape_t         shape,          // burst shape, AR only
    output logic                busy
);

  // ===========================================================================
  // REQUEST REGISTER
  // ===========================================================================
  logic     head_valid;
  logic     head_advance;
  command_t head;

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
  logic           matched_take;

  // verilator lint_off UNUSEDSIGNAL
  // The acceptance cycle of the copy is replaced by the handshake cycle.
  command_t       waiting;  // copy of the AR that waits on the port
  // verilator lint_on UNUSEDSIGNAL
  logic           waiting_valid;
  logic           waiting_take;

  assign request_ready = fifo_ready && room;
  assign request_take  = request_valid && request_ready;
  assign matched_take  = matched_valid && matched_ready;

  always_comb begin
    held_next = held;
    if (request_take && !matched_take) begin
      held_next = held + 2'd1;
    end else if (matched_take && !request_take) begin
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
        waiting_valid <= address_valid && !request_take;
      end
    end

    always_ff @(posedge clk) begin
      if (address_valid) begin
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

  logic [NUM_WINDOWS-1:0] match_select;
  logic                   match_free;
  logic                   match_load;

  assign match_free   = !matched_valid || matched_ready;
  assign head_advance = head_valid && match_free;
  assign match_load   = (head_valid || waiting_valid) && match_free;

  // A waiting AR is loaded every cycle while the stage is free and becomes
  // valid with its handshake, so the last load carries the handshake cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      matched_valid <= 1'b0;
    end else if (head_advance || waiting_take) begin
      matched_valid <= 1'b1;
    end else if (matched_ready) begin
      matched_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (match_load) begin
      matched       <= compare;
      matched_hit   <= window_hit;
      matched_legal <= burst_legal;
      matched_kind  <= window_kind;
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
  // TRANSLATION
  // ===========================================================================
  logic [51:0] page_offset;

  always_comb begin
    page_offset = '0;
    for (int i = 0; i < NUM_WINDOWS; i++) begin
      if (match_select[i]) begin
        page_offset = offset_page[i];
      end
    end
  end

  assign matched_page = matched.address[63:12] + page_offset;
  assign busy         = head_valid || matched_valid;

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
      held <= 2'(LIMIT) && held == request_count + 2'(matched_valid));

  // a matched request is held until taken
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      matched_valid && !matched_ready |=> matched_valid && $stable(
      matched
  ));

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) matched_valid |-> $onehot0(
      match_select
  ) && (matched_hit == (match_select != '0)));

  // a waiting AR is taken only into an empty stage, with the fields it waited with
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      waiting_take |-> !head_valid && !matched_valid);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      waiting_take |-> waiting.id == request.id && waiting.address == request.address &&
      waiting.len == request.len && waiting.size == request.size && waiting.burst == request.burst);
`endif

endmodule
