// Ring lines of the first R beat of each read slot, kept from the release of its first piece.
module lrc_tag_order_first
  import lrc_pkg::*;
  import lrc_outbound_pkg::*;
#(
    parameter lrc_config_t CFG = LRC_DEFAULT_CONFIG,
    parameter int unsigned SLOTS = 64,
    localparam int unsigned SLOT_BITS = $clog2(SLOTS)
) (
    input logic clk,
    input logic rst_n,
    input logic accept,
    input logic [SLOT_BITS-1:0] tail,
    input logic [6:0] ticket_lower,  // first byte inside its 128-byte block
    // the release and the slot of its tag
    input logic release_valid,
    // verilator lint_off UNUSEDSIGNAL
    // Status, EP, lower address, length and ring position are read.
    input cpl_release_t release_info,
    // verilator lint_on UNUSEDSIGNAL
    input logic release_first,  // of the first tag of its slot
    input logic [SLOT_BITS-1:0] release_slot,
    output logic release_good,  // SC without EP
    // the completion next in line and its slot
    input logic [SLOT_BITS-1:0] next_slot,
    input logic next_first_mark,  // the tag is its slot's first
    input logic [6:0] next_lower,
    input ring_lines_t next_lines,  // its own, should it hold the first beat
    output logic next_lines_ok,
    output ring_lines_t next_first
);

  localparam int unsigned POS_BITS = cpl_position_bits(CFG.cpl_ring_bytes);
  localparam logic [8:0] LINE_MASK = cpl_line_mask(CFG.cpl_ring_bytes);

  // The first R beat of a ticket always lies in the first piece of its first
  // tag, because a piece is either the whole tag or ends at the 64-byte
  // boundary. Its ring lines are kept from that piece's release, so the
  // release that completes the ticket can start the answer at once.
  logic        [         6:0] first_lower                                                  [SLOTS];
  logic        [   SLOTS-1:0] desc_valid;
  logic        [   SLOTS-1:0] desc_bad;  // a piece of the first tag is not SC or has EP
  ring_lines_t                desc_lines                                                   [SLOTS];
  ring_lines_t                release_lines;
  logic        [POS_BITS-1:0] release_base;
  logic                       release_shape;  // the lower address is the slot's first byte
  logic                       direct_first;  // the next completion is the first piece

  assign release_good = release_info.hdr.cpl_status == CPL_SC && !release_info.hdr.ep;
  assign release_shape = release_info.hdr.lower_address == first_lower[release_slot];
  assign release_base = POS_BITS'(release_info.ring_pos) -
                        POS_BITS'(release_info.hdr.lower_address[6:2]);
  assign release_lines = ring_lines(
      release_info.hdr.lower_address[6],
      13'(release_base),
      13'(release_base),
      1'b0,
      release_info.hdr.lower_address[6:2],
      6'(release_info.hdr.length),
      LINE_MASK
  );

  // ===========================================================================
  // DESCRIPTORS
  // ===========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_valid <= '0;
      desc_bad   <= '0;
    end else begin
      if (release_valid && release_first) begin
        if (!release_good) begin
          desc_bad[release_slot] <= 1'b1;
        end else if (release_shape) begin
          desc_valid[release_slot] <= 1'b1;
        end
      end
      if (accept) begin
        desc_valid[tail] <= 1'b0;
        desc_bad[tail]   <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      first_lower[tail] <= ticket_lower;
    end
    if (release_valid && release_first && release_good && !desc_valid[release_slot] && release_shape) begin
      desc_lines[release_slot] <= release_lines;
    end
  end

  // ===========================================================================
  // LOOKAHEAD
  // ===========================================================================
  // The release of this cycle may write the descriptor of the same slot.
  logic next_hit;
  logic next_valid_desc;
  logic next_bad_desc;

  assign next_hit = release_valid && release_first && release_slot == next_slot;
  assign next_valid_desc = desc_valid[next_slot] || (next_hit && release_good && release_shape);
  assign next_bad_desc = desc_bad[next_slot] || (next_hit && !release_good);
  assign direct_first = next_first_mark && next_lower == first_lower[next_slot];
  assign next_lines_ok = direct_first || (next_valid_desc && !next_bad_desc);
  assign next_first = direct_first ? next_lines :
                      desc_valid[next_slot] ? desc_lines[next_slot] : release_lines;

endmodule
