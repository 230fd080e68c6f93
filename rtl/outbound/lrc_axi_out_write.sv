// Outbound write path: AW decode, W chunks and posted write runs.
module lrc_axi_out_write
  import lrc_pkg::*;
  import lrc_outbound_pkg::*;
#(
    parameter type axi_req_t = lrc_pkg::axi_req_t
) (
    input  logic               clk,
    input  logic               rst_n,
    input  settings_t          settings,
    // verilator lint_off UNUSEDSIGNAL
    // Only drain is read here, and only the channels of this path in s_axi_req.
    input  drain_t             drain,
    input  logic        [31:0] now,
    input  axi_req_t           s_axi_req,
    // verilator lint_on UNUSEDSIGNAL
    output logic               aw_ready,
    output logic               w_ready,
    // tickets and completion of W
    output logic               ticket_valid,
    input  logic               ticket_ready,
    output axi_id_t            ticket_id,
    output logic        [31:0] ticket_time,
    output logic        [ 8:0] ticket_beats,
    output logic               done_valid,
    input  logic               done_ready,
    output write_done_t        done,
    // posted TLPs
    output logic               p_valid,
    input  logic               p_ready,
    output tlp_beat_t          p_tlp,
    // non-posted writes into the park
    output logic               park_push,
    input  logic               park_in_ready,
    output parked_t            park_entry,
    // local configuration access
    output logic               cfg_valid,
    input  logic               cfg_ready,
    output cfg_access_t        cfg_access,
    output logic               busy
);

  localparam int unsigned CHUNK_BEATS = 4;
  localparam int unsigned CHUNK_DW = CHUNK_BEATS * DW_PER_BEAT;
  localparam int unsigned POS_BITS = $clog2(CHUNK_DW);

  typedef enum logic [2:0] {
    ROUTE_MISS = 3'd0,
    ROUTE_MEM = 3'd1,
    ROUTE_NP = 3'd2,
    ROUTE_LOCAL = 3'd3,
    ROUTE_DROP = 3'd4,
    ROUTE_SLVERR = 3'd5
  } route_e;

  typedef struct packed {
    logic [BYTES_PER_BEAT-1:0][7:0] data;
    logic [BYTES_PER_BEAT-1:0]      strb;
  } chunk_beat_t;

  // ===========================================================================
  // AW REGISTER AND DECODE
  // ===========================================================================
  logic               aw_held;
  logic               aw_advance;
  logic [ID_BITS-1:0] aw_id;
  logic [       63:0] aw_address;
  logic [        7:0] aw_len;
  logic [        2:0] aw_size;
  logic [        1:0] aw_burst;
  logic [       31:0] aw_time;
  logic               aw_take;

  assign aw_ready = rst_n && (!aw_held || aw_advance);
  assign aw_take  = s_axi_req.aw_valid && aw_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_held <= 1'b0;
    end else if (aw_take) begin
      aw_held <= 1'b1;
    end else if (aw_advance) begin
      aw_held <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (aw_take) begin
      aw_id      <= ID_BITS'(s_axi_req.aw.id);
      aw_address <= s_axi_req.aw.addr;
      aw_len     <= s_axi_req.aw.len;
      aw_size    <= s_axi_req.aw.size;
      aw_burst   <= s_axi_req.aw.burst;
      aw_time    <= now;
    end
  end

  logic                                 window_hit;
  window_kind_e                         window_kind;
  logic         [NUM_WINDOWS-1:0]       window_select;
  logic         [NUM_WINDOWS-1:0][51:0] offset_page;

  lrc_axi_out_window u_window (
      .clk        (clk),
      .rst_n      (rst_n),
      .settings   (settings),
      .address    (aw_address),
      .hit        (window_hit),
      .kind       (window_kind),
      .select     (window_select),
      .offset_page(offset_page)
  );

  // decoded AW, waiting for translation and its ticket
  logic                           dec_valid;
  logic                           dec_advance;
  logic         [    ID_BITS-1:0] dec_id;
  logic         [           63:0] dec_address;
  logic         [            7:0] dec_len;
  logic         [            2:0] dec_size;
  logic         [            1:0] dec_burst;
  logic         [           31:0] dec_time;
  logic                           dec_hit;
  window_kind_e                   dec_kind;
  logic         [NUM_WINDOWS-1:0] dec_select;

  assign aw_advance = aw_held && (!dec_valid || dec_advance);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_valid <= 1'b0;
    end else if (aw_advance) begin
      dec_valid <= 1'b1;
    end else if (dec_advance) begin
      dec_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (aw_advance) begin
      dec_id      <= aw_id;
      dec_address <= aw_address;
      dec_len     <= aw_len;
      dec_size    <= aw_size;
      dec_burst   <= aw_burst;
      dec_time    <= aw_time;
      dec_hit     <= window_hit;
      dec_kind    <= window_kind;
      dec_select  <= window_select;
    end
  end

  // ===========================================================================
  // TRANSLATION AND ROUTE
  // ===========================================================================
  logic   [51:0] page_offset;
  logic   [51:0] dec_page;
  // verilator lint_off UNUSEDSIGNAL
  // Only the page offset and the ECAM fields are read.
  logic   [63:0] translated;
  // verilator lint_on UNUSEDSIGNAL
  logic   [ 7:0] ecam_bus;
  logic   [ 4:0] ecam_device;
  logic   [ 2:0] ecam_function;
  logic          one_dw;
  route_e        dec_route;

  always_comb begin
    page_offset = '0;
    for (int i = 0; i < NUM_WINDOWS; i++) begin
      if (dec_select[i]) begin
        page_offset = offset_page[i];
      end
    end
  end

  assign dec_page = dec_address[63:12] + page_offset;
  assign translated = {dec_page, dec_address[11:0]};
  assign ecam_bus = translated[27:20];
  assign ecam_device = translated[19:15];
  assign ecam_function = translated[14:12];
  assign one_dw        = dec_len == 8'd0 && dec_size <= 3'd2 &&
                         ({1'b0, dec_address[1:0]} + (3'd1 << dec_size)) <= 3'd4;

  always_comb begin
    dec_route = ROUTE_MISS;
    if (drain.drain) begin
      dec_route = ROUTE_SLVERR;
    end else if (!dec_hit) begin
      dec_route = ROUTE_MISS;
    end else if (dec_kind == WIN_MEM) begin
      dec_route = ROUTE_MEM;
    end else if (!one_dw) begin
      dec_route = ROUTE_SLVERR;
    end else if (dec_kind == WIN_IO) begin
      dec_route = ROUTE_NP;
    end else if (ecam_bus == settings.primary_bus) begin
      dec_route = (ecam_device == '0 && ecam_function == '0) ? ROUTE_LOCAL : ROUTE_DROP;
    end else if (ecam_bus == settings.secondary_bus) begin
      dec_route = (ecam_device == '0) ? ROUTE_NP : ROUTE_DROP;
    end else if (ecam_bus > settings.secondary_bus && ecam_bus <= settings.subordinate_bus) begin
      dec_route = ROUTE_NP;
    end else begin
      dec_route = ROUTE_DROP;
    end
  end

  // NP header, completed with the tag when the write leaves the park
  tlp_hdr_t np_header;

  always_comb begin
    np_header              = '0;
    np_header.requester_id = settings.requester_id;
    np_header.length       = 10'd1;
    if (dec_kind == WIN_IO) begin
      np_header.fmt_type = FT_IOWR;
      np_header.address  = {32'h0, translated[31:2], 2'b00};
    end else begin
      np_header.fmt_type     = (ecam_bus != settings.secondary_bus) ? FT_CFGWR1 : FT_CFGWR0;
      np_header.target_id    = {ecam_bus, ecam_device, ecam_function};
      np_header.cfg_register = translated[11:2];
    end
  end

  // ===========================================================================
  // ACTIVE COMMAND
  // ===========================================================================
  logic            cmd_valid;
  logic            cmd_finish;
  route_e          cmd_route;
  logic     [51:0] cmd_page;
  logic     [11:0] cmd_address;
  logic     [ 8:0] cmd_beats;
  logic     [ 2:0] cmd_size;
  logic     [ 1:0] cmd_burst;
  logic            cmd_merge;
  tlp_hdr_t        cmd_np_header;
  logic     [ 3:0] cmd_dw_lane;

  assign dec_advance  = dec_valid && (!cmd_valid || cmd_finish) && ticket_ready;
  assign ticket_valid = dec_valid && (!cmd_valid || cmd_finish);
  assign ticket_id    = dec_id;
  assign ticket_time  = dec_time;
  assign ticket_beats = {1'b0, dec_len} + 9'd1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_valid <= 1'b0;
    end else if (dec_advance) begin
      cmd_valid <= 1'b1;
    end else if (cmd_finish) begin
      cmd_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (dec_advance) begin
      cmd_route     <= dec_route;
      cmd_page      <= dec_page;
      cmd_address   <= dec_address[11:0];
      cmd_beats     <= {1'b0, dec_len} + 9'd1;
      cmd_size      <= dec_size;
      cmd_burst     <= dec_burst;
      cmd_merge     <= dec_burst == AXI_BURST_INCR && dec_size == 3'd6;
      cmd_np_header <= np_header;
      cmd_dw_lane   <= dec_address[5:2];
    end
  end

  // ===========================================================================
  // W BEATS INTO CHUNKS
  // ===========================================================================
  logic        [                      8:0] beat_count;
  logic        [                     11:0] beat_address;
  logic        [                     11:0] next_beat_address;
  logic        [                     12:0] beat_bytes;
  logic        [                     12:0] wrap_size;
  logic        [                     12:0] wrap_base;
  logic        [                      1:0] chunk_lines_log;
  logic                                    chunk_open;
  logic                                    w_take;
  logic                                    w_last;
  logic                                    chunk_end;
  logic                                    marker_needed;
  logic                                    marker_sent;
  logic                                    emit_loaded;

  // fill buffer
  logic                                    fill_valid;
  chunk_beat_t [          CHUNK_BEATS-1:0] fill_beat;
  logic        [$clog2(CHUNK_BEATS+1)-1:0] fill_count;
  logic        [                      5:0] fill_line;
  logic        [                     51:0] fill_page;
  logic                                    fill_last;
  logic                                    fill_marker;
  logic                                    fill_parked;
  logic        [                      1:0] fill_resp;

  // local and parked writes
  logic                                    local_pending;
  logic                                    local_done;
  logic        [                     31:0] w_dw;
  logic        [                      3:0] w_be;

  assign chunk_lines_log = (settings.max_payload == 3'd0) ? 2'd1 : 2'd2;
  assign w_last          = beat_count == cmd_beats - 9'd1;

  always_comb begin
    beat_bytes = 13'd1 << cmd_size;
    wrap_size = 13'(cmd_beats) << cmd_size;
    wrap_base = {1'b0, cmd_address} & ~(wrap_size - 13'd1);
    next_beat_address = beat_address;
    if (cmd_burst == AXI_BURST_INCR) begin
      next_beat_address = 12'(({1'b0, beat_address} & ~(beat_bytes - 13'd1)) + beat_bytes);
    end else if (cmd_burst == AXI_BURST_WRAP) begin
      next_beat_address = 12'({1'b0, beat_address} + beat_bytes);
      if ({1'b0, next_beat_address} == wrap_base + wrap_size) begin
        next_beat_address = wrap_base[11:0];
      end
    end
  end

  // A merged chunk ends at the aligned boundary of min(MPS, 256 bytes).
  always_comb begin
    chunk_end = 1'b1;
    if (cmd_merge && !w_last) begin
      chunk_end = (beat_address[7:6] & ((2'd1 << chunk_lines_log) - 2'd1))
                  == ((2'd1 << chunk_lines_log) - 2'd1) ? 1'b1 : 1'b0;
    end
  end

  assign w_dw = s_axi_req.w.data[32*cmd_dw_lane+:32];
  assign w_be = s_axi_req.w.strb[4*cmd_dw_lane+:4];

  // The fill buffer takes W while it is open; a finished chunk waits there
  // until the emitter has taken the previous one.
  assign chunk_open = cmd_valid && !fill_valid && !marker_sent;

  always_comb begin
    w_ready = 1'b0;
    if (chunk_open) begin
      case (cmd_route)
        ROUTE_NP:    w_ready = park_in_ready;
        ROUTE_LOCAL: w_ready = !local_pending && !local_done;
        default:     w_ready = 1'b1;
      endcase
    end
  end

  assign w_take    = s_axi_req.w_valid && w_ready;
  assign park_push = w_take && cmd_route == ROUTE_NP;
  assign marker_needed = cmd_route != ROUTE_MEM;

  always_comb begin
    park_entry              = '0;
    park_entry.hdr          = cmd_np_header;
    park_entry.hdr.first_be = w_be;
    park_entry.data         = w_dw;
  end

  // The command ends when its last beat (or its marker) moves to the fill buffer.
  assign cmd_finish = cmd_valid && !fill_valid &&
                      ((w_take && w_last && !marker_needed) ||
                       (marker_sent && (cmd_route != ROUTE_LOCAL || local_done)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_valid    <= 1'b0;
      fill_count    <= '0;
      beat_count    <= '0;
      beat_address  <= '0;
      marker_sent   <= 1'b0;
      local_pending <= 1'b0;
      local_done    <= 1'b0;
      fill_last     <= 1'b0;
      fill_marker   <= 1'b0;
      fill_parked   <= 1'b0;
      fill_resp     <= AXI_RESP_OKAY;
    end else begin
      if (emit_loaded) begin
        fill_valid <= 1'b0;
        fill_count <= '0;
      end
      if (dec_advance) begin
        beat_count   <= '0;
        beat_address <= dec_address[11:0];
        marker_sent  <= 1'b0;
        local_done   <= 1'b0;
      end else if (w_take) begin
        beat_count   <= beat_count + 9'd1;
        beat_address <= next_beat_address;
      end
      if (local_pending && cfg_ready) begin
        local_pending <= 1'b0;
        local_done    <= 1'b1;
      end
      if (w_take && cmd_route == ROUTE_LOCAL) begin
        local_pending <= 1'b1;
      end
      if (w_take && cmd_route == ROUTE_MEM) begin
        fill_count  <= fill_count + 1'b1;
        fill_marker <= 1'b0;
        fill_parked <= 1'b0;
        fill_resp   <= drain.drain ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
        fill_last   <= w_last;
        if (chunk_end) begin
          fill_valid <= 1'b1;
        end
      end
      // one marker per non-memory command carries its answer in order
      if (w_take && w_last && marker_needed) begin
        marker_sent <= 1'b1;
      end
      if (cmd_valid && marker_sent && (cmd_route != ROUTE_LOCAL || local_done) && !fill_valid) begin
        fill_valid  <= 1'b1;
        fill_marker <= 1'b1;
        fill_last   <= 1'b1;
        fill_parked <= cmd_route == ROUTE_NP;
        fill_count  <= '0;
        case (cmd_route)
          ROUTE_MISS:   fill_resp <= AXI_RESP_DECERR;
          ROUTE_SLVERR: fill_resp <= AXI_RESP_SLVERR;
          default:      fill_resp <= AXI_RESP_OKAY;
        endcase
      end
    end
  end

  always_ff @(posedge clk) begin
    if (w_take && cmd_route == ROUTE_MEM) begin
      if (fill_count == '0) begin
        fill_line <= beat_address[11:6];
        fill_page <= cmd_page;
        for (int b = 0; b < CHUNK_BEATS; b++) begin
          fill_beat[b].strb <= '0;
        end
      end
      fill_beat[fill_count[1:0]].data <= s_axi_req.w.data;
      fill_beat[fill_count[1:0]].strb <= drain.drain ? '0 : s_axi_req.w.strb;
    end
  end

  logic [ 9:0] local_register;
  logic [ 3:0] local_be;
  logic [31:0] local_wdata;

  assign cfg_valid              = local_pending;
  assign cfg_access.valid       = local_pending;
  assign cfg_access.write       = 1'b1;
  assign cfg_access.dw_index    = local_register;
  assign cfg_access.byte_enable = local_be;
  assign cfg_access.wdata       = local_wdata;

  always_ff @(posedge clk) begin
    if (w_take && cmd_route == ROUTE_LOCAL) begin
      local_register <= cmd_np_header.cfg_register;
      local_be       <= w_be;
      local_wdata    <= w_dw;
    end
  end

  // ===========================================================================
  // EMITTER
  // ===========================================================================
  logic                          emit_valid;
  logic     [CHUNK_DW-1:0][31:0] emit_dw;
  logic     [CHUNK_DW-1:0]       emit_nonzero;
  logic     [CHUNK_DW-1:0]       emit_full;
  logic     [CHUNK_DW-1:0]       emit_start_ok;
  logic     [CHUNK_DW-1:0]       emit_end_ok;
  logic     [CHUNK_DW-1:0][ 3:0] emit_be;
  logic     [         5:0]       emit_line;
  logic     [        51:0]       emit_page;
  logic                          emit_last;
  logic                          emit_marker;
  logic                          emit_parked;
  logic     [         1:0]       emit_resp;
  logic     [  POS_BITS:0]       emit_pos;  // next DW to look at, CHUNK_DW when done
  logic                          sending;
  logic     [POS_BITS-1:0]       run_start;
  logic     [POS_BITS-1:0]       run_end;
  logic     [POS_BITS-1:0]       run_beat;

  logic                          found;
  logic     [POS_BITS-1:0]       start_dw;
  logic     [POS_BITS-1:0]       end_dw;
  logic                          any_after;
  logic     [POS_BITS-1:0]       cur_start;
  logic     [POS_BITS-1:0]       cur_end;
  logic     [POS_BITS-1:0]       cur_base;
  logic                          cur_eop;
  logic                          emit_release;
  logic                          p_take;
  logic                          discard;
  tlp_hdr_t                      run_header;
  logic     [         9:0]       run_dw_address;

  assign emit_loaded = fill_valid && (!emit_valid || emit_release);
  assign discard     = drain.drain || emit_resp != AXI_RESP_OKAY;

  // run search from emit_pos
  always_comb begin
    found    = 1'b0;
    start_dw = '0;
    for (int i = CHUNK_DW - 1; i >= 0; i--) begin
      if (emit_nonzero[i] && (POS_BITS + 1)'(i) >= emit_pos) begin
        found    = 1'b1;
        start_dw = POS_BITS'(i);
      end
    end
    end_dw = start_dw;
    if (emit_start_ok[start_dw]) begin
      end_dw = POS_BITS'(CHUNK_DW - 1);
      for (int i = CHUNK_DW - 1; i >= 0; i--) begin
        if (POS_BITS'(i) > start_dw && !emit_full[i]) begin
          end_dw = emit_end_ok[i] ? POS_BITS'(i) : POS_BITS'(i - 1);
        end
      end
    end
  end

  assign cur_start = sending ? run_start : start_dw;
  assign cur_end   = sending ? run_end : end_dw;
  assign cur_base  = cur_start + (run_beat << 4);
  assign cur_eop   = (cur_end - cur_base) < POS_BITS'(DW_PER_BEAT);

  always_comb begin
    any_after = 1'b0;
    for (int i = 0; i < CHUNK_DW; i++) begin
      if (emit_nonzero[i] && POS_BITS'(i) > cur_end) begin
        any_after = 1'b1;
      end
    end
  end

  assign run_dw_address = {emit_line, 4'd0} + 10'(cur_start);

  always_comb begin
    run_header              = '0;
    run_header.fmt_type     = (emit_page[51:20] == '0) ? FT_MWR32 : FT_MWR64;
    run_header.requester_id = settings.requester_id;
    run_header.length       = 10'(cur_end - cur_start) + 10'd1;
    run_header.first_be     = emit_be[cur_start];
    run_header.last_be      = (cur_end == cur_start) ? 4'h0 : emit_be[cur_end];
    run_header.address      = {emit_page, run_dw_address, 2'b00};
  end

  assign p_valid = emit_valid && !emit_marker && found && !discard;
  assign p_take  = p_valid && p_ready;

  always_comb begin
    p_tlp     = '0;
    p_tlp.hdr = run_header;
    p_tlp.sop = !sending;
    p_tlp.eop = cur_eop;
    p_tlp.bad = 1'b0;
    for (int j = 0; j < DW_PER_BEAT; j++) begin
      p_tlp.data[32*j+:32] = emit_dw[cur_base+POS_BITS'(j)];
    end
  end

  // the chunk leaves with its last run, or at once when it holds nothing to send
  always_comb begin
    emit_release = 1'b0;
    if (emit_valid) begin
      if (emit_marker || discard || !found) begin
        emit_release = !emit_last || done_ready;
      end else if (p_take && cur_eop && !any_after) begin
        emit_release = !emit_last || done_ready;
      end
    end
  end

  assign done_valid  = emit_valid && emit_last &&
                       (emit_marker || discard || !found || (p_take && cur_eop && !any_after));
  assign done.parked = emit_parked;
  assign done.resp = (drain.drain && !emit_marker) ? AXI_RESP_SLVERR : emit_resp;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      emit_valid <= 1'b0;
      emit_pos   <= '0;
      sending    <= 1'b0;
      run_beat   <= '0;
      run_start  <= '0;
      run_end    <= '0;
    end else begin
      if (emit_loaded) begin
        emit_valid <= 1'b1;
        emit_pos   <= '0;
        sending    <= 1'b0;
        run_beat   <= '0;
      end else if (emit_release) begin
        emit_valid <= 1'b0;
      end else if (p_take) begin
        if (cur_eop) begin
          sending  <= 1'b0;
          run_beat <= '0;
          emit_pos <= (POS_BITS + 1)'(cur_end) + 1'b1;
        end else begin
          sending   <= 1'b1;
          run_start <= cur_start;
          run_end   <= cur_end;
          run_beat  <= run_beat + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (emit_loaded) begin
      emit_line   <= fill_line;
      emit_page   <= fill_page;
      emit_last   <= fill_last;
      emit_marker <= fill_marker;
      emit_parked <= fill_parked;
      emit_resp   <= fill_resp;
      for (int i = 0; i < CHUNK_DW; i++) begin
        logic [3:0] be;
        be = (fill_marker || i / DW_PER_BEAT >= int'(fill_count)) ? 4'h0
             : fill_beat[i/DW_PER_BEAT].strb[4*(i%DW_PER_BEAT)+:4];
        emit_dw[i]       <= fill_beat[i/DW_PER_BEAT].data[4*(i%DW_PER_BEAT)+:4];
        emit_be[i]       <= be;
        emit_nonzero[i]  <= be != 4'h0;
        emit_full[i]     <= be == 4'hF;
        emit_start_ok[i] <= be == 4'hF || be == 4'hE || be == 4'hC || be == 4'h8;
        emit_end_ok[i]   <= be == 4'hF || be == 4'h7 || be == 4'h3 || be == 4'h1;
      end
    end
  end

  assign busy = aw_held || dec_valid || cmd_valid || fill_valid || emit_valid;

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

  // a posted TLP is withdrawn only when the drain starts
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || drain.drain)
      p_valid && !p_ready |=> p_valid && $stable(
      p_tlp
  ));

  // W last matches the burst length
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      w_take |-> s_axi_req.w.last == w_last);

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) p_take && !sending |-> found);
`endif

endmodule
