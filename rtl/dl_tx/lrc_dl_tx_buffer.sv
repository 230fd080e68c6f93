// Stream buffer control in front of the packer, with the replay ring RAM behind it.
module lrc_dl_tx_buffer
  import lrc_pkg::*;
#(
    parameter int unsigned LINES = 512,
    parameter int unsigned SLOTS = 8,  // ring lines in the stream buffer
    localparam int unsigned POS_BITS = $clog2(LINES * DW_PER_BEAT) + 1,
    localparam int unsigned LINE_BITS = POS_BITS - DW_INDEX_BITS,  // ring line with wrap bit
    localparam int unsigned ADDR_BITS = LINE_BITS - 1,
    localparam int unsigned SLOT_DWS = SLOTS * DW_PER_BEAT,
    localparam int unsigned SLOT_POS_BITS = $clog2(SLOT_DWS),
    localparam int unsigned SLOT_BITS = $clog2(SLOTS)
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                link_reset,
    input  logic                                kill,
    // fresh chunks
    input  logic                                chunk_valid,
    input  logic        [            4:0]       chunk_count,
    output logic                                chunk_room,
    output logic        [   POS_BITS-1:0]       write_pos,
    input  logic                                partial,        // drain rewinds to partial_start
    input  logic        [   POS_BITS-1:0]       partial_start,
    // stream buffer lines
    input  logic        [   SLOT_DWS-1:0][31:0] slot_data,
    output logic                                place,          // a ring line enters its slot
    output logic        [  SLOT_BITS-1:0]       place_slot,
    output beat_t                               place_data,
    output logic        [            7:0]       place_bad,
    // packer view
    output logic        [   POS_BITS-1:0]       read_pos,
    output logic        [   POS_BITS-1:0]       data_end,       // DWs before this one are loaded
    output logic        [SLOT_POS_BITS:0]       loaded,         // DWs from the read position on
    input  logic        [            4:0]       consume,
    // replay control
    input  logic                                replay_load,
    input  logic        [   POS_BITS-1:0]       replay_start,
    input  logic                                replay_done,
    output logic                                clean,          // every appended line is in the RAM
    output logic                                restoring,
    // RAM
    input  ecc_inject_t                         inject,
    output ecc_event_t                          ecc
);

  localparam int unsigned DW_BITS = 32;
  localparam int unsigned CHUNK_LIMIT = SLOT_DWS - DW_PER_BEAT;

  typedef logic [POS_BITS-1:0] pos_t;
  typedef logic [LINE_BITS-1:0] line_t;
  typedef logic [SLOT_POS_BITS:0] count_t;

  pos_t   fill_end_next;
  count_t fill_added;

  // ===========================================================================
  // POINTERS AND MODE
  // ===========================================================================
  pos_t   read_pos_q;
  pos_t   write_pos_q;
  pos_t   fill_end;
  logic   replay_mode;
  logic   fill_active;
  line_t  fill_line;
  line_t  last_line;
  line_t  read_line;
  line_t  write_line;
  pos_t   buffered;

  assign read_pos   = read_pos_q;
  assign write_pos  = write_pos_q;
  assign data_end   = replay_mode ? fill_end : write_pos_q;
  assign read_line  = read_pos_q[POS_BITS-1:DW_INDEX_BITS];
  assign write_line = write_pos_q[POS_BITS-1:DW_INDEX_BITS];
  assign buffered   = write_pos_q - read_pos_q;
  assign chunk_room = !replay_mode && !restoring && buffered <= pos_t'(CHUNK_LIMIT);

  // ===========================================================================
  // RAM PORT
  // ===========================================================================
  typedef struct packed {
    logic  valid;
    logic  restore;
    line_t line;
  } read_tag_t;

  logic                      ram_req;
  logic                      ram_write;
  logic      [ADDR_BITS-1:0] ram_addr;
  beat_t                     ram_wdata;
  logic                      ram_rvalid;
  beat_t                     ram_rdata;
  logic      [          7:0] ram_uncorrectable;
  read_tag_t [          1:0] read_tag;
  logic                      fill_issue;
  logic                      restore_issue;
  logic                      write_issue;
  logic      [SLOT_BITS-1:0] write_slot;
  logic                      open_write;  // the open line, not a finished one
  logic      [ADDR_BITS-1:0] write_back_line;
  logic      [    SLOTS-1:0] dirty;
  logic      [SLOT_BITS-1:0] tail_slot;
  logic      [SLOT_BITS-1:0] open_slot;

  assign open_slot = write_pos_q[SLOT_POS_BITS-1:DW_INDEX_BITS];
  assign tail_slot = open_slot - 1'b1;

  // APPENDED LINES
  // The line registers make the same compare. The dirty flags take their own
  // copy, so that no path runs through the line block within the cycle.
  logic [SLOTS-1:0] slot_appended;

  always_comb begin
    logic [SLOT_POS_BITS-1:0] offset;
    slot_appended = '0;
    for (int unsigned dw = 0; dw < SLOT_DWS; dw++) begin
      offset = SLOT_POS_BITS'(dw) - write_pos_q[SLOT_POS_BITS-1:0];
      if (chunk_valid && offset < SLOT_POS_BITS'(chunk_count)) begin
        slot_appended[dw/DW_PER_BEAT] = 1'b1;
      end
    end
  end

  // CUT TLP REWIND
  // A TLP cut off before its last beat holds at most 112 DWs, so the slot of
  // its first line still holds that line. The later lines are dropped with
  // their dirty flags, and the first line keeps its own.
  logic                 rewind;
  logic [SLOT_BITS-1:0] rewind_slot;
  logic [    SLOTS-1:0] rewind_clear;

  assign rewind = kill && !link_reset && partial;
  assign rewind_slot = partial_start[SLOT_POS_BITS-1:DW_INDEX_BITS];

  always_comb begin
    rewind_clear = '0;
    if (rewind && partial_start[POS_BITS-1:DW_INDEX_BITS] != write_line) begin
      rewind_clear = ~(SLOTS'(1) << rewind_slot);
    end
  end

  // Finished lines go first, then the open line in a spare cycle.
  always_comb begin
    write_issue = 1'b0;
    write_slot = open_slot;
    open_write = 1'b1;
    write_back_line = write_line[ADDR_BITS-1:0];
    if (!replay_mode && dirty[tail_slot]) begin
      write_issue = 1'b1;
      write_slot = tail_slot;
      open_write = 1'b0;
      write_back_line = write_line[ADDR_BITS-1:0] - 1'b1;
    end else if (!replay_mode && dirty[open_slot]) begin
      write_issue = 1'b1;
    end
  end

  // A fill read may run one line ahead of the free slots, because its data
  // comes back two cycles later. A line that finds its slot still unread
  // waits in the parked line, so the packer never waits for a replay line
  // while the link takes every beat.
  assign restore_issue = replay_done && write_pos_q[DW_INDEX_BITS-1:0] != '0;
  assign fill_issue = replay_mode && fill_active && !kill && !replay_done
      && (fill_line - read_line) <= line_t'(SLOTS);

  always_comb begin
    ram_req   = 1'b0;
    ram_write = 1'b0;
    ram_addr  = write_back_line;
    if (restore_issue) begin
      ram_req  = 1'b1;
      ram_addr = write_line[ADDR_BITS-1:0];
    end else if (fill_issue) begin
      ram_req  = 1'b1;
      ram_addr = fill_line[ADDR_BITS-1:0];
    end else if (write_issue) begin
      ram_req   = 1'b1;
      ram_write = 1'b1;
    end
  end

  // The DWs of the open line from the write position on are written as zeros.
  // They hold stale or unreset slot data, and from unknown state their check
  // bits would be unknown too.
  always_comb begin
    for (int unsigned dw = 0; dw < DW_PER_BEAT; dw++) begin
      ram_wdata[dw*DW_BITS+:DW_BITS] = slot_data[write_slot*DW_PER_BEAT+dw];
      if (open_write && DW_INDEX_BITS'(dw) >= write_pos_q[DW_INDEX_BITS-1:0]) begin
        ram_wdata[dw*DW_BITS+:DW_BITS] = '0;
      end
    end
  end

  lrc_ram #(
      .WIDTH(DATA_BITS),
      .DEPTH(LINES)
  ) u_ring (
      .clk          (clk),
      .rst_n        (rst_n),
      .req          (ram_req),
      .write        (ram_write),
      .addr         (ram_addr),
      .wdata        (ram_wdata),
      .inject       (inject),
      .rvalid       (ram_rvalid),
      .rdata        (ram_rdata),
      .uncorrectable(ram_uncorrectable),
      .ecc          (ecc)
  );

  // Reads in flight, a cleared tag drops the data of a cancelled read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_tag <= '0;
    end else begin
      read_tag[0].valid <= !link_reset && !kill && (fill_issue || restore_issue);
      read_tag[0].restore <= restore_issue;
      read_tag[0].line <= restore_issue ? write_line : fill_line;
      read_tag[1] <= read_tag[0];
      if (link_reset || kill || replay_done) begin
        read_tag[1].valid <= read_tag[0].valid && read_tag[0].restore && !link_reset && !kill;
      end
    end
  end

  // ===========================================================================
  // LINE FILLS
  // ===========================================================================
  logic fill_arrives;

  assign fill_arrives = ram_rvalid && read_tag[1].valid;

  // PARKED LINE
  logic        parked_valid;
  line_t       parked_line;
  beat_t       parked_data;
  logic  [7:0] parked_bad;
  logic        arrival_free;  // the arriving line's slot holds nothing unread
  logic        arrival_parks;
  logic        parked_leaves;
  line_t       place_line;

  assign arrival_free = read_tag[1].restore || (read_tag[1].line - read_line) < line_t'(SLOTS);
  assign arrival_parks = fill_arrives && !arrival_free;
  assign parked_leaves = parked_valid && (parked_line - read_line) < line_t'(SLOTS);
  assign place = parked_leaves || (fill_arrives && arrival_free);
  assign place_line = parked_leaves ? parked_line : read_tag[1].line;
  assign place_data = parked_leaves ? parked_data : ram_rdata;
  assign place_bad = parked_leaves ? parked_bad : ram_uncorrectable;
  assign place_slot = place_line[SLOT_BITS-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parked_valid <= 1'b0;
    end else if (link_reset || kill || replay_load || replay_done) begin
      parked_valid <= 1'b0;
    end else if (arrival_parks) begin
      parked_valid <= 1'b1;
    end else if (parked_leaves) begin
      parked_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (arrival_parks) begin
      parked_line <= read_tag[1].line;
      parked_data <= ram_rdata;
      parked_bad  <= ram_uncorrectable;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dirty <= '0;
    end else if (link_reset) begin
      dirty <= '0;
    end else begin
      for (int unsigned slot = 0; slot < SLOTS; slot++) begin
        if (slot_appended[slot]) begin
          dirty[slot] <= 1'b1;
        end else if (rewind_clear[slot]) begin
          dirty[slot] <= 1'b0;
        end else if (write_issue && !restore_issue && !fill_issue
                     && write_slot == SLOT_BITS'(slot)) begin
          dirty[slot] <= 1'b0;
        end
      end
    end
  end

  assign clean = dirty == '0;

  // ===========================================================================
  // POINTER UPDATE
  // ===========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pos_q  <= '0;
      write_pos_q <= '0;
      fill_end    <= '0;
      fill_line   <= '0;
      last_line   <= '0;
      replay_mode <= 1'b0;
      fill_active <= 1'b0;
      restoring   <= 1'b0;
    end else if (link_reset) begin
      read_pos_q  <= '0;
      write_pos_q <= '0;
      fill_end    <= '0;
      replay_mode <= 1'b0;
      fill_active <= 1'b0;
      restoring   <= 1'b0;
    end else if (kill) begin
      if (rewind) begin
        read_pos_q  <= partial_start;
        write_pos_q <= partial_start;
      end else if (chunk_valid) begin
        read_pos_q  <= write_pos_q + pos_t'(chunk_count);
        write_pos_q <= write_pos_q + pos_t'(chunk_count);
      end else begin
        read_pos_q <= write_pos_q;
      end
      replay_mode <= 1'b0;
      fill_active <= 1'b0;
      restoring   <= 1'b0;
    end else begin
      read_pos_q <= read_pos_q + pos_t'(consume);
      if (chunk_valid) begin
        write_pos_q <= write_pos_q + pos_t'(chunk_count);
      end

      if (replay_load) begin
        read_pos_q  <= replay_start;
        fill_end    <= replay_start;
        fill_line   <= replay_start[POS_BITS-1:DW_INDEX_BITS];
        last_line   <= line_t'((write_pos_q - 1'b1) >> DW_INDEX_BITS);
        replay_mode <= 1'b1;
        fill_active <= 1'b1;
      end else if (replay_done) begin
        read_pos_q  <= write_pos_q;
        replay_mode <= 1'b0;
        fill_active <= 1'b0;
        restoring   <= restore_issue;
      end else begin
        if (fill_issue) begin
          fill_line   <= fill_line + 1'b1;
          fill_active <= fill_line != last_line;
        end
        if (place && !(fill_arrives && read_tag[1].restore)) begin
          fill_end <= fill_end_next;
        end
        if (fill_arrives && read_tag[1].restore) begin
          restoring <= 1'b0;
        end
      end
    end
  end

  // The loaded count is kept as its own register, so the packer does not
  // start its cycle with a pointer subtraction.

  assign fill_end_next = (place_line == last_line) ? write_pos_q
      : pos_t'({place_line + 1'b1, DW_INDEX_BITS'(0)});
  assign fill_added = (place && !(fill_arrives && read_tag[1].restore)) ?
      count_t'(fill_end_next - fill_end) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loaded <= '0;
    end else if (link_reset || kill || replay_load || replay_done) begin
      loaded <= '0;
    end else begin
      loaded <= loaded - count_t'(consume) + (chunk_valid ? count_t'(chunk_count) : '0)
          + fill_added;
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
      pos_t'(loaded) == data_end - read_pos_q);
  // the packer never reads past the loaded data
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || link_reset || kill)
      pos_t'(consume) <= data_end - read_pos_q);
  // appends stay inside the buffer and never land on a line still dirty from before
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || link_reset || kill)
      chunk_valid |-> buffered + pos_t'(chunk_count) <= pos_t'(SLOT_DWS));
  // a tail appended in a drain reaches the next line at most, which is clean
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || link_reset)
      kill && chunk_valid |-> chunk_count <= 5'd5 && !dirty[open_slot+1'b1]);
  // a cut TLP never reaches the slot of its own first line again
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || link_reset)
      rewind |-> write_pos_q - partial_start <= pos_t'(CHUNK_LIMIT));
  // at most one finished line waits for the RAM
  logic [SLOTS-1:0] recent_slots;

  always_comb begin
    recent_slots = '0;
    recent_slots[open_slot] = 1'b1;
    recent_slots[tail_slot] = 1'b1;
  end

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || link_reset)
      (dirty & ~recent_slots) == '0);
  // RAM data comes back only for reads that were issued
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      read_tag[1].valid |-> ram_rvalid);
  // no fresh data while the ring is replayed
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || link_reset)
      replay_mode |-> !chunk_valid);
  // a parked line leaves before the next one arrives, so lines enter in order
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || link_reset || kill)
      fill_arrives && !read_tag[1].restore |-> !parked_valid);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || link_reset || kill)
      fill_arrives && read_tag[1].restore |-> !parked_leaves);
`endif

endmodule
