// Tag state read for the answer engines, one cycle after the query tag.
module lrc_tag_table_query
  import lrc_pkg::*;
  import lrc_outbound_pkg::*;
#(
    parameter lrc_config_t CFG = LRC_DEFAULT_CONFIG,
    localparam int unsigned TAG_INDEX_BITS = $clog2(CFG.num_tags),
    localparam int unsigned POS_BITS = cpl_position_bits(CFG.cpl_ring_bytes)
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             flush,
    // flags and changes of this cycle
    input  logic        [  CFG.num_tags-1:0] complete,
    input  logic        [  CFG.num_tags-1:0] split,
    input  logic                             take,
    input  logic        [TAG_INDEX_BITS-1:0] take_tag,
    input  tag_fields_t                      take_fields,
    input  logic                             base0_write,
    input  logic                             base1_write,
    input  logic                             completes,    // the release ends its tag
    input  logic        [TAG_INDEX_BITS-1:0] rel_tag,
    input  logic        [      POS_BITS-1:0] rel_base,
    // read engine
    input  logic        [TAG_INDEX_BITS-1:0] r_query_tag,
    output logic                             r_complete,
    output logic                             r_is_config,
    output logic                             r_split,
    output logic        [      POS_BITS-1:0] r_base0,
    output logic        [      POS_BITS-1:0] r_base1,
    output logic        [               4:0] r_first_dw,
    output logic        [               5:0] r_length,
    // write engine
    input  logic        [TAG_INDEX_BITS-1:0] b_query_tag,
    output logic                             b_complete
);

  localparam int unsigned NUM_TAGS = CFG.num_tags;

  // ===========================================================================
  // REGISTER FILES
  // ===========================================================================
  logic [POS_BITS-1:0] base0_read;
  logic [POS_BITS-1:0] base1_read;
  // verilator lint_off UNUSEDSIGNAL
  // The read engine needs only some of the request fields.
  tag_fields_t r_fields;
  // verilator lint_on UNUSEDSIGNAL

  lrc_regfile #(
      .WIDTH(POS_BITS),
      .DEPTH(NUM_TAGS)
  ) u_base0 (
      .clk       (clk),
      .rst_n     (rst_n),
      .write     (base0_write),
      .write_addr(rel_tag),
      .write_data(rel_base),
      .read      (1'b1),
      .read_addr (r_query_tag),
      .read_data (base0_read)
  );

  lrc_regfile #(
      .WIDTH(POS_BITS),
      .DEPTH(NUM_TAGS)
  ) u_base1 (
      .clk       (clk),
      .rst_n     (rst_n),
      .write     (base1_write),
      .write_addr(rel_tag),
      .write_data(rel_base),
      .read      (1'b1),
      .read_addr (r_query_tag),
      .read_data (base1_read)
  );

  lrc_regfile #(
      .WIDTH($bits(tag_fields_t)),
      .DEPTH(NUM_TAGS)
  ) u_fields (
      .clk       (clk),
      .rst_n     (rst_n),
      .write     (take),
      .write_addr(take_tag),
      .write_data(take_fields),
      .read      (1'b1),
      .read_addr (r_query_tag),
      .read_data (r_fields)
  );

  // ===========================================================================
  // FLAGS AND BYPASS
  // ===========================================================================
  // The register files return the old row when a row is read and written in
  // one cycle, so a change to the query tag in that cycle is kept here.
  logic                complete_q;
  logic                complete_hit;
  logic                split_q;
  logic                split_hit;
  logic                take_hit;
  logic                base0_hit;
  logic                base1_hit;
  logic [POS_BITS-1:0] base_bypass;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      complete_q   <= 1'b0;
      split_q      <= 1'b0;
      complete_hit <= 1'b0;
      split_hit    <= 1'b0;
      take_hit     <= 1'b0;
      base0_hit    <= 1'b0;
      base1_hit    <= 1'b0;
      base_bypass  <= '0;
    end else begin
      complete_q   <= complete[r_query_tag];
      split_q      <= split[r_query_tag];
      complete_hit <= completes && rel_tag == r_query_tag;
      split_hit    <= base1_write && rel_tag == r_query_tag;
      take_hit     <= take && take_tag == r_query_tag;
      base0_hit    <= base0_write && rel_tag == r_query_tag;
      base1_hit    <= base1_write && rel_tag == r_query_tag;
      base_bypass  <= rel_base;
      if (flush) begin
        complete_q   <= 1'b0;
        complete_hit <= 1'b0;
        split_hit    <= 1'b0;
        take_hit     <= 1'b0;
      end
    end
  end

  // A take and a release of one tag never meet in a cycle.
  assign r_complete  = complete_hit || (complete_q && !take_hit);
  assign r_split     = split_hit || (split_q && !take_hit);
  assign r_base0     = base0_hit ? base_bypass : base0_read;
  assign r_base1     = base1_hit ? base_bypass : base1_read;
  assign r_is_config = r_fields.is_config;
  assign r_first_dw  = r_fields.lower[6:2];
  assign r_length    = r_fields.length;
  assign b_complete  = complete[b_query_tag];

endmodule
