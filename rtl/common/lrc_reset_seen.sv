// Arms the assertions of a module once its reset has been applied.
module lrc_reset_seen (
    input  logic clk,
    input  logic rst_n,
    output logic seen
);

  // The state before the first reset is random, so the flag starts from an
  // initial value. It is instantiated in assertion sections only and never
  // read by the design.
  initial seen = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen <= 1'b1;
    end
  end

endmodule
