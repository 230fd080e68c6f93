// Completion payload ring with its write stage, read by pairs of lines.
module lrc_rx_cpl_ring
  import lrc_pkg::*;
  import lrc_receive_pkg::*;
#(
    parameter lrc_config_t CFG = LRC_DEFAULT_CONFIG
) (
    input  logic                                     clk,
    // verilator lint_off SYNCASYNCNET
    // the assertions also sample the reset synchronously
    input  logic                                     rst_n,
    // verilator lint_on SYNCASYNCNET
    input  logic                                     link_reset,
    // decisions of the commit stage, applied in the next cycle
    input  logic                                     accept,
    input  logic      [         4:0]                 total,
    input  logic                                     commit,
    input  ring_ptr_t                                commit_ptr,
    input  logic                                     rollback,
    input  beat_t                                    beat,
    input  logic      [SEGMENTS-1:0][           3:0] shift,
    input  logic      [SEGMENTS-1:0][DW_PER_BEAT-1:0] mask,
    output ring_ptr_t                                wr_ptr,
    output ring_ptr_t                                committed_ptr,
    // from and to lrc_tag_tracker
    input  ring_ptr_t                                free_ptr,
    input  pair_read_t                               rd_req,
    output pair_data_t                               rd_data,
    input  ecc_inject_t                              inject,
    output ecc_event_t                               ecc
);

  // ===========================================================================
  // WRITE STAGE
  // ===========================================================================
  logic      wr_valid;
  beat_t     wr_data;
  logic [4:0] wr_count;
  logic      wr_commit;
  ring_ptr_t wr_commit_ptr;
  logic      wr_rollback;

  lrc_rx_append u_append (
      .clk          (clk),
      .rst_n        (rst_n),
      .accept       (accept),
      .total        (total),
      .commit       (commit),
      .commit_ptr   (commit_ptr),
      .rollback     (rollback),
      .beat         (beat),
      .shift        (shift),
      .mask         (mask),
      .wr_valid     (wr_valid),
      .wr_data      (wr_data),
      .wr_count     (wr_count),
      .wr_commit    (wr_commit),
      .wr_commit_ptr(wr_commit_ptr),
      .wr_rollback  (wr_rollback)
  );

  // The free pointer is registered here as the unit registers it for its
  // room check, so it reaches the ring's own room check from a register.
  ring_ptr_t free_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_q <= '0;
    end else if (link_reset) begin
      free_q <= '0;
    end else begin
      free_q <= free_ptr;
    end
  end

  // ===========================================================================
  // RING
  // ===========================================================================
  // verilator lint_off UNUSEDSIGNAL
  // refusals are only checked
  logic refused;
  // verilator lint_on UNUSEDSIGNAL

  lrc_ring #(
      .BYTES (CFG.cpl_ring_bytes),
      .PAIRS (1'b1),
      .read_t(pair_read_t),
      .data_t(pair_data_t)
  ) u_ring (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (link_reset),
      .wr_valid     (wr_valid),
      .wr_data      (wr_data),
      .wr_count     (wr_count),
      .wr_ptr       (wr_ptr),
      .overflow     (refused),
      .commit       (wr_commit),
      .commit_ptr   (wr_commit_ptr),
      .rollback     (wr_rollback),
      .committed_ptr(committed_ptr),
      .free_ptr     (free_q),
      .rd_req       (rd_req),
      // verilator lint_off PINCONNECTEMPTY
      // pair reads are never refused
      .rd_ready     (),
      // verilator lint_on PINCONNECTEMPTY
      .rd_data      (rd_data),
      .inject       (inject),
      .ecc          (ecc)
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

  // the ring never refuses an append that the commit stage let through
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !refused);
`endif

endmodule
