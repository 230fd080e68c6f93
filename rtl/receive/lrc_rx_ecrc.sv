// ECRC lane of the receive path, a CRC-32 lane in ECRC mode with its residue check.
module lrc_rx_ecrc
  import lrc_pkg::*;
  import lrc_receive_pkg::*;
(
    input  logic         clk,
    input  logic         rst_n,
    input  logic         in_valid,
    input  beat_t        in_data,
    input  logic  [15:0] in_dw_mask,
    input  logic         in_first,
    input  logic         in_last,
    input  logic         in_abandon,
    output logic         out_valid,  // CRC_LATENCY cycles after the last beat
    output logic         out_good
);

  logic [31:0] crc;

  lrc_crc32_lane #(
      .ECRC(1'b1)
  ) u_lane (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (in_valid),
      .in_data   (in_data),
      .in_dw_mask(in_dw_mask),
      .in_first  (in_first),
      .in_last   (in_last),
      .in_seq    ('0),
      .in_abandon(in_abandon),
      .out_valid (out_valid),
      .out_crc   (crc)
  );

  assign out_good = crc == ECRC_RESIDUE;

endmodule
