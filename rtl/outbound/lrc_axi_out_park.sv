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
    // verilator lint_off UNUSEDSIGNAL
    // Only the tag mode and drain are read.
    input settings_t settings,
    input drain_t drain,
    // verilator lint_on UNUSEDSIGNAL
    input logic park_push,
    output logic park_in_ready,
    input parked_t park_entry,
    input logic np_tag_valid,
    input logic [TAG_INDEX_BITS-1:0] np_tag,
    input logic expire,  // the head passed its deadline without a tag
    output logic take_valid,
    output logic take_discard,
    output tag_info_t take_info,
    output logic park_valid,
    input logic park_ready,
    output tlp_beat_t park_tlp,
    output logic busy
);

  logic    park_out_valid;
  logic    park_pop;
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
      .out_valid(park_out_valid),
      .out_ready(park_pop),
      .out_data (park_head),
      // verilator lint_off PINCONNECTEMPTY
      // the fill level is not needed
      .count    ()
      // verilator lint_on PINCONNECTEMPTY
  );

  // TAG AND TLP
  // In drain, and at its deadline, a parked write leaves without a TLP and its
  // tag take is marked discard. A tag is taken only into an empty TLP
  // register, not in the cycle it empties, so no path runs from np_ready to
  // the take.
  logic leave;

  assign leave        = drain.drain || expire;
  assign take_discard = leave;
  assign take_valid   = park_out_valid && (leave || (np_tag_valid && !park_valid));
  assign park_pop     = take_valid;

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
    park_wire_tag[8]                  = settings.ten_bit_tag_enable;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      park_valid <= 1'b0;
    end else if (take_valid && !leave) begin
      park_valid <= 1'b1;
    end else if (park_ready) begin
      park_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (take_valid && !leave) begin
      park_tlp         <= parked_tlp(park_head);
      park_tlp.hdr.tag <= park_wire_tag;
    end
  end

  assign busy = park_out_valid || park_valid;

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

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) expire |-> park_out_valid);
`endif

endmodule
