// Posted writes of the inbound bridge: accept, AW, B and in-order retirement.
module lrc_axi_in_write
  import lrc_pkg::*;
#(
    parameter lrc_config_t CFG = LRC_DEFAULT_CONFIG,
    parameter int unsigned OUTSTANDING = 32
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             strict_posted,
    // verilator lint_off UNUSEDSIGNAL
    // contain is not needed here, and the MSI flag only matters to lrc_order
    input  drain_t           drain,
    // posted writes from lrc_order
    input  logic             write_valid,
    output logic             write_ready,
    input  inbound_request_t write_request,
    // verilator lint_on UNUSEDSIGNAL
    output logic             write_retire,
    // the root port's own MSI
    input  msi_request_t     msi_request,
    output logic             msi_ready,
    output ring_ptr_t        posted_ring_free_ptr,
    // head job for the data block, which loads it with the AW
    output logic             issue_ready,             // the head job goes with AWREADY and room
    output logic             writes_pending,          // an AW waits for its B
    output logic             job_msi,
    output logic      [31:0] job_msi_data,
    output logic      [ 8:0] job_first_line,
    output logic      [ 6:0] job_lines,
    output logic      [ 6:0] job_beats,
    output dw_index_t        job_start_lane,
    output dw_index_t        job_end_lane,
    output logic      [ 4:0] job_offset,
    output logic             job_lookahead,
    output logic             job_single,
    output logic      [ 3:0] job_first_be,
    output logic      [ 3:0] job_last_be,
    input  logic             read_job_ready,
    input  logic             format_job_ready,
    input  logic             poisoned,                // the data block used an uncorrectable line
    // AXI write channels
    output logic             aw_valid,
    input  logic             aw_ready,
    output axi_ax_t          aw,
    input  logic             b_valid,
    // the write that the next B answers
    output logic             b_own,                   // the own MSI
    output hdr_wire_t        b_header,
    // status
    output logic             idle
);

  localparam int unsigned RING_DW_BITS = $clog2(CFG.posted_ring_bytes / 4);
  localparam int unsigned RING_LINE_BITS = RING_DW_BITS - DW_INDEX_BITS;
  localparam int unsigned JOB_DEPTH = 4;
  localparam int unsigned OUTSTANDING_BITS = $clog2(OUTSTANDING + 1);
  localparam logic [AXI_ID_BITS-1:0] WRITE_ID = '0;

  typedef struct packed {
    logic        axi;         // makes an AXI write
    logic        has_data;    // frees ring space when retired
    ring_ptr_t   free_ptr;
    logic        msi;
    logic [31:0] msi_data;
    logic [63:0] address;
    logic [8:0]  first_line;
    logic [6:0]  lines;
    logic [6:0]  beats;
    dw_index_t   start_lane;
    dw_index_t   end_lane;
    logic [4:0]  offset;      // 1..16, window into {new line, held line}
    logic        lookahead;   // beat j needs ring line j + 1
    logic        single;
    logic [3:0]  first_be;
    logic [3:0]  last_be;
    hdr_wire_t   log;         // header for an error report, zero for the own MSI
  } job_t;

  typedef struct packed {
    logic      axi;
    logic      has_data;
    ring_ptr_t free_ptr;
  } retire_t;

  // DRAIN REGISTER
  // The drain is registered in the block as well as in the unit, so that no
  // path runs from a block input to the ready outputs.
  // verilator lint_off UNUSEDSIGNAL
  drain_t drain_q;
  // verilator lint_on UNUSEDSIGNAL
  logic   flush;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_q <= '0;
    end else begin
      drain_q <= drain;
    end
  end

  assign flush = drain_q.drain || drain_q.link_reset;

  // ===========================================================================
  // ACCEPT
  // ===========================================================================
  job_t             job_in;
  logic             job_in_valid;
  logic             job_ready;
  logic             take_msi;
  logic      [10:0] length;
  dw_index_t        ring_lane;
  dw_index_t        lane_shift;  // ring lane minus AXI lane, modulo 16

  // OWN MSI
  // The own MSI is held in a register before it competes with lrc_order, so
  // that write_ready is formed from registers only. It is still taken in a
  // drain, because in containment it carries the error interrupt that
  // software needs before it can release the block.
  logic             msi_held_valid;
  logic      [63:0] msi_held_address;
  logic      [31:0] msi_held_data;

  assign msi_ready = job_ready && !msi_held_valid && !drain_q.link_reset;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      msi_held_valid <= 1'b0;
    end else if (msi_request.valid && msi_ready) begin
      msi_held_valid <= 1'b1;
    end else if (job_in_valid && take_msi) begin
      msi_held_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (msi_request.valid && msi_ready) begin
      msi_held_address <= msi_request.address;
      msi_held_data    <= msi_request.data;
    end
  end

  assign take_msi = msi_held_valid;
  assign write_ready = job_ready && !flush && !take_msi;
  assign job_in_valid = (take_msi || (write_valid && !flush)) && job_ready && !drain_q.link_reset;

  always_comb begin
    job_in = '0;
    if (take_msi) begin
      length          = 11'd1;
      ring_lane       = '0;
      job_in.axi      = 1'b1;
      job_in.msi      = 1'b1;
      job_in.msi_data = msi_held_data;
      job_in.address  = msi_held_address;
      job_in.first_be = 4'hF;
    end else begin
      length = hdr_length_dw(write_request.hdr.length);
      ring_lane = write_request.ring_pos[DW_INDEX_BITS-1:0];
      job_in.axi = !write_request.no_write;
      job_in.has_data = hdr_has_data(write_request.hdr.fmt_type);
      job_in.free_ptr[RING_DW_BITS:0] = write_request.ring_pos[RING_DW_BITS:0] +
                                        (RING_DW_BITS + 1)'(length);
      job_in.address = write_request.hdr.address;
      job_in.first_line[RING_LINE_BITS-1:0] = write_request.ring_pos[RING_DW_BITS-1:DW_INDEX_BITS];
      job_in.first_be = write_request.hdr.first_be;
      job_in.last_be = write_request.hdr.last_be;
      job_in.log = hdr_encode(write_request.hdr);
    end
    job_in.start_lane = job_in.address[5:2];
    job_in.end_lane   = DW_INDEX_BITS'(11'(job_in.start_lane) + length - 11'd1);
    job_in.single     = length == 11'd1;
    job_in.beats      = 7'(((11'(job_in.start_lane) + length - 11'd1) >> 4) + 11'd1);
    job_in.lines      = take_msi ? 7'd0 : 7'(((11'(ring_lane) + length - 11'd1) >> 4) + 11'd1);
    job_in.lookahead  = job_in.start_lane < ring_lane;
    lane_shift        = ring_lane - job_in.start_lane;
    job_in.offset     = (lane_shift == '0) ? 5'd16 : {1'b0, lane_shift};
  end

  job_t job_head;
  logic job_head_valid;
  logic job_pop;

  // verilator lint_off PINCONNECTEMPTY
  // queues whose room is checked elsewhere leave count or in_ready open
  lrc_fifo #(
      .T    (job_t),
      .DEPTH(JOB_DEPTH)
  ) u_jobs (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (drain_q.link_reset),
      .in_valid (job_in_valid),
      .in_ready (job_ready),
      .in_data  (job_in),
      .out_valid(job_head_valid),
      .out_ready(job_pop),
      .out_data (job_head),
      .count    ()
  );

  // ===========================================================================
  // AW ISSUE
  // ===========================================================================
  logic [OUTSTANDING_BITS-1:0] writes_open;  // AW loaded, B not yet received
  logic                        retire_ready;
  logic                        log_ready;
  logic                        aw_free;
  logic                        aw_go;
  logic                        aw_load;
  logic                        strict_wait;
  logic                        job_drop;  // a device write still queued in a drain

  // The own MSI needs no retirement entry, so a stopped retirement never holds it.
  assign aw_free = !aw_valid || aw_ready;
  assign strict_wait = strict_posted && writes_open != '0;
  assign aw_go = aw_free && read_job_ready && format_job_ready && log_ready && !strict_wait;
  assign job_drop = job_head_valid && drain_q.drain && !job_head.msi;
  assign job_pop = job_head_valid && !drain_q.link_reset &&
                   (job_drop || ((job_head.msi || retire_ready) && (!job_head.axi || aw_go)));
  assign aw_load = job_pop && job_head.axi && !job_drop;

  // The data block completes this with AWREADY and its own room to the same aw_load
  assign issue_ready = job_head_valid && !drain_q.link_reset && !job_drop && job_head.axi &&
                       (job_head.msi || retire_ready) && log_ready;
  assign writes_pending = writes_open != '0;

  assign job_msi        = job_head.msi;
  assign job_msi_data   = job_head.msi_data;
  assign job_first_line = job_head.first_line;
  assign job_lines      = job_head.lines;
  assign job_beats      = job_head.beats;
  assign job_start_lane = job_head.start_lane;
  assign job_end_lane   = job_head.end_lane;
  assign job_offset     = job_head.offset;
  assign job_lookahead  = job_head.lookahead;
  assign job_single     = job_head.single;
  assign job_first_be   = job_head.first_be;
  assign job_last_be    = job_head.last_be;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_valid <= 1'b0;
      aw       <= '0;
    end else if (aw_load) begin
      aw_valid <= 1'b1;
      aw.id    <= WRITE_ID;
      aw.addr  <= {job_head.address[63:6], 6'd0};
      aw.len   <= 8'(job_head.beats - 7'd1);
      aw.size  <= 3'd6;
      aw.burst <= AXI_BURST_INCR;
      aw.lock  <= 1'b0;
      aw.cache <= 4'b0011;
      aw.prot  <= 3'b000;
      aw.qos   <= 4'd0;
    end else if (aw_ready) begin
      aw_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writes_open <= '0;
    end else if (drain_q.link_reset) begin
      writes_open <= '0;
    end else begin
      writes_open <= writes_open + OUTSTANDING_BITS'(aw_load) - OUTSTANDING_BITS'(b_valid);
    end
  end

  // ===========================================================================
  // B RESPONSES
  // ===========================================================================
  // B responses come back in AW order on the one write ID.
  hdr_wire_t log_head;
  logic      log_valid;

  lrc_fifo #(
      .T    (hdr_wire_t),
      .DEPTH(OUTSTANDING)
  ) u_b_log (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (drain_q.link_reset),
      .in_valid (aw_load),
      .in_ready (log_ready),
      .in_data  (job_head.log),
      .out_valid(log_valid),
      .out_ready(b_valid),
      .out_data (log_head),
      .count    ()
  );

  // byte 0 of a logged header holds Fmt and Type, never zero for a write
  assign b_own = log_head[7:0] == 8'h00;
  assign b_header = log_head;

  // ===========================================================================
  // RETIREMENT
  // ===========================================================================
  retire_t                        retire_in;
  retire_t                        retire_head;
  logic                           retire_valid;
  logic                           retire_pop;
  logic    [OUTSTANDING_BITS-1:0] responses;  // B received and not yet retired

  assign retire_in.axi = job_head.axi;
  assign retire_in.has_data = job_head.has_data;
  assign retire_in.free_ptr = job_head.free_ptr;

  lrc_fifo #(
      .T    (retire_t),
      .DEPTH(OUTSTANDING)
  ) u_retire (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (job_pop && !job_drop && !job_head.msi),
      .in_ready (retire_ready),
      .in_data  (retire_in),
      .out_valid(retire_valid),
      .out_ready(retire_pop),
      .out_data (retire_head),
      .count    ()
  );

  assign retire_pop = retire_valid && !flush && !poisoned && (!retire_head.axi || responses != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      responses            <= '0;
      write_retire         <= 1'b0;
      posted_ring_free_ptr <= '0;
    end else if (flush) begin
      responses    <= '0;
      write_retire <= 1'b0;
      if (drain_q.link_reset) begin
        posted_ring_free_ptr <= '0;
      end
    end else begin
      responses    <= responses + OUTSTANDING_BITS'(b_valid && !b_own) -
                      OUTSTANDING_BITS'(retire_pop && retire_head.axi);
      write_retire <= retire_pop;
      if (retire_pop && retire_head.has_data) begin
        posted_ring_free_ptr <= retire_head.free_ptr;
      end
    end
  end

  // verilator lint_on PINCONNECTEMPTY

  // A queued own MSI keeps the drain from completing, so that the link reset
  // cannot drop it. The unit adds the MSI still on offer and the data block.
  assign idle = !msi_held_valid && !job_head_valid && !aw_valid && writes_open == '0;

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
      aw_valid && !aw_ready |=> aw_valid && $stable(
      aw
  ));
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      b_valid |-> writes_open != '0);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) b_valid |-> log_valid);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      aw_load |-> job_head.msi == (job_head.log[7:0] == 8'h00));
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      aw_load |-> job_head.beats <= 7'd64 && job_head.beats != '0);
`endif

endmodule
