// Ring line storage in two 1R1W register file banks with SECDED, read two adjacent lines at a time.
module lrc_ring_pairs
  import lrc_pkg::*;
#(
    parameter int unsigned LINES = 512,
    localparam int unsigned LINE_BITS = $clog2(LINES),
    localparam int unsigned BANK_ADDR_BITS = LINE_BITS - 1
) (
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    // the assertions also sample the reset synchronously
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET
    // line writes, even lines in bank 0 and odd lines in bank 1
    input logic [1:0] write,
    input logic [BANK_ADDR_BITS-1:0] write_addr[2],
    input beat_t write_data[2],
    input ecc_inject_t [1:0] inject,  // applied to the write of the same cycle
    // pair reads, never refused
    input pair_read_t read,
    output pair_data_t data,  // RAM_READ_LATENCY cycles after the read
    output ecc_event_t ecc
);

  localparam int unsigned BANKS = 2;
  localparam int unsigned BANK_LINES = LINES / BANKS;
  localparam int unsigned WORDS = DATA_BITS / 64;
  localparam int unsigned CODE_BITS = DATA_BITS + WORDS * lrc_secded_pkg::SECDED_CHECK_BITS;

  typedef logic [CODE_BITS-1:0] code_t;

  // ===========================================================================
  // READ ADDRESSES
  // ===========================================================================
  // Line L sits in bank L[0] at row L/2. The odd bank always reads row L/2,
  // and the even bank reads the row after it when L is odd, wrapping at the
  // ring end.
  //
  // Both rows are forced to zero without a read, so the line bits of the read
  // port load only these gates and the row adder. Unit synthesis sizes the
  // tracker's output for one light load, too weak for the read address pins
  // of every macro of a bank.
  logic [     LINE_BITS-1:0] read_line;
  logic [BANK_ADDR_BITS-1:0] read_row                                   [BANKS];
  logic                      read_pending;
  logic                      swap_pending;  // the requested line is odd
  logic                      second_pending;

  assign read_line   = read.line[LINE_BITS-1:0];
  assign read_row[1] = read.valid ? read_line[LINE_BITS-1:1] : '0;
  assign read_row[0] = read.valid ? read_line[LINE_BITS-1:1] + BANK_ADDR_BITS'(read_line[0]) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pending   <= 1'b0;
      swap_pending   <= 1'b0;
      second_pending <= 1'b0;
    end else begin
      read_pending <= read.valid;
      if (read.valid) begin
        swap_pending   <= read_line[0];
        second_pending <= read.second;
      end
    end
  end

  // ===========================================================================
  // BANKS
  // ===========================================================================
  code_t write_code[BANKS];
  code_t bank_code [BANKS];  // row read from each bank

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    code_t                      array_code;
    logic                       late_write;  // the ring write of the last cycle
    logic  [BANK_ADDR_BITS-1:0] late_row;
    code_t                      late_code;
    logic                       done_write;  // the write made in the last cycle
    logic  [BANK_ADDR_BITS-1:0] done_row;
    code_t                      done_code;
    logic  [BANK_ADDR_BITS-1:0] read_row_q;

    // DELAYED WRITE
    // The ring decides its writes late in the cycle, so a write is registered
    // and reaches the macros of the bank a cycle later. A commit rewrites the
    // line that still holds older committed DWs, which can be read in the same
    // cycle, so a read must see the writes of its own cycle and of the cycle before.
    // Both are still in the write registers in the data cycle of the read and
    // are forwarded from there, the newer first.
    // The rows are reset as well, so a netlist compares known rows from the
    // first read on and never selects an unknown write register.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        late_write <= 1'b0;
        late_row   <= '0;
        done_write <= 1'b0;
        done_row   <= '0;
      end else begin
        late_write <= write[bank];
        late_row   <= write_addr[bank];
        done_write <= late_write;
        done_row   <= late_row;
      end
    end

    always_ff @(posedge clk) begin
      late_code  <= write_code[bank];
      done_code  <= late_code;
      read_row_q <= read_row[bank];
    end

    lrc_regfile #(
        .WIDTH(CODE_BITS),
        .DEPTH(BANK_LINES)
    ) u_regfile (
        .clk       (clk),
        .rst_n     (rst_n),
        .write     (late_write),
        .write_addr(late_row),
        .write_data(late_code),
        .read      (read.valid),
        .read_addr (read_row[bank]),
        .read_data (array_code)
    );

    // FORWARDING
    always_comb begin
      bank_code[bank] = array_code;
      if (done_write && done_row == read_row_q) begin
        bank_code[bank] = done_code;
      end
      if (late_write && late_row == read_row_q) begin
        bank_code[bank] = late_code;
      end
    end
  end

  // ===========================================================================
  // CODEWORDS AND PAIR OUTPUT
  // ===========================================================================
  // Codeword k encodes the writes of bank k and decodes line k of the pair.
  // An unused second line may be stale or never written, so it is returned
  // as zero without flags or events. A gate-level run then sees no unknown
  // data from a row that was never written.
  code_t                       line_code         [2];
  ecc_event_t [1:0]            line_ecc;
  beat_t      [1:0]            line_data;
  logic       [1:0][WORDS-1:0] line_uncorrectable;
  // verilator lint_off UNUSEDSIGNAL
  // both lines are valid together, so the pair takes the first one
  logic       [1:0]            line_valid;
  // verilator lint_on UNUSEDSIGNAL

  assign line_code[0] = swap_pending ? bank_code[1] : bank_code[0];
  assign line_code[1] = swap_pending ? bank_code[0] : bank_code[1];

  for (genvar line = 0; line < 2; line++) begin : g_line
    lrc_secded_line #(
        .WIDTH(DATA_BITS)
    ) u_code (
        .clk          (clk),
        .rst_n        (rst_n),
        .write_data   (write_data[line]),
        .flip         (inject[line]),
        .write_code   (write_code[line]),
        .read_valid   (read_pending),
        .read_unused  (line == 1 && !second_pending),
        .read_code    (line_code[line]),
        .rvalid       (line_valid[line]),
        .rdata        (line_data[line]),
        .uncorrectable(line_uncorrectable[line]),
        .ecc          (line_ecc[line])
    );
  end

  assign data.valid         = line_valid[0];
  assign data.data          = line_data;
  assign data.uncorrectable = line_uncorrectable;
  assign ecc.corrected      = line_ecc[0].corrected || line_ecc[1].corrected;
  assign ecc.uncorrectable  = line_ecc[0].uncorrectable || line_ecc[1].uncorrectable;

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

  if (LINES < 4 || (1 << LINE_BITS) != LINES) begin : g_size_check
    $error("lrc_ring_pairs: LINES must be a power of two of at least 4");
  end

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !$isunknown(read.valid));
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) read.valid |-> !$isunknown(
      read_line
  ));
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) data.valid |-> $past(
      read.valid, RAM_READ_LATENCY
  ));
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (ecc.corrected || ecc.uncorrectable) |-> data.valid);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !data.valid |->
      data.uncorrectable == '0);
`endif

endmodule
