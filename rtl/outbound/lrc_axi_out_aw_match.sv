// AW match stage of the outbound decode, without parameters so that it can be laid out as a block.
module lrc_axi_out_aw_match
  import lrc_pkg::*;
  import lrc_outbound_pkg::*;
(
    input  logic                clk,
    input  logic                rst_n,
    input  settings_t           settings,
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
    output logic                busy
);

  lrc_axi_out_match #(
      .WRITE(1'b1),
      .LIMIT(2)
  ) u_match (
      .clk          (clk),
      .rst_n        (rst_n),
      .settings     (settings),
      .now          ('0),
      .address_valid(1'b0),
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
      // verilator lint_off PINCONNECTEMPTY
      // the burst shape is for reads
      .shape        (),
      // verilator lint_on PINCONNECTEMPTY
      .busy         (busy)
  );

endmodule
