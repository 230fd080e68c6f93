// Posted payload ring with its write stage and a registered forecast of its bank writes.
module lrc_rx_posted_ring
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
    input  ring_ptr_t                                base_ptr,    // where the append starts
    input  beat_t                                    beat,
    input  logic      [SEGMENTS-1:0][           3:0] shift,
    input  logic      [SEGMENTS-1:0][DW_PER_BEAT-1:0] mask,
    output ring_ptr_t                                wr_ptr,
    output ring_ptr_t                                committed_ptr,
    // from and to lrc_axi_in
    input  ring_ptr_t                                free_ptr,
    input  line_read_t                               rd_req,
    output logic      [         1:0]                 bank_busy,   // banks written now, unless link_reset
    output line_data_t                               rd_data,
    input  ecc_inject_t                              inject,
    output ecc_event_t                               ecc
);

  localparam int unsigned CAPACITY = CFG.posted_ring_bytes / 4;
  localparam int unsigned PTR_BITS = $clog2(CAPACITY) + 1;
  localparam int unsigned OFFSET_BITS = DW_INDEX_BITS;
  typedef logic [PTR_BITS-1:0] pos_t;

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
  // BANK WRITE FORECAST
  // ===========================================================================
  // The read-ready of the ring follows its append and commit through about
  // thirty levels. The same bank writes are worked out here a cycle ahead
  // from the commit stage decisions, as lrc_ring makes them from the
  // registered ones, so read-ready is a register and a select. Both rest on
  // the commit stage never letting through an append that the ring refuses,
  // and the ring's own flush is left to the unit.
  pos_t                   base_pos;
  pos_t                   next_pos;
  logic [OFFSET_BITS+1:0] fill_end;
  logic                   fills_line;
  logic                   commits_assembly;
  logic [1:0]             busy_next;

  // verilator lint_off UNUSEDSIGNAL
  // a ring below 32 KB ignores the upper pointer bits
  logic unused_upper;
  // verilator lint_on UNUSEDSIGNAL
  assign unused_upper = ^base_ptr;

  assign base_pos = base_ptr[PTR_BITS-1:0];
  assign fill_end = (OFFSET_BITS + 2)'(base_pos[OFFSET_BITS-1:0]) + (OFFSET_BITS + 2)'(total);
  assign fills_line = accept && fill_end >= (OFFSET_BITS + 2)'(DW_PER_BEAT);
  assign next_pos = accept ? pos_t'(base_pos + pos_t'(total)) : base_pos;
  assign commits_assembly = commit && commit_ptr[OFFSET_BITS-1:0] != '0 &&
      commit_ptr[PTR_BITS-1:OFFSET_BITS] == next_pos[PTR_BITS-1:OFFSET_BITS];

  always_comb begin
    for (int bank = 0; bank < 2; bank++) begin
      busy_next[bank] = (fills_line && base_pos[OFFSET_BITS] == bank[0]) ||
          (commits_assembly && next_pos[OFFSET_BITS] == bank[0]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_busy <= '0;
    end else begin
      bank_busy <= busy_next;
    end
  end

  // ===========================================================================
  // RING
  // ===========================================================================
  // verilator lint_off UNUSEDSIGNAL
  // refusals and the ring's own read-ready are only checked
  logic refused;
  logic ring_ready;
  // verilator lint_on UNUSEDSIGNAL

  lrc_ring #(
      .BYTES(CFG.posted_ring_bytes)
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
      .rd_ready     (ring_ready),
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

  // the ring never refuses, and the forecast is its read-ready
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !refused);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      ring_ready == !(bank_busy[rd_req.line[0]] && !link_reset));
`endif

endmodule
