// Completion formation of the inbound bridge: pieces cut at MPS and 64-byte boundaries.
module lrc_axi_in_cpl
  import lrc_pkg::*;
  import lrc_transmit_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       flush,
    input  logic       [          2:0] max_payload,
    input  logic       [         15:0] completer_id,
    // pieces whose data is in the read buffer
    input  logic                       piece_valid,
    output logic                       piece_pop,
    input  dma_piece_t                 piece,
    input  logic                       piece_error,
    input  hdr_wire_t                  piece_header,  // a cycle after the piece was at the head
    // pieces of a failed request free their slot here
    output logic                       drop_valid,
    output logic       [SLOT_BITS-1:0] drop_slot,
    // to lrc_tx_tl
    output logic                       cpl_valid,
    input  logic                       cpl_ready,
    output dma_cpl_t                   cpl,
    output hdr_wire_t                  cpl_header,    // request a CA completion answers
    output logic                       idle
);

  // ===========================================================================
  // CHUNK STATE
  // ===========================================================================
  logic        active;  // a piece is partly sent
  logic [ 6:0] chunk_start;  // DW inside the slot, 64 when done
  logic [12:0] chunk_bytes;  // byte count at chunk_start
  logic        failed;  // an earlier piece of this request got an error

  logic [ 6:0] start;
  logic [12:0] byte_count;
  logic        first_chunk;
  logic [ 6:0] piece_end;
  logic [ 6:0] cut;
  logic [ 6:0] chunk_end;
  logic [ 6:0] chunk_length;
  logic        last_chunk;
  logic        drop;
  logic        abort;
  logic        out_free;
  logic        step;

  assign start = active ? chunk_start : 7'(piece.start_dw);
  assign byte_count = active ? chunk_bytes : piece.byte_count;
  assign first_chunk = !active;
  assign piece_end = 7'(piece.start_dw) + piece.length;

  // At 128-byte MPS a chunk ends on the last 64-byte boundary within 128
  // bytes of its start. Larger settings send the whole piece.
  always_comb begin
    cut          = (max_payload == 3'd0) ? ((start + 7'd32) & 7'h70) : 7'd64;
    chunk_end    = (cut < piece_end) ? cut : piece_end;
    chunk_length = chunk_end - start;
    last_chunk   = chunk_end == piece_end;
  end

  assign drop = piece_valid && !piece.first && failed;
  assign abort = piece_valid && !drop && piece_error;
  assign out_free = !cpl_valid || cpl_ready;
  assign step = piece_valid && !flush && (drop || out_free);
  assign piece_pop = step && (drop || abort || last_chunk);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active      <= 1'b0;
      chunk_start <= '0;
      chunk_bytes <= '0;
      failed      <= 1'b0;
      drop_valid  <= 1'b0;
      drop_slot   <= '0;
    end else if (flush) begin
      active     <= 1'b0;
      failed     <= 1'b0;
      drop_valid <= 1'b0;
    end else begin
      drop_valid <= step && drop;
      drop_slot  <= piece.slot;
      if (step) begin
        if (drop || abort) begin
          active <= 1'b0;
          failed <= !piece.last;
        end else if (last_chunk) begin
          active <= 1'b0;
          failed <= 1'b0;
        end else begin
          active <= 1'b1;
          chunk_start <= chunk_end;
          chunk_bytes <= byte_count - {4'd0, chunk_length, 2'b00} +
                         (first_chunk ? 13'(piece.first_offset) : 13'd0);
        end
      end
    end
  end

  // ===========================================================================
  // HEADER
  // ===========================================================================
  dma_cpl_t formed;

  always_comb begin
    formed                   = '0;
    formed.hdr.fmt_type      = abort ? FT_CPL : FT_CPLD;
    formed.hdr.tc            = piece.tc;
    formed.hdr.ido           = piece.ido;
    formed.hdr.ro            = piece.ro;
    formed.hdr.ns            = piece.ns;
    formed.hdr.length        = abort ? 10'd0 : 10'(chunk_length);
    formed.hdr.requester_id  = piece.requester_id;
    formed.hdr.tag           = piece.tag;
    formed.hdr.completer_id  = completer_id;
    formed.hdr.cpl_status    = abort ? CPL_CA : CPL_SC;
    formed.hdr.byte_count    = byte_count[11:0];
    formed.hdr.lower_address = first_chunk ? piece.lower_address : {start[4:0], 2'b00};
    formed.line              = {piece.slot, start[5:4]};
    formed.dw                = start[3:0];
    formed.release_slot      = abort || last_chunk;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpl_valid <= 1'b0;
    end else if (flush) begin
      cpl_valid <= 1'b0;
    end else if (step && !drop) begin
      cpl_valid <= 1'b1;
    end else if (cpl_ready) begin
      cpl_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (step && !drop) begin
      cpl <= formed;
    end
  end

  assign idle = !cpl_valid && !active;

  // REQUEST HEADER
  // The header of an aborted piece arrives the cycle after its completion is
  // formed, and is held from then on while the completion waits.
  logic      header_fresh;
  hdr_wire_t header_held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      header_fresh <= 1'b0;
    end else begin
      header_fresh <= step && abort;
    end
  end

  always_ff @(posedge clk) begin
    if (header_fresh) begin
      header_held <= piece_header;
    end
  end

  assign cpl_header = header_fresh ? piece_header : header_held;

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
      cpl_valid && !cpl_ready && !flush |=>
                   cpl_valid && $stable(
      cpl
  ));
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) step && !drop && !abort |->
                   chunk_length != '0 && chunk_length <= 7'd64);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      step && !drop && !abort && !last_chunk |->
                   chunk_end[3:0] == 4'd0);
  // a CA header stays with its completion until it is taken
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      header_fresh |-> cpl_valid && cpl.hdr.cpl_status == CPL_CA);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      cpl_valid && !cpl_ready && !flush |=> $stable(
      cpl_header
  ));
`endif

endmodule
