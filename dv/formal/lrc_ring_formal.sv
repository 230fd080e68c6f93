// Proof harness for lrc_ring: pointer order, capacity, rollback and the data read back.
module lrc_ring_formal
  import lrc_pkg::*;
#(
    parameter bit CHECK_DATA = 1'b1,
    parameter bit PAIRS = 1'b0,
    localparam int unsigned CHOICE_BITS = 32
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic [CHOICE_BITS-1:0] choice
);

  localparam int unsigned BYTES = 256;  // four lines, two per bank
  localparam int unsigned CAPACITY = BYTES / 4;
  localparam int unsigned FILL_LIMIT = CAPACITY - 16;  // the last line is never filled
  localparam int unsigned PTR_BITS = $clog2(CAPACITY) + 1;
  localparam int unsigned LINE_BITS = $clog2(BYTES / BYTES_PER_BEAT);
  localparam int unsigned READ_DWS = PAIRS ? 32 : 16;  // DWs returned by one read
  localparam logic [31:0] MARK = 32'h0000_0001;  // the tracked DW, every other DW is zero

  typedef logic [PTR_BITS-1:0] pos_t;

  // ===========================================================================
  // RESET
  // ===========================================================================
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // ===========================================================================
  // UNIT
  // ===========================================================================
  logic        flush;
  logic        wr_valid;
  beat_t       wr_data;
  logic  [4:0] wr_count;
  ring_ptr_t   wr_ptr;
  logic        overflow;
  logic        commit;
  ring_ptr_t   commit_ptr;
  logic        rollback;
  ring_ptr_t   committed_ptr;
  ring_ptr_t   free_ptr;
  logic                       rd_valid;
  logic       [          8:0] rd_line;
  logic                       rd_second;
  logic                       rd_ready;
  logic                       rd_data_valid;
  logic       [READ_DWS-1:0][31:0] rd_dws;
  logic                       rd_second_bad;  // flags of the second line of a pair
  logic                       rd_second_zero;  // data of the second line of a pair
  logic                       ring_hold;
  ecc_event_t                 ecc;

  // The completion ring reads pairs from register files, the posted ring
  // single lines from single-port RAMs.
  if (PAIRS) begin : g_pairs
    pair_read_t rd_req;
    pair_data_t rd_data;

    assign rd_req        = '{valid: rd_valid, line: rd_line, second: rd_second};
    assign rd_data_valid = rd_data.valid;
    assign rd_dws        = rd_data.data;
    assign rd_second_bad = rd_data.uncorrectable[1] != '0;
    assign rd_second_zero = rd_data.data[1] == '0;
    assign ring_hold     = u_ring.overflow_hold;

    lrc_ring #(
        .BYTES (BYTES),
        .PAIRS (1'b1),
        .read_t(pair_read_t),
        .data_t(pair_data_t)
    ) u_ring (
        .clk          (clk),
        .rst_n        (rst_n),
        .flush        (flush),
        .wr_valid     (wr_valid),
        .wr_data      (wr_data),
        .wr_count     (wr_count),
        .wr_ptr       (wr_ptr),
        .overflow     (overflow),
        .commit       (commit),
        .commit_ptr   (commit_ptr),
        .rollback     (rollback),
        .committed_ptr(committed_ptr),
        .free_ptr     (free_ptr),
        .rd_req       (rd_req),
        .rd_ready     (rd_ready),
        .rd_data      (rd_data),
        .inject       ('0),
        .ecc          (ecc)
    );

  end else begin : g_lines
    line_read_t rd_req;
    line_data_t rd_data;

    assign rd_req        = '{valid: rd_valid, line: rd_line};
    assign rd_data_valid = rd_data.valid;
    assign rd_dws        = rd_data.data;
    assign rd_second_bad = 1'b0;
    assign rd_second_zero = 1'b1;
    assign ring_hold     = u_ring.overflow_hold;

    lrc_ring #(
        .BYTES(BYTES)
    ) u_ring (
        .clk          (clk),
        .rst_n        (rst_n),
        .flush        (flush),
        .wr_valid     (wr_valid),
        .wr_data      (wr_data),
        .wr_count     (wr_count),
        .wr_ptr       (wr_ptr),
        .overflow     (overflow),
        .commit       (commit),
        .commit_ptr   (commit_ptr),
        .rollback     (rollback),
        .committed_ptr(committed_ptr),
        .free_ptr     (free_ptr),
        .rd_req       (rd_req),
        .rd_ready     (rd_ready),
        .rd_data      (rd_data),
        .inject       ('0),
        .ecc          (ecc)
    );
  end

  // ===========================================================================
  // SHADOW POINTERS
  // ===========================================================================
  // The ring applies rollback, then the append, then the commit.
  pos_t write_pos;
  pos_t commit_pos;
  pos_t free_pos;
  logic hold;  // appends dropped until the next commit or rollback

  pos_t base;
  logic fits;
  logic hold_active;
  logic accept;
  logic drop;
  pos_t write_next;
  pos_t commit_target;
  pos_t release_room;
  pos_t release_step;

  assign flush         = &choice[3:0];  // rare in simulation
  assign rollback      = &choice[6:4];
  assign wr_valid      = choice[7];
  assign wr_count      = 5'(choice[11:8]) + 5'd1;
  assign commit        = choice[12] && !flush;
  assign base          = rollback ? commit_pos : write_pos;
  assign fits          = pos_t'(base - free_pos) + pos_t'(wr_count) <= pos_t'(FILL_LIMIT);
  assign hold_active   = hold && !rollback;
  assign accept        = wr_valid && fits && !hold_active && !flush;
  assign drop          = wr_valid && !accept && !flush;
  assign write_next    = accept ? base + pos_t'(wr_count) : base;

  // A commit ends at the new write position, or where the write position
  // stood before this cycle's append.
  assign commit_target = (choice[13] && !rollback) ? write_pos : write_next;
  assign commit_ptr    = ring_ptr_t'(commit_target);

  // The consumer releases up to 16 committed DWs a cycle.
  assign release_room  = commit_pos - free_pos;
  assign release_step  = (pos_t'(choice[18:14]) > release_room) ? release_room : pos_t'(choice[18:14]);
  assign free_ptr      = ring_ptr_t'(free_pos);

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      write_pos  <= '0;
      commit_pos <= '0;
      free_pos   <= '0;
      hold       <= 1'b0;
    end else begin
      write_pos <= write_next;
      hold      <= (hold_active || drop) && !commit;
      if (commit) begin
        commit_pos <= commit_target;
      end
      free_pos <= free_pos + release_step;
    end
  end

  // ===========================================================================
  // TRACKED DW
  // ===========================================================================
  logic       tracking;
  pos_t       tracked_pos;
  logic [3:0] pick;
  logic       start_tracking;

  assign pick           = choice[22:19];
  assign start_tracking = CHECK_DATA && choice[23] && !tracking && accept && 5'(pick) < wr_count;

  always_comb begin
    wr_data = '0;
    if (start_tracking) begin
      wr_data[pick*32+:32] = MARK;
    end
  end

  function automatic logic precedes(input pos_t position, input pos_t limit, input pos_t low);
    return pos_t'(position - low) < pos_t'(limit - low);
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      tracking <= 1'b0;
    end else if (start_tracking) begin
      tracking    <= 1'b1;
      tracked_pos <= base + pos_t'(pick);
    end else if (tracking) begin
      // dropped by a rollback before its commit, or released by the consumer
      if ((rollback && !precedes(tracked_pos, commit_pos, free_pos)) ||
          !precedes(tracked_pos, write_pos, free_pos + release_step)) begin
        tracking <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // READS
  // ===========================================================================
  // Every committed DW is checked, also when the consumer reads it while
  // older DWs of its line are not released. The second line of a pair is
  // checked when it is used, and must read as zero without flags otherwise.
  logic                 read_go;
  logic [LINE_BITS-1:0] read_line;
  logic [1:0]           read_valid_pipe;
  logic [1:0]           read_second_pipe;
  logic [LINE_BITS-1:0] read_line_pipe[2];
  logic [READ_DWS-1:0]  read_check_pipe[2];
  logic [READ_DWS-1:0]  read_mark_pipe [2];
  logic [READ_DWS-1:0]  check_now;
  logic [READ_DWS-1:0]  mark_now;

  assign read_line = choice[25:24];
  assign rd_valid  = CHECK_DATA && choice[26];
  assign rd_line   = 9'(read_line);
  assign rd_second = choice[27];
  assign read_go   = rd_valid && rd_ready;

  always_comb begin
    for (int dw = 0; dw < READ_DWS; dw++) begin
      pos_t index;
      pos_t position;
      index        = pos_t'({read_line, 4'd0}) + pos_t'(dw);
      position     = free_pos + (pos_t'(index - free_pos) & pos_t'(CAPACITY - 1));
      check_now[dw] = (dw < 16 || rd_second) && precedes(position, commit_pos, free_pos);
      mark_now[dw]  = tracking && position == tracked_pos;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid_pipe    <= '0;
      read_second_pipe   <= '0;
    end else begin
      read_valid_pipe    <= {read_valid_pipe[0], read_go};
      read_second_pipe   <= {read_second_pipe[0], rd_second};
      read_line_pipe[0]  <= read_line;
      read_line_pipe[1]  <= read_line_pipe[0];
      read_check_pipe[0] <= read_go ? check_now : '0;
      read_check_pipe[1] <= read_check_pipe[0];
      read_mark_pipe[0]  <= mark_now;
      read_mark_pipe[1]  <= read_mark_pipe[0];
    end
  end

  logic data_ok;

  always_comb begin
    data_ok = 1'b1;
    for (int dw = 0; dw < READ_DWS; dw++) begin
      if (read_check_pipe[1][dw] && rd_dws[dw] != (read_mark_pipe[1][dw] ? MARK : 32'h0)) begin
        data_ok = 1'b0;
      end
    end
  end

  // ===========================================================================
  // PROPERTIES
  // ===========================================================================
  // Every property is one expression. The prover takes their conjunction as
  // one assertion on the present state. Simulation asserts the same
  // conjunction at the clock edge and each property again in implication form.
  typedef struct packed {
    logic write_match;
    logic commit_match;
    logic overflow_match;
    logic within_capacity;
    logic commit_order;
    logic read_valid_match;
    logic data_match;
    logic second_masked;
    logic hold_match;
    logic flush_clears;
  } checks_t;

  checks_t holds;

  assign holds.write_match      = wr_ptr == ring_ptr_t'(write_pos);
  assign holds.commit_match     = committed_ptr == ring_ptr_t'(commit_pos);
  assign holds.overflow_match   = overflow == (hold_active || drop);
  assign holds.within_capacity  = pos_t'(write_pos - free_pos) <= pos_t'(FILL_LIMIT);
  assign holds.commit_order     = pos_t'(commit_pos - free_pos) <= pos_t'(write_pos - free_pos);
  assign holds.read_valid_match = !CHECK_DATA || rd_data_valid == read_valid_pipe[1];
  assign holds.data_match       = !CHECK_DATA || !read_valid_pipe[1] || data_ok;
  assign holds.second_masked    = !PAIRS || !read_valid_pipe[1] || read_second_pipe[1] ||
      (!rd_second_bad && rd_second_zero);

  // INVARIANT
  // The drop state is internal to the ring.
  assign holds.hold_match = ring_hold == hold;

  // FLUSH
  // flush is drain.link_reset at every instance, and drain itself does not
  // reach the ring. The cycle after it nothing is written, committed or held.
  logic after_flush;

  always_ff @(posedge clk) after_flush <= rst_n && flush;

  assign holds.flush_clears = !after_flush ||
      (wr_ptr == '0 && committed_ptr == '0 && !ring_hold);

`ifdef FORMAL
  always_comb begin
    if (rst_n) begin
      assert (&holds);
    end
  end
`else
  assert property (@(posedge clk) !rst_n || &holds) else $error("holds %b", holds);

  assert property (@(posedge clk) disable iff (!rst_n)
      flush |=> wr_ptr == '0 && committed_ptr == '0 && !ring_hold);
  assert property (@(posedge clk) disable iff (!rst_n) rollback && !accept && !flush |=>
      wr_ptr == $past(committed_ptr));
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid && !flush && !accept |-> overflow);
  assert property (@(posedge clk) disable iff (!rst_n)
      overflow && !commit && !rollback && !flush ##1 wr_valid && !rollback && !flush |-> overflow);
  assert property (@(posedge clk) disable iff (!rst_n) pos_t'(wr_ptr - free_ptr) <= pos_t'(FILL_LIMIT));
  assert property (@(posedge clk) disable iff (!rst_n)
      pos_t'(committed_ptr - free_ptr) <= pos_t'(wr_ptr - free_ptr));
  assert property (@(posedge clk) disable iff (!rst_n) read_go |-> ##2 rd_data_valid);
  assert property (@(posedge clk) disable iff (!rst_n) !PAIRS || rd_ready);
  assert property (@(posedge clk) disable iff (!rst_n) read_valid_pipe[1] |-> data_ok);

  // SIMULATION COUNT
  int unsigned compared = 0;

  always @(posedge clk) begin
    if (rst_n && read_valid_pipe[1] && |(read_check_pipe[1] & read_mark_pipe[1])) begin
      compared <= compared + 1;
    end
  end

  final $display("formal_sim checks %0d", compared);
`endif

endmodule
