// Beat issue of the transmit layer: payload reads, realignment and the output queue to lrc_dl_tx.
module lrc_tx_tl_issue
  import lrc_pkg::*;
  import lrc_transmit_pkg::*;
#(
    parameter int unsigned POSTED_COUNT_BITS = 7
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                flush,
    // chosen TLP
    input  logic                                launch_valid,
    output logic                                launch_ready,
    input  tx_launch_t                          launch,
    // posted data FIFO
    output logic                                posted_read_next,  // a posted read in the next cycle
    input  logic        [POSTED_COUNT_BITS-1:0] posted_lines_ready,
    input  logic                                posted_valid,
    input  beat_t                               posted_data,
    input  logic        [                  7:0] posted_uncorrectable,
    input  logic                                posted_recent_valid,
    input  beat_t                               posted_recent_data,
    output logic                                posted_take,
    // read buffer in lrc_axi_in
    output line_read_t                          read_buffer_read,
    input  line_data_t                          read_buffer_data,
    output logic                                slot_release_valid,
    output logic        [        SLOT_BITS-1:0] slot_release,
    // to lrc_dl_tx
    output logic                                tlp_valid,
    input  logic                                tlp_ready,
    output tlp_beat_t                           tlp,
    output logic                                np_sent_valid,
    output logic        [         TAG_BITS-1:0] np_sent_tag,
    output logic                                idle,
    output err_report_t                         err
);

  // Five beats of about 720 bits stay below the size of a flop array that
  // the layout flow accepts, and cover the three stages in flight.
  localparam int unsigned OUT_DEPTH = 5;
  localparam int unsigned OUT_COUNT_BITS = $clog2(OUT_DEPTH + 1);
  localparam int unsigned ROOM_BITS = $clog2(OUT_DEPTH + RAM_READ_LATENCY + 2);
  localparam int unsigned STAGES = RAM_READ_LATENCY + 1;

  typedef struct packed {
    logic                 valid;
    logic                 sop;
    logic                 eop;
    logic                 emit;          // produces an output beat
    logic                 read;          // reads one RAM line
    logic                 release_slot;
    tx_launch_t           tlp;
    logic [LINE_BITS-1:0] line;
  } descriptor_t;

  typedef struct packed {
    tlp_beat_t beat;
    fc_class_e kind;
  } out_entry_t;

  // ===========================================================================
  // CURRENT TLP
  // ===========================================================================
  logic             busy;
  tx_launch_t       held;
  logic       [6:0] issued;  // descriptors issued for the current TLP
  tx_launch_t       current;
  logic             current_valid;
  logic       [6:0] index;

  assign current = busy ? held : launch;
  assign current_valid = busy || launch_valid;
  assign index = busy ? issued : '0;

  // Descriptor plan: a read-buffer completion that starts inside a line
  // reads one line ahead and may end with a flush descriptor.
  logic [10:0] length;
  logic [ 6:0] beats;
  logic [ 6:0] lines;
  logic [ 6:0] total;
  logic        shifted;
  logic [ 6:0] beat_index;

  always_comb begin
    length  = hdr_length_dw(current.hdr.length);
    beats   = 7'(((length - 11'd1) >> 4) + 11'd1);
    lines   = 7'(((11'(current.dw) + length - 11'd1) >> 4) + 11'd1);
    shifted = current.source == SOURCE_READ_BUFFER && current.dw != '0;
    case (current.source)
      SOURCE_POSTED:      total = beats;
      SOURCE_READ_BUFFER: total = shifted ? lines + 7'(lines == beats) : lines;
      default:            total = 7'd1;
    endcase
    beat_index = shifted ? index - 7'd1 : index;
  end

  // ===========================================================================
  // DESCRIPTOR ISSUE
  // ===========================================================================
  descriptor_t                      stage            [STAGES];
  descriptor_t                      next;
  logic        [OUT_COUNT_BITS-1:0] out_count;
  logic        [OUT_COUNT_BITS-1:0] in_flight;
  logic                             room;
  logic                             posted_read;
  logic                             posted_available;
  logic                             can_issue;
  logic                             pipe_empty;
  logic                             bypass;

  always_comb begin
    in_flight = '0;
    for (int s = 0; s < STAGES; s++) begin
      in_flight += OUT_COUNT_BITS'(stage[s].valid && stage[s].emit);
    end
  end

  assign room = ROOM_BITS'(out_count) + ROOM_BITS'(in_flight) < ROOM_BITS'(OUT_DEPTH);
  assign launch_ready = !busy && room && !flush;
  assign posted_available = POSTED_COUNT_BITS'(posted_read) < posted_lines_ready;

  always_comb begin
    next = '0;
    next.tlp = current;
    next.line = current.line + LINE_BITS'(index);
    next.read         = current.source == SOURCE_POSTED ||
                        (current.source == SOURCE_READ_BUFFER && index < lines);
    next.emit = !shifted || index != '0;
    next.sop = beat_index == '0;
    next.eop = current.source == SOURCE_NONE || beat_index == beats - 7'd1;
    next.release_slot = current.release_slot && index == total - 7'd1;
  end

  assign can_issue = current_valid && room && !flush &&
                     !(next.read && current.source == SOURCE_POSTED && !posted_available);

  always_comb begin
    pipe_empty = 1'b1;
    for (int s = 0; s < STAGES; s++) begin
      pipe_empty &= !stage[s].valid;
    end
  end

  // A beat whose line is still in the flop copy of the posted FIFO skips the
  // RAM like a header-only TLP. It must not pass beats already in the pipeline.
  assign bypass = can_issue && pipe_empty &&
                  (!next.read || (current.source == SOURCE_POSTED && posted_recent_valid));
  assign posted_take = bypass && next.read;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy   <= 1'b0;
      issued <= '0;
    end else if (flush) begin
      busy   <= 1'b0;
      issued <= '0;
    end else if (can_issue) begin
      busy   <= index != total - 7'd1;
      issued <= index + 7'd1;
    end else if (launch_valid && launch_ready) begin
      busy   <= 1'b1;
      issued <= '0;
    end
  end

  always_ff @(posedge clk) begin
    if (launch_valid && launch_ready) begin
      held <= launch;
    end
  end

  // ===========================================================================
  // READ PIPELINE
  // ===========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < STAGES; s++) begin
        stage[s] <= '0;
      end
    end else if (flush) begin
      for (int s = 0; s < STAGES; s++) begin
        stage[s] <= '0;
      end
    end else begin
      stage[0]       <= next;
      stage[0].valid <= can_issue && !bypass;
      for (int s = 1; s < STAGES; s++) begin
        stage[s] <= stage[s-1];
      end
    end
  end

  // The FIFO registers the read itself, which keeps its write ready free of
  // paths from this stage.
  assign posted_read_next = can_issue && !bypass && next.read && current.source == SOURCE_POSTED;
  assign posted_read = stage[0].valid && stage[0].read && stage[0].tlp.source == SOURCE_POSTED;
  assign read_buffer_read.valid = stage[0].valid && stage[0].read &&
                                  stage[0].tlp.source == SOURCE_READ_BUFFER;
  assign read_buffer_read.line = stage[0].line;

  // Release once the last read of the slot has reached the RAM
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_release_valid <= 1'b0;
      slot_release       <= '0;
    end else begin
      slot_release_valid <= !flush && ((stage[0].valid && stage[0].release_slot) ||
                                       (bypass && next.release_slot));
      slot_release <= bypass ? next.tlp.line[LINE_BITS-1:2] : stage[0].tlp.line[LINE_BITS-1:2];
    end
  end

  // ===========================================================================
  // BEAT FORMATION
  // ===========================================================================
  descriptor_t last;
  beat_t       hold;  // previous read-buffer line
  beat_t       line_data;
  logic        line_bad;
  logic        tlp_bad;  // sticky over the TLP
  beat_t       shifted_data;
  out_entry_t  formed;
  // verilator lint_off UNUSEDSIGNAL
  // the read fields of the chosen descriptor are used in the pipeline only
  descriptor_t source_stage;
  // verilator lint_on UNUSEDSIGNAL
  logic        push;

  assign last = stage[STAGES-1];
  assign source_stage = bypass ? next : last;

  always_comb begin
    line_data = '0;
    line_bad  = 1'b0;
    if (last.valid && last.read) begin
      if (last.tlp.source == SOURCE_POSTED) begin
        line_data = posted_data;
        line_bad  = |posted_uncorrectable;
      end else begin
        line_data = read_buffer_data.data;
        line_bad  = |read_buffer_data.uncorrectable;
      end
    end
  end

  always_comb begin
    shifted_data = '0;
    for (int lane = 0; lane < DW_PER_BEAT; lane++) begin
      if (lane + int'(last.tlp.dw) < DW_PER_BEAT) begin
        shifted_data[32*lane+:32] = hold[32*(lane+int'(last.tlp.dw))+:32];
      end else begin
        shifted_data[32*lane+:32] = line_data[32*(lane+int'(last.tlp.dw)-DW_PER_BEAT)+:32];
      end
    end
  end

  always_comb begin
    formed          = '0;
    formed.kind     = source_stage.tlp.kind;
    formed.beat.hdr = source_stage.tlp.hdr;
    formed.beat.sop = source_stage.sop;
    formed.beat.eop = source_stage.eop;
    case (source_stage.tlp.source)
      SOURCE_POSTED: formed.beat.data = bypass ? posted_recent_data : line_data;
      SOURCE_READ_BUFFER: formed.beat.data = (source_stage.tlp.dw == '0) ? line_data : shifted_data;
      default: formed.beat.data = DATA_BITS'(source_stage.tlp.np_data);
    endcase
    formed.beat.bad = tlp_bad || line_bad;
  end

  assign push = bypass || (last.valid && last.emit);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tlp_bad <= 1'b0;
    end else if (flush) begin
      tlp_bad <= 1'b0;
    end else if (bypass) begin
      tlp_bad <= tlp_bad && !next.eop;
    end else if (last.valid) begin
      tlp_bad <= (tlp_bad || line_bad) && !(last.emit && last.eop);
    end
  end

  always_ff @(posedge clk) begin
    if (last.valid && last.read && last.tlp.source == SOURCE_READ_BUFFER) begin
      hold <= line_data;
    end
  end

  // ===========================================================================
  // OUTPUT QUEUE
  // ===========================================================================
  out_entry_t out_head;
  logic       out_valid;

  // verilator lint_off PINCONNECTEMPTY
  // room is counted before issue, so in_ready is never needed
  lrc_tx_out_fifo #(
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (push),
      .in_ready (),
      .in_beat  (formed.beat),
      .in_kind  (formed.kind),
      .out_valid(out_valid),
      .out_ready(tlp_ready),
      .out_beat (out_head.beat),
      .out_kind (out_head.kind),
      .count    (out_count)
  );
  // verilator lint_on PINCONNECTEMPTY

  assign tlp_valid = out_valid && !flush;
  assign tlp = out_head.beat;
  assign idle = !busy && pipe_empty && !out_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      np_sent_valid <= 1'b0;
      np_sent_tag   <= '0;
    end else begin
      np_sent_valid <= tlp_valid && tlp_ready && out_head.beat.sop && out_head.kind == FC_NP;
      np_sent_tag   <= out_head.beat.hdr.tag;
    end
  end

  // ===========================================================================
  // ERRORS
  // ===========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err <= '0;
    end else begin
      err <= '0;
      if (line_bad && !flush) begin
        err.set[ERR_UNCORRECTABLE_INT] <= 1'b1;
        err.log_valid                  <= 1'b1;
        err.log_kind                   <= ERR_UNCORRECTABLE_INT;
        err.log_hdr                    <= hdr_encode(last.tlp.hdr);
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

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      tlp_valid && !tlp_ready && !flush |=>
                   flush || (tlp_valid && $stable(
      tlp
  )));
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      push |-> out_count < OUT_COUNT_BITS'(OUT_DEPTH));
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                   last.valid && last.read && last.tlp.source == SOURCE_POSTED |-> posted_valid);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                   last.valid && last.read && last.tlp.source == SOURCE_READ_BUFFER |->
                   read_buffer_data.valid);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      !(bypass && stage[STAGES-1].valid));
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      $past(rst_n) |-> posted_read == $past(posted_read_next));
`endif

endmodule
