// Outbound write path: AW decode, write tickets, W chunks and posted write runs.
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
  localparam int unsigned OWED_LIMIT = 64;  // owed W beats that hold AW
  localparam int unsigned CHUNK_DW = CHUNK_BEATS * DW_PER_BEAT;
  localparam int unsigned POS_BITS = $clog2(CHUNK_DW);
  localparam int unsigned COUNT_BITS = $clog2(CHUNK_BEATS + 1);

  // ===========================================================================
  // AW DECODE
  // ===========================================================================
  logic     dec_valid;
  logic     dec_ready;
  logic     dec_advance;
  decoded_t dec;
  logic     decode_busy;
  logic     request_ready;
  logic     ticket_room;
  logic     owed_ok;
  logic     aw_take;

  assign aw_ready = request_ready && ticket_room && owed_ok;
  assign aw_take  = s_axi_req.aw_valid && aw_ready;

  lrc_axi_out_decode #(
      .axi_req_t(axi_req_t),
      .WRITE    (1'b1)
  ) u_decode (
      .clk          (clk),
      .rst_n        (rst_n),
      .settings     (settings),
      .now          (now),
      .s_axi_req    (s_axi_req),
      .request_valid(s_axi_req.aw_valid && ticket_room && owed_ok),
      .request_ready(request_ready),
      .decoded_valid(dec_valid),
      .decoded_ready(dec_ready),
      .decoded      (dec),
      // verilator lint_off PINCONNECTEMPTY
      // the burst shape is for reads
      .shape        (),
      // verilator lint_on PINCONNECTEMPTY
      .busy         (decode_busy)
  );

  // ===========================================================================
  // WRITE TICKETS
  // ===========================================================================
  // A ticket waits here until the last TLP of its write has left. Its time
  // stamp moves on in every cycle in which the host offers no W beat before
  // the last one, and in every cycle in which no W beat is taken while the
  // emitter has a TLP of a beat of several TLPs on its port, so neither a late
  // host nor sparse strobes run out a deadline. The last TLP of a beat
  // waiting for the P queue is charged, so a write whose data cannot leave
  // still expires. The beat count also holds the W beats still owed to
  // earlier AWs, because the drain takes those first. AW waits while
  // OWED_LIMIT or more beats are owed, so that a healthy queue does not reach
  // its shortened deadline at small timeouts.
  logic [ 8:0] ticket_in_beats;
  logic        ticket_held;
  logic [ 9:0] owed;  // W beats of accepted AWs not yet taken
  logic [ 9:0] owed_next;
  logic        w_take;
  logic        w_last;
  logic [31:0] timeout_cycles;
  logic        emit_busy;  // a TLP of a beat of several in flight, not its last one held at P
  logic        done_push;

  assign ticket_in_beats = {1'b0, s_axi_req.aw.len} + 9'(owed) + 9'd1;
  assign timeout_cycles  = (settings.cpl_timeout_cycles == '0) ? DEFAULT_TIMEOUT
                                                               : settings.cpl_timeout_cycles;

  lrc_axi_out_ticket u_ticket (
      .clk           (clk),
      .rst_n         (rst_n),
      .timeout_cycles(timeout_cycles),
      .now           (now),
      .in_valid      (aw_take),
      .in_ready      (ticket_room),
      .in_id         (ID_BITS'(s_axi_req.aw.id)),
      .in_beats      (ticket_in_beats),
      .host_idle     (!s_axi_req.w_valid),
      .w_done        (w_take && w_last),
      .emit_pause    (emit_busy && !w_take),
      .data_done     (done_push),
      .ticket_valid  (ticket_valid),
      .ticket_ready  (ticket_ready),
      .ticket_id     (ticket_id),
      .ticket_time   (ticket_time),
      .ticket_beats  (ticket_beats),
      .held          (ticket_held)
  );

  always_comb begin
    owed_next = owed;
    if (aw_take) begin
      owed_next = owed_next + 10'(s_axi_req.aw.len) + 10'd1;
    end
    if (w_take) begin
      owed_next = owed_next - 10'd1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed    <= '0;
      owed_ok <= 1'b0;
    end else begin
      owed    <= owed_next;
      owed_ok <= owed_next < 10'(OWED_LIMIT);
    end
  end

  // ===========================================================================
  // ACTIVE COMMAND
  // ===========================================================================
  logic            cmd_valid;
  logic            cmd_finish;
  route_e          cmd_route;
  logic     [51:0] cmd_page;
  logic            cmd_above_4g;
  logic     [11:0] cmd_address;
  logic     [ 8:0] cmd_beats;
  logic     [ 2:0] cmd_size;
  logic     [ 1:0] cmd_burst;
  logic            cmd_merge;
  tlp_hdr_t        cmd_np_header;
  logic     [ 3:0] cmd_dw_lane;

  assign dec_ready   = !cmd_valid || cmd_finish;
  assign dec_advance = dec_valid && dec_ready;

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
      cmd_route     <= drain.drain ? ROUTE_SLVERR : dec.route;
      cmd_page      <= dec.page;
      cmd_above_4g  <= dec.above_4g;
      cmd_address   <= dec.command.address[11:0];
      cmd_beats     <= {1'b0, dec.command.len} + 9'd1;
      cmd_size      <= dec.command.size;
      cmd_burst     <= dec.command.burst;
      cmd_merge     <= dec.command.burst == AXI_BURST_INCR && dec.command.size == 3'd6;
      cmd_np_header <= np_header(dec, 1'b1, settings.requester_id);
      cmd_dw_lane   <= dec.command.address[5:2];
    end
  end

  // ===========================================================================
  // W BEATS INTO CHUNKS
  // ===========================================================================
  logic        [            8:0] beat_count;
  logic        [           11:0] beat_address;
  logic        [           11:0] next_beat_address;
  logic        [           12:0] beat_bytes;
  logic        [           12:0] wrap_size;
  logic        [           11:0] wrap_mask;
  logic                          wrap_top;  // the beat ends the wrap region
  logic        [            1:0] chunk_lines_log;
  logic                          chunk_open;
  logic                          chunk_end;
  logic                          marker_needed;
  logic                          marker_sent;
  logic                          emit_loaded;

  // fill buffer
  logic                          fill_valid;
  logic        [CHUNK_BEATS-1:0][BYTES_PER_BEAT-1:0] fill_strb;
  logic        [ COUNT_BITS-1:0] fill_count;
  logic        [            5:0] fill_line;
  logic        [           51:0] fill_page;
  logic                          fill_above_4g;
  logic                          fill_last;
  logic                          fill_marker;
  logic                          fill_parked;
  logic        [            1:0] fill_resp;
  logic        [ COUNT_BITS-1:0] fill_index;  // slot of the next beat
  logic                          fill_take;  // W beat into the fill buffer

  // spare beat, taken while a finished chunk waits in the fill buffer
  logic                          spare_valid;
  logic        [BYTES_PER_BEAT-1:0] spare_strb;
  logic        [            5:0] spare_line;
  logic        [           51:0] spare_page;
  logic                          spare_above_4g;
  logic                          spare_last;
  logic                          spare_end;  // the beat ends its chunk
  logic        [            1:0] spare_resp;
  logic                          spare_take;
  logic                          spare_move;

  // local and parked writes
  logic                          local_pending;
  logic                          local_done;
  logic        [           31:0] w_dw;
  logic        [            3:0] w_be;

  assign chunk_lines_log = (settings.max_payload == 3'd0) ? 2'd1 : 2'd2;
  assign w_last          = beat_count == cmd_beats - 9'd1;

  always_comb begin
    beat_bytes = 13'd1 << cmd_size;
    wrap_size = 13'(cmd_beats) << cmd_size;
    wrap_mask = 12'(wrap_size - 13'd1);
    // Compare last bytes, not the address after the beat, because a region
    // that ends at the page end has its end on bit 12.
    wrap_top = (beat_address | 12'(beat_bytes - 13'd1)) == (cmd_address | wrap_mask);
    next_beat_address = beat_address;
    if (cmd_burst == AXI_BURST_INCR) begin
      next_beat_address = 12'(({1'b0, beat_address} & ~(beat_bytes - 13'd1)) + beat_bytes);
    end else if (cmd_burst == AXI_BURST_WRAP) begin
      next_beat_address = wrap_top ? cmd_address & ~wrap_mask : beat_address + 12'(beat_bytes);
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

  // A memory beat that arrives while a finished chunk waits in the fill
  // buffer goes to the spare beat, unless the emitter takes the chunk in the
  // same cycle. W ready then depends on registers only, and a chunk of one
  // beat can be taken in every cycle.
  assign chunk_open = cmd_valid && !marker_sent && !spare_valid &&
                      (cmd_route == ROUTE_MEM || !fill_valid);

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

  assign w_take        = s_axi_req.w_valid && w_ready;
  assign fill_index    = fill_valid ? '0 : fill_count;
  assign fill_take     = w_take && cmd_route == ROUTE_MEM && (!fill_valid || emit_loaded);
  assign spare_take    = w_take && cmd_route == ROUTE_MEM && fill_valid && !emit_loaded;
  assign spare_move    = spare_valid && emit_loaded;
  assign park_push     = w_take && cmd_route == ROUTE_NP;
  assign marker_needed = cmd_route != ROUTE_MEM;

  always_comb begin
    park_entry              = '0;
    park_entry.hdr          = cmd_np_header;
    park_entry.hdr.first_be = w_be;
    park_entry.data         = w_dw;
  end

  // The command ends when its last beat (or its marker) is taken.
  assign cmd_finish = cmd_valid && ((w_take && w_last && !marker_needed) ||
                      (marker_sent && (cmd_route != ROUTE_LOCAL || local_done) && !fill_valid &&
                       !spare_valid));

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
        beat_address <= dec.command.address[11:0];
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
      if (fill_take) begin
        fill_count  <= fill_index + 1'b1;
        fill_marker <= 1'b0;
        fill_parked <= 1'b0;
        fill_resp   <= drain.drain ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
        fill_last   <= w_last;
        if (chunk_end) begin
          fill_valid <= 1'b1;
        end
      end
      if (spare_move) begin
        fill_count  <= COUNT_BITS'(1);
        fill_marker <= 1'b0;
        fill_parked <= 1'b0;
        fill_resp   <= spare_resp;
        fill_last   <= spare_last;
        fill_valid  <= spare_end;
      end
      // one marker per non-memory command carries its answer in order
      if (w_take && w_last && marker_needed) begin
        marker_sent <= 1'b1;
      end
      if (cmd_valid && marker_sent && (cmd_route != ROUTE_LOCAL || local_done) && !fill_valid &&
          !spare_valid) begin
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
    if (fill_take) begin
      if (fill_index == '0) begin
        fill_line     <= beat_address[11:6];
        fill_page     <= cmd_page;
        fill_above_4g <= cmd_above_4g;
        for (int b = 0; b < CHUNK_BEATS; b++) begin
          fill_strb[b] <= '0;
        end
      end
      fill_strb[fill_index[1:0]] <= drain.drain ? '0 : s_axi_req.w.strb;
    end else if (spare_move) begin
      fill_line     <= spare_line;
      fill_page     <= spare_page;
      fill_above_4g <= spare_above_4g;
      for (int b = 1; b < CHUNK_BEATS; b++) begin
        fill_strb[b] <= '0;
      end
      fill_strb[0] <= spare_strb;
    end
  end

  // SPARE BEAT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spare_valid <= 1'b0;
    end else if (spare_take) begin
      spare_valid <= 1'b1;
    end else if (spare_move) begin
      spare_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (spare_take) begin
      spare_strb      <= drain.drain ? '0 : s_axi_req.w.strb;
      spare_line      <= beat_address[11:6];
      spare_page      <= cmd_page;
      spare_above_4g  <= cmd_above_4g;
      spare_last      <= w_last;
      spare_end       <= chunk_end;
      spare_resp      <= drain.drain ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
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
  // CHUNK LOAD
  // ===========================================================================
  // A run that starts at DW i ends at load_run_end[i]. The table is built
  // while the chunk moves from the fill buffer, so the run search in the
  // emitter is one priority pick and one table read.
  logic [CHUNK_DW-1:0][         3:0] load_be;
  logic [CHUNK_DW-1:0]               load_nonzero;
  logic [CHUNK_DW-1:0]               load_full;
  logic [CHUNK_DW-1:0]               load_start_ok;
  logic [CHUNK_DW-1:0]               load_end_ok;
  logic [CHUNK_DW-1:0][POS_BITS-1:0] load_run_end;
  logic [CHUNK_DW-1:0]               load_line_more;
  logic [CHUNK_DW-1:0]               scan_stop      [POS_BITS+1];  // a DW above i breaks the run
  logic [CHUNK_DW-1:0][POS_BITS-1:0] scan_end       [POS_BITS+1];  // last DW of the run then

  always_comb begin
    for (int i = 0; i < CHUNK_DW; i++) begin
      load_be[i] = (fill_marker || i / DW_PER_BEAT >= int'(fill_count)) ? 4'h0
                   : fill_strb[i/DW_PER_BEAT][4*(i%DW_PER_BEAT)+:4];
      load_nonzero[i] = load_be[i] != 4'h0;
      load_full[i] = load_be[i] == 4'hF;
      load_start_ok[i] = load_be[i] == 4'hF || load_be[i] == 4'hE || load_be[i] == 4'hC ||
                         load_be[i] == 4'h8;
      load_end_ok[i]   = load_be[i] == 4'hF || load_be[i] == 4'h7 || load_be[i] == 4'h3 ||
                         load_be[i] == 4'h1;
      load_line_more[i] = (load_nonzero[DW_PER_BEAT*(i/DW_PER_BEAT)+:DW_PER_BEAT] >>
                           (i % DW_PER_BEAT + 1)) != '0;
    end

    // nearest DW above i that is not full, by doubling
    for (int i = 0; i < CHUNK_DW; i++) begin
      if (i < CHUNK_DW - 1) begin
        scan_stop[0][i] = !load_full[i+1];
        scan_end[0][i]  = load_end_ok[i+1] ? POS_BITS'(i + 1) : POS_BITS'(i);
      end else begin
        scan_stop[0][i] = 1'b0;
        scan_end[0][i]  = POS_BITS'(i);
      end
    end
    for (int level = 1; level <= POS_BITS; level++) begin
      for (int i = 0; i < CHUNK_DW; i++) begin
        scan_stop[level][i] = scan_stop[level-1][i];
        scan_end[level][i]  = scan_end[level-1][i];
        if (!scan_stop[level-1][i] && i + (1 << (level - 1)) < CHUNK_DW) begin
          scan_stop[level][i] = scan_stop[level-1][i+(1<<(level-1))];
          scan_end[level][i]  = scan_end[level-1][i+(1<<(level-1))];
        end
      end
    end

    for (int i = 0; i < CHUNK_DW; i++) begin
      if (!load_start_ok[i]) begin
        load_run_end[i] = POS_BITS'(i);
      end else if (scan_stop[POS_BITS][i]) begin
        load_run_end[i] = scan_end[POS_BITS][i];
      end else begin
        load_run_end[i] = POS_BITS'(CHUNK_DW - 1);
      end
    end
  end

  logic [DW_PER_BEAT-1:0] load_below;  // a DW below i has strobes
  logic [DW_PER_BEAT-1:0] load_above;  // a DW above i has strobes
  logic                   load_single;  // one beat that forms one run

  // One run covers a beat when its DWs with strobes are contiguous, the first
  // of several may start a run, the last may end one, and those between are full.
  always_comb begin
    for (int i = 0; i < DW_PER_BEAT; i++) begin
      load_below[i] = (load_nonzero[DW_PER_BEAT-1:0] & ~({DW_PER_BEAT{1'b1}} << i)) != '0;
      load_above[i] = (load_nonzero[DW_PER_BEAT-1:0] & (({DW_PER_BEAT{1'b1}} << i) << 1)) != '0;
    end

    load_single = fill_count == COUNT_BITS'(1) && !fill_marker;
    for (int i = 0; i < DW_PER_BEAT; i++) begin
      if (load_below[i] && load_above[i] && !load_full[i]) begin
        load_single = 1'b0;
      end
      if (load_nonzero[i] && !load_below[i] && load_above[i] && !load_start_ok[i]) begin
        load_single = 1'b0;
      end
      if (load_nonzero[i] && load_below[i] && !load_above[i] && !load_end_ok[i]) begin
        load_single = 1'b0;
      end
    end
  end

  // ===========================================================================
  // EMITTER, RUN SEARCH
  // ===========================================================================
  logic                                     emit_valid;
  logic        [CHUNK_DW-1:0][         3:0] emit_be;
  logic        [CHUNK_DW-1:0]               emit_remaining;  // DWs not yet in a run
  logic        [CHUNK_DW-1:0][POS_BITS-1:0] emit_run_end;
  logic        [CHUNK_DW-1:0]               emit_line_more;
  logic        [         5:0]               emit_line;
  logic        [        51:0]               emit_page;
  logic                                     emit_above_4g;
  logic                                     emit_last;
  logic                                     emit_marker;
  logic                                     emit_parked;
  logic        [         1:0]               emit_resp;
  logic                                     emit_single;  // one beat that forms one run
  logic                                     emit_release;
  logic                                     single_release;
  logic                                     done_room;
  write_done_t                              done_in;
  logic                                     discard;
  logic                                     chunk_done;

  logic                                     found;
  logic        [POS_BITS-1:0]               start_dw;
  logic        [POS_BITS-1:0]               end_dw;
  logic        [CHUNK_DW-1:0]               after_end;
  logic                                     find;

  assign emit_loaded = fill_valid && (!emit_valid || emit_release);
  assign discard     = drain.drain || emit_resp != AXI_RESP_OKAY;
  assign found       = emit_remaining != '0;

  always_comb begin
    start_dw = '0;
    for (int i = CHUNK_DW - 1; i >= 0; i--) begin
      if (emit_remaining[i]) begin
        start_dw = POS_BITS'(i);
      end
    end
  end

  assign end_dw    = emit_run_end[start_dw];
  assign after_end = emit_remaining & (({CHUNK_DW{1'b1}} << end_dw) << 1);

  // ===========================================================================
  // EMITTER, RUN SEND
  // ===========================================================================
  logic                 run_valid;
  logic                 run_first;
  logic  [POS_BITS-1:0] run_base;  // first DW of the current beat
  logic  [         1:0] run_beats_left;
  logic  [         6:0] run_length;
  logic  [         3:0] run_tail;  // last DW of the last beat
  logic  [         3:0] run_first_be;
  logic  [         3:0] run_last_be;
  logic  [         9:0] run_dw_address;
  logic                 run_last;  // the last TLP of its W beat
  logic                 run_split;  // its W beat forms more than one TLP
  logic                 split_open;  // a TLP of the current beat is still to come
  logic                 run_eop;
  logic                 run_done;
  logic                 run_detached;  // its chunk has left the emitter
  logic                 run_owes;  // and was the last of its write
  logic                 detached_end;
  logic  [        51:0] run_page;
  logic                 run_above_4g;
  logic                 p_take;
  beat_t                run_data;
  logic  [POS_BITS-1:0] data_base;  // first DW of the beat loaded next

  assign run_eop  = run_beats_left == '0;
  assign p_valid  = run_valid && !drain.drain;
  assign p_take   = p_valid && p_ready;
  assign run_done = p_take && run_eop;
  assign find     = emit_valid && !emit_marker && !discard && found && (!run_valid || run_done);

  // The requester ID is held here, so no path runs from the settings port to
  // p_tlp. A new bus number applies one cycle later.
  logic [15:0] requester_id;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      requester_id <= '0;
    end else begin
      requester_id <= settings.requester_id;
    end
  end

  always_comb begin
    p_tlp                  = '0;
    p_tlp.hdr.fmt_type     = run_above_4g ? FT_MWR64 : FT_MWR32;
    p_tlp.hdr.requester_id = requester_id;
    p_tlp.hdr.length       = 10'(run_length);
    p_tlp.hdr.first_be     = run_first_be;
    p_tlp.hdr.last_be      = run_last_be;
    p_tlp.hdr.address      = {run_page, run_dw_address, 2'b00};
    p_tlp.sop              = run_first;
    p_tlp.eop              = run_eop;
    p_tlp.bad              = 1'b0;
    p_tlp.data             = run_data;
  end

  // The chunk leaves with its last run, or at once when it holds nothing to
  // send. A chunk of one run leaves when that run is found, so that the next
  // chunk can be loaded in the same cycle, and its done event then goes with
  // the run. It stays when its done event might find the queue full.
  assign single_release = find && emit_single &&
                          (!emit_last || (done_room && !(run_valid && run_owes)));
  assign chunk_done     = emit_valid && !(run_valid && run_detached) &&
                          (emit_marker || discard || (!found && (!run_valid || run_done)));
  assign emit_release = single_release || (chunk_done && (!emit_last || done_room));
  assign detached_end = run_valid && run_detached && (run_done || drain.drain);
  assign done_push = (chunk_done && emit_last && done_room) || (detached_end && run_owes);

  always_comb begin
    done_in = '0;
    if (run_valid && run_detached) begin
      done_in.resp = drain.drain ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
    end else begin
      done_in.parked = emit_parked;
      done_in.resp   = (drain.drain && !emit_marker) ? AXI_RESP_SLVERR : emit_resp;
    end
  end

  // Done events leave from a queue with a registered room flag, so no path
  // runs from p_ready to done_valid. B follows one cycle later.
  lrc_fifo #(
      .T    (write_done_t),
      .DEPTH(2)
  ) u_done (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (done_push),
      .in_ready (done_room),
      .in_data  (done_in),
      .out_valid(done_valid),
      .out_ready(done_ready),
      .out_data (done),
      // verilator lint_off PINCONNECTEMPTY
      // the fill level is not needed
      .count    ()
      // verilator lint_on PINCONNECTEMPTY
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      emit_valid     <= 1'b0;
      emit_remaining <= '0;
      run_valid      <= 1'b0;
      run_first      <= 1'b0;
      run_base       <= '0;
      run_beats_left <= '0;
      run_detached   <= 1'b0;
      run_owes       <= 1'b0;
      split_open     <= 1'b0;
    end else begin
      if (emit_loaded) begin
        split_open <= 1'b0;
      end else if (find) begin
        split_open <= emit_line_more[end_dw];
      end

      if (emit_loaded) begin
        emit_valid     <= 1'b1;
        emit_remaining <= load_nonzero;
      end else if (emit_release) begin
        emit_valid <= 1'b0;
      end else if (find) begin
        emit_remaining <= after_end;
      end

      if (find) begin
        run_valid      <= 1'b1;
        run_first      <= 1'b1;
        run_base       <= start_dw;
        run_beats_left <= 2'((end_dw - start_dw) >> 4);
        run_detached   <= single_release;
        run_owes       <= single_release && emit_last;
      end else if (emit_release || run_done || detached_end) begin
        run_valid <= 1'b0;
      end else if (p_take) begin
        run_first      <= 1'b0;
        run_base       <= run_base + POS_BITS'(DW_PER_BEAT);
        run_beats_left <= run_beats_left - 2'd1;
      end
    end
  end

  // A W beat that forms several TLPs is charged only the wait of its last
  // TLP at the P queue, and its other cycles are pauses. A slow link is not
  // told apart from withheld credits at this port, so the split is by TLP.
  assign emit_busy = p_valid && run_split && (p_ready || !run_last);

  // The beat is selected ahead into run_data, so p_tlp leaves from flops
  assign data_base = find ? start_dw : run_base + POS_BITS'(DW_PER_BEAT);

  // Zero the DWs past the end of the run. They may come from fill beats not
  // written for this chunk, and the payload FIFO needs known check bits for
  // every line.
  logic [DW_PER_BEAT-1:0] data_keep;

  always_comb begin
    for (int j = 0; j < DW_PER_BEAT; j++) begin
      if (find) begin
        data_keep[j] = {1'b0, end_dw} >= {1'b0, start_dw} + 7'(j);
      end else begin
        data_keep[j] = run_beats_left != 2'd1 || run_tail >= 4'(j);
      end
    end
  end

  // DATA
  // The wide data registers sit in their own module, which the layout takes
  // as a block. The enables and selects above stay here.
  lrc_axi_out_write_data #(
      .CHUNK_BEATS(CHUNK_BEATS)
  ) u_data (
      .clk       (clk),
      .w_data    (s_axi_req.w.data),
      .fill_take (fill_take),
      .fill_index(fill_index[1:0]),
      .spare_take(spare_take),
      .spare_move(spare_move),
      .emit_load (emit_loaded),
      .run_load  (find || p_take),
      .run_base  (data_base),
      .run_keep  (data_keep),
      .run_data  (run_data)
  );

  always_ff @(posedge clk) begin
    if (find) begin
      run_length     <= 7'(end_dw - start_dw) + 7'd1;
      run_tail       <= 4'(end_dw - start_dw);
      run_first_be   <= emit_be[start_dw];
      run_last_be    <= (end_dw == start_dw) ? 4'h0 : emit_be[end_dw];
      run_last       <= !emit_line_more[end_dw];
      run_split      <= emit_line_more[end_dw] || split_open;
      run_dw_address <= {emit_line, 4'd0} + 10'(start_dw);
      run_page       <= emit_page;
      run_above_4g   <= emit_above_4g;
    end
  end

  always_ff @(posedge clk) begin
    if (emit_loaded) begin
      emit_line      <= fill_line;
      emit_page      <= fill_page;
      emit_above_4g  <= fill_above_4g;
      emit_last      <= fill_last;
      emit_marker    <= fill_marker;
      emit_parked    <= fill_parked;
      emit_resp      <= fill_resp;
      emit_single    <= load_single;
      emit_be        <= load_be;
      emit_run_end   <= load_run_end;
      emit_line_more <= load_line_more;
    end
  end

  assign busy = decode_busy || ticket_held || cmd_valid || fill_valid || spare_valid || emit_valid ||
                done_valid;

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

  // every W beat taken is owed to an accepted AW
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) w_take |-> owed != '0);

  // W last matches the burst length
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      w_take |-> s_axi_req.w.last == w_last);

  // a run is one TLP: contiguous enables, inside the chunk
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      find |-> end_dw >= start_dw && emit_be[start_dw] != 4'h0 && (end_dw == start_dw || (
      emit_be[start_dw][3] && emit_be[end_dw][0])));

  // the last beat of a run carries zeros past its end
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      p_valid && run_eop |-> (run_data >> (32 * (int'(run_tail) + 1))) == '0);

  // the release of a chunk with a run in flight is a discard
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      emit_release && run_valid && !run_done |-> discard);

  // a chunk leaves at its run search only with no other run
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      single_release |-> after_end == '0 && emit_run_end[start_dw] == end_dw);

  // the done event of a detached run finds room
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      detached_end && run_owes |-> done_room);

  // a beat goes to the spare only behind a finished chunk
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      spare_take |-> fill_valid && !spare_valid);
`endif

endmodule
