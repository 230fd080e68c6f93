// Write tickets held until their data has left as TLPs, with deadlines paused while the host or the emitter holds W back.
module lrc_axi_out_ticket
  import lrc_pkg::*;
  import lrc_outbound_pkg::*;
(
    input  logic           clk,
    input  logic           rst_n,
    input  logic    [31:0] timeout_cycles,
    input  logic    [31:0] now,
    // AW handshake
    input  logic           in_valid,
    output logic           in_ready,
    input  axi_id_t        in_id,
    input  logic    [ 8:0] in_beats,
    // W channel
    input  logic           host_idle,       // WVALID low
    input  logic           w_done,          // last W beat of the oldest write still taking W
    // posted TLPs
    input  logic           emit_pause,      // TLPs of earlier beats formed or sent, no W taken
    input  logic           data_done,       // last TLP or marker of the oldest open write
    // tickets toward lrc_tag_tracker
    output logic           ticket_valid,
    input  logic           ticket_ready,
    output axi_id_t        ticket_id,
    output logic    [31:0] ticket_time,
    output logic    [ 8:0] ticket_beats,
    output logic           held
);

  localparam int unsigned DEPTH = 4;
  localparam int unsigned INDEX_BITS = $clog2(DEPTH);
  localparam int unsigned DEADLINE_SLACK = 64 - ANSWER_MARGIN - CONTAIN_CYCLES;
  localparam int unsigned LEAD = 3;  // tracker cycles from a ticket to its expiry flag

  typedef logic [INDEX_BITS-1:0] index_t;

  // ===========================================================================
  // ENTRIES
  // ===========================================================================
  axi_id_t id[DEPTH];
  logic [8:0] beats[DEPTH];
  logic [31:0] time_stamp[DEPTH];  // AW handshake plus the cycles paused
  logic [31:0] elapsed[DEPTH];  // now less time_stamp
  logic [31:0] limit[DEPTH];  // elapsed cycles at the handover
  logic [DEPTH-1:0] valid;
  logic [DEPTH-1:0] fresh;  // limit is written in the next cycle
  logic [DEPTH-1:0] w_open;  // W beats still to take
  logic [DEPTH-1:0] open;  // TLPs still to send
  logic [DEPTH-1:0] expired;

  index_t head;
  index_t tail;
  logic [INDEX_BITS:0] count;
  logic [INDEX_BITS:0] count_next;
  logic [INDEX_BITS:0] released_w_open;  // tickets gone ahead of their last W beat
  logic [INDEX_BITS:0] released_w_open_next;
  logic [INDEX_BITS:0] released_open;  // tickets gone ahead of their last TLP
  logic [INDEX_BITS:0] released_open_next;
  logic [31:0] offset;
  logic in_take;
  logic release_take;
  logic w_done_queued;
  logic done_queued;
  index_t first_w_open;
  index_t first_open;

  assign in_take      = in_valid && in_ready;
  assign ticket_valid = valid[head] && (!open[head] || expired != '0);
  assign release_take = ticket_valid && ticket_ready;
  assign ticket_id    = id[head];
  assign ticket_time  = time_stamp[head];
  assign ticket_beats = beats[head];
  assign held         = count != '0;

  // the oldest entries still waiting for W and for their TLPs
  always_comb begin
    first_w_open = head;
    first_open   = head;
    for (int i = DEPTH - 1; i >= 0; i--) begin
      if (w_open[index_t'(head+index_t'(i))]) begin
        first_w_open = index_t'(head + index_t'(i));
      end
      if (open[index_t'(head+index_t'(i))]) begin
        first_open = index_t'(head + index_t'(i));
      end
    end
  end

  // COUNTS
  // A W end or a data end belongs to a released ticket first, because those
  // are older than every entry here. A head that leaves in the cycle of its
  // own end is counted as done.
  assign w_done_queued = w_done && released_w_open == '0;
  assign done_queued   = data_done && released_open == '0;

  always_comb begin
    count_next = count + (INDEX_BITS + 1)'(in_take) - (INDEX_BITS + 1)'(release_take);
    released_w_open_next = released_w_open;
    if (w_done && released_w_open != '0) begin
      released_w_open_next = released_w_open - 1'b1;
    end
    if (release_take && w_open[head] && !w_done_queued) begin
      released_w_open_next = released_w_open_next + 1'b1;
    end
    released_open_next = released_open;
    if (data_done && released_open != '0) begin
      released_open_next = released_open - 1'b1;
    end
    if (release_take && open[head] && !done_queued) begin
      released_open_next = released_open_next + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head            <= '0;
      tail            <= '0;
      count           <= '0;
      released_w_open <= '0;
      released_open   <= '0;
      in_ready        <= 1'b0;
      offset          <= '0;
    end else begin
      head            <= head + index_t'(release_take);
      tail            <= tail + index_t'(in_take);
      count           <= count_next;
      released_w_open <= released_w_open_next;
      released_open   <= released_open_next;
      in_ready        <= count_next < (INDEX_BITS + 1)'(DEPTH);
      offset          <= timeout_cycles + 32'(DEADLINE_SLACK - LEAD);
    end
  end

  // DEADLINES
  // The deadline is the one lrc_tag_write gives the ticket, and the time
  // stamp moves with every paused cycle, so the tracker counts the pauses too.
  // A write still open is sent LEAD cycles before its deadline, so that it
  // expires in the tracker on time. Pauses in those last cycles are lost.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid   <= '0;
      fresh   <= '0;
      w_open  <= '0;
      open    <= '0;
      expired <= '0;
    end else begin
      for (int e = 0; e < DEPTH; e++) begin
        expired[e] <= valid[e] && !fresh[e] && open[e] && (expired[e] || elapsed[e] >= limit[e]);
        fresh[e]   <= 1'b0;
      end
      if (w_done_queued) begin
        w_open[first_w_open] <= 1'b0;
      end
      if (done_queued) begin
        open[first_open] <= 1'b0;
      end
      if (release_take) begin
        valid[head]   <= 1'b0;
        w_open[head]  <= 1'b0;
        open[head]    <= 1'b0;
        expired[head] <= 1'b0;
      end
      if (in_take) begin
        valid[tail]   <= 1'b1;
        fresh[tail]   <= 1'b1;
        w_open[tail]  <= 1'b1;
        open[tail]    <= 1'b1;
        expired[tail] <= 1'b0;
      end
    end
  end

  logic [DEPTH-1:0] pause;
  logic [     10:0] early        [DEPTH];
  logic             host_idle_q;
  logic             emit_pause_q;

  // WVALID and P ready come straight from the ports, so a paused cycle is
  // counted a cycle later. The count is the same, and the AW cycle itself
  // counts when WVALID is low in it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_idle_q  <= 1'b0;
      emit_pause_q <= 1'b0;
    end else begin
      host_idle_q  <= host_idle;
      emit_pause_q <= emit_pause;
    end
  end

  always_comb begin
    for (int e = 0; e < DEPTH; e++) begin
      pause[e] = (w_open[e] && host_idle_q) || (open[e] && emit_pause_q);
      early[e] = (11'(beats[e]) > 11'(DEADLINE_SLACK / 2)) ? {1'b0, beats[e], 1'b0}
                                                            : 11'(DEADLINE_SLACK);
    end
  end

  always_ff @(posedge clk) begin
    for (int e = 0; e < DEPTH; e++) begin
      time_stamp[e] <= time_stamp[e] + 32'(pause[e]);
      elapsed[e]    <= elapsed[e] + 32'(!pause[e]);
      if (fresh[e]) begin
        limit[e] <= offset - 32'(early[e]);
      end
    end
    if (in_take) begin
      id[tail]         <= in_id;
      beats[tail]      <= in_beats;
      time_stamp[tail] <= now;
      elapsed[tail]    <= 32'd1;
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

  // every W end and data end belongs to a write whose AW was taken
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      w_done |-> released_w_open != '0 || w_open[first_w_open]);

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      data_done |-> released_open != '0 || open[first_open]);

  // a write sends its last TLP only after its last W beat
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      data_done && released_open == '0 |-> !w_open[first_open]);

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) count <= (INDEX_BITS + 1)'(DEPTH));

  // the local deadline is a plain compare, so its limit stays below 2^31
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      valid[head] && !fresh[head] |-> !limit[head][31]);
`endif

endmodule
