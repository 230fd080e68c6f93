// Header queue with two pushes a cycle: a flop front for the head and two register file banks behind it.
module lrc_rx_queue
  import lrc_pkg::*;
#(
    parameter int unsigned WIDTH = 64,
    parameter int unsigned DEPTH = 128,
    parameter int MARK_BIT = -1,  // entry bit set by a late mark, -1 for none
    parameter int LATE_LSB = -1,  // lowest bit of a field written one cycle late, -1 for none
    parameter int unsigned LATE_BITS = 1,
    localparam int unsigned COUNT_BITS = $clog2(DEPTH + 1)
) (
    input  logic                        clk,
    // verilator lint_off SYNCASYNCNET
    // the assertions also sample the reset synchronously
    input  logic                        rst_n,
    // verilator lint_on SYNCASYNCNET
    input  logic                        flush,
    // pushes fill slot 0 first, slot 0 is the older entry
    input  logic       [           1:0] push,
    input  logic       [     WIDTH-1:0] push_data [2],
    // sets MARK_BIT of the entries pushed in the previous cycle
    input  logic       [           1:0] mark,
    // the late field of the entries pushed in the previous cycle
    input  logic       [ LATE_BITS-1:0] late      [2],
    output logic                        head_valid,
    output logic       [     WIDTH-1:0] head_data,
    output logic                        head_late,      // late field of the head only on late[0]
    input  logic                        pop,
    output logic       [COUNT_BITS-1:0] count,
    output logic                        empty,          // count is zero
    output ecc_event_t                  ecc
);

  localparam int unsigned FRONT = 4;
  localparam int unsigned FRONT_BITS = 2;
  localparam int unsigned BANK_DEPTH = DEPTH / 2;
  localparam int unsigned BANK_BITS = $clog2(BANK_DEPTH);
  localparam int unsigned RAM_PTR_BITS = $clog2(DEPTH) + 1;
  localparam int unsigned FRONT_COUNT_BITS = 3;
  localparam int unsigned MARK_INDEX = (MARK_BIT >= 0) ? MARK_BIT : 0;
  localparam int unsigned LATE_INDEX = (LATE_LSB >= 0) ? LATE_LSB : 0;

  typedef logic [WIDTH-1:0] entry_t;
  typedef logic [RAM_PTR_BITS-1:0] ram_ptr_t;

  function automatic entry_t with_mark(input entry_t entry, input logic flag);
    entry_t marked;
    marked = entry;
    if (MARK_BIT >= 0 && flag) begin
      marked[MARK_INDEX] = 1'b1;
    end
    return marked;
  endfunction

  function automatic entry_t with_late(input entry_t entry, input logic [LATE_BITS-1:0] field);
    entry_t updated;
    updated = entry;
    if (LATE_LSB >= 0) begin
      updated[LATE_INDEX+:LATE_BITS] = field;
    end
    return updated;
  endfunction

  // ===========================================================================
  // STATE
  // ===========================================================================
  entry_t front_entries[FRONT];
  logic [FRONT_BITS-1:0] front_read;
  logic [FRONT_BITS-1:0] front_write;
  logic [FRONT_COUNT_BITS-1:0] front_count;
  ram_ptr_t ram_tail;  // next RAM slot to allocate
  ram_ptr_t ram_written;  // slots below this are in the RAM
  ram_ptr_t ram_head;  // next RAM slot to read
  logic [RAM_READ_LATENCY-1:0] read_pipe;  // reads in flight, oldest at the top
  logic [1:0] last_front;  // last cycle's pushes that went to the front
  logic [FRONT_BITS-1:0] last_front_index[2];
  logic [1:0] last_ram;  // last cycle's pushes that went to the RAM
  ram_ptr_t last_ram_slot[2];
  entry_t last_ram_data[2];

  // ===========================================================================
  // ROUTING
  // ===========================================================================
  // A push goes straight to the front only while nothing older waits in the
  // RAM or in a read, so the front always holds the oldest entries.
  logic [FRONT_COUNT_BITS-1:0] in_flight;
  logic [FRONT_COUNT_BITS-1:0] front_room;
  logic ram_empty;
  logic [1:0] to_front;
  logic [1:0] to_ram;
  logic pop_front;

  assign in_flight  = FRONT_COUNT_BITS'($countones(read_pipe));
  assign front_room = FRONT_COUNT_BITS'(FRONT) - front_count - in_flight;
  assign ram_empty  = ram_tail == ram_head && in_flight == '0;
  assign pop_front  = pop && front_count != '0;

  always_comb begin
    to_front = '0;
    to_ram   = '0;
    if (push[0]) begin
      if (ram_empty && front_room != '0) begin
        to_front[0] = 1'b1;
      end else begin
        to_ram[0] = 1'b1;
      end
    end
    if (push[1]) begin
      if (to_front[0] && front_room > FRONT_COUNT_BITS'(1)) begin
        to_front[1] = 1'b1;
      end else begin
        to_ram[1] = 1'b1;
      end
    end
    if (flush) begin
      to_front = '0;
      to_ram   = '0;
    end
  end

  // ===========================================================================
  // RAM BANKS
  // ===========================================================================
  // Writes are made one cycle after the push, once the late mark and field are known.
  // Two writes in a cycle are consecutive slots, so they never share a bank.
  // The banks are register files with a read port of their own, because two
  // pushes a cycle write both banks in every cycle and a head read must not
  // wait for them.
  localparam int unsigned WORDS = (WIDTH + 63) / 64;
  localparam int unsigned CODE_BITS = WIDTH + WORDS * lrc_secded_pkg::SECDED_CHECK_BITS;

  logic       [             1:0] bank_write;
  logic       [   BANK_BITS-1:0] bank_write_addr  [2];
  entry_t                        bank_write_data  [2];
  logic       [ CODE_BITS-1:0]   write_code       [2];
  logic                          read_issue;
  logic                          read_forward;  // the head slot is written in this cycle
  logic       [ CODE_BITS-1:0]   forward_code;
  logic       [             1:0] bank_rvalid;
  entry_t                        bank_rdata       [2];
  ecc_event_t [             1:0] bank_ecc;
  logic       [RAM_PTR_BITS-1:0] ram_written_next;

  always_comb begin
    bank_write = '0;
    bank_write_addr[0] = '0;
    bank_write_addr[1] = '0;
    bank_write_data[0] = last_ram_data[0];
    bank_write_data[1] = last_ram_data[0];
    ram_written_next = ram_written;
    for (int slot = 0; slot < 2; slot++) begin
      if (last_ram[slot] && !flush) begin
        bank_write[last_ram_slot[slot][0]] = 1'b1;
        bank_write_addr[last_ram_slot[slot][0]] = last_ram_slot[slot][BANK_BITS:1];
        bank_write_data[last_ram_slot[slot][0]] =
            with_late(with_mark(last_ram_data[slot], mark[slot]), late[slot]);
        ram_written_next = ram_written_next + 1'b1;
      end
    end
  end

  // The head slot may be read in the cycle it is written. The register file
  // then returns the old row, so the new codeword is taken from a register.
  assign read_forward = ram_head == ram_written;
  assign read_issue = (!read_forward || last_ram != '0) && front_room != '0 && !flush;

  always_ff @(posedge clk) begin
    if (read_issue && read_forward) begin
      forward_code <= write_code[ram_head[0]];
    end
  end

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    logic [CODE_BITS-1:0] read_code;
    logic [CODE_BITS-1:0] line_code;
    logic [    WORDS-1:0] uncorrectable;
    logic                 bank_read;
    logic                 read_pending;
    logic                 forward_pending;  // last cycle's read takes forward_code

    assign bank_read = read_issue && ram_head[0] == bank[0];

    lrc_regfile #(
        .WIDTH(CODE_BITS),
        .DEPTH(BANK_DEPTH)
    ) u_regfile (
        .clk       (clk),
        .rst_n     (rst_n),
        .write     (bank_write[bank]),
        .write_addr(bank_write_addr[bank]),
        .write_data(write_code[bank]),
        .read      (bank_read),
        .read_addr (ram_head[BANK_BITS:1]),
        .read_data (read_code)
    );

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        read_pending <= 1'b0;
        forward_pending <= 1'b0;
      end else begin
        read_pending <= bank_read;
        forward_pending <= bank_read && read_forward;
      end
    end

    assign line_code = forward_pending ? forward_code : read_code;

    lrc_secded_line #(
        .WIDTH(WIDTH)
    ) u_code (
        .clk          (clk),
        .rst_n        (rst_n),
        .write_data   (bank_write_data[bank]),
        .flip         ('0),
        .write_code   (write_code[bank]),
        .read_valid   (read_pending),
        .read_unused  (1'b0),
        .read_code    (line_code),
        .rvalid       (bank_rvalid[bank]),
        .rdata        (bank_rdata[bank]),
        .uncorrectable(uncorrectable),
        .ecc          (bank_ecc[bank])
    );

    // verilator lint_off UNUSEDSIGNAL
    // uncorrectable words are reported through ecc
    logic unused_uncorrectable;
    // verilator lint_on UNUSEDSIGNAL
    assign unused_uncorrectable = ^uncorrectable;
  end

  assign ecc.corrected = |{bank_ecc[0].corrected, bank_ecc[1].corrected};
  assign ecc.uncorrectable = |{bank_ecc[0].uncorrectable, bank_ecc[1].uncorrectable};

  // ===========================================================================
  // FRONT
  // ===========================================================================
  logic return_valid;
  entry_t return_data;
  logic [FRONT_COUNT_BITS-1:0] front_count_next;

  assign return_valid = read_pipe[RAM_READ_LATENCY-1];
  assign return_data = bank_rvalid[1] ? bank_rdata[1] : bank_rdata[0];

  assign front_count_next = front_count + FRONT_COUNT_BITS'($countones(
      to_front
  )) + FRONT_COUNT_BITS'(return_valid) - FRONT_COUNT_BITS'(pop_front);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      front_read <= '0;
      front_write <= '0;
      front_count <= '0;
      ram_tail <= '0;
      ram_written <= '0;
      ram_head <= '0;
      read_pipe <= '0;
      last_front <= '0;
      last_ram <= '0;
    end else if (flush) begin
      front_read <= '0;
      front_write <= '0;
      front_count <= '0;
      ram_tail <= '0;
      ram_written <= '0;
      ram_head <= '0;
      read_pipe <= '0;
      last_front <= '0;
      last_ram <= '0;
    end else begin
      front_count <= front_count_next;
      front_read <= front_read + FRONT_BITS'(pop_front);
      front_write <= front_write + FRONT_BITS'($countones(to_front)) + FRONT_BITS'(return_valid);
      ram_tail <= ram_tail + RAM_PTR_BITS'($countones(to_ram));
      ram_written <= ram_written_next;
      ram_head <= ram_head + RAM_PTR_BITS'(read_issue);
      read_pipe <= {read_pipe[RAM_READ_LATENCY-2:0], read_issue};
      last_front <= to_front;
      last_ram <= to_ram;
    end
  end

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < 2; slot++) begin
      if (last_front[slot] && (mark[slot] || LATE_LSB >= 0)) begin
        front_entries[last_front_index[slot]] <=
            with_late(with_mark(front_entries[last_front_index[slot]], mark[slot]), late[slot]);
      end
    end
    if (return_valid) begin
      front_entries[front_write] <= return_data;
    end
    if (to_front[0]) begin
      front_entries[front_write] <= push_data[0];
    end
    if (to_front[1]) begin
      front_entries[front_write+1'b1] <= push_data[1];
    end
    last_front_index[0] <= front_write;
    last_front_index[1] <= to_front[0] ? front_write + 1'b1 : front_write;
    last_ram_slot[0] <= ram_tail;
    last_ram_slot[1] <= to_ram[0] ? ram_tail + 1'b1 : ram_tail;
    last_ram_data[0] <= to_ram[0] ? push_data[0] : push_data[1];
    last_ram_data[1] <= push_data[1];
  end

  // ===========================================================================
  // HEAD
  // ===========================================================================
  // A mark arrives in the cycle its entry may already be at the head, so it
  // is merged into the head here as well as into the flops. The late field is
  // not merged, to keep its source off the head path. head_late tells the
  // reader to take it from the source instead. Only the older push of a
  // cycle can be at the head one cycle later.
  logic head_mark;
  ram_ptr_t ram_used;

  assign ram_used = ram_tail - ram_head;

  always_comb begin
    head_mark = 1'b0;
    for (int slot = 0; slot < 2; slot++) begin
      if (last_front[slot] && mark[slot] && last_front_index[slot] == front_read) begin
        head_mark = 1'b1;
      end
    end
  end

  assign head_valid = front_count != '0;
  assign head_late = LATE_LSB >= 0 && last_front[0] && last_front_index[0] == front_read;
  assign head_data = with_mark(front_entries[front_read], head_mark);
  assign count = COUNT_BITS'(front_count) + COUNT_BITS'(in_flight) + COUNT_BITS'(ram_used);
  assign empty = front_count == '0 && read_pipe == '0 && ram_tail == ram_head;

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

  if (DEPTH < 8 || (1 << $clog2(DEPTH)) != DEPTH) begin : g_depth_check
    $error("lrc_rx_queue: DEPTH must be a power of two of at least 8");
  end

  // no queue overflow or underflow
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || flush)
      COUNT_BITS'($countones(
      push
  )) + count <= COUNT_BITS'(DEPTH) + COUNT_BITS'(pop_front));
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) pop |-> head_valid);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) push[1] |-> push[0]);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      front_count <= FRONT_COUNT_BITS'(FRONT));
  // a read return always finds its RAM data
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || flush)
      return_valid |-> |bank_rvalid);
  // returns and direct pushes never meet
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      return_valid |-> to_front == '0);
  // the younger push of a cycle is never at the head in the next
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      head_valid && last_front[1] |-> last_front_index[1] != front_read);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) head_late |-> head_valid);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) empty == (count == '0));
  // a read meets a write of its own row only when the head slot is forwarded
  for (genvar bank = 0; bank < 2; bank++) begin : g_row_check
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        g_bank[bank].bank_read && bank_write[bank] && bank_write_addr[bank] == ram_head[BANK_BITS:1] |->
        read_forward);
  end
  // a forwarded read is the write of the head slot
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      read_issue && read_forward |->
      bank_write[ram_head[0]] && bank_write_addr[ram_head[0]] == ram_head[BANK_BITS:1]);
`endif

endmodule
