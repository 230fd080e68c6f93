// Parameters of one read piece from its start address and the burst shape.
module lrc_axi_out_piece
  import lrc_outbound_pkg::*;
(
    input  logic        [11:0] address,
    input  logic        [ 8:0] left,       // beats still to cover
    input  logic        [14:0] walk_last,
    // verilator lint_off UNUSEDSIGNAL
    // The walk end comes on its own port, so it can move at the wrap.
    input  read_shape_t        shape,
    // verilator lint_on UNUSEDSIGNAL
    output read_piece_t        piece
);

  typedef struct packed {
    logic [7:0] beats;
    logic [7:0] byte_count;
    logic [5:0] length;
    logic [3:0] first_be;
    logic [3:0] last_be;
  } sizes_t;

  // Sizes of a piece from its first to its last byte inside one block
  function automatic sizes_t sizes(input logic [6:0] first, input logic [6:0] last,
                                   input logic [6:0] size_mask, input logic [2:0] size);
    sizes_t       result;
    logic   [6:0] span;
    logic   [3:0] first_mask;
    logic   [3:0] last_mask;
    span              = last - (first & ~size_mask);
    result.beats      = 8'(span >> size) + 8'd1;
    result.byte_count = 8'(last - first) + 8'd1;
    result.length     = 6'(last[6:2] - first[6:2]) + 6'd1;
    first_mask        = 4'hF << first[1:0];
    last_mask         = 4'hF >> (2'd3 - last[1:0]);
    if (last[6:2] == first[6:2]) begin
      result.first_be = first_mask & last_mask;
      result.last_be  = 4'h0;
    end else begin
      result.first_be = first_mask;
      result.last_be  = last_mask;
    end
    return result;
  endfunction

  // END OF THE PIECE
  // A piece ends at the last byte of its region or of the walk, whichever is
  // lower. The sizes are worked out for both ends beside the compare, so the
  // compare only selects.
  logic   [11:0] region_last;
  logic          walk_ends;
  sizes_t        region_sizes;
  sizes_t        walk_sizes;
  sizes_t        chosen;
  logic          wraps;

  assign region_last  = address | {5'd0, shape.end_mask};
  assign walk_ends    = walk_last <= {3'd0, region_last};
  assign region_sizes = sizes(address[6:0], region_last[6:0], shape.size_mask, shape.size);
  assign walk_sizes   = sizes(address[6:0], walk_last[6:0], shape.size_mask, shape.size);
  assign chosen       = walk_ends ? walk_sizes : region_sizes;
  assign wraps        = shape.wrap && !walk_ends && region_last == shape.wrap_last;

  always_comb begin
    piece                = '0;
    piece.address        = address;
    piece.beats          = chosen.beats;
    piece.byte_count     = chosen.byte_count;
    piece.length         = chosen.length;
    piece.first_be       = chosen.first_be;
    piece.last_be        = chosen.last_be;

    // next piece
    piece.last           = shape.fixed ? left == 9'd1 : walk_ends;
    piece.next_left      = left - 9'd1;
    piece.next_address   = region_last + 12'd1;
    piece.next_walk_last = walk_last;
    if (shape.fixed) begin
      piece.next_address = address;
    end else if (wraps) begin
      piece.next_address   = shape.wrap_base;
      piece.next_walk_last = {3'd0, shape.start_last};
    end
  end

endmodule
