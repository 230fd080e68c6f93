// Completion lookups of the tag table, each from its own copy of the request fields.
module lrc_tag_table_lookup
  import lrc_pkg::*;
  import lrc_outbound_pkg::*;
#(
    parameter lrc_config_t CFG = LRC_DEFAULT_CONFIG,
    localparam int unsigned TAG_INDEX_BITS = $clog2(CFG.num_tags)
) (
    input  logic                             clk,
    input  logic                             rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // Only the requester ID and the tag mode are read.
    input  settings_t                        settings,
    // verilator lint_on UNUSEDSIGNAL
    // fields written at the take
    input  logic                             take,
    input  logic        [TAG_INDEX_BITS-1:0] take_tag,
    input  tag_fields_t                      take_fields,
    // tag flags
    input  logic        [  CFG.num_tags-1:0] allocated,
    input  logic        [  CFG.num_tags-1:0] sent,
    input  logic        [  CFG.num_tags-1:0] complete,
    input  logic        [  CFG.num_tags-1:0] released,
    // lookups from lrc_rx_tl
    input  cpl_lookup_t [               2:0] cpl_lookup,
    output cpl_match_t  [               2:0] cpl_match
);

  typedef logic [TAG_INDEX_BITS-1:0] tag_t;

  // verilator lint_off UNUSEDSIGNAL
  // The prefix is checked apart, in tag_prefix_ok.
  function automatic tag_t tag_index(input logic [TAG_BITS-1:0] wire_tag);
    return tag_t'(wire_tag);
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // A wire tag names a tag of ours only with the prefix that the 10-bit mode sets.
  function automatic logic tag_prefix_ok(input logic [TAG_BITS-1:0] wire_tag, input logic ten_bit);
    logic [TAG_BITS-1:0] upper;
    upper = wire_tag >> TAG_INDEX_BITS;
    return ten_bit ? (upper == TAG_BITS'(1 << (8 - TAG_INDEX_BITS))) : (upper == '0);
  endfunction

  // ===========================================================================
  // FIELD COPIES
  // ===========================================================================
  tag_fields_t [2:0] field_data;

  for (genvar slot = 0; slot < 3; slot++) begin : g_fields
    lrc_regfile #(
        .WIDTH($bits(tag_fields_t)),
        .DEPTH(CFG.num_tags)
    ) u_fields (
        .clk       (clk),
        .rst_n     (rst_n),
        .write     (take),
        .write_addr(take_tag),
        .write_data(take_fields),
        .read      (cpl_lookup[slot].valid),
        .read_addr (tag_index(cpl_lookup[slot].tag)),
        .read_data (field_data[slot])
    );
  end

  // ===========================================================================
  // ANSWER
  // ===========================================================================
  // A lookup changes no state. lrc_rx_tl looks a completion up before its
  // verdict, so a rolled-back copy and its replay must get the same answer.
  // Progress is taken from releases only and checked again at the release.
  // The flags are sampled with the field read, and the answer is formed from
  // both registers in the next cycle.
  cpl_lookup_t [2:0] lookup_q;
  logic        [2:0] outstanding_q;
  logic        [2:0] released_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_q      <= '0;
      outstanding_q <= '0;
      released_q    <= '0;
    end else begin
      for (int s = 0; s < 3; s++) begin
        tag_t lookup_tag;
        lookup_tag = tag_index(cpl_lookup[s].tag);
        lookup_q[s]      <= cpl_lookup[s];
        outstanding_q[s] <= allocated[lookup_tag] && sent[lookup_tag] && !complete[lookup_tag];
        released_q[s]    <= released[lookup_tag];
      end
    end
  end

  always_comb begin
    cpl_match = '0;
    for (int s = 0; s < 3; s++) begin
      logic        first_piece;
      logic        second_piece;
      // verilator lint_off UNUSEDSIGNAL
      // valid is read through cpl_match, and is_config is not looked at
      cpl_lookup_t l;
      tag_fields_t f;
      // verilator lint_on UNUSEDSIGNAL
      l = lookup_q[s];
      f = field_data[s];
      first_piece = !released_q[s] && l.lower_address == f.lower &&
                    l.byte_count == 12'(f.byte_count);
      second_piece = f.crosses && l.lower_address == 7'h40 && l.byte_count == 12'(f.second_count) &&
                     l.length == 11'(f.second_length);
      cpl_match[s].valid = l.valid;
      if (l.valid && tag_prefix_ok(
              l.tag, settings.ten_bit_tag_enable
          ) && outstanding_q[s] && l.requester_id == settings.requester_id) begin
        if (l.cpl_status != CPL_SC) begin
          cpl_match[s].expected = 1'b1;
          cpl_match[s].last     = 1'b1;
        end else if (f.kind != KIND_MEM_READ) begin
          // Byte Count is not checked for a write's completion, because it
          // carries no data and some completers leave the field zero.
          cpl_match[s].expected = (f.kind == KIND_NP_WRITE || l.byte_count == 12'd4) &&
                                  l.lower_address == '0 &&
                                  l.length == ((f.kind == KIND_NP_READ) ? 11'd1 : 11'd0);
          cpl_match[s].last = 1'b1;
        end else if (first_piece && l.length == 11'(f.length)) begin
          cpl_match[s].expected = 1'b1;
          cpl_match[s].last     = 1'b1;
        end else if (first_piece && f.crosses && l.length == 11'(f.first_length)) begin
          cpl_match[s].expected = 1'b1;
        end else if (second_piece) begin
          cpl_match[s].expected = 1'b1;
          cpl_match[s].last     = 1'b1;
        end
      end
    end
  end

endmodule
