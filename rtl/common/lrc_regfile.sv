// Register file with one read and one write port, flops for small arrays and ASAP7 macros otherwise.
module lrc_regfile #(
    parameter int unsigned WIDTH = 64,
    parameter int unsigned DEPTH = 64,
    localparam int unsigned ADDR_BITS = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                 clk,
    // verilator lint_off SYNCASYNCNET
    // the assertions also sample the reset synchronously
    input  logic                 rst_n,
    // verilator lint_on SYNCASYNCNET
    input  logic                 write,
    input  logic [ADDR_BITS-1:0] write_addr,
    input  logic [    WIDTH-1:0] write_data,
    input  logic                 read,
    input  logic [ADDR_BITS-1:0] read_addr,
    output logic [    WIDTH-1:0] read_data    // the cycle after read, held until the next read
);

  // ===========================================================================
  // MACRO TILING
  // ===========================================================================
  // A read and a write of the same row in one cycle return the old contents,
  // so a caller that needs the new ones bypasses them itself.
  localparam int unsigned FLOP_LIMIT_BITS = 4096;
  localparam bit USE_FLOPS = DEPTH * WIDTH <= FLOP_LIMIT_BITS;
  localparam int unsigned MACRO_DEPTH = (DEPTH <= 32) ? 32 : (DEPTH <= 64) ? 64 : 128;
  localparam int unsigned MACRO_WIDTH = (MACRO_DEPTH == 32) ? 46 : 64;
  localparam int unsigned MACRO_ADDR_BITS = $clog2(MACRO_DEPTH);
  localparam int unsigned COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned ROW_BITS = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned TILED_BITS = COLUMNS * MACRO_WIDTH;

  if (USE_FLOPS) begin : g_flops
    logic [WIDTH-1:0] cells[DEPTH];

    always_ff @(posedge clk) begin
      if (write) begin
        cells[write_addr] <= write_data;
      end
      if (read) begin
        read_data <= cells[read_addr];
      end
    end

  end else begin : g_macros
    logic [     TILED_BITS-1:0] tiled_write;
    logic [     TILED_BITS-1:0] row_out     [ROWS];
    logic [       ROW_BITS-1:0] write_row;
    logic [       ROW_BITS-1:0] read_row;
    logic [       ROW_BITS-1:0] read_row_q;
    logic [MACRO_ADDR_BITS-1:0] macro_waddr;
    logic [MACRO_ADDR_BITS-1:0] macro_raddr;

    assign tiled_write = TILED_BITS'(write_data);
    assign macro_waddr = MACRO_ADDR_BITS'(write_addr);
    assign macro_raddr = MACRO_ADDR_BITS'(read_addr);

    if (ROWS > 1) begin : g_rows
      assign write_row = write_addr[ADDR_BITS-1:MACRO_ADDR_BITS];
      assign read_row  = read_addr[ADDR_BITS-1:MACRO_ADDR_BITS];
    end else begin : g_one_row
      assign write_row = '0;
      assign read_row  = '0;
    end

    // Row of the last read, which selects the output until the next read
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        read_row_q <= '0;
      end else if (read) begin
        read_row_q <= read_row;
      end
    end

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic row_write;
      logic row_read;

      assign row_write = write && write_row == ROW_BITS'(row);
      assign row_read  = read && read_row == ROW_BITS'(row);

      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        localparam int unsigned LSB = column * MACRO_WIDTH;

        if (MACRO_DEPTH == 32) begin : g_32x46
          fakeregfile_32x46 u_macro (
              .rdata_out(row_out[row][LSB+:MACRO_WIDTH]),
              .raddr_in (macro_raddr),
              .ren_in   (row_read),
              .rclk     (clk),
              .waddr_in (macro_waddr),
              .wen_in   (row_write),
              .wdata_in (tiled_write[LSB+:MACRO_WIDTH]),
              .wmask_in ({MACRO_WIDTH{1'b1}}),
              .wclk     (clk)
          );
        end else if (MACRO_DEPTH == 64) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .rdata_out(row_out[row][LSB+:MACRO_WIDTH]),
              .raddr_in (macro_raddr),
              .ren_in   (row_read),
              .rclk     (clk),
              .waddr_in (macro_waddr),
              .wen_in   (row_write),
              .wdata_in (tiled_write[LSB+:MACRO_WIDTH]),
              .wmask_in ({MACRO_WIDTH{1'b1}}),
              .wclk     (clk)
          );
        end else begin : g_128x64
          fakeregfile_128x64 u_macro (
              .rdata_out(row_out[row][LSB+:MACRO_WIDTH]),
              .raddr_in (macro_raddr),
              .ren_in   (row_read),
              .rclk     (clk),
              .waddr_in (macro_waddr),
              .wen_in   (row_write),
              .wdata_in (tiled_write[LSB+:MACRO_WIDTH]),
              .wmask_in ({MACRO_WIDTH{1'b1}}),
              .wclk     (clk)
          );
        end
      end
    end

    assign read_data = WIDTH'(row_out[read_row_q]);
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
    $error("lrc_regfile: WIDTH must be at least 1 and DEPTH at least 2");
  end

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !$isunknown({write, read}));
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) write |-> !$isunknown(
      write_addr
  ));
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) read |-> !$isunknown(
      read_addr
  ));
  if (DEPTH != 2 ** ADDR_BITS) begin : g_address_range
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) write |-> write_addr <= ADDR_BITS'(DEPTH - 1));
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) read |-> read_addr <= ADDR_BITS'(DEPTH - 1));
  end
`endif

endmodule
