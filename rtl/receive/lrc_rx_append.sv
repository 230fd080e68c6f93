// Ring write stage of one ring: registers the commit stage decisions and packs the payload DWs.
module lrc_rx_append
  import lrc_pkg::*;
  import lrc_receive_pkg::*;
(
    input  logic                                     clk,
    input  logic                                     rst_n,
    // decisions of the commit stage
    input  logic                                     accept,
    input  logic      [         4:0]                 total,
    input  logic                                     commit,
    input  ring_ptr_t                                commit_ptr,
    input  logic                                     rollback,
    input  beat_t                                    beat,
    input  logic      [SEGMENTS-1:0][           3:0] shift,       // beat DW of the first packed DW
    input  logic      [SEGMENTS-1:0][DW_PER_BEAT-1:0] mask,        // packed DWs of each TLP
    // to the ring, one cycle later
    output logic                                     wr_valid,
    output beat_t                                    wr_data,
    output logic      [         4:0]                 wr_count,
    output logic                                     wr_commit,
    output ring_ptr_t                                wr_commit_ptr,
    output logic                                     wr_rollback
);

  // ===========================================================================
  // STAGE REGISTER
  // ===========================================================================
  beat_t                                   beat_q;
  logic  [SEGMENTS-1:0][              3:0] shift_q;
  logic  [SEGMENTS-1:0][DW_PER_BEAT-1:0]  mask_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_valid    <= 1'b0;
      wr_commit   <= 1'b0;
      wr_rollback <= 1'b0;
    end else begin
      wr_valid    <= accept;
      wr_commit   <= commit;
      wr_rollback <= rollback;
    end
  end

  always_ff @(posedge clk) begin
    wr_count      <= total;
    wr_commit_ptr <= commit_ptr;
    beat_q        <= beat;
    shift_q       <= shift;
    mask_q        <= mask;
  end

  // ===========================================================================
  // PACKING
  // ===========================================================================
  beat_t [SEGMENTS-1:0] rotated;

  always_comb begin
    for (int seg = 0; seg < SEGMENTS; seg++) begin
      rotated[seg] = beat_q;
      if (shift_q[seg][0]) begin
        rotated[seg] = {rotated[seg][31:0], rotated[seg][DATA_BITS-1:32]};
      end
      if (shift_q[seg][1]) begin
        rotated[seg] = {rotated[seg][63:0], rotated[seg][DATA_BITS-1:64]};
      end
      if (shift_q[seg][2]) begin
        rotated[seg] = {rotated[seg][127:0], rotated[seg][DATA_BITS-1:128]};
      end
      if (shift_q[seg][3]) begin
        rotated[seg] = {rotated[seg][255:0], rotated[seg][DATA_BITS-1:256]};
      end
    end
    wr_data = '0;
    for (int position = 0; position < DW_PER_BEAT; position++) begin
      for (int seg = 0; seg < SEGMENTS; seg++) begin
        if (mask_q[seg][position]) begin
          wr_data[32*position+:32] = wr_data[32*position+:32] | rotated[seg][32*position+:32];
        end
      end
    end
  end

endmodule
