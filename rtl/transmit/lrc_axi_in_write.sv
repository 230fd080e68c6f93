// Posted writes of the inbound bridge: ring reads, lane rotation, AW and W, in-order retirement.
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
    // posted ring
    output line_read_t       posted_ring_read,
    input  logic             posted_ring_read_ready,
    input  line_data_t       posted_ring_data,
    output ring_ptr_t        posted_ring_free_ptr,
    // AXI write channels
    output logic             aw_valid,
    input  logic             aw_ready,
    output axi_ax_t          aw,
    output logic             w_valid,
    input  logic             w_ready,
    output axi_w_t           w,
    input  logic             b_valid,
    // the write that the next B answers
    output logic             b_own,                   // the own MSI
    output hdr_wire_t        b_header,
    // status
    output logic             idle,
    output logic             uncorrectable            // a cycle after the line was used
);

  localparam int unsigned RING_DW_BITS = $clog2(CFG.posted_ring_bytes / 4);
  localparam int unsigned RING_LINE_BITS = RING_DW_BITS - DW_INDEX_BITS;
  localparam int unsigned JOB_DEPTH = 4;
  localparam int unsigned JOB_INDEX_BITS = $clog2(JOB_DEPTH);
  localparam int unsigned JOB_COUNT_BITS = $clog2(JOB_DEPTH + 1);
  localparam int unsigned LINE_DEPTH = 4;
  localparam int unsigned LINE_COUNT_BITS = $clog2(LINE_DEPTH + 1);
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

  typedef struct packed {
    beat_t data;
    logic  bad;
  } ring_line_t;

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
  logic                        read_job_ready;
  logic                        format_job_ready;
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
  // RING READS
  // ===========================================================================
  // verilator lint_off UNUSEDSIGNAL
  // one job record feeds the AW stage, the ring reader and the formatter
  job_t                        read_job;
  job_t                        format_job;
  // verilator lint_on UNUSEDSIGNAL
  logic                        read_job_valid;
  logic                        read_job_pop;
  logic [                 6:0] lines_read;
  logic [RAM_READ_LATENCY-1:0] reads_in_flight;
  logic [ LINE_COUNT_BITS-1:0] line_count;
  logic [ LINE_COUNT_BITS-1:0] flight_count;
  logic                        ring_read_fire;

  // READ JOB QUEUE
  // posted_ring_read_ready comes late in the cycle from the ring write stage,
  // so the queue state is worked out for both outcomes of the ring handshake
  // and the ready only picks one, just ahead of the registers.
  job_t                        read_jobs                                               [JOB_DEPTH];
  logic [  JOB_INDEX_BITS-1:0] read_job_in;
  logic [  JOB_INDEX_BITS-1:0] read_job_out;
  logic [  JOB_COUNT_BITS-1:0] read_job_count;
  logic [  JOB_COUNT_BITS-1:0] count_kept;  // head not popped in this cycle
  logic [  JOB_COUNT_BITS-1:0] count_popped;
  logic                        read_job_skip;  // head needs no ring line
  logic                        read_job_last;  // read of the head's last line on offer

  assign count_kept   = read_job_count + JOB_COUNT_BITS'(aw_load);
  assign count_popped = count_kept - 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_job_in    <= '0;
      read_job_out   <= '0;
      read_job_count <= '0;
      read_job_ready <= 1'b0;
      read_job_valid <= 1'b0;
    end else if (flush) begin
      read_job_in    <= '0;
      read_job_out   <= '0;
      read_job_count <= '0;
      read_job_ready <= 1'b1;
      read_job_valid <= 1'b0;
    end else begin
      read_job_in <= read_job_in + JOB_INDEX_BITS'(aw_load);
      if (read_job_pop) begin
        read_job_out   <= read_job_out + 1'b1;
        read_job_count <= count_popped;
        read_job_ready <= count_popped != JOB_COUNT_BITS'(JOB_DEPTH);
        read_job_valid <= count_popped != '0;
      end else begin
        read_job_count <= count_kept;
        read_job_ready <= count_kept != JOB_COUNT_BITS'(JOB_DEPTH);
        read_job_valid <= count_kept != '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (aw_load) begin
      read_jobs[read_job_in] <= job_head;
    end
  end

  assign read_job = read_jobs[read_job_out];

  always_comb begin
    flight_count = '0;
    for (int stage = 0; stage < RAM_READ_LATENCY; stage++) begin
      flight_count += LINE_COUNT_BITS'(reads_in_flight[stage]);
    end
  end

  always_comb begin
    posted_ring_read = '0;
    posted_ring_read.valid = read_job_valid && !flush && lines_read < read_job.lines &&
                             line_count + flight_count < LINE_COUNT_BITS'(LINE_DEPTH);
    posted_ring_read.line[RING_LINE_BITS-1:0] = read_job.first_line[RING_LINE_BITS-1:0] +
                                                RING_LINE_BITS'(lines_read);
  end
  assign ring_read_fire = posted_ring_read.valid && posted_ring_read_ready;
  assign read_job_skip  = read_job_valid && !flush && read_job.lines == '0;
  assign read_job_last  = posted_ring_read.valid && lines_read == read_job.lines - 7'd1;
  assign read_job_pop   = read_job_skip || (read_job_last && posted_ring_read_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lines_read      <= '0;
      reads_in_flight <= '0;
    end else if (flush) begin
      lines_read      <= '0;
      reads_in_flight <= '0;
    end else begin
      reads_in_flight <= {reads_in_flight[RAM_READ_LATENCY-2:0], ring_read_fire};
      if (read_job_pop) begin
        lines_read <= '0;
      end else if (ring_read_fire) begin
        lines_read <= lines_read + 7'd1;
      end
    end
  end

  ring_line_t line_in;
  ring_line_t line_head;
  logic       line_valid;
  logic       line_pop;

  assign line_in.data = posted_ring_data.data;
  assign line_in.bad  = |posted_ring_data.uncorrectable;

  lrc_fifo #(
      .T    (ring_line_t),
      .DEPTH(LINE_DEPTH)
  ) u_lines (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (posted_ring_data.valid && reads_in_flight[RAM_READ_LATENCY-1]),
      .in_ready (),
      .in_data  (line_in),
      .out_valid(line_valid),
      .out_ready(line_pop),
      .out_data (line_head),
      .count    (line_count)
  );

  // ===========================================================================
  // W FORMATION
  // ===========================================================================
  logic format_job_valid;
  logic format_job_pop;
  logic [6:0] lines_used;
  logic [6:0] beats_sent;
  beat_t held_line;
  logic poisoned;  // an uncorrectable line was read: no more strobes, no retirement
  logic w_free;
  logic use_line;
  logic emit;
  logic line_bad;
  beat_t new_line;
  beat_t window;
  logic [BYTES_PER_BEAT-1:0] strobe;

  lrc_fifo #(
      .T    (job_t),
      .DEPTH(JOB_DEPTH)
  ) u_format_jobs (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (drain_q.link_reset),
      .in_valid (aw_load),
      .in_ready (format_job_ready),
      .in_data  (job_head),
      .out_valid(format_job_valid),
      .out_ready(format_job_pop),
      .out_data (format_job),
      .count    ()
  );

  assign w_free = !w_valid || w_ready;

  // A drained burst still sends every beat, with no strobes and no ring line.
  always_comb begin
    use_line = 1'b0;
    emit     = 1'b0;
    if (format_job_valid && w_free && !drain_q.link_reset) begin
      if (drain_q.drain || format_job.msi) begin
        emit = 1'b1;
      end else if (lines_used < format_job.lines) begin
        use_line = line_valid;
        emit     = line_valid && !(format_job.lookahead && lines_used == '0);
      end else begin
        emit = 1'b1;
      end
    end
  end

  assign line_pop = use_line;
  assign line_bad = use_line && line_head.bad;
  assign new_line = use_line ? line_head.data : '0;
  assign format_job_pop = emit && beats_sent == format_job.beats - 7'd1;

  always_comb begin
    window = '0;
    for (int lane = 0; lane < DW_PER_BEAT; lane++) begin
      if (lane + int'(format_job.offset) >= DW_PER_BEAT) begin
        window[32*lane+:32] = new_line[32*(lane+int'(format_job.offset)-DW_PER_BEAT)+:32];
      end else begin
        window[32*lane+:32] = held_line[32*(lane+int'(format_job.offset))+:32];
      end
    end
  end

  always_comb begin
    for (int lane = 0; lane < DW_PER_BEAT; lane++) begin
      logic [3:0] enables;
      logic       after_start;
      logic       before_end;
      after_start = beats_sent != '0 || lane >= int'(format_job.start_lane);
      before_end  = beats_sent != format_job.beats - 7'd1 || lane <= int'(format_job.end_lane);
      enables     = (after_start && before_end) ? 4'hF : 4'h0;
      if (beats_sent == '0 && lane == int'(format_job.start_lane)) begin
        enables &= format_job.first_be;
      end
      if (beats_sent == format_job.beats - 7'd1 && lane == int'(format_job.end_lane) &&
          !format_job.single) begin
        enables &= format_job.last_be;
      end
      strobe[4*lane+:4] = enables;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lines_used <= '0;
      beats_sent <= '0;
      poisoned   <= 1'b0;
      w_valid    <= 1'b0;
    end else if (drain_q.link_reset) begin
      lines_used <= '0;
      beats_sent <= '0;
      poisoned   <= 1'b0;
      w_valid    <= 1'b0;
    end else begin
      if (format_job_pop) begin
        lines_used <= '0;
        beats_sent <= '0;
      end else begin
        lines_used <= lines_used + 7'(use_line);
        beats_sent <= beats_sent + 7'(emit);
      end
      if (line_bad) begin
        poisoned <= 1'b1;
      end
      if (emit) begin
        w_valid <= 1'b1;
      end else if (w_ready) begin
        w_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (use_line) begin
      held_line <= line_head.data;
    end
    if (emit) begin
      w.data <= format_job.msi ? {DW_PER_BEAT{format_job.msi_data}} : window;
      w.strb <= (!format_job.msi && (poisoned || line_bad || drain_q.drain)) ? '0 : strobe;
      w.last <= beats_sent == format_job.beats - 7'd1;
    end
  end

  // RING ECC REPORT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      uncorrectable <= 1'b0;
    end else begin
      uncorrectable <= line_bad;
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
  // cannot drop it. The unit adds the MSI still on offer.
  assign idle = !msi_held_valid && !job_head_valid && !aw_valid && !w_valid && !format_job_valid &&
                writes_open == '0;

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
      w_valid && !w_ready |=> w_valid && $stable(
      w
  ));
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      b_valid |-> writes_open != '0);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) b_valid |-> log_valid);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      aw_load |-> job_head.msi == (job_head.log[7:0] == 8'h00));
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                   posted_ring_data.valid && reads_in_flight[RAM_READ_LATENCY-1] |-> line_count < LINE_COUNT_BITS'(LINE_DEPTH));
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) line_pop |-> line_valid);

  // read job queue
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      read_job_valid == (read_job_count != '0) &&
      (!read_job_ready || read_job_count != JOB_COUNT_BITS'(JOB_DEPTH)));
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || flush)
      aw_load |-> read_job_ready);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) read_job_pop |-> read_job_valid);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      aw_load |-> job_head.beats <= 7'd64 && job_head.beats != '0);

  // W bursts against the AWLEN of the AW loaded in the same order
  localparam int unsigned CHECK_DEPTH = 16;
  logic [CHECK_DEPTH-1:0][7:0] check_length;
  logic [            3:0]      check_in;
  logic [            3:0]      check_out;
  logic [            7:0]      check_beats;
  logic                        w_fire;

  assign w_fire = w_valid && w_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_in    <= '0;
      check_out   <= '0;
      check_beats <= '0;
    end else if (drain_q.link_reset) begin
      check_in    <= '0;
      check_out   <= '0;
      check_beats <= '0;
    end else begin
      if (aw_load) begin
        check_length[check_in] <= 8'(job_head.beats - 7'd1);
        check_in               <= check_in + 4'd1;
      end
      if (w_fire) begin
        check_beats <= w.last ? '0 : check_beats + 8'd1;
        if (w.last) begin
          check_out <= check_out + 4'd1;
        end
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      w_fire |-> check_in != check_out);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                   w_fire |-> w.last == (check_beats == check_length[check_out]));
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      aw_load |-> check_in - check_out < 4'd15);
`endif

endmodule
