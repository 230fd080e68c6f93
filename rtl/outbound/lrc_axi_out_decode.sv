// Address decode of AR or AW: the match stage, and the ECAM route of its matched request.
module lrc_axi_out_decode
  import lrc_pkg::*;
  import lrc_outbound_pkg::*;
#(
    parameter type axi_req_t = lrc_pkg::axi_req_t,
    parameter bit WRITE = 1'b0  // decode AW, else AR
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
  // REQUEST
  // ===========================================================================
  command_t request;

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

  // ===========================================================================
  // MATCH STAGE
  // ===========================================================================
  // The request register, the window compare and the match register sit in a
  // module without a type parameter, which the layout takes as a block. Route
  // and header fields are worked out here from its registers.
  command_t            match_command;
  logic                match_hit;
  logic                match_legal;
  window_kind_e        match_kind;
  logic         [51:0] page;

  if (!WRITE) begin : g_ar
    lrc_axi_out_ar_match u_match (
        .clk          (clk),
        .rst_n        (rst_n),
        .settings     (settings),
        .now          (now),
        .address_valid(s_axi_req.ar_valid),
        .request      (request),
        .request_valid(request_valid),
        .request_ready(request_ready),
        .matched_valid(decoded_valid),
        .matched_ready(decoded_ready),
        .matched      (match_command),
        .matched_hit  (match_hit),
        .matched_legal(match_legal),
        .matched_kind (match_kind),
        .matched_page (page),
        .shape        (shape),
        .busy         (busy)
    );
  end else begin : g_aw
    lrc_axi_out_aw_match u_match (
        .clk          (clk),
        .rst_n        (rst_n),
        .settings     (settings),
        .request      (request),
        .request_valid(request_valid),
        .request_ready(request_ready),
        .matched_valid(decoded_valid),
        .matched_ready(decoded_ready),
        .matched      (match_command),
        .matched_hit  (match_hit),
        .matched_legal(match_legal),
        .matched_kind (match_kind),
        .matched_page (page),
        .busy         (busy)
    );

    assign shape = '0;
  end

  // ===========================================================================
  // ROUTE
  // ===========================================================================
  logic   [ 7:0] ecam_bus;
  logic   [ 4:0] ecam_device;
  logic   [ 2:0] ecam_function;
  logic          one_dw;
  route_e        route;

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

  // only a hit makes a TLP or a local access
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      decoded_valid && decoded.route != ROUTE_MISS && decoded.route != ROUTE_SLVERR |-> match_hit);

  // a burst that makes TLPs keeps the AXI4 limits
  localparam logic [2:0] MAX_SIZE = 3'($clog2(BYTES_PER_BEAT));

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
