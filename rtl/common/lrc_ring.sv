// DW-packed receive ring with line assembly, commit and rollback, in two banks by line.
module lrc_ring
  import lrc_pkg::*;
#(
    parameter int unsigned BYTES = 32768,
    parameter int unsigned HISTORY = 2,  // completed lines a commit may still end in
    parameter bit PAIRS = 1'b0,  // register file banks read two lines at a time
    parameter type read_t = line_read_t,  // pair_read_t with PAIRS
    parameter type data_t = line_data_t,  // pair_data_t with PAIRS
    localparam int unsigned LINES = BYTES / BYTES_PER_BEAT,
    localparam int unsigned LINE_BITS = $clog2(LINES)
) (
    input  logic              clk,
    // verilator lint_off SYNCASYNCNET
    // the assertions also sample the reset synchronously
    input  logic              rst_n,
    // verilator lint_on SYNCASYNCNET
    input  logic              flush,          // pointers back to reset values
    // append, packed from DW 0
    input  logic              wr_valid,
    input  beat_t             wr_data,
    input  logic        [4:0] wr_count,       // 1 to 16 DWs
    output ring_ptr_t         wr_ptr,         // position of the next appended DW
    output logic              overflow,       // an append would pass free_ptr and was dropped
    // commit and rollback of the appended DWs
    input  logic              commit,
    input  ring_ptr_t         commit_ptr,     // committed data ends before this DW
    input  logic              rollback,       // write pointer back to the committed pointer
    output ring_ptr_t         committed_ptr,
    // consumer release
    input  ring_ptr_t         free_ptr,       // every DW before this one is released
    // read by line, or by pair of lines with PAIRS
    input  read_t             rd_req,
    output logic              rd_ready,       // always high with PAIRS
    output data_t             rd_data,        // RAM_READ_LATENCY cycles after an accepted read
    input  ecc_inject_t       inject,
    output ecc_event_t        ecc
);

  // ===========================================================================
  // GEOMETRY
  // ===========================================================================
  // Pointers use the low PTR_BITS of ring_ptr_t: the DW index, then the wrap
  // bit. Bits above are zero on the outputs and ignored on the inputs.
  localparam int unsigned DW_BITS = 32;
  localparam int unsigned DWS = DW_PER_BEAT;
  localparam int unsigned OFFSET_BITS = DW_INDEX_BITS;
  localparam int unsigned CAPACITY = BYTES / 4;  // DWs
  localparam int unsigned FILL_LIMIT = CAPACITY - RING_SPARE_DW;
  localparam int unsigned PTR_BITS = $clog2(CAPACITY) + 1;
  localparam int unsigned LINE_PTR_BITS = LINE_BITS + 1;
  localparam int unsigned BANKS = 2;
  localparam int unsigned BANK_LINES = LINES / BANKS;
  localparam int unsigned BANK_ADDR_BITS = LINE_BITS - 1;
  localparam int unsigned WORDS = DATA_BITS / 64;
  localparam int unsigned ROOM_BITS = PTR_BITS + 1;

  typedef logic [PTR_BITS-1:0] pos_t;
  typedef logic [LINE_PTR_BITS-1:0] line_ptr_t;
  typedef logic [DWS-1:0][DW_BITS-1:0] line_t;

  // ===========================================================================
  // STATE
  // ===========================================================================
  pos_t                    write_pos;
  pos_t                    commit_pos;
  line_t                   assembly;  // line of write_pos
  line_t                   committed_line;  // line of commit_pos, valid below its offset
  logic                    overflow_hold;
  logic      [HISTORY-1:0] history_valid;  // lines completed since the last rollback
  line_ptr_t               history_line                                                  [HISTORY];
  line_t                   history_data                                                  [HISTORY];
  logic                    inject_single;
  logic                    inject_double;

  pos_t                    free_pos;
  pos_t                    commit_in;

  assign free_pos  = free_ptr[PTR_BITS-1:0];
  assign commit_in = commit_ptr[PTR_BITS-1:0];

  // verilator lint_off UNUSEDSIGNAL
  // a ring below 32 KB ignores the upper pointer and line bits
  logic unused_upper;
  // verilator lint_on UNUSEDSIGNAL
  assign unused_upper = ^{free_ptr, commit_ptr, rd_req.line};

  // ===========================================================================
  // APPEND
  // ===========================================================================
  // A cycle applies rollback, then the append, then the commit. So a TLP that
  // failed can be dropped in the same cycle as the next one is appended, and
  // a commit may end inside the DWs appended in its own cycle.
  pos_t                        base_pos;
  line_t                       base_data;
  logic      [OFFSET_BITS-1:0] base_offset;
  line_ptr_t                   base_line;
  logic      [  ROOM_BITS-1:0] room_needed;
  logic                        fits;
  logic                        hold_active;
  logic                        accept;
  logic                        drop;
  line_t                       incoming;
  line_t                       rotated;
  logic      [OFFSET_BITS+1:0] fill_end;
  logic                        complete;
  line_t                       first_data;  // base line after the append
  line_t                       carry_data;  // next line after a completing append
  line_t                       assembly_next;
  pos_t                        write_pos_next;
  line_ptr_t                   next_line;

  assign base_pos    = rollback ? commit_pos : write_pos;
  assign base_data   = rollback ? committed_line : assembly;
  assign base_offset = base_pos[OFFSET_BITS-1:0];
  assign base_line   = base_pos[PTR_BITS-1:OFFSET_BITS];

  // Room is counted in DWs against free_ptr and stops one line short of the
  // ring. Lines are written whole at every commit, so the line of the write
  // position must never be the line of free_ptr one lap on.
  assign room_needed = ROOM_BITS'(pos_t'(base_pos - free_pos)) + ROOM_BITS'(wr_count);
  assign fits        = room_needed <= ROOM_BITS'(FILL_LIMIT);
  assign hold_active = overflow_hold && !rollback;
  assign accept      = wr_valid && fits && !hold_active && !flush;
  assign drop        = wr_valid && !accept && !flush;

  assign incoming    = wr_data;

  always_comb begin
    for (int unsigned position = 0; position < DWS; position++) begin
      rotated[position] = incoming[OFFSET_BITS'(position-base_offset)];
    end
  end

  assign fill_end = (OFFSET_BITS + 2)'(base_offset) + (OFFSET_BITS + 2)'(wr_count);
  assign complete = accept && fill_end >= (OFFSET_BITS + 2)'(DWS);

  // DWs past the write position are zero, not the old register contents.
  // The assembly registers have no reset, and a line written with unknown
  // DWs would get unknown check bits in a gate-level run.
  always_comb begin
    for (int unsigned position = 0; position < DWS; position++) begin
      if (accept && position >= base_offset && (OFFSET_BITS + 2)'(position) < fill_end) begin
        first_data[position] = rotated[position];
      end else if (position < base_offset) begin
        first_data[position] = base_data[position];
      end else begin
        first_data[position] = '0;
      end
      if ((OFFSET_BITS + 2)'(position + DWS) < fill_end) begin
        carry_data[position] = rotated[position];
      end else begin
        carry_data[position] = '0;
      end
    end
  end

  assign assembly_next  = complete ? carry_data : first_data;
  assign write_pos_next = accept ? base_pos + PTR_BITS'(wr_count) : base_pos;
  assign next_line      = write_pos_next[PTR_BITS-1:OFFSET_BITS];

  // ===========================================================================
  // COMMIT
  // ===========================================================================
  logic      [OFFSET_BITS-1:0] commit_offset;
  line_ptr_t                   commit_line;
  logic                        partial_commit;
  logic                        commit_in_assembly;
  logic                        commit_in_completed;
  logic      [    HISTORY-1:0] commit_in_history;
  line_t                       commit_source;

  assign commit_offset       = commit_in[OFFSET_BITS-1:0];
  assign commit_line         = commit_in[PTR_BITS-1:OFFSET_BITS];
  assign partial_commit      = commit && commit_offset != '0;
  assign commit_in_assembly  = commit_line == next_line;
  assign commit_in_completed = complete && commit_line == base_line;

  for (genvar entry = 0; entry < HISTORY; entry++) begin : g_history_match
    assign commit_in_history[entry] = history_valid[entry] && history_line[entry] == commit_line;
  end

  always_comb begin
    commit_source = committed_line;
    for (int unsigned entry = 0; entry < HISTORY; entry++) begin
      if (commit_in_history[entry]) begin
        commit_source = history_data[entry];
      end
    end
    if (commit_in_completed) begin
      commit_source = first_data;
    end
    if (commit_in_assembly) begin
      commit_source = assembly_next;
    end
  end

  // ===========================================================================
  // LINE WRITES
  // ===========================================================================
  // At most two writes a cycle: the line the append completed, and the
  // assembly line when a commit ends inside it. They are adjacent lines, so
  // they never share a bank.
  //
  // The row and data of each bank follow from base_line alone, because the
  // write decision settles late in the cycle. The other bank can only be
  // written with the line after base_line, and only after a completing
  // append, so it takes carry_data and the next row when base_line is odd.
  logic                       write_first;
  logic                       write_assembly;
  logic  [         BANKS-1:0] bank_write;
  logic  [BANK_ADDR_BITS-1:0] bank_write_addr[BANKS];
  line_t                      bank_write_data[BANKS];

  assign write_first    = complete;
  assign write_assembly = partial_commit && commit_in_assembly && !flush;

  always_comb begin
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      bank_write[bank] = (write_first && base_line[0] == bank[0]) ||
          (write_assembly && next_line[0] == bank[0]);
      if (base_line[0] == bank[0]) begin
        bank_write_addr[bank] = base_line[LINE_BITS-1:1];
        bank_write_data[bank] = first_data;
      end else begin
        bank_write_addr[bank] = base_line[LINE_BITS-1:1] + BANK_ADDR_BITS'(base_line[0]);
        bank_write_data[bank] = carry_data;
      end
    end
  end

  // ===========================================================================
  // REGISTERS
  // ===========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pos     <= '0;
      commit_pos    <= '0;
      overflow_hold <= 1'b0;
      history_valid <= '0;
    end else if (flush) begin
      write_pos     <= '0;
      commit_pos    <= '0;
      overflow_hold <= 1'b0;
      history_valid <= '0;
    end else begin
      write_pos     <= write_pos_next;
      overflow_hold <= (hold_active || drop) && !commit;
      if (commit) begin
        commit_pos <= commit_in;
      end
      if (complete) begin
        history_valid <= rollback ? HISTORY'(1) : {history_valid[HISTORY-2:0], 1'b1};
      end else if (rollback) begin
        history_valid <= '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    assembly <= assembly_next;
    if (partial_commit) begin
      committed_line <= commit_source;
    end
    if (complete) begin
      history_line[0] <= base_line;
      history_data[0] <= first_data;
      for (int unsigned entry = 1; entry < HISTORY; entry++) begin
        history_line[entry] <= history_line[entry-1];
        history_data[entry] <= history_data[entry-1];
      end
    end
  end

  assign wr_ptr        = ring_ptr_t'(write_pos);
  assign committed_ptr = ring_ptr_t'(commit_pos);
  assign overflow      = hold_active || drop;

  // ===========================================================================
  // ERROR INJECTION
  // ===========================================================================
  ecc_inject_t [BANKS-1:0] bank_inject;
  logic                    inject_now_single;
  logic                    inject_now_double;

  // Injection corrupts the next line written to either bank
  assign inject_now_single = inject_single || inject.single_bit;
  assign inject_now_double = inject_double || inject.double_bit;

  always_comb begin
    bank_inject = '0;
    if (bank_write[0]) begin
      bank_inject[0].single_bit = inject_now_single;
      bank_inject[0].double_bit = inject_now_double;
    end else if (bank_write[1]) begin
      bank_inject[1].single_bit = inject_now_single;
      bank_inject[1].double_bit = inject_now_double;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inject_single <= 1'b0;
      inject_double <= 1'b0;
    end else begin
      inject_single <= inject_now_single && bank_write == '0;
      inject_double <= inject_now_double && bank_write == '0;
    end
  end

  // ===========================================================================
  // ASSERTION ARMING
  // ===========================================================================
`ifndef SYNTHESIS
  logic reset_seen;

  lrc_reset_seen u_reset_seen (
      .clk  (clk),
      .rst_n(rst_n),
      .seen (reset_seen)
  );
`endif

  // ===========================================================================
  // READS AND BANKS
  // ===========================================================================
  if (PAIRS) begin : g_pairs
    // Writes use the write port of each register file, so reads are never
    // refused. A read of a row written in the same cycle gets the new row.
    assign rd_ready = 1'b1;

    lrc_ring_pairs #(
        .LINES(LINES)
    ) u_pairs (
        .clk       (clk),
        .rst_n     (rst_n),
        .write     (bank_write),
        .write_addr(bank_write_addr),
        .write_data(bank_write_data),
        .inject    (bank_inject),
        .read      (rd_req),
        .data      (rd_data),
        .ecc       (ecc)
    );

  end else begin : g_lines
    logic       [LINE_BITS-1:0] read_line;
    logic                       read_bank;
    logic                       read_go;
    logic       [    BANKS-1:0] bank_rvalid;
    beat_t                      bank_rdata        [BANKS];
    logic       [    WORDS-1:0] bank_uncorrectable[BANKS];
    ecc_event_t [    BANKS-1:0] bank_ecc;

    assign read_line = rd_req.line[LINE_BITS-1:0];
    assign read_bank = read_line[0];
    assign rd_ready  = !bank_write[read_bank];
    assign read_go   = rd_req.valid && rd_ready;

    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
      logic                      bank_read;
      logic [BANK_ADDR_BITS-1:0] bank_addr;

      assign bank_read = read_go && read_bank == bank[0];
      assign bank_addr = bank_write[bank] ? bank_write_addr[bank] : read_line[LINE_BITS-1:1];

      lrc_ram #(
          .WIDTH(DATA_BITS),
          .DEPTH(BANK_LINES)
      ) u_ram (
          .clk          (clk),
          .rst_n        (rst_n),
          .req          (bank_write[bank] || bank_read),
          .write        (bank_write[bank]),
          .addr         (bank_addr),
          .wdata        (bank_write_data[bank]),
          .inject       (bank_inject[bank]),
          .rvalid       (bank_rvalid[bank]),
          .rdata        (bank_rdata[bank]),
          .uncorrectable(bank_uncorrectable[bank]),
          .ecc          (bank_ecc[bank])
      );
    end

    always_comb begin
      rd_data.valid         = |bank_rvalid;
      rd_data.data          = bank_rvalid[1] ? bank_rdata[1] : bank_rdata[0];
      rd_data.uncorrectable = bank_rvalid[1] ? bank_uncorrectable[1] : bank_uncorrectable[0];
      ecc.corrected         = bank_ecc[0].corrected || bank_ecc[1].corrected;
      ecc.uncorrectable     = bank_ecc[0].uncorrectable || bank_ecc[1].uncorrectable;
    end

