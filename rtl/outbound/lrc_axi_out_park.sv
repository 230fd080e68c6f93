// Park of I/O and configuration writes waiting for a non-posted tag.
module lrc_axi_out_park
  import lrc_pkg::*;
  import lrc_outbound_pkg::*;
#(
    parameter lrc_config_t CFG = LRC_DEFAULT_CONFIG,
    localparam int unsigned TAG_INDEX_BITS = $clog2(CFG.num_tags)
) (
    input logic clk,
    input logic rst_n,
    input logic ten_bit_tag_enable,
    input logic park_push,
    output logic park_in_ready,
    input parked_t park_entry,
    output logic head_valid,
    input logic [TAG_INDEX_BITS-1:0] np_tag,
    input logic take,  // the head takes its tag or leaves without one
    input logic take_tlp,  // and goes to the TLP register with the tag
    output tag_info_t take_info,
    output logic park_valid,
    input logic park_ready,
    output tlp_beat_t park_tlp,
    output logic busy
);

  parked_t park_head;

  // QUEUE

  lrc_fifo #(
      .T    (parked_t),
      .DEPTH(CFG.np_write_park)
  ) u_park (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (park_push),
      .in_ready (park_in_ready),
      .in_data  (park_entry),
      .out_valid(head_valid),
      .out_ready(take),
      .out_data (park_head),
      // verilator lint_off PINCONNECTEMPTY
      // the fill level is not needed
      .count    ()
      // verilator lint_on PINCONNECTEMPTY
  );

  // TAG AND TLP
  // The take is decided in lrc_axi_out, because it follows the tag offer and
  // the expiry from the ports in the same cycle, and the layout takes this
  // module as a block.
  always_comb begin
    take_info            = '0;
    take_info.kind       = KIND_NP_WRITE;
    take_info.is_config  = hdr_is_cfg(park_head.hdr.fmt_type);
    take_info.byte_count = 8'd4;
    take_info.length     = 6'd1;
    take_info.beats      = 8'd1;
  end

  logic [TAG_BITS-1:0] park_wire_tag;

  always_comb begin
    park_wire_tag                     = '0;
    park_wire_tag[TAG_INDEX_BITS-1:0] = np_tag;
    park_wire_tag[8]                  = ten_bit_tag_enable;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      park_valid <= 1'b0;
    end else if (take_tlp) begin
      park_valid <= 1'b1;
    end else if (park_ready) begin
      park_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (take_tlp) begin
      park_tlp         <= parked_tlp(park_head);
      park_tlp.hdr.tag <= park_wire_tag;
    end
  end

  assign busy = head_valid || park_valid;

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
      park_valid && !park_ready |=> park_valid && $stable(
      park_tlp
  ));

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) park_push |-> park_in_ready);

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) take |-> head_valid);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) take_tlp |-> take && !park_valid);
`endif

endmodule
