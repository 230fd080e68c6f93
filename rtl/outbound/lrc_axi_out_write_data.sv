// Write data of the posted path: fill buffer, spare beat, emitter DWs and the send stage beat.
module lrc_axi_out_write_data
  import lrc_pkg::*;
#(
    parameter int unsigned CHUNK_BEATS = 4,
    localparam int unsigned CHUNK_DW = CHUNK_BEATS * DW_PER_BEAT,
    localparam int unsigned POS_BITS = $clog2(CHUNK_DW),
    localparam int unsigned INDEX_BITS = $clog2(CHUNK_BEATS)
) (
    input  logic                  clk,
    input  beat_t                 w_data,
    input  logic                  fill_take,   // W beat into the fill buffer
    input  logic [INDEX_BITS-1:0] fill_index,
    input  logic                  spare_take,  // W beat into the spare beat
    input  logic                  spare_move,  // spare beat to fill slot 0
    input  logic                  emit_load,   // fill buffer to the emitter
    input  logic                  run_load,
    input  logic [  POS_BITS-1:0] run_base,    // first DW of the beat loaded
    input  logic [DW_PER_BEAT-1:0] run_keep,   // DWs of that beat inside the run
    output beat_t                 run_data
);

  // The layout takes this module as a block at its default chunk size, so
  // the default must stay equal to the chunk size of lrc_axi_out_write.
  beat_t [CHUNK_BEATS-1:0]       fill_data;
  beat_t                         spare_data;
  logic  [   CHUNK_DW-1:0][31:0] emit_dw;

  // FILL BUFFER AND SPARE BEAT
  always_ff @(posedge clk) begin
    if (fill_take) begin
      fill_data[fill_index] <= w_data;
    end else if (spare_move) begin
      fill_data[0] <= spare_data;
    end
    if (spare_take) begin
      spare_data <= w_data;
    end
  end

  // EMITTER DWS
  always_ff @(posedge clk) begin
    if (emit_load) begin
      for (int i = 0; i < CHUNK_DW; i++) begin
        emit_dw[i] <= fill_data[i/DW_PER_BEAT][32*(i%DW_PER_BEAT)+:32];
      end
    end
  end

  // SEND STAGE BEAT
  // DW j of the beat is DW run_base + j of the chunk, modulo the chunk. The
  // DWs are rotated down by run_base, the largest step first, so that the 16
  // lanes share the selects and only the DWs that reach them are kept.
  // Sixteen separate selects out of 64 DWs share none and take several times
  // the cells.
  logic [CHUNK_DW-1:0][31:0] rotated[POS_BITS+1];

  always_comb begin
    rotated[0] = emit_dw;
    for (int level = 0; level < POS_BITS; level++) begin
      for (int i = 0; i < CHUNK_DW; i++) begin
        rotated[level+1][i] = run_base[POS_BITS-1-level] ?
            rotated[level][(i+(CHUNK_DW >> (level + 1)))%CHUNK_DW] : rotated[level][i];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (run_load) begin
      for (int j = 0; j < DW_PER_BEAT; j++) begin
        run_data[32*j+:32] <= run_keep[j] ? rotated[POS_BITS][j] : '0;
      end
    end
  end

endmodule
