// Single-port RAM with SECDED per 64 bits, flops for small arrays and ASAP7 macros otherwise.
module lrc_ram
  import lrc_pkg::*;
#(
    parameter int unsigned WIDTH = 512,
    parameter int unsigned DEPTH = 256,
    localparam int unsigned ADDR_BITS = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned WORDS = (WIDTH + 63) / 64
) (
    input  logic                        clk,
    // verilator lint_off SYNCASYNCNET
    // the assertions also sample the reset synchronously
    input  logic                        rst_n,
    // verilator lint_on SYNCASYNCNET
    input  logic                        req,
    input  logic                        write,
    input  logic        [ADDR_BITS-1:0] addr,
    input  logic        [    WIDTH-1:0] wdata,
    input  ecc_inject_t                 inject,         // one-cycle pulse: corrupt the next write
    output logic                        rvalid,         // RAM_READ_LATENCY cycles after a read req
    output logic        [    WIDTH-1:0] rdata,          // corrected
    output logic        [    WORDS-1:0] uncorrectable,  // per 64-bit word, with rvalid
    output ecc_event_t                  ecc             // one-cycle pulses with rvalid
);

  // ===========================================================================
  // CODEWORD LAYOUT
  // ===========================================================================
  localparam int unsigned CHECK_BITS = 8;
  localparam int unsigned CODE_BITS = WIDTH + WORDS * CHECK_BITS;
  localparam int unsigned FLOP_LIMIT_BITS = 4096;
  localparam bit USE_FLOPS = DEPTH * CODE_BITS <= FLOP_LIMIT_BITS;

  // ===========================================================================
  // MACRO TILING
  // ===========================================================================
  // One macro depth per array: 64, 128 or 256 rows, or 2048 rows for deep
  // narrow tables. The width is covered by wide macros and the remainder by
  // the narrow macro of the same depth.
  localparam int unsigned MACRO_DEPTH =
      (DEPTH <= 64) ? 64 : (DEPTH <= 128) ? 128 : (DEPTH <= 1024) ? 256 : 2048;
  localparam int unsigned MACRO_ADDR_BITS = $clog2(MACRO_DEPTH);
  localparam int unsigned WIDE_BITS =
      (MACRO_DEPTH == 64) ? 256 : (MACRO_DEPTH == 128) ? 64 : (MACRO_DEPTH == 256) ? 256 : 39;
  localparam int unsigned NARROW_BITS =
      (MACRO_DEPTH == 64) ? 25 : (MACRO_DEPTH == 128) ? 64 : (MACRO_DEPTH == 256) ? 32 : 39;
  localparam int unsigned WIDE_COUNT = CODE_BITS / WIDE_BITS;
  localparam int unsigned REMAINDER_BITS = CODE_BITS - WIDE_COUNT * WIDE_BITS;
  localparam int unsigned NARROW_COUNT = (REMAINDER_BITS + NARROW_BITS - 1) / NARROW_BITS;
  localparam int unsigned TILED_BITS = WIDE_COUNT * WIDE_BITS + NARROW_COUNT * NARROW_BITS;
  localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned ROW_BITS = (ROWS > 1) ? $clog2(ROWS) : 1;

  // ===========================================================================
  // CODEWORD AND INJECTION
  // ===========================================================================
  logic [CODE_BITS-1:0] write_code;
  logic [CODE_BITS-1:0] read_code;  // valid in the cycle after a read
  logic                 read_pending;
  logic                 arm_single;
  logic                 arm_double;
  logic                 flip_single;
  logic                 flip_double;
  logic                 do_write;
  logic                 do_read;

  assign do_write = req && write;
  assign do_read  = req && !write;

  // A pulse in the cycle of a write corrupts that write, otherwise the next one
  assign flip_double = arm_double || inject.double_bit;
  assign flip_single = (arm_single || inject.single_bit) && !flip_double;

  lrc_secded_line #(
      .WIDTH(WIDTH)
  ) u_code (
      .clk          (clk),
      .rst_n        (rst_n),
      .write_data   (wdata),
      .flip         ('{single_bit: flip_single, double_bit: flip_double}),
      .write_code   (write_code),
      .read_valid   (read_pending),
      .read_unused  (1'b0),
      .read_code    (read_code),
      .rvalid       (rvalid),
      .rdata        (rdata),
      .uncorrectable(uncorrectable),
      .ecc          (ecc)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arm_single <= 1'b0;
      arm_double <= 1'b0;
    end else if (do_write) begin
      arm_single <= 1'b0;
      arm_double <= 1'b0;
    end else begin
      arm_single <= flip_single;
      arm_double <= flip_double;
    end
  end

  // ===========================================================================
  // STORAGE
  // ===========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pending <= 1'b0;
    end else begin
      read_pending <= do_read;
    end
  end

  if (USE_FLOPS) begin : g_flops
    logic [CODE_BITS-1:0] cells[DEPTH];
    logic [CODE_BITS-1:0] read_latch;

    always_ff @(posedge clk) begin
      if (do_write) begin
        cells[addr] <= write_code;
      end
      if (do_read) begin
        read_latch <= cells[addr];
      end
    end

    assign read_code = read_latch;

  end else begin : g_macros
    logic [     TILED_BITS-1:0] tiled_write;
    logic [           ROWS-1:0] row_select;
    logic [       ROW_BITS-1:0] read_row;
    logic [     TILED_BITS-1:0] row_out     [ROWS];
    logic [MACRO_ADDR_BITS-1:0] macro_addr;

    logic [       ROW_BITS-1:0] addr_row;

    assign tiled_write = TILED_BITS'(write_code);
    assign macro_addr  = MACRO_ADDR_BITS'(addr);

    if (ROWS > 1) begin : g_rows
      assign addr_row = addr[ADDR_BITS-1:MACRO_ADDR_BITS];
    end else begin : g_one_row
      assign addr_row = '0;
    end

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      assign row_select[row] = addr_row == ROW_BITS'(row);

      for (genvar column = 0; column < WIDE_COUNT + NARROW_COUNT; column++) begin : g_column
        localparam bit IS_WIDE = column < WIDE_COUNT;
        localparam int unsigned BITS = IS_WIDE ? WIDE_BITS : NARROW_BITS;
        localparam int unsigned LSB =
            IS_WIDE ? column * WIDE_BITS : WIDE_COUNT * WIDE_BITS + (column - WIDE_COUNT) * NARROW_BITS;
        logic [BITS-1:0] macro_out;
        logic            enable;

        assign enable = req && row_select[row];
        assign row_out[row][LSB+:BITS] = macro_out;

        if (MACRO_DEPTH == 64 && IS_WIDE) begin : g_64x256
          fakeram7_64x256 u_macro (
              .rd_out (macro_out),
              .addr_in(macro_addr),
              .we_in  (write),
              .wd_in  (tiled_write[LSB+:BITS]),
              .clk    (clk),
              .ce_in  (enable)
          );
        end else if (MACRO_DEPTH == 64) begin : g_64x25
          fakeram7_64x25 u_macro (
              .rd_out (macro_out),
              .addr_in(macro_addr),
              .we_in  (write),
              .wd_in  (tiled_write[LSB+:BITS]),
              .clk    (clk),
              .ce_in  (enable)
          );
        end else if (MACRO_DEPTH == 128) begin : g_128x64
          fakeram7_128x64 u_macro (
              .rd_out (macro_out),
              .addr_in(macro_addr),
              .we_in  (write),
              .wd_in  (tiled_write[LSB+:BITS]),
              .clk    (clk),
              .ce_in  (enable)
          );
        end else if (MACRO_DEPTH == 256 && IS_WIDE) begin : g_256x256
          fakeram7_256x256 u_macro (
              .rd_out (macro_out),
              .addr_in(macro_addr),
              .we_in  (write),
              .wd_in  (tiled_write[LSB+:BITS]),
              .clk    (clk),
              .ce_in  (enable)
          );
        end else if (MACRO_DEPTH == 256) begin : g_256x32
          fakeram7_256x32 u_macro (
              .rd_out (macro_out),
              .addr_in(macro_addr),
              .we_in  (write),
              .wd_in  (tiled_write[LSB+:BITS]),
              .clk    (clk),
              .ce_in  (enable)
          );
        end else begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .rd_out (macro_out),
              .addr_in(macro_addr),
              .we_in  (write),
              .wd_in  (tiled_write[LSB+:BITS]),
              .clk    (clk),
              .ce_in  (enable)
          );
        end
      end
    end

    // row of the read in flight
    always_ff @(posedge clk) begin
      if (do_read) begin
        read_row <= addr_row;
      end
    end

    assign read_code = CODE_BITS'(row_out[read_row]);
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

  if (WIDTH < 1 || DEPTH < 2) begin : g_size_check
    $error("lrc_ram: WIDTH must be at least 1 and DEPTH at least 2");
  end
  if (!USE_FLOPS && ROWS * MACRO_DEPTH < DEPTH) begin : g_tiling_check
    $error("lrc_ram: macro tiling does not cover DEPTH");
  end

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) req |-> !$isunknown(
      {write, addr}
  ));
  if (DEPTH != 2 ** ADDR_BITS) begin : g_address_range
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        req |-> addr <= ADDR_BITS'(DEPTH - 1));
  end
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) rvalid |-> $past(
      read_pending
  ));
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !(ecc.corrected && !rvalid));
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      !(ecc.uncorrectable && !rvalid));
`endif

endmodule
