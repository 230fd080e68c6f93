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
  localparam int unsigned WORD_BITS = 64;
  localparam int unsigned CHECK_BITS = 8;
  localparam int unsigned WORDS = DATA_BITS / WORD_BITS;
  localparam int unsigned CODE_BITS = DATA_BITS + WORDS * CHECK_BITS;

  typedef logic [CODE_BITS-1:0] code_t;

  // ===========================================================================
  // READ ADDRESSES
  // ===========================================================================
  // Line L sits in bank L[0] at row L/2. The odd bank always reads row L/2,
  // and the even bank reads the row after it when L is odd, wrapping at the
  // ring end.
  logic [     LINE_BITS-1:0] read_line;
  logic [BANK_ADDR_BITS-1:0] read_row                                   [BANKS];
  logic                      read_pending;
  logic                      swap_pending;  // the requested line is odd
  logic                      second_pending;

  assign read_line   = read.line[LINE_BITS-1:0];
  assign read_row[1] = read_line[LINE_BITS-1:1];
  assign read_row[0] = read_line[LINE_BITS-1:1] + BANK_ADDR_BITS'(read_line[0]);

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
  beat_t             bank_data         [BANKS];
  logic  [WORDS-1:0] bank_corrected    [BANKS];
  logic  [WORDS-1:0] bank_uncorrectable[BANKS];

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    code_t                      write_code;
    code_t                      read_code;
    code_t                      array_code;
    code_t                      bypass_code;
    logic                       bypass;  // the row read was written in the same cycle
    logic                       written;  // the bank was written in the read cycle
    logic  [BANK_ADDR_BITS-1:0] written_row;
    logic  [BANK_ADDR_BITS-1:0] read_row_q;

    // A flip corrupts the stored codeword, so every read of the line shows it
    always_comb begin
      write_code[DATA_BITS-1:0] = write_data[bank];
      if (inject[bank].single_bit || inject[bank].double_bit) begin
        write_code[0] = !write_data[bank][0];
      end
      if (inject[bank].double_bit) begin
        write_code[1] = !write_data[bank][1];
      end
    end

    for (genvar word = 0; word < WORDS; word++) begin : g_word
      lrc_secded_enc #(
          .DATA_BITS(WORD_BITS)
      ) u_encode (
          .data (write_data[bank][word*WORD_BITS+:WORD_BITS]),
          .check(write_code[DATA_BITS+word*CHECK_BITS+:CHECK_BITS])
      );

      lrc_secded_dec #(
          .DATA_BITS(WORD_BITS)
      ) u_decode (
          .data         (read_code[word*WORD_BITS+:WORD_BITS]),
          .check        (read_code[DATA_BITS+word*CHECK_BITS+:CHECK_BITS]),
          .data_out     (bank_data[bank][word*WORD_BITS+:WORD_BITS]),
          .corrected    (bank_corrected[bank][word]),
          .uncorrectable(bank_uncorrectable[bank][word])
      );
    end

    lrc_regfile #(
        .WIDTH(CODE_BITS),
        .DEPTH(BANK_LINES)
    ) u_regfile (
        .clk       (clk),
        .rst_n     (rst_n),
        .write     (write[bank]),
        .write_addr(write_addr[bank]),
        .write_data(write_code),
        .read      (read.valid),
        .read_addr (read_row[bank]),
        .read_data (array_code)
    );

    // The register file returns the old row when a row is read and written
    // in one cycle. A line whose write waited for the previous lap to be
    // released is readable from that cycle, so the new row is forwarded.
    // The write and both rows are registered and compared in the cycle
    // after, because the write decision of the ring arrives late and the
    // compare would follow it.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        written <= 1'b0;
      end else begin
        written <= write[bank];
      end
    end

    always_ff @(posedge clk) begin
      written_row <= write_addr[bank];
      read_row_q  <= read_row[bank];
      bypass_code <= write_code;
    end

    assign bypass = written && written_row == read_row_q;

    assign read_code = bypass ? bypass_code : array_code;
  end

  // ===========================================================================
  // PAIR OUTPUT
  // ===========================================================================
  // An unused second line may be stale or never written, so it is returned
  // as zero without flags or events. A gate-level run then sees no unknown
  // data from a row that was never written.
  logic [WORDS-1:0] first_corrected;
  logic [WORDS-1:0] second_corrected;
  logic [WORDS-1:0] first_uncorrectable;
  logic [WORDS-1:0] second_uncorrectable;

  assign first_corrected      = swap_pending ? bank_corrected[1] : bank_corrected[0];
  assign second_corrected     = swap_pending ? bank_corrected[0] : bank_corrected[1];
  assign first_uncorrectable  = swap_pending ? bank_uncorrectable[1] : bank_uncorrectable[0];
  assign second_uncorrectable = swap_pending ? bank_uncorrectable[0] : bank_uncorrectable[1];

  logic                   out_valid;
  logic  [1:0][WORDS-1:0] out_uncorrectable;
  beat_t [1:0]            out_data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid         <= 1'b0;
      out_uncorrectable <= '0;
      ecc.corrected     <= 1'b0;
      ecc.uncorrectable <= 1'b0;
    end else begin
      out_valid <= read_pending;
      out_uncorrectable[0] <= read_pending ? first_uncorrectable : '0;
      out_uncorrectable[1] <= (read_pending && second_pending) ? second_uncorrectable : '0;
      ecc.corrected <= read_pending && (|first_corrected || (second_pending && |second_corrected));
      ecc.uncorrectable <= read_pending &&
          (|first_uncorrectable || (second_pending && |second_uncorrectable));
    end
  end

  always_ff @(posedge clk) begin
    if (read_pending) begin
      out_data[0] <= swap_pending ? bank_data[1] : bank_data[0];
      out_data[1] <= !second_pending ? '0 : swap_pending ? bank_data[0] : bank_data[1];
    end
  end

  assign data.valid         = out_valid;
  assign data.data          = out_data;
  assign data.uncorrectable = out_uncorrectable;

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
