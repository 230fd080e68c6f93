// Posted write data of the inbound bridge: ring reads, lane rotation and W beats.
module lrc_axi_in_data
  import lrc_pkg::*;
#(
    parameter lrc_config_t CFG = LRC_DEFAULT_CONFIG
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             strict_posted,
    // verilator lint_off UNUSEDSIGNAL
    // contain is not needed here
    input  drain_t           drain,
    // verilator lint_on UNUSEDSIGNAL
    // head job of the write block and its AW state
    input  logic             issue_ready,
    input  logic             writes_pending,
    input  logic             aw_valid,
    input  logic             aw_ready,
    input  logic             job_msi,
    input  logic      [31:0] job_msi_data,
    input  logic      [ 8:0] job_first_line,
    input  logic      [ 6:0] job_lines,
    input  logic      [ 6:0] job_beats,
    input  dw_index_t        job_start_lane,
    input  dw_index_t        job_end_lane,
    input  logic      [ 4:0] job_offset,
    input  logic             job_lookahead,
    input  logic             job_single,
    input  logic      [ 3:0] job_first_be,
    input  logic      [ 3:0] job_last_be,
    output logic             read_job_ready,
    output logic             format_job_ready,
    // posted ring
    output line_read_t       posted_ring_read,
    input  logic             posted_ring_read_ready,
    input  line_data_t       posted_ring_data,
    // AXI write data
    output logic             w_valid,
    input  logic             w_ready,
    output axi_w_t           w,
    // status
    output logic             poisoned,                // an uncorrectable line was used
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

  typedef struct packed {
    logic        msi;
    logic [31:0] msi_data;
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
  } burst_t;

  typedef struct packed {
    beat_t data;
    logic  bad;
  } ring_line_t;

  // DRAIN REGISTER
  // A copy of the drain register of the unit and of the write block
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
  // AW ISSUE
  // ===========================================================================
  // The write block loads the AW from the same terms in the same cycle. The
  // decision is formed again here from its registers and AWREADY, so that no
  // path runs from AWREADY through one block into the other.
  logic   aw_load;
  burst_t burst_in;

  assign aw_load = issue_ready && (!aw_valid || aw_ready) && read_job_ready && format_job_ready &&
                   !(strict_posted && writes_pending);

  always_comb begin
    burst_in.msi        = job_msi;
    burst_in.msi_data   = job_msi_data;
    burst_in.first_line = job_first_line;
    burst_in.lines      = job_lines;
    burst_in.beats      = job_beats;
    burst_in.start_lane = job_start_lane;
    burst_in.end_lane   = job_end_lane;
    burst_in.offset     = job_offset;
    burst_in.lookahead  = job_lookahead;
    burst_in.single     = job_single;
    burst_in.first_be   = job_first_be;
    burst_in.last_be    = job_last_be;
  end

  // ===========================================================================
  // RING READS
  // ===========================================================================
  // verilator lint_off UNUSEDSIGNAL
  // one burst record feeds the ring reader and the formatter
  burst_t                      read_job;
  burst_t                      format_job;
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
  burst_t                      read_jobs                                               [JOB_DEPTH];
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
      read_jobs[read_job_in] <= burst_in;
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

  // verilator lint_off PINCONNECTEMPTY
  // queues whose room is checked elsewhere leave count or in_ready open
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
  logic w_free;
  logic use_line;
  logic emit;
  logic line_bad;
  beat_t new_line;
  beat_t window;
  logic [BYTES_PER_BEAT-1:0] strobe;

  lrc_fifo #(
      .T    (burst_t),
      .DEPTH(JOB_DEPTH)
  ) u_format_jobs (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (drain_q.link_reset),
      .in_valid (aw_load),
      .in_ready (format_job_ready),
      .in_data  (burst_in),
      .out_valid(format_job_valid),
      .out_ready(format_job_pop),
      .out_data (format_job),
      .count    ()
  );
  // verilator lint_on PINCONNECTEMPTY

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


  assign idle = !w_valid && !format_job_valid;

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
      w_valid && !w_ready |=> w_valid && $stable(
      w
  ));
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
        check_length[check_in] <= 8'(job_beats - 7'd1);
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
