// Flop FIFO with valid/ready on both sides.
module lrc_fifo #(
    parameter type T = logic [7:0],
    parameter int unsigned DEPTH = 4,
    localparam int unsigned COUNT_BITS = $clog2(DEPTH + 1)
) (
    input  logic                  clk,
    // verilator lint_off SYNCASYNCNET
    // the assertions also sample the reset synchronously
    input  logic                  rst_n,
    // verilator lint_on SYNCASYNCNET
    input  logic                  flush,
    input  logic                  in_valid,
    output logic                  in_ready,
    input  T                      in_data,
    output logic                  out_valid,
    input  logic                  out_ready,
    output T                      out_data,
    output logic [COUNT_BITS-1:0] count
);

  localparam int unsigned INDEX_BITS = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam logic [INDEX_BITS-1:0] LAST_INDEX = INDEX_BITS'(DEPTH - 1);
  localparam logic [COUNT_BITS-1:0] FULL_COUNT = COUNT_BITS'(DEPTH);

  // STORAGE AND POINTERS
  T                      entries     [DEPTH];
  logic [INDEX_BITS-1:0] write_index;
  logic [INDEX_BITS-1:0] read_index;
  logic                  push;
  logic                  pop;
  logic [COUNT_BITS-1:0] count_next;

  assign push = in_valid && in_ready && !flush;
  assign pop  = out_valid && out_ready && !flush;

  always_comb begin
    count_next = count;
    if (flush) begin
      count_next = '0;
    end else if (push && !pop) begin
      count_next = count + 1'b1;
    end else if (pop && !push) begin
      count_next = count - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_index <= '0;
      read_index  <= '0;
      count       <= '0;
      in_ready    <= 1'b0;
      out_valid   <= 1'b0;
    end else begin
      count     <= count_next;
      in_ready  <= count_next != FULL_COUNT;
      out_valid <= count_next != '0;
      if (flush) begin
        write_index <= '0;
        read_index  <= '0;
      end else begin
        if (push) begin
          write_index <= (write_index == LAST_INDEX) ? '0 : write_index + 1'b1;
        end
        if (pop) begin
          read_index <= (read_index == LAST_INDEX) ? '0 : read_index + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      entries[write_index] <= in_data;
    end
  end

  // The head is a read mux on flops with a registered select, so no input
  // reaches out_data in the same cycle.
  assign out_data = entries[read_index];

  // ASSERTIONS
`ifndef SYNTHESIS
  logic reset_seen;

  lrc_reset_seen u_reset_seen (
      .clk  (clk),
      .rst_n(rst_n),
      .seen (reset_seen)
  );

  if (DEPTH < 1) begin : g_depth_check
    $error("lrc_fifo: DEPTH must be at least 1");
  end

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) count <= FULL_COUNT);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) out_valid == (count != '0));
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      in_ready |-> count != FULL_COUNT);

  // overflow and underflow
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      push |-> count != FULL_COUNT || pop);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) pop |-> count != '0);

  // output stable while stalled
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      out_valid && !out_ready && !flush |=> out_valid && $stable(
      out_data
  ));
`endif

endmodule
