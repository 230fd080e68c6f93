// Show-ahead queue with its head in flops and the entries behind it in a register file.
module lrc_tx_queue #(
    parameter type T = logic [7:0],
    parameter int unsigned DEPTH = 32,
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
    output logic                  follow_valid,  // enters the head when the head is free
    output T                      follow_data,
    output logic [COUNT_BITS-1:0] count
);

  localparam int unsigned INDEX_BITS = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam logic [INDEX_BITS-1:0] LAST_INDEX = INDEX_BITS'(DEPTH - 1);
  localparam logic [COUNT_BITS-1:0] FULL_COUNT = COUNT_BITS'(DEPTH);

  // ===========================================================================
  // HANDSHAKES
  // ===========================================================================
  logic                  push;
  logic                  pop;
  logic                  head_free;  // the head register can load this cycle
  logic                  bypass;  // the input goes straight to the head
  logic                  store;
  logic                  fetch;
  logic                  fetched;  // the register file output holds the next entry
  logic [COUNT_BITS-1:0] stored;  // entries in the register file not yet fetched
  logic [INDEX_BITS-1:0] write_index;
  logic [INDEX_BITS-1:0] read_index;
  logic [COUNT_BITS-1:0] count_next;
  T                      fetched_data;

  assign push = in_valid && in_ready && !flush;
  assign pop = out_valid && out_ready && !flush;
  assign head_free = !out_valid || pop;

  // The input may only pass entries that are not stored anywhere yet
  assign follow_valid = fetched || (stored == '0 && push);
  assign follow_data = fetched ? fetched_data : in_data;
  assign bypass = head_free && !fetched && stored == '0;
  assign store = push && !bypass;
  assign fetch = !flush && stored != '0 && (!fetched || head_free);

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

  // ===========================================================================
  // POINTERS
  // ===========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_index <= '0;
      read_index  <= '0;
      stored      <= '0;
      fetched     <= 1'b0;
      count       <= '0;
      in_ready    <= 1'b0;
      out_valid   <= 1'b0;
    end else begin
      count    <= count_next;
      in_ready <= count_next != FULL_COUNT;
      if (flush) begin
        write_index <= '0;
        read_index  <= '0;
        stored      <= '0;
        fetched     <= 1'b0;
        out_valid   <= 1'b0;
      end else begin
        if (store) begin
          write_index <= (write_index == LAST_INDEX) ? '0 : write_index + 1'b1;
        end
        if (fetch) begin
          read_index <= (read_index == LAST_INDEX) ? '0 : read_index + 1'b1;
        end
        stored <= stored + COUNT_BITS'(store) - COUNT_BITS'(fetch);
        if (fetch) begin
          fetched <= 1'b1;
        end else if (head_free) begin
          fetched <= 1'b0;
        end
        if (head_free) begin
          out_valid <= follow_valid;
        end
      end
    end
  end

  // ===========================================================================
  // STORAGE
  // ===========================================================================
  always_ff @(posedge clk) begin
    if (head_free && follow_valid) begin
      out_data <= follow_data;
    end
  end

  // A fetch never reads the row written in the same cycle, because that row
  // is not counted in stored until the next cycle.
  lrc_regfile #(
      .WIDTH($bits(T)),
      .DEPTH(DEPTH)
  ) u_entries (
      .clk       (clk),
      .rst_n     (rst_n),
      .write     (store),
      .write_addr(write_index),
      .write_data(in_data),
      .read      (fetch),
      .read_addr (read_index),
      .read_data (fetched_data)
  );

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

  if (DEPTH < 2) begin : g_depth_check
    $error("lrc_tx_queue: DEPTH must be at least 2");
  end

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) count <= FULL_COUNT);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                   count == COUNT_BITS'(out_valid) + COUNT_BITS'(fetched) + stored);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) in_ready |-> count != FULL_COUNT);

  // overflow and underflow
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) push |-> count != FULL_COUNT || pop);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) pop |-> count != '0);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) store |-> stored != FULL_COUNT);

  // output stable while stalled
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      out_valid && !out_ready && !flush |=> out_valid && $stable(
      out_data
  ));
`endif

endmodule
