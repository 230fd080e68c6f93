// AR match stage of the outbound decode, without parameters so that it can be laid out as a block.
module lrc_axi_out_ar_match
  import lrc_pkg::*;
  import lrc_outbound_pkg::*;
(
    input  logic                clk,
    input  logic                rst_n,
    input  settings_t           settings,
    input  logic         [31:0] now,
    input  logic                address_valid,
    input  command_t            request,
    input  logic                request_valid,
    output logic                request_ready,
    output logic                matched_valid,
    input  logic                matched_ready,
    output command_t            matched,
    output logic                matched_hit,
    output logic                matched_legal,
    output window_kind_e        matched_kind,
    output logic         [51:0] matched_page,
    output read_shape_t         shape,
    output logic                busy
);

  lrc_axi_out_match #(
      .WRITE(1'b0),
      .LIMIT(1)
  ) u_match (
      .clk          (clk),
      .rst_n        (rst_n),
      .settings     (settings),
      .now          (now),
      .address_valid(address_valid),
      .request      (request),
      .request_valid(request_valid),
      .request_ready(request_ready),
      .matched_valid(matched_valid),
      .matched_ready(matched_ready),
      .matched      (matched),
      .matched_hit  (matched_hit),
      .matched_legal(matched_legal),
      .matched_kind (matched_kind),
      .matched_page (matched_page),
      .shape        (shape),
      .busy         (busy)
  );

endmodule
