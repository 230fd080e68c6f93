// SECDED codeword of a stored line, with error injection on write and a registered corrected read.
module lrc_secded_line
  import lrc_pkg::*;
  import lrc_secded_pkg::*;
#(
    parameter int unsigned WIDTH = 512,
    localparam int unsigned WORDS = (WIDTH + 63) / 64,
    localparam int unsigned CODE_BITS = WIDTH + WORDS * SECDED_CHECK_BITS
) (
    input  logic                        clk,
    input  logic                        rst_n,
    // write side
    input  logic        [    WIDTH-1:0] write_data,
    input  ecc_inject_t                 flip,           // corrupts this codeword
    output logic        [CODE_BITS-1:0] write_code,
    // read side
    input  logic                        read_valid,     // read_code holds a line to report
    input  logic                        read_unused,    // report zero data and no flags instead
    input  logic        [CODE_BITS-1:0] read_code,
    output logic                        rvalid,
    output logic        [    WIDTH-1:0] rdata,          // corrected
    output logic        [    WORDS-1:0] uncorrectable,  // per 64-bit word, with rvalid
    output ecc_event_t                  ecc             // one-cycle pulses with rvalid
);

  // ===========================================================================
  // CODEWORD LAYOUT
  // ===========================================================================
  // Word w occupies data bits [64w +: n] and check bits [WIDTH + 8w +: 8]
  localparam int unsigned WORD_BITS = 64;
  localparam int unsigned LAST_WORD_BITS = WIDTH - (WORDS - 1) * WORD_BITS;

  function automatic int unsigned word_bits(input int unsigned word);
    return (word == WORDS - 1) ? LAST_WORD_BITS : WORD_BITS;
  endfunction

  // ===========================================================================
  // ENCODE AND DECODE
  // ===========================================================================
  logic [WIDTH-1:0] corrected_data;
  logic [WORDS-1:0] word_corrected;
  logic [WORDS-1:0] word_uncorrectable;

  for (genvar word = 0; word < WORDS; word++) begin : g_word
    localparam int unsigned BITS = word_bits(word);
    localparam int unsigned DATA_LSB = word * WORD_BITS;
    localparam int unsigned CHECK_LSB = WIDTH + word * SECDED_CHECK_BITS;

    lrc_secded_enc #(
        .DATA_BITS(BITS)
    ) u_encode (
        .data (write_data[DATA_LSB+:BITS]),
        .check(write_code[CHECK_LSB+:SECDED_CHECK_BITS])
    );

    lrc_secded_dec #(
        .DATA_BITS(BITS)
    ) u_decode (
        .data         (read_code[DATA_LSB+:BITS]),
        .check        (read_code[CHECK_LSB+:SECDED_CHECK_BITS]),
        .data_out     (corrected_data[DATA_LSB+:BITS]),
        .corrected    (word_corrected[word]),
        .uncorrectable(word_uncorrectable[word])
    );
  end

  // ===========================================================================
  // INJECTION
  // ===========================================================================
  // The flips are applied after encoding, so the stored codeword itself is
  // wrong and every read of the line reports it.
  always_comb begin
    write_code[WIDTH-1:0] = write_data;
    if (flip.single_bit || flip.double_bit) begin
      write_code[0] = !write_data[0];
    end
    if (flip.double_bit && WIDTH > 1) begin
      write_code[1] = !write_data[1];
    end
  end

  // ===========================================================================
  // READ REPORT
  // ===========================================================================
  logic report;

  assign report = read_valid && !read_unused;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rvalid            <= 1'b0;
      uncorrectable     <= '0;
      ecc.corrected     <= 1'b0;
      ecc.uncorrectable <= 1'b0;
    end else begin
      rvalid            <= read_valid;
      uncorrectable     <= report ? word_uncorrectable : '0;
      ecc.corrected     <= report && |word_corrected;
      ecc.uncorrectable <= report && |word_uncorrectable;
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid) begin
      rdata <= read_unused ? '0 : corrected_data;
    end
  end

  // ===========================================================================
  // ASSERTIONS
  // ===========================================================================
  if (WIDTH < 1) begin : g_width_check
    $error("lrc_secded_line: WIDTH must be at least 1");
  end

endmodule
