// Answer slots with per-ID order lists, deadlines and an oldest-first pick.
module lrc_id_order
  import lrc_outbound_pkg::*;
#(
    parameter int unsigned SLOTS = 32,
    parameter int unsigned PICKS = 1,
    localparam int unsigned SLOT_BITS = $clog2(SLOTS)
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic    [         31:0]            now,
    // new entry, in acceptance order
    input  logic                               in_valid,
    output logic                               in_ready,
    input  axi_id_t                            in_id,
    input  logic    [         31:0]            in_time,
    input  logic    [         31:0]            in_budget,        // deadline less in_time
    output logic    [SLOT_BITS-1:0]            in_slot,
    output logic                               in_linked,        // behind a live entry of its ID
    output logic    [SLOT_BITS-1:0]            in_previous,      // the entry it follows
    // entry leaving
    input  logic                               out_valid,
    input  logic    [SLOT_BITS-1:0]            out_slot,
    output logic                               out_has_next,
    output logic    [SLOT_BITS-1:0]            out_next,
    // slot state
    output logic    [    SLOTS-1:0]            live,
    output logic    [    SLOTS-1:0]            head,             // live and the oldest of its ID
    output logic    [    SLOTS-1:0]            expired,
    output axi_id_t [    SLOTS-1:0]            id,
    output logic    [    SLOTS-1:0][     31:0] deadline,
    // oldest candidate of each set
    input  logic    [    PICKS-1:0][SLOTS-1:0] pick_candidates,
    output logic    [    PICKS-1:0][SLOTS-1:0] pick_oldest
);

  typedef logic [SLOT_BITS-1:0] slot_t;

  logic [SLOTS-1:0] waiting;  // an older entry of the same ID is live
  logic [SLOTS-1:0] id_tail;
  logic [SLOTS-1:0] has_next;
  slot_t [SLOTS-1:0] id_next;
  logic [SLOTS-1:0] older[SLOTS];  // bit t: slot t was accepted before this one
  logic accept;

  assign accept = in_valid && in_ready;
  assign head   = live & ~waiting;

  // ===========================================================================
  // FREE SLOTS
  // ===========================================================================
  // Every slot enters the free queue once after reset, then again when it
  // leaves. The queue is not ready in the first cycle after reset, so the
  // count waits for it.
  logic  filling;
  slot_t fill_count;
  logic  fill_valid;
  logic  fill_ready;
  slot_t fill_slot;

  assign fill_valid = filling || out_valid;
  assign fill_slot  = out_valid ? out_slot : fill_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      filling    <= 1'b1;
      fill_count <= '0;
    end else if (filling && !out_valid && fill_ready) begin
      fill_count <= fill_count + 1'b1;
      if (fill_count == slot_t'(SLOTS - 1)) begin
        filling <= 1'b0;
      end
    end
  end

  lrc_fifo #(
      .T    (slot_t),
      .DEPTH(SLOTS)
  ) u_free (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (fill_valid),
      .in_ready (fill_ready),
      .in_data  (fill_slot),
      .out_valid(in_ready),
      .out_ready(accept),
      .out_data (in_slot),
      // verilator lint_off PINCONNECTEMPTY
      // the fill level is not needed
      .count    ()
      // verilator lint_on PINCONNECTEMPTY
  );

  // ===========================================================================
  // SAME-ID TAIL
  // ===========================================================================
  logic  [SLOTS-1:0] match;
  slot_t             match_slot;
  logic              link;

  always_comb begin
    match_slot = '0;
    for (int s = 0; s < SLOTS; s++) begin
      match[s] = live[s] && id_tail[s] && id[s] == in_id;
      if (match[s]) begin
        match_slot = match_slot | slot_t'(s);
      end
    end
  end

  // A tail leaving in the same cycle no longer holds the new entry back.
  assign link         = accept && match != '0 && !(out_valid && out_slot == match_slot);
  assign in_linked    = link;
  assign in_previous  = match_slot;
  assign out_has_next = has_next[out_slot];
  assign out_next     = id_next[out_slot];

  // ===========================================================================
  // DEADLINES
  // ===========================================================================
  // The deadline is added one cycle after acceptance, so the slot is kept
  // from expiring until it is written.
  logic         pending_valid;
  slot_t        pending_slot;
  logic  [31:0] pending_time;
  logic  [31:0] pending_budget;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_valid <= 1'b0;
      pending_slot  <= '0;
    end else begin
      pending_valid <= accept;
      pending_slot  <= in_slot;
    end
  end

  // The deadlines are reset so that the expiry compare of a free slot is
  // known from reset on: the gate-level run starts every flop unknown.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      deadline <= '0;
    end else if (pending_valid) begin
      deadline[pending_slot] <= pending_time + pending_budget;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      id[in_slot]    <= in_id;
      pending_time   <= in_time;
      pending_budget <= in_budget;
    end
    if (link) begin
      id_next[match_slot] <= in_slot;
    end
  end

  // ===========================================================================
  // LISTS AND AGE ROWS
  // ===========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live     <= '0;
      waiting  <= '0;
      id_tail  <= '0;
      has_next <= '0;
      expired  <= '0;
      for (int s = 0; s < SLOTS; s++) begin
        older[s] <= '0;
      end
    end else begin
      // An expired slot stays expired, so a slot held past its deadline by
      // 2^31 cycles or more does not see the compare turn back.
      for (int s = 0; s < SLOTS; s++) begin
        expired[s] <= live[s] && !(out_valid && out_slot == slot_t'(s)) &&
            !(pending_valid && pending_slot == slot_t'(s)) &&
            (expired[s] || $signed(now - deadline[s]) >= 0);
      end

      // leave
      if (out_valid) begin
        live[out_slot]    <= 1'b0;
        id_tail[out_slot] <= 1'b0;
        if (has_next[out_slot]) begin
          waiting[id_next[out_slot]] <= 1'b0;
        end
      end

      // accept
      if (link) begin
        id_tail[match_slot]  <= 1'b0;
        has_next[match_slot] <= 1'b1;
      end
      if (accept) begin
        live[in_slot]     <= 1'b1;
        waiting[in_slot]  <= link;
        id_tail[in_slot]  <= 1'b1;
        has_next[in_slot] <= 1'b0;
        older[in_slot]    <= live;
        for (int s = 0; s < SLOTS; s++) begin
          older[s][in_slot] <= 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // PICK
  // ===========================================================================
  always_comb begin
    for (int p = 0; p < PICKS; p++) begin
      for (int s = 0; s < SLOTS; s++) begin
        pick_oldest[p][s] = pick_candidates[p][s] && (pick_candidates[p] & older[s]) == '0;
      end
    end
  end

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

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $onehot0(match));

  // the deadline compare is a sign test, so no budget may reach 2^31
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) accept |-> !in_budget[31]);

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) out_valid |-> fill_ready);

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) accept |-> !live[in_slot]);

  // only the oldest entry of an ID leaves, and its successor is next in line
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) out_valid |-> head[out_slot]);

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      out_valid && out_has_next |-> live[out_next] && waiting[out_next] && id[out_next] == id[out_slot]);

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      accept && link |-> id_tail[match_slot] && !has_next[match_slot]);

  for (genvar p = 0; p < PICKS; p++) begin : g_pick_check
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        (pick_candidates[p] & ~live) == '0 |-> $onehot0(
        pick_oldest[p]
    ));
  end
`endif

endmodule
