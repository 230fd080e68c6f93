// Device reads of the inbound bridge: 256-byte pieces, read-buffer slots, AR and R.
module lrc_axi_in_read
  import lrc_pkg::*;
  import lrc_transmit_pkg::*;
#(
    parameter lrc_config_t CFG = LRC_DEFAULT_CONFIG,
    localparam int unsigned SLOTS = CFG.read_slots,
    localparam int unsigned SLOT_INDEX_BITS = $clog2(SLOTS),
    localparam int unsigned SLOT_COUNT_BITS = $clog2(SLOTS + 1)
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  ecc_inject_t                      inject,
    // verilator lint_off UNUSEDSIGNAL
    // contain is not needed here, and a read has no ring position or flags
    input  drain_t                           drain,
    // device reads from lrc_order
    input  logic                             read_valid,
    output logic                             read_ready,
    input  inbound_request_t                 read_request,
    // verilator lint_on UNUSEDSIGNAL
    output logic                             np_credit_return,
    // AXI read channels
    output logic                             ar_valid,
    input  logic                             ar_ready,
    output axi_ax_t                          ar,
    input  logic                             r_valid,
    output logic                             r_open,            // an R beat can be written
    output logic                             r_discard,         // R beats are dropped in a drain
    output logic                             r_bank,            // bank of the next R beat
    input  logic                             r_ready,
    input  logic                             r_last,
    input  logic             [          1:0] r_resp,
    input  beat_t                            r_data,
    // pieces for completion formation, in issue order
    output logic                             piece_valid,
    input  logic                             piece_pop,
    output dma_piece_t                       piece,
    output logic                             piece_error,       // the piece saw an AXI error
    output hdr_wire_t                        piece_header,      // request of the piece last read
    // read buffer, read by lrc_tx_tl
    input  line_read_t                       buffer_read,
    output line_data_t                       buffer_data,
    output ecc_event_t                       buffer_ecc,
    // slots done with, from lrc_tx_tl and from dropped pieces
    input  logic                             release_valid,
    input  logic             [SLOT_BITS-1:0] release_slot,
    input  logic                             drop_valid,
    input  logic             [SLOT_BITS-1:0] drop_slot,
    output logic                             idle
);

  localparam int unsigned BANK_LINES = SLOTS * 2;
  localparam int unsigned LINE_INDEX_BITS = SLOT_INDEX_BITS + 2;
  localparam logic [AXI_ID_BITS-1:0] READ_ID = '0;
  localparam int unsigned AR_QUEUE_DEPTH = 2;

  typedef struct packed {
    logic [SLOT_INDEX_BITS-1:0] slot;
    logic [1:0]                 first_line;
  } track_t;

  // DRAIN REGISTER
  // The drain is registered in the block as well as in the unit, so that no
  // path runs from a block input to the ready outputs.
  // verilator lint_off UNUSEDSIGNAL
  drain_t drain_q;
  // verilator lint_on UNUSEDSIGNAL
  logic   flush;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_q <= '0;
    end else begin
      drain_q <= drain;
    end
  end

  assign flush = drain_q.drain || drain_q.link_reset;

  // ===========================================================================
  // REQUEST SPLIT
  // ===========================================================================
  logic            splitting;
  logic     [61:0] next_dw;  // DW address of the next piece
  logic     [10:0] left_dw;  // DWs not yet cut
  logic     [12:0] left_bytes;  // byte count at the next piece
  logic            first_piece;
  tlp_hdr_t        request;
  logic     [ 1:0] first_offset;  // bytes before the first enabled byte
  logic            accept;

  logic            running;  // low in reset, so that no input is accepted

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running <= 1'b0;
    end else begin
      running <= 1'b1;
    end
  end

  assign read_ready = running && !splitting && !flush;
  assign accept = read_valid && read_ready;

  // Byte count and first byte offset of a memory read
  function automatic logic [12:0] read_byte_count(
      input logic [10:0] length, input logic [3:0] first_be, input logic [3:0] last_be);
    logic [12:0] count;
    if (length == 11'd1) begin
      casez (first_be)
        4'b1??1: count = 13'd4;
        4'b01?1: count = 13'd3;
        4'b1?10: count = 13'd3;
        4'b0011: count = 13'd2;
        4'b0110: count = 13'd2;
        4'b1100: count = 13'd2;
        default: count = 13'd1;
      endcase
    end else begin
      count = {length, 2'b00};
      casez (first_be)
        4'b???1: count = count;
        4'b??10: count = count - 13'd1;
        4'b?100: count = count - 13'd2;
        default: count = count - 13'd3;
      endcase
      casez (last_be)
        4'b1???: count = count;
        4'b01??: count = count - 13'd1;
        4'b001?: count = count - 13'd2;
        default: count = count - 13'd3;
      endcase
    end
    return count;
  endfunction

  function automatic logic [1:0] leading_bytes(input logic [3:0] first_be);
    casez (first_be)
      4'b???1: return 2'd0;
      4'b??10: return 2'd1;
      4'b?100: return 2'd2;
      4'b1000: return 2'd3;
      default: return 2'd0;
    endcase
  endfunction

  // slot ring
  logic       [SLOT_INDEX_BITS-1:0] release_index;
  logic       [SLOT_INDEX_BITS-1:0] drop_index;
  logic       [SLOT_INDEX_BITS-1:0] piece_index;
  logic       [SLOT_INDEX_BITS-1:0] alloc_slot;
  logic       [SLOT_INDEX_BITS-1:0] free_slot;
  logic       [SLOT_COUNT_BITS-1:0] slots_used;
  logic       [          SLOTS-1:0] slot_done;
  logic       [          SLOTS-1:0] slot_owned;
  logic                             slot_free_now;

  // current piece
  logic       [                6:0] piece_dw;
  logic       [                2:0] piece_lines;
  logic                             ar_room;
  logic                             cut;
  dma_piece_t                       piece_in;
  track_t                           track_in;
  logic                             track_ready;
  logic                             piece_ready;

  always_comb begin
    logic [6:0] to_boundary;
    to_boundary = 7'd64 - 7'(next_dw[5:0]);
    piece_dw    = (left_dw < 11'(to_boundary)) ? 7'(left_dw) : to_boundary;
    piece_lines = 3'(((7'(next_dw[3:0]) + piece_dw - 7'd1) >> 4) + 7'd1);
  end

  assign cut = splitting && !flush && ar_room && slots_used != SLOT_COUNT_BITS'(SLOTS) &&
               track_ready && piece_ready;

  always_comb begin
    piece_in = '0;
    piece_in.slot[SLOT_INDEX_BITS-1:0] = alloc_slot;
    piece_in.start_dw = next_dw[5:0];
    piece_in.length = piece_dw;
    piece_in.first = first_piece;
    piece_in.last = left_dw == 11'(piece_dw);
    piece_in.byte_count = left_bytes;
    piece_in.lower_address = first_piece ? {next_dw[4:0], first_offset} : {next_dw[4:0], 2'b00};
    piece_in.first_offset = first_piece ? first_offset : 2'd0;
    piece_in.requester_id = request.requester_id;
    piece_in.tag = request.tag;
    piece_in.tc = request.tc;
    piece_in.ido = request.ido;
    piece_in.ro = request.ro;
    piece_in.ns = request.ns;
    track_in.slot = alloc_slot;
    track_in.first_line = next_dw[5:4];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      splitting        <= 1'b0;
      next_dw          <= '0;
      left_dw          <= '0;
      left_bytes       <= '0;
      first_piece      <= 1'b0;
      first_offset     <= '0;
      np_credit_return <= 1'b0;
    end else begin
      np_credit_return <= accept;
      if (flush) begin
        splitting <= 1'b0;
      end else if (accept) begin
        splitting <= 1'b1;
        next_dw <= read_request.hdr.address[63:2];
        left_dw <= hdr_length_dw(read_request.hdr.length);
        left_bytes <= read_byte_count(
            hdr_length_dw(
                read_request.hdr.length
            ),
            read_request.hdr.first_be,
            read_request.hdr.last_be
        );
        first_piece <= 1'b1;
        first_offset <= leading_bytes(read_request.hdr.first_be);
      end else if (cut) begin
        splitting <= left_dw != 11'(piece_dw);
        next_dw <= next_dw + 62'(piece_dw);
        left_dw <= left_dw - 11'(piece_dw);
        left_bytes  <= left_bytes - {4'd0, piece_dw, 2'b00} + (first_piece ? 13'(first_offset) : 13'd0);
        first_piece <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      request <= read_request.hdr;
    end
  end

  // ===========================================================================
  // AR ISSUE
  // ===========================================================================
  // ARs leave through a two-entry queue whose room is registered, so that
  // ARREADY never reaches the cut and the address step of the split. With
  // ARREADY high a piece is cut in every cycle, and a cut AR is valid on the
  // port in the next cycle, as from a plain register.
  axi_ax_t ar_in;

  always_comb begin
    ar_in       = '0;
    ar_in.id    = READ_ID;
    ar_in.addr  = {next_dw[61:4], 6'd0};
    ar_in.len   = 8'(piece_lines - 3'd1);
    ar_in.size  = 3'd6;
    ar_in.burst = AXI_BURST_INCR;
    ar_in.lock  = 1'b0;
    ar_in.cache = 4'b0011;
    ar_in.prot  = 3'b000;
    ar_in.qos   = 4'd0;
  end

  // verilator lint_off PINCONNECTEMPTY
  // the AR queue is checked through in_ready and out_valid
  lrc_fifo #(
      .T    (axi_ax_t),
      .DEPTH(AR_QUEUE_DEPTH)
  ) u_ar_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (drain_q.link_reset),
      .in_valid (cut),
      .in_ready (ar_room),
      .in_data  (ar_in),
      .out_valid(ar_valid),
      .out_ready(ar_ready),
      .out_data (ar),
      .count    ()
  );
  // verilator lint_on PINCONNECTEMPTY

  // ===========================================================================
  // SLOT RING
  // ===========================================================================
  assign release_index = release_slot[SLOT_INDEX_BITS-1:0];
  assign drop_index = drop_slot[SLOT_INDEX_BITS-1:0];
  assign piece_index = piece.slot[SLOT_INDEX_BITS-1:0];

  // Slots are taken in ring order and freed in the same order once marked
  // done, so a dropped piece can finish before an earlier one is sent.
  assign slot_free_now = slot_done[free_slot];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_slot <= '0;
      free_slot  <= '0;
      slots_used <= '0;
      slot_done  <= '0;
      slot_owned <= '0;
    end else if (drain_q.link_reset) begin
      alloc_slot <= '0;
      free_slot  <= '0;
      slots_used <= '0;
      slot_done  <= '0;
      slot_owned <= '0;
    end else begin
      if (cut) begin
        alloc_slot             <= alloc_slot + 1'b1;
        slot_owned[alloc_slot] <= 1'b1;
      end
      if (slot_free_now) begin
        free_slot             <= free_slot + 1'b1;
        slot_done[free_slot]  <= 1'b0;
        slot_owned[free_slot] <= 1'b0;
      end
      if (release_valid) begin
        slot_done[release_index] <= 1'b1;
      end
      if (drop_valid) begin
        slot_done[drop_index] <= 1'b1;
      end
      slots_used <= slots_used + SLOT_COUNT_BITS'(cut) - SLOT_COUNT_BITS'(slot_free_now);
    end
  end

  // ===========================================================================
  // PIECE QUEUES
  // ===========================================================================
  track_t                       track_head;
  logic                         track_valid;
  logic                         track_pop;
  logic   [SLOT_COUNT_BITS-1:0] pieces_arrived;  // pieces whose last R beat is in
  logic                         piece_head_valid;

  // verilator lint_off PINCONNECTEMPTY
  // both queues hold one entry per slot, so their counts are not needed
  lrc_fifo #(
      .T    (track_t),
      .DEPTH(SLOTS)
  ) u_track (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (cut),
      .in_ready (track_ready),
      .in_data  (track_in),
      .out_valid(track_valid),
      .out_ready(track_pop),
      .out_data (track_head),
      .count    ()
  );

  lrc_tx_queue #(
      .T    (dma_piece_t),
      .DEPTH(SLOTS)
  ) u_pieces (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (flush),
      .in_valid    (cut),
      .in_ready    (piece_ready),
      .in_data     (piece_in),
      .out_valid   (piece_head_valid),
      .out_ready   (piece_pop),
      .out_data    (piece),
      .follow_valid(),
      .follow_data (),
      .count       ()
  );

  // verilator lint_on PINCONNECTEMPTY

  assign piece_valid = piece_head_valid && pieces_arrived != '0 && !flush;

  // ===========================================================================
  // REQUEST HEADERS
  // ===========================================================================
  // Each slot keeps the header of the request that owns it, for the log of a
  // CA completion. The write runs in every cycle of the split while the next
  // slot is free, so its enable does not wait for ARREADY. The read follows
  // the head piece, whose slot stays owned until its completion is released,
  // so the two never meet in one row.
  lrc_regfile #(
      .WIDTH($bits(hdr_wire_t)),
      .DEPTH(SLOTS)
  ) u_headers (
      .clk       (clk),
      .rst_n     (rst_n),
      .write     (splitting && !slot_owned[alloc_slot]),
      .write_addr(alloc_slot),
      .write_data(hdr_encode(request)),
      .read      (piece_valid),
      .read_addr (piece_index),
      .read_data (piece_header)
  );

  // ===========================================================================
  // R INTO THE READ BUFFER
  // ===========================================================================
  logic        [                1:0] beat_line;  // beats of the current burst so far
  logic                              burst_error;
  logic        [          SLOTS-1:0] slot_error;
  logic        [LINE_INDEX_BITS-1:0] write_line;
  logic                              r_fire;
  logic                              r_write;
  ecc_inject_t                       inject_armed;  // kept until the next R write

  assign write_line = {track_head.slot, track_head.first_line + beat_line};

  // The transmit reader owns the bank it reads, so R waits a cycle instead.
  // The unit forms RREADY from these and the read request, which keeps the
  // path from buffer_read to RREADY out of the block.
  assign r_open = running && track_valid && !drain_q.link_reset;
  assign r_discard = running && drain_q.drain;
  assign r_bank = write_line[0];
  assign r_fire = r_valid && r_ready;
  assign r_write = r_fire && !drain_q.drain;
  assign track_pop = r_write && r_last;
  assign piece_error = slot_error[piece_index];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_line      <= '0;
      burst_error    <= 1'b0;
      slot_error     <= '0;
      pieces_arrived <= '0;
      inject_armed   <= '0;
    end else if (flush) begin
      beat_line      <= '0;
      burst_error    <= 1'b0;
      pieces_arrived <= '0;
      inject_armed   <= '0;
    end else begin
      if (r_write) begin
        beat_line   <= r_last ? 2'd0 : beat_line + 2'd1;
        burst_error <= r_last ? 1'b0 : burst_error || r_resp != AXI_RESP_OKAY;
      end
      if (track_pop) begin
        slot_error[track_head.slot] <= burst_error || r_resp != AXI_RESP_OKAY;
      end
      pieces_arrived <= pieces_arrived + SLOT_COUNT_BITS'(track_pop) - SLOT_COUNT_BITS'(piece_pop);
      if (inject.single_bit || inject.double_bit) begin
        inject_armed <= inject;
      end else if (r_write) begin
        inject_armed <= '0;
      end
    end
  end

  // BANKS
  logic        [1:0]      bank_valid;
  beat_t       [1:0]      bank_data;
  logic        [1:0][7:0] bank_uncorrectable;
  ecc_event_t  [1:0]      bank_ecc;
  logic        [1:0]      read_bank;
  ecc_inject_t            held_inject;

  assign held_inject.double_bit = inject.double_bit || inject_armed.double_bit;
  assign held_inject.single_bit = (inject.single_bit || inject_armed.single_bit) &&
                                  !held_inject.double_bit;

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    logic bank_read;
    logic bank_write;

    assign bank_read  = buffer_read.valid && buffer_read.line[0] == bank[0];
    assign bank_write = r_write && write_line[0] == bank[0];

    lrc_ram #(
        .WIDTH(DATA_BITS),
        .DEPTH(BANK_LINES)
    ) u_ram (
        .clk(clk),
        .rst_n(rst_n),
        .req(bank_read || bank_write),
        .write(bank_write),
        .addr(bank_write ? write_line[LINE_INDEX_BITS-1:1] : buffer_read.line[LINE_INDEX_BITS-1:1]),
        .wdata(r_data),
        .inject(bank_write ? held_inject : '0),
        .rvalid(bank_valid[bank]),
        .rdata(bank_data[bank]),
        .uncorrectable(bank_uncorrectable[bank]),
        .ecc(bank_ecc[bank])
    );
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_bank <= '0;
    end else begin
      read_bank <= {read_bank[0], buffer_read.line[0]};
    end
  end

  assign buffer_data.valid = |bank_valid;
  assign buffer_data.data = bank_data[read_bank[1]];
  assign buffer_data.uncorrectable = bank_uncorrectable[read_bank[1]];
  assign buffer_ecc.corrected = bank_ecc[0].corrected || bank_ecc[1].corrected;
  assign buffer_ecc.uncorrectable = bank_ecc[0].uncorrectable || bank_ecc[1].uncorrectable;

  // ===========================================================================
  // OUTSTANDING READS
  // ===========================================================================
  logic [SLOT_COUNT_BITS-1:0] reads_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_open <= '0;
    end else if (drain_q.link_reset) begin
      reads_open <= '0;
    end else begin
      reads_open <= reads_open + SLOT_COUNT_BITS'(ar_valid && ar_ready) -
                    SLOT_COUNT_BITS'(r_fire && r_last);
    end
  end

  assign idle = !ar_valid && reads_open == '0;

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

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      ar_valid && !ar_ready |=> ar_valid && $stable(
      ar
  ));
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      r_valid && r_last |-> reads_open != '0);
  // a slot is never owned twice and only an owned slot is released
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      cut |-> !slot_owned[alloc_slot]);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                   release_valid |-> slot_owned[release_index] &&
                   !slot_done[release_index]);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                   drop_valid |-> slot_owned[drop_index] &&
                   !slot_done[drop_index]);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                   release_valid && drop_valid |-> release_slot != drop_slot);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      slots_used <= SLOT_COUNT_BITS'(SLOTS));
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) r_write |-> track_valid);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) piece_pop |-> piece_valid);
  // the header of an owned slot is never rewritten, and a read never meets a write
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      piece_valid |-> slot_owned[piece_index]);
`endif

endmodule
