// Release lookahead: completions queued in lrc_rx_tl, matched to the releases of lrc_order.
module lrc_tag_ahead
  import lrc_pkg::*;
  import lrc_outbound_pkg::*;
#(
    parameter lrc_config_t CFG = LRC_DEFAULT_CONFIG,
    parameter int unsigned DEPTH = 16,
    localparam int unsigned TAG_INDEX_BITS = $clog2(CFG.num_tags)
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              flush,              // drain or link reset, registered
    input  cpl_ahead_t   [               1:0] cpl_ahead,
    input  logic                              cpl_release_valid,
    output logic                              cpl_release_ready,
    input  cpl_release_t                      cpl_release,
    input  logic                              table_ready,        // no re-issue held
    // the release handled this cycle
    output logic                              rel_valid,
    output logic         [TAG_INDEX_BITS-1:0] rel_tag,
    output cpl_release_t                      rel_info,
    output logic                              rel_matched,        // the resolved lookahead, this cycle
    // the completion resolved this cycle, and the one held
    output logic                              next_valid,
    output cpl_release_t                      next_info,
    output ring_lines_t                       next_lines,         // its own first beat, if it is the first piece
    output logic                              next_load,          // the resolution is kept
    output logic                              held_ready          // resolved, and no late release
);

  localparam int unsigned COUNT_BITS = $clog2(DEPTH + 1);
  localparam int unsigned POS_BITS = cpl_position_bits(CFG.cpl_ring_bytes);
  localparam logic [8:0] LINE_MASK = cpl_line_mask(CFG.cpl_ring_bytes);

  typedef logic [TAG_INDEX_BITS-1:0] tag_t;
  typedef logic [COUNT_BITS-1:0] count_t;

  // verilator lint_off UNUSEDSIGNAL
  // Only the tag and the ring position tell two completions apart.
  function automatic logic same(input cpl_release_t a, input cpl_release_t b);
    return a.hdr.tag == b.hdr.tag && a.ring_pos == b.ring_pos;
  endfunction

  // Only the fields that the lookahead reads are kept, so that the list
  // holds no flops for the rest of the header.
  function automatic cpl_release_t kept(input cpl_release_t c);
    cpl_release_t k;
    k                    = '0;
    k.hdr.fmt_type[6]    = c.hdr.fmt_type[6];
    k.hdr.length         = c.hdr.length;
    k.hdr.tag            = c.hdr.tag;
    k.hdr.cpl_status     = c.hdr.cpl_status;
    k.hdr.lower_address  = c.hdr.lower_address;
    k.ring_pos           = c.ring_pos;
    return k;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // ===========================================================================
  // QUEUED COMPLETIONS
  // ===========================================================================
  // The reports arrive late in the cycle and are only registered (arrived).
  // The list in queue order is the stored entries followed by the arrived
  // ones, so a completion can be resolved in the cycle after its report.
  cpl_release_t            entries [DEPTH];
  count_t                  count;
  cpl_ahead_t   [     1:0] arrived;
  cpl_release_t            list    [DEPTH + 2];
  logic         [DEPTH+1:0] listed;
  logic                    pop;

  always_comb begin
    for (int j = 0; j < DEPTH + 2; j++) begin
      list[j]   = '0;
      listed[j] = 1'b0;
      if (j < int'(count)) begin
        list[j]   = entries[j];
        listed[j] = 1'b1;
      end else if (j == int'(count)) begin
        list[j]   = arrived[0].completion;
        listed[j] = arrived[0].valid;
      end else if (j == int'(count) + 1) begin
        list[j]   = arrived[1].completion;
        listed[j] = arrived[0].valid && arrived[1].valid;
      end
    end
  end

  // Reports beyond the depth are dropped. Their releases then miss the list
  // and take the late path, until a release meets the list head again.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count   <= '0;
      arrived <= '0;
    end else if (flush) begin
      count   <= '0;
      arrived <= '0;
    end else begin
      for (int slot = 0; slot < 2; slot++) begin
        arrived[slot] <= '{valid: cpl_ahead[slot].valid, completion: kept(cpl_ahead[slot].completion)};
      end
      count   <= '0;
      for (int k = 0; k < DEPTH; k++) begin
        if (listed[k+int'(pop)]) begin
          count <= count_t'(k + 1);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < DEPTH; k++) begin
      entries[k] <= pop ? list[k+1] : list[k];
    end
  end

  // ===========================================================================
  // RESOLVED HEAD
  // ===========================================================================
  // The head of the list is resolved one cycle before its release. While it
  // is held, the entry behind it is resolved in case the head leaves.
  cpl_release_t held;
  logic         held_valid;
  logic         match;
  logic         late_valid;
  cpl_release_t late;
  logic         take;
  logic         take_now;
  logic         late_pop;

  assign next_valid = held_valid ? listed[1] : listed[0];
  assign next_info  = held_valid ? list[1] : list[0];
  assign next_load  = held_valid ? pop : !pop;

  always_comb begin
    logic [         4:0] first_dw;
    logic [POS_BITS-1:0] base;
    first_dw   = next_info.hdr.lower_address[6:2];
    base = POS_BITS'(next_info.ring_pos) - POS_BITS'(first_dw);
    next_lines = ring_lines(first_dw[4], 13'(base), 13'(base), 1'b0, first_dw,
                            6'(next_info.hdr.length), LINE_MASK);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_valid <= 1'b0;
    end else if (flush) begin
      held_valid <= 1'b0;
    end else if (next_load) begin
      held_valid <= next_valid;
    end else if (pop) begin
      held_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (next_load) begin
      held <= next_info;
    end
  end

  // ===========================================================================
  // RELEASES
  // ===========================================================================
  // A release that meets the resolved head is handled in its own cycle. Any
  // other goes to the late register and is handled in the next cycle, and so
  // is every release behind it until a cycle without one. A CRS in the late
  // register holds the next release, because a re-issue may follow it.
  assign cpl_release_ready = table_ready && !(late_valid && late.hdr.cpl_status == CPL_CRS);
  assign take = cpl_release_valid && cpl_release_ready;
  assign match = held_valid && same(cpl_release, held);
  assign take_now = take && !late_valid && match;
  assign late_pop = late_valid && listed[0] && same(late, list[0]);
  assign pop = take_now || late_pop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      late_valid <= 1'b0;
    end else begin
      late_valid <= take && !take_now;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      late <= cpl_release;
    end
  end

  // The table's index is kept in a register of its own, so that it needs no
  // select in the release cycle.
  always_ff @(posedge clk) begin
    if (take && !take_now) begin
      rel_tag <= tag_t'(cpl_release.hdr.tag);
    end else if (next_load) begin
      rel_tag <= tag_t'(next_info.hdr.tag);
    end else begin
      rel_tag <= tag_t'(held.hdr.tag);
    end
  end

  assign rel_valid   = late_valid || take_now;
  assign rel_info    = late_valid ? late : cpl_release;
  assign rel_matched = take_now;
  assign held_ready  = held_valid && !late_valid;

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

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      rel_valid |-> rel_tag == (late_valid ? tag_t'(late.hdr.tag) : tag_t'(held.hdr.tag)));

  // lrc_rx_tl fills its slots in order
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      cpl_ahead[1].valid |-> cpl_ahead[0].valid);

  // A release misses the list only for a report that was dropped or while
  // the list restarts after a drain.
  logic        after_flush;
  logic        missed;
  logic [15:0] owed;
  logic [ 1:0] dropped;

  always_comb begin
    dropped = '0;
    for (int j = DEPTH; j < DEPTH + 2; j++) begin
      if (!flush && listed[j] && j >= DEPTH + int'(pop)) begin
        dropped = dropped + 2'd1;
      end
    end
  end

  assign missed = late_valid && !late_pop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      after_flush <= 1'b0;
      owed        <= '0;
    end else begin
      if (flush) begin
        after_flush <= 1'b1;
        owed        <= '0;
      end else begin
        if (take_now || late_pop) begin
          after_flush <= 1'b0;
        end
        owed <= owed + 16'(dropped) - 16'(missed && owed != '0);
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      take && !take_now && !late_valid |-> after_flush || owed != '0);
`endif

endmodule
