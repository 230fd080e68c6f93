// Free read tags of the tag table, collected from the to-free bitmap into a FIFO.
module lrc_tag_table_free
  import lrc_pkg::*;
#(
    parameter lrc_config_t CFG = LRC_DEFAULT_CONFIG,
    localparam int unsigned TAG_INDEX_BITS = $clog2(CFG.num_tags)
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      flush,
    // verilator lint_off UNUSEDSIGNAL
    // Only the read tags are collected here.
    input  logic [  CFG.num_tags-1:0] to_free,
    // verilator lint_on UNUSEDSIGNAL
    output logic                      collect,
    output logic [TAG_INDEX_BITS-1:0] collect_tag,
    output logic                      free_valid,
    output logic [TAG_INDEX_BITS-1:0] free_head,
    input  logic                      free_pop
);

  localparam int unsigned READ_TAGS = CFG.num_tags - CFG.np_write_tags;
  localparam int unsigned GROUP = 16;
  localparam int unsigned GROUPS = (CFG.num_tags + GROUP - 1) / GROUP;
  localparam int unsigned GROUP_BITS = (GROUPS > 1) ? $clog2(GROUPS) : 1;

  typedef logic [TAG_INDEX_BITS-1:0] tag_t;

  // ===========================================================================
  // COLLECT
  // ===========================================================================
  // Two registered steps (group, then bit), so no cycle searches all tags at
  // once.
  logic [    GROUPS-1:0] group_any;
  logic                  group_found;
  logic [GROUP_BITS-1:0] group_pick;
  logic                  free_in_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_any   <= '0;
      group_found <= 1'b0;
      group_pick  <= '0;
    end else begin
      for (int g = 0; g < GROUPS; g++) begin
        group_any[g] <= 1'b0;
        for (int b = 0; b < GROUP; b++) begin
          if (g * GROUP + b < int'(READ_TAGS) && to_free[g*GROUP+b]) begin
            group_any[g] <= 1'b1;
          end
        end
      end
      group_found <= 1'b0;
      for (int g = GROUPS - 1; g >= 0; g--) begin
        if (group_any[g]) begin
          group_found <= 1'b1;
          group_pick  <= GROUP_BITS'(g);
        end
      end
    end
  end

  always_comb begin
    collect     = 1'b0;
    collect_tag = '0;
    for (int b = GROUP - 1; b >= 0; b--) begin
      if (int'(group_pick) * GROUP + b < int'(READ_TAGS) &&
          to_free[int'(group_pick)*GROUP+b] && group_found && free_in_ready && !flush) begin
        collect     = 1'b1;
        collect_tag = tag_t'(int'(group_pick) * GROUP + b);
      end
    end
  end

  // ===========================================================================
  // FIFO
  // ===========================================================================
  lrc_fifo #(
      .T    (tag_t),
      .DEPTH(READ_TAGS)
  ) u_free (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (collect),
      .in_ready (free_in_ready),
      .in_data  (collect_tag),
      .out_valid(free_valid),
      .out_ready(free_pop),
      .out_data (free_head),
      // verilator lint_off PINCONNECTEMPTY
      // the fill level is not needed
      .count    ()
      // verilator lint_on PINCONNECTEMPTY
  );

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
      collect |-> collect_tag < tag_t'(READ_TAGS) && to_free[collect_tag]);

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      free_pop |-> free_valid);
`endif

endmodule
