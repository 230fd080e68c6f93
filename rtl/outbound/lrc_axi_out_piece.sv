// Parameters of one read piece from its start address and the burst shape.
module lrc_axi_out_piece
  import lrc_outbound_pkg::*;
(
    input  logic        [11:0] address,
    input  logic        [ 8:0] left,      // beats still to cover
    input  logic        [14:0] walk_end,
    // verilator lint_off UNUSEDSIGNAL
    // The walk end comes on its own port, so it can move at the wrap.
    input  read_shape_t        shape,
    // verilator lint_on UNUSEDSIGNAL
    output read_piece_t        piece
);

  logic [11:0] aligned;
  logic [12:0] region_end;
  logic        walk_ends;
  logic [12:0] piece_end;
  logic [12:0] span;
  logic [ 1:0] last_byte;
  logic [10:0] end_dw;
  logic [ 3:0] first_mask;
  logic [ 3:0] last_mask;
  logic        wraps;

  // END OF THE PIECE
  // Both ends are compared at once instead of cutting the walk by beat
  // counts, so only one add and one compare sit ahead of the subtracts.
  assign aligned    = address & ~{5'd0, shape.size_mask};
  assign region_end = {1'b0, address | {5'd0, shape.end_mask}} + 13'd1;
  assign walk_ends  = walk_end <= {2'b00, region_end};
  assign piece_end  = walk_ends ? walk_end[12:0] : region_end;

  // SIZES
  assign span      = piece_end - {1'b0, aligned};
  assign last_byte = piece_end[1:0] - 2'd1;
  assign end_dw    = 11'((piece_end + 13'd3) >> 2);

  assign wraps = shape.wrap && !walk_ends && piece_end == shape.wrap_end;

  always_comb begin
    piece            = '0;
    piece.address    = address;
    piece.beats      = 8'(span >> shape.size);
    piece.byte_count = piece_end[7:0] - address[7:0];
    piece.length     = 6'(end_dw - {1'b0, address[11:2]});
    first_mask       = 4'hF << address[1:0];
    last_mask        = 4'hF >> (2'd3 - last_byte);
    if (piece.length == 6'd1) begin
      piece.first_be = first_mask & last_mask;
      piece.last_be  = 4'h0;
    end else begin
      piece.first_be = first_mask;
      piece.last_be  = last_mask;
    end

    // next piece
    piece.last          = shape.fixed ? left == 9'd1 : walk_ends;
    piece.next_left     = left - 9'd1;
    piece.next_address  = piece_end[11:0];
    piece.next_walk_end = walk_end;
    if (shape.fixed) begin
      piece.next_address = address;
    end else if (wraps) begin
      piece.next_address  = shape.wrap_base;
      piece.next_walk_end = {3'd0, shape.start};
    end
  end

endmodule
