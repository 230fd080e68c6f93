// Arrival records of the tag table and the completion ring free pointer.
module lrc_tag_table_records
  import lrc_pkg::*;
  import lrc_outbound_pkg::*;
#(
    parameter lrc_config_t CFG = LRC_DEFAULT_CONFIG,
    localparam int unsigned TAG_INDEX_BITS = $clog2(CFG.num_tags)
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      flush,
    // one record per completion with data
    input  logic                      push,
    input  logic [TAG_INDEX_BITS-1:0] push_tag,
    input  logic                      push_life,
    input  logic [               5:0] push_length,
    input  logic                      push_dropped,
    // tag flags
    input  logic [  CFG.num_tags-1:0] allocated,
    input  logic [  CFG.num_tags-1:0] quarantined,
    input  logic [  CFG.num_tags-1:0] life,
    // ring space given back
    output logic                      pop,
    output logic [               5:0] pop_length,
    output ring_ptr_t                 free_ptr,
    output logic                      empty
);

  localparam int unsigned RECORDS = cpl_records(CFG.num_tags);
  localparam int unsigned RECORD_BITS = $clog2(RECORDS);
  localparam int unsigned POS_BITS = cpl_position_bits(CFG.cpl_ring_bytes);
  localparam ring_ptr_t PTR_MASK = ring_ptr_t'((1 << (POS_BITS + 1)) - 1);  // position and wrap bit

  typedef logic [TAG_INDEX_BITS-1:0] tag_t;

  // One record per completion with data, in arrival order, holding its tag
  // and the life of the tag. The free pointer moves over the oldest record
  // once its data is no longer wanted: the tag was freed, taken again or
  // quarantined, or the record was dropped as it came.
  typedef struct packed {
    tag_t       tag;
    logic       life;
    logic [5:0] length;
    logic       dropped;
  } record_t;

  // ===========================================================================
  // RECORDS
  // ===========================================================================
  logic    [RECORD_BITS:0] record_head;
  logic    [RECORD_BITS:0] record_tail;
  logic    [RECORD_BITS-1:0] record_head_next;
  record_t                 record_in;
  record_t                 record_read;
  record_t                 record_bypass;
  logic                    record_bypass_valid;
  record_t                 record_at_head;

  assign record_in = '{tag: push_tag, life: push_life, length: push_length, dropped: push_dropped};
  assign record_head_next = flush ? '0 : record_head[RECORD_BITS-1:0] + RECORD_BITS'(pop);

  lrc_regfile #(
      .WIDTH($bits(record_t)),
      .DEPTH(RECORDS)
  ) u_records (
      .clk       (clk),
      .rst_n     (rst_n),
      .write     (push && !flush),
      .write_addr(record_tail[RECORD_BITS-1:0]),
      .write_data(record_in),
      .read      (1'b1),
      .read_addr (record_head_next),
      .read_data (record_read)
  );

  // A record written in the cycle it is read arrives through the bypass. The
  // bypass is also selected while the list is empty and takes only pushed
  // records, so that the head record is known before its row is first
  // written. In gate-level simulation the pop logic of the netlist does not
  // let an empty list mask an unknown row.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_bypass_valid <= 1'b1;
      record_bypass       <= '0;
    end else begin
      record_bypass_valid <= flush || record_tail == record_head + (RECORD_BITS + 1)'(pop);
      if (push) begin
        record_bypass <= record_in;
      end
    end
  end

  assign record_at_head = record_bypass_valid ? record_bypass : record_read;
  assign pop = record_head != record_tail &&
               (record_at_head.dropped || !allocated[record_at_head.tag] ||
                quarantined[record_at_head.tag] || life[record_at_head.tag] != record_at_head.life);
  assign pop_length = record_at_head.length;
  assign empty      = record_head == record_tail;

  // ===========================================================================
  // POINTERS
  // ===========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_head <= '0;
      record_tail <= '0;
      free_ptr    <= '0;
    end else if (flush) begin
      record_head <= '0;
      record_tail <= '0;
      free_ptr    <= '0;
    end else begin
      if (push) begin
        record_tail <= record_tail + 1'b1;
      end
      if (pop) begin
        record_head <= record_head + 1'b1;
        free_ptr    <= (free_ptr + RING_PTR_BITS'(pop_length)) & PTR_MASK;
      end
    end
  end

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

  // records never overrun
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (record_tail - record_head) <= (RECORD_BITS + 1)'(RECORDS));

  // no record is written over one still in use
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      push |-> (record_tail - record_head) < (RECORD_BITS + 1)'(RECORDS));
`endif

endmodule
