// Release cycle decision: whether a released completion fits its tag, ends it or is re-issued.
module lrc_tag_table_decide
  import lrc_pkg::*;
  import lrc_outbound_pkg::*;
#(
    parameter lrc_config_t CFG = LRC_DEFAULT_CONFIG,
    localparam int unsigned TAG_INDEX_BITS = $clog2(CFG.num_tags),
    localparam int unsigned POS_BITS = cpl_position_bits(CFG.cpl_ring_bytes)
) (
    input logic drain,
    input logic rel_take,
    input logic [TAG_INDEX_BITS-1:0] rel_tag,  // from a register
    // verilator lint_off UNUSEDSIGNAL
    // A release is known by status, type, length, lower address and ring position.
    input cpl_release_t cpl_release,
    // verilator lint_on UNUSEDSIGNAL
    // tag flags
    input logic [CFG.num_tags-1:0] allocated,
    input logic [CFG.num_tags-1:0] sent,
    input logic [CFG.num_tags-1:0] complete,
    input logic [CFG.num_tags-1:0] released,
    input logic [CFG.num_tags-1:0] quarantined,
    input logic [CFG.num_tags-1:0] crosses,
    input logic [CFG.np_write_tags-1:0] np_write,
    input logic [CFG.np_write_tags-1:0] retry_left,
    input logic [6:0] lower[CFG.num_tags],
    // decision
    output logic [CFG.num_tags-1:0] accept_each,
    output logic rel_second,
    output logic rel_data,
    output logic [5:0] rel_length,
    output logic rel_accept,  // a fitting release changes the tag
    output logic rel_unfit,
    output logic rel_crs_retry,
    output logic rel_completes,
    output logic rel_bad,
    output logic [2:0] rel_status,  // EP is kept as CA
    output logic [POS_BITS-1:0] rel_base,
    // a completion of the lookahead, after this cycle's release
    input logic [TAG_INDEX_BITS-1:0] ahead_tag,  // from a register
    // verilator lint_off UNUSEDSIGNAL
    input tlp_hdr_t ahead_hdr,
    // verilator lint_on UNUSEDSIGNAL
    output logic ahead_done  // a read tag that the completion ends
);

  localparam int unsigned NUM_TAGS = CFG.num_tags;
  localparam int unsigned NP_BASE = NUM_TAGS - CFG.np_write_tags;
  localparam int unsigned NP_INDEX_BITS = (CFG.np_write_tags > 1) ? $clog2(CFG.np_write_tags) : 1;

  typedef logic [TAG_INDEX_BITS-1:0] tag_t;
  typedef logic [NP_INDEX_BITS-1:0] np_index_t;

  typedef struct packed {
    logic       allocated;
    logic       sent;
    logic       complete;
    logic       released;
    logic       crosses;
    logic [6:0] lower;
  } flags_t;

  typedef struct packed {
    logic fits;
    logic ends;  // a read tag, or a non-posted tag without re-issue
  } verdict_t;

  // A memory read is whole or cut once at the 64-byte boundary, so a first
  // piece ends the tag unless it stops at the boundary, and a second piece
  // always ends it. A second copy of a piece passes lookup while the first
  // is not yet released, and is caught here against the released progress.
  // verilator lint_off UNUSEDSIGNAL
  function automatic verdict_t read_verdict(input flags_t f, input tlp_hdr_t header);
    verdict_t       v;
    logic           bad;
    logic     [5:0] length;
    logic           whole;
    bad = header.cpl_status != CPL_SC;
    length = 6'(hdr_length_dw(header.length));
    whole = length > 6'd16 - {2'b00, header.lower_address[5:2]};
    v.fits = f.allocated && f.sent && !f.complete &&
             (bad || (f.released ? header.lower_address == 7'h40 : header.lower_address == f.lower));
    v.ends = v.fits && (bad || !hdr_has_data(header.fmt_type) || f.released || !f.crosses || whole);
    return v;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // ===========================================================================
  // THE RELEASED TAG
  // ===========================================================================
  // The tag comes from a register, so the flags are read first and the
  // header is compared against them.
  tlp_hdr_t  hdr;
  flags_t    flags;
  verdict_t  read_side;
  logic      np;
  np_index_t np_index;
  logic      np_fits;
  logic      retry;
  logic      fits;

  assign hdr = cpl_release.hdr;
  assign np = rel_tag >= tag_t'(NP_BASE);
  assign np_index = np_index_t'(rel_tag - tag_t'(NP_BASE));
  assign flags = '{
          allocated: allocated[rel_tag],
          sent: sent[rel_tag],
          complete: complete[rel_tag],
          released: released[rel_tag],
          crosses: crosses[rel_tag],
          lower: lower[rel_tag]
      };
  assign read_side = read_verdict(flags, hdr);
  assign np_fits = flags.allocated && flags.sent && !flags.complete;
  assign retry = np && hdr.cpl_status == CPL_CRS && !drain && retry_left[np_index] &&
                 !quarantined[rel_tag];
  assign fits = np ? np_fits : read_side.fits;

  assign rel_second = flags.released;
  assign rel_length = 6'(hdr_length_dw(hdr.length));
  assign rel_data = hdr.cpl_status == CPL_SC && hdr_has_data(
      hdr.fmt_type
  ) && !(np && np_write[np_index]);
  assign rel_accept = rel_take && fits;
  assign rel_unfit = rel_take && !fits;
  assign rel_crs_retry = fits && retry;
  assign rel_completes = np ? np_fits && !retry : read_side.ends;
  assign rel_bad = hdr.cpl_status != CPL_SC || hdr.ep;
  assign rel_status = hdr.ep ? CPL_CA : hdr.cpl_status;
  assign rel_base = POS_BITS'(cpl_release.ring_pos) -
                    (rel_second ? POS_BITS'(16) : POS_BITS'(flags.lower[6:2]));

  always_comb begin
    for (int t = 0; t < NUM_TAGS; t++) begin
      accept_each[t] = rel_accept && rel_tag == tag_t'(t);
    end
  end

  // ===========================================================================
  // LOOKAHEAD
  // ===========================================================================
  // The release of this cycle reaches the flags only at the clock edge, so
  // its effect on the same tag is added here.
  flags_t   ahead_flags;
  logic     ahead_same;
  // verilator lint_off UNUSEDSIGNAL
  // A completion that ends its tag fits it.
  verdict_t ahead_side;
  // verilator lint_on UNUSEDSIGNAL

  assign ahead_same = rel_accept && !rel_crs_retry && rel_tag == ahead_tag;

  always_comb begin
    ahead_flags = '{
        allocated: allocated[ahead_tag],
        sent: sent[ahead_tag],
        complete: complete[ahead_tag],
        released: released[ahead_tag],
        crosses: crosses[ahead_tag],
        lower: lower[ahead_tag]
    };
    if (ahead_same) begin
      ahead_flags.released = 1'b1;
      if (rel_completes) begin
        ahead_flags.complete = 1'b1;
      end
    end
  end

  assign ahead_side = read_verdict(ahead_flags, ahead_hdr);
  assign ahead_done = ahead_tag < tag_t'(NP_BASE) && ahead_side.ends;

endmodule
