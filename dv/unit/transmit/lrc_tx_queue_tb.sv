// lrc_tx_queue with a plain vector type for the unit test.
module lrc_tx_queue_tb #(
    parameter int unsigned WIDTH = 16,
    parameter int unsigned DEPTH = 4,
    localparam int unsigned COUNT_BITS = $clog2(DEPTH + 1)
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  flush,
    input  logic                  in_valid,
    output logic                  in_ready,
    input  logic [     WIDTH-1:0] in_data,
    output logic                  out_valid,
    input  logic                  out_ready,
    output logic [     WIDTH-1:0] out_data,
    output logic                  follow_valid,
    output logic [     WIDTH-1:0] follow_data,
    output logic [COUNT_BITS-1:0] count
);

  typedef logic [WIDTH-1:0] entry_t;

  lrc_tx_queue #(
      .T    (entry_t),
      .DEPTH(DEPTH)
  ) u_queue (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (flush),
      .in_valid    (in_valid),
      .in_ready    (in_ready),
      .in_data     (in_data),
      .out_valid   (out_valid),
      .out_ready   (out_ready),
      .out_data    (out_data),
      .follow_valid(follow_valid),
      .follow_data (follow_data),
      .count       (count)
  );

endmodule
