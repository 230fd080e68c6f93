// Posted payload FIFO of the transmit layer: two RAM banks by line, the reader served first.
module lrc_tx_posted_data
  import lrc_pkg::*;
#(
    parameter int unsigned LINES = 64,
    localparam int unsigned POINTER_BITS = $clog2(LINES),
    localparam int unsigned COUNT_BITS = $clog2(LINES + 1)
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         flush,
    input  ecc_inject_t                  inject,
    // payload beats in
    input  logic                         write_valid,
    output logic                         write_ready,
    input  beat_t                        write_data,
    // reads in FIFO order, asked for a cycle ahead, data RAM_READ_LATENCY cycles after the read
    input  logic                         read_next,
    output logic        [COUNT_BITS-1:0] lines_ready,         // written and not yet read
    output logic                         read_valid,
    output beat_t                        read_data,
    output logic        [           7:0] read_uncorrectable,
    // the line at the read pointer from its flop copy, taken without a RAM read
    output logic                         recent_valid,
    output beat_t                        recent_data,
    input  logic                         take,
    output ecc_event_t                   ecc,
    output logic                         empty
);

  localparam int unsigned BANK_LINES = LINES / 2;
  localparam int unsigned BANK_BITS = $clog2(BANK_LINES);
  localparam int unsigned RECENT_LINES = 4;  // a whole 256-byte payload
  localparam int unsigned RECENT_BITS = $clog2(RECENT_LINES);

  // POINTERS
  logic [POINTER_BITS-1:0] write_pointer;
  logic [POINTER_BITS-1:0] read_pointer;
  logic [  COUNT_BITS-1:0] stored;  // written and not yet read
  logic                    read;  // read_next of the cycle before
  logic                    write_now;
  logic [             1:0] read_bank_pipe;  // bank of each read in flight
  logic                    advance;

  // The reader owns the bank it reads in this cycle, so the writer waits. The
  // read is registered here from read_next, and flush is left to the caller,
  // so that no input reaches write_ready in the same cycle.
  assign write_ready = !(read && read_pointer[0] == write_pointer[0]) &&
                       stored != COUNT_BITS'(LINES);
  assign write_now = write_valid && write_ready && !flush;
  assign empty = stored == '0;
  assign lines_ready = stored;
  assign advance = read || take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pointer  <= '0;
      read_pointer   <= '0;
      stored         <= '0;
      read           <= 1'b0;
      read_bank_pipe <= '0;
    end else if (flush) begin
      write_pointer  <= '0;
      read_pointer   <= '0;
      stored         <= '0;
      read           <= 1'b0;
      read_bank_pipe <= '0;
    end else begin
      read <= read_next;
      if (write_now) begin
        write_pointer <= write_pointer + 1'b1;
      end
      if (advance) begin
        read_pointer <= read_pointer + 1'b1;
      end
      stored         <= stored + COUNT_BITS'(write_now) - COUNT_BITS'(advance);
      read_bank_pipe <= {read_bank_pipe[0], read_pointer[0]};
    end
  end

  // BANKS
  logic [1:0] bank_valid;
  beat_t [1:0] bank_data;
  logic [1:0][7:0] bank_uncorrectable;
  ecc_event_t [1:0] bank_ecc;

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    logic bank_read;
    logic bank_write;
    ecc_inject_t bank_inject;

    assign bank_read   = read && read_pointer[0] == bank[0];
    assign bank_write  = write_now && write_pointer[0] == bank[0];
    assign bank_inject = (write_pointer[0] == bank[0]) ? inject : '0;

    lrc_ram #(
        .WIDTH(DATA_BITS),
        .DEPTH(BANK_LINES)
    ) u_ram (
        .clk(clk),
        .rst_n(rst_n),
        .req(bank_read || bank_write),
        .write(bank_write),
        .addr(bank_write ? write_pointer[POINTER_BITS-1:1] : read_pointer[POINTER_BITS-1:1]),
        .wdata(write_data),
        .inject(bank_inject),
        .rvalid(bank_valid[bank]),
        .rdata(bank_data[bank]),
        .uncorrectable(bank_uncorrectable[bank]),
        .ecc(bank_ecc[bank])
    );
  end

  // RECENT LINES
  // The last four lines written are kept in flops as well. A line written with
  // an injected error is marked and must be read from the RAM, so the
  // injection mirrors the per-bank arming of lrc_ram.
  beat_t [RECENT_LINES-1:0] recent;
  logic  [RECENT_LINES-1:0] recent_marked;
  logic  [             1:0] inject_armed;
  logic                     inject_now;

  assign inject_now = inject_armed[write_pointer[0]] || inject.single_bit || inject.double_bit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inject_armed  <= '0;
      recent_marked <= '0;
    end else begin
      if (write_now) begin
        inject_armed[write_pointer[0]]                <= 1'b0;
        recent_marked[write_pointer[RECENT_BITS-1:0]] <= inject_now;
      end else begin
        inject_armed[write_pointer[0]] <= inject_now;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (write_now) begin
      recent[write_pointer[RECENT_BITS-1:0]] <= write_data;
    end
  end

  assign recent_valid = stored != '0 && stored <= COUNT_BITS'(RECENT_LINES) &&
                        !recent_marked[read_pointer[RECENT_BITS-1:0]];
  assign recent_data = recent[read_pointer[RECENT_BITS-1:0]];

  // READ DATA
  assign read_valid = |bank_valid;
  assign read_data = bank_data[read_bank_pipe[1]];
  assign read_uncorrectable = bank_uncorrectable[read_bank_pipe[1]];
  assign ecc.corrected = bank_ecc[0].corrected || bank_ecc[1].corrected;
  assign ecc.uncorrectable = bank_ecc[0].uncorrectable || bank_ecc[1].uncorrectable;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic reset_seen;

  lrc_reset_seen u_reset_seen (
      .clk  (clk),
      .rst_n(rst_n),
      .seen (reset_seen)
  );

  if (BANK_BITS + 1 != POINTER_BITS) begin : g_lines_check
    $error("lrc_tx_posted_data: LINES must be a power of two");
  end

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) read |-> lines_ready != '0);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      take |-> recent_valid && !read);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) stored <= COUNT_BITS'(LINES));
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      !(bank_valid[0] && bank_valid[1]));
`endif

endmodule
