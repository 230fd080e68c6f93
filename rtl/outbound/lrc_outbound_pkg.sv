// Types passed between lrc_axi_out and lrc_tag_tracker.
package lrc_outbound_pkg;
  import lrc_pkg::*;

  // ===========================================================================
  // SIZES
  // ===========================================================================
  localparam int unsigned ID_BITS = 16;  // AXI ID as carried here, upper bits zero
  localparam int unsigned BLOCK_DW = 32;
  localparam int unsigned ANSWER_MARGIN = 24;  // cycles, acceptance and answer pipelines twice
  localparam int unsigned CONTAIN_CYCLES = 16;  // detection to drain, the most containment may take
  localparam logic [31:0] DEFAULT_TIMEOUT = 32'd26_650_000;  // 50 ms at 533 MHz, below 2^31

  // Completion ring positions are DW indexes inside the configured ring, and
  // its lines hold 16 DWs. The line field of a ring read is sized for the
  // largest ring, so the bits above a smaller ring stay zero.
  function automatic int unsigned cpl_position_bits(int unsigned ring_bytes);
    return $clog2(ring_bytes / 4);
  endfunction

  function automatic logic [8:0] cpl_line_mask(int unsigned ring_bytes);
    return 9'((1 << (cpl_position_bits(ring_bytes) - DW_INDEX_BITS)) - 1);
  endfunction

  // Completion records of the tag table, one per completion with data
  function automatic int unsigned cpl_records(int unsigned num_tags);
    return 4 * num_tags;
  endfunction

  typedef logic [ID_BITS-1:0] axi_id_t;

  // ===========================================================================
  // REQUESTS AND ANSWERS
  // ===========================================================================
  typedef enum logic [2:0] {
    ANSWER_TAGS     = 3'd0,  // data from completions
    ANSWER_DECERR   = 3'd1,
    ANSWER_SLVERR   = 3'd2,
    ANSWER_ALL_ONES = 3'd3,  // OKAY with all-ones data
    ANSWER_LOCAL    = 3'd4   // OKAY with the local configuration DW
  } answer_e;

  typedef enum logic [1:0] {
    KIND_MEM_READ = 2'd0,
    KIND_NP_READ  = 2'd1,  // I/O or configuration read, one DW
    KIND_NP_WRITE = 2'd2   // I/O or configuration write, one DW
  } request_kind_e;

  // One per accepted AR, in acceptance order
  typedef struct packed {
    axi_id_t     id;
    logic [8:0]  beats;       // 1 to 256
    logic [2:0]  size;
    logic [1:0]  burst;
    logic [11:0] address;     // AXI address inside its 4 KB page
    answer_e     answer;
    logic [31:0] local_data;
    logic [31:0] accepted;    // cycle of the AR handshake
  } read_ticket_t;

  // What a tag was taken for
  typedef struct packed {
    request_kind_e kind;
    logic          is_config;      // configuration request: UR reads all-ones, CRS re-issued
    logic [6:0]    lower_address;  // first byte inside the 128-byte block
    logic [7:0]    byte_count;     // 1 to 128
    logic [5:0]    length;         // DW, 1 to 32
    logic [7:0]    beats;          // R beats this tag supplies, 1 to 128
    logic          vendor_id;      // configuration read of both Vendor ID bytes
    logic          first_piece;    // memory read: no piece of its AR taken yet
    logic          last_piece;
    logic [8:0]    read_pieces;    // memory read: pieces of its AR, at most
  } tag_info_t;

  // An I/O or configuration write waiting for its tag
  typedef struct packed {
    logic [31:0] data;
    tlp_hdr_t    hdr;
  } parked_t;

  // One per accepted AW, in acceptance order, once its W data is consumed
  typedef struct packed {
    logic       parked;  // non-posted write: B follows its completion
    logic [1:0] resp;
  } write_done_t;

  // ===========================================================================
  // ADDRESS DECODE
  // ===========================================================================
  typedef enum logic [2:0] {
    ROUTE_MISS   = 3'd0,
    ROUTE_MEM    = 3'd1,
    ROUTE_NP     = 3'd2,  // I/O or configuration request with a tag
    ROUTE_LOCAL  = 3'd3,  // the root port's own configuration space
    ROUTE_ABSENT = 3'd4,  // no such function: reads all-ones, writes dropped
    ROUTE_SLVERR = 3'd5
  } route_e;

  // An AR or AW as held by the decode stages
  typedef struct packed {
    axi_id_t     id;
    logic [63:0] address;
    logic [7:0]  len;
    logic [2:0]  size;
    logic [1:0]  burst;
    logic [31:0] accepted;  // cycle of the handshake
  } command_t;

  typedef struct packed {
    command_t     command;
    route_e       route;     // drain not applied
    window_kind_e kind;
    logic [51:0]  page;      // translated 4 KB page
    logic         above_4g;  // a memory request needs a 4-DW header
    logic         type1;     // configuration request past the secondary bus
  } decoded_t;

  // I/O or configuration header without tag and byte enables
  // verilator lint_off UNUSEDSIGNAL
  // Only the kind, the page and the address are read.
  function automatic tlp_hdr_t np_header(decoded_t decoded, logic write, logic [15:0] requester_id);
    tlp_hdr_t header;
    header              = '0;
    header.requester_id = requester_id;
    header.length       = 10'd1;
    if (decoded.kind == WIN_IO) begin
      header.fmt_type = write ? FT_IOWR : FT_IORD;
      header.address  = {32'h0, decoded.page[19:0], decoded.command.address[11:2], 2'b00};
    end else begin
      if (decoded.type1) begin
        header.fmt_type = write ? FT_CFGWR1 : FT_CFGRD1;
      end else begin
        header.fmt_type = write ? FT_CFGWR0 : FT_CFGRD0;
      end
      header.target_id    = decoded.page[15:0];
      header.cfg_register = decoded.command.address[11:2];
    end
    return header;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // One-beat TLP of a kept I/O or configuration request
  function automatic tlp_beat_t parked_tlp(parked_t entry);
    tlp_beat_t tlp;
    tlp            = '0;
    tlp.hdr        = entry.hdr;
    tlp.sop        = 1'b1;
    tlp.eop        = 1'b1;
    tlp.data[31:0] = entry.data;
    return tlp;
  endfunction

  // ===========================================================================
  // READ ANSWER BEATS
  // ===========================================================================
  typedef enum logic [1:0] {
    SOURCE_RING  = 2'd0,
    SOURCE_ONES  = 2'd1,
    SOURCE_LOCAL = 2'd2
  } beat_source_e;

  // One R beat as planned, waiting for its ring lines
  typedef struct packed {
    axi_id_t             id;
    logic                last;
    logic [1:0]          resp;
    beat_source_e        source;
    logic                two_lines;
    logic [4:0]          shift;
    logic [31:0]         local_data;
    logic                finish;      // the tag ends with this beat
    logic [TAG_BITS-1:0] tag;
  } beat_plan_t;

  // Ring lines of one 64-byte half of a tag
  typedef struct packed {
    logic [8:0] line;
    logic       two_lines;
    logic [4:0] shift;
  } ring_lines_t;

  // Positions of a smaller ring are given zero-extended, and line_mask
  // (cpl_line_mask) folds the line number back into that ring.
  // verilator lint_off UNUSEDSIGNAL
  // Only the line number of each position is compared.
  function automatic ring_lines_t ring_lines(
      input logic half, input logic [12:0] base0, input logic [12:0] base1, input logic split,
      input logic [4:0] first_dw, input logic [5:0] length, input logic [8:0] line_mask);
    ring_lines_t        lines;
    logic        [12:0] q;
    logic        [ 5:0] last_dw;
    logic        [ 4:0] low_lane;
    logic        [ 4:0] high_lane;
    logic        [12:0] low_position;
    logic        [12:0] high_position;
    last_dw = 6'(first_dw) + length - 6'd1;
    if (half && split) begin
      q = base1 + 13'd16;
    end else begin
      q = base0 + (half ? 13'd16 : 13'd0);
    end
    if (!half) begin
      low_lane  = first_dw[4] ? 5'd0 : first_dw;
      high_lane = last_dw >= 6'd16 ? 5'd15 : last_dw[4:0];
    end else begin
      low_lane  = first_dw[4] ? {1'b0, first_dw[3:0]} : 5'd0;
      high_lane = 5'(last_dw - 6'd16);
    end
    low_position    = q + 13'(low_lane);
    high_position   = q + 13'(high_lane);
    lines.line      = low_position[12:4] & line_mask;
    lines.two_lines = high_position[12:4] != low_position[12:4];
    lines.shift     = q[4:0] - {lines.line[0], 4'd0};
    return lines;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // ===========================================================================
  // READ PIECES
  // ===========================================================================
  // Shape of an AR burst, worked out before its first piece. Every piece ends
  // at address | end_mask or at the last byte of the walk, whichever is lower.
  typedef struct packed {
    logic [2:0]  size;
    logic        fixed;
    logic        wrap;
    logic [6:0]  size_mask;   // beat bytes less one
    logic [6:0]  end_mask;    // 128-byte block, the smaller wrap region, or the beat when FIXED
    logic [11:0] wrap_base;
    logic [11:0] wrap_last;   // last byte of the wrap region
    logic [11:0] start_last;  // byte before the aligned start, end of the walk after the wrap
    logic [14:0] walk_last;   // last byte of the first walk, out of reach when it wraps first
  } read_shape_t;

  // One read piece: one tag and one TLP inside one 128-byte block
  typedef struct packed {
    logic [11:0] address;         // first byte
    logic [5:0]  length;          // DW
    logic [3:0]  first_be;
    logic [3:0]  last_be;
    logic [7:0]  byte_count;
    logic [7:0]  beats;
    logic        last;
    logic [11:0] next_address;
    logic [8:0]  next_left;       // beats after this piece, FIXED only
    logic [14:0] next_walk_last;
  } read_piece_t;

  // ===========================================================================
  // TAG FIELDS
  // ===========================================================================
  // Request fields of a tag, kept in register files, with the piece shapes of
  // its completions worked out at the take
  typedef struct packed {
    request_kind_e kind;
    logic          is_config;
    logic [6:0]    lower;
    logic [7:0]    byte_count;
    logic [5:0]    length;
    logic          crosses;        // a memory read cut at the 64-byte boundary
    logic [5:0]    first_length;   // DW up to the boundary
    logic [7:0]    second_count;   // byte count of the second piece
    logic [5:0]    second_length;
  } tag_fields_t;

  // verilator lint_off UNUSEDSIGNAL
  // The beat count belongs to the answer side.
  function automatic tag_fields_t tag_fields(tag_info_t info);
    tag_fields_t fields;
    logic [7:0]  reach;
    reach                = {1'b0, info.lower_address} + info.byte_count;
    fields.kind          = info.kind;
    fields.is_config     = info.is_config;
    fields.lower         = info.lower_address;
    fields.byte_count    = info.byte_count;
    fields.length        = (info.kind == KIND_NP_WRITE) ? 6'd0 : info.length;
    fields.crosses       = !info.lower_address[6] && reach > 8'd64;
    fields.first_length  = 6'd16 - {2'b00, info.lower_address[5:2]};
    fields.second_count  = reach - 8'd64;
    fields.second_length = info.length - fields.first_length;
    return fields;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

endpackage