`ifndef SYNTHESIS
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $countones(bank_rvalid) <= 1);
`endif
  end

  // ===========================================================================
  // ASSERTIONS
  // ===========================================================================
`ifndef SYNTHESIS
  if (BYTES < 4 * BYTES_PER_BEAT || (1 << LINE_BITS) != LINES || LINES > 512) begin : g_size_check
    $error("lrc_ring: BYTES must be a power of two from 256 to 32768");
  end
  if (HISTORY < 2) begin : g_history_check
    $error("lrc_ring: HISTORY must be at least 2");
  end

  // pointer order: free <= committed <= write, within the fill limit
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      pos_t'(write_pos - free_pos) <= pos_t'(FILL_LIMIT));
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      pos_t'(commit_pos - free_pos) <= pos_t'(write_pos - free_pos));

  // a commit ends between the committed pointer and the new write pointer
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || flush)
      commit |-> pos_t'(commit_in - commit_pos) <= pos_t'(write_pos_next - commit_pos));
  // and in a line whose contents are still at hand
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || flush)
      partial_commit |-> commit_in_assembly || commit_in_completed || |commit_in_history);

  // the row and data taken from base_line are those of the lines written
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) write_first |->
      bank_write_addr[base_line[0]] == base_line[LINE_BITS-1:1] &&
      bank_write_data[base_line[0]] == first_data);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) write_assembly |->
      bank_write_addr[next_line[0]] == next_line[LINE_BITS-1:1] &&
      bank_write_data[next_line[0]] == assembly_next);

  // a line write never overwrites DWs of the previous lap that are not released
  function automatic logic lap_blocked(input line_ptr_t line);
    return line_ptr_t'(line - free_pos[PTR_BITS-1:OFFSET_BITS]) == line_ptr_t'(LINES);
  endfunction

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) complete |-> !lap_blocked(
      base_line
  ));
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || flush)
      partial_commit && commit_in_assembly |-> !lap_blocked(
      next_line
  ));
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      wr_valid |-> wr_count inside {[1 : DWS]});
  if (LINE_BITS < $bits(rd_req.line)) begin : g_line_check
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        rd_req.valid |-> rd_req.line[$bits(
        rd_req.line
    )-1:LINE_BITS] == '0);
  end
`endif

endmodule
