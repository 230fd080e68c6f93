// Load rule: which read slots end their burst before the oldest open ticket expires.
module lrc_tag_order_fit #(
    parameter int unsigned SLOTS = 64,
    parameter int unsigned MARGIN = 8,  // load to last R beat, less the beats, plus the lag here
    localparam int unsigned SLOT_BITS = $clog2(SLOTS)
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic [         31:0]       now,
    input  logic                       accept,
    input  logic [SLOT_BITS-1:0]       tail,
    input  logic [          8:0]       beats,
    input  logic [    SLOTS-1:0][31:0] deadline,
    input  logic [    SLOTS-1:0]       oldest_open,  // oldest ticket not loaded, one-hot
    input  logic [    SLOTS-1:0]       expired,
    output logic [    SLOTS-1:0]       fit
);

  // R bursts are not interleaved, so a ticket may start only if its last beat
  // leaves before the oldest ticket not yet loaded expires. Expiries follow AR
  // order under the AR pacing, so that one deadline bounds every older one.
  // The gap is taken two cycles ahead of its use, which the margin covers.
  logic [SLOTS-1:0][9:0] span;  // beats plus the margin
  logic [     31:0]      oldest_deadline;
  logic [     31:0]      gap;
  logic                  gap_open;  // some ticket is not loaded
  logic [SLOTS-1:0]      fits;

  always_ff @(posedge clk) begin
    if (accept) begin
      span[tail] <= 10'(beats) + 10'(MARGIN);
    end
  end

  always_comb begin
    oldest_deadline = '0;
    for (int s = 0; s < SLOTS; s++) begin
      oldest_deadline = oldest_deadline | (oldest_open[s] ? deadline[s] : '0);
    end
  end

  // A gap of 1,024 cycles or more fits every burst.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap      <= '0;
      gap_open <= 1'b0;
      fits     <= '1;
    end else begin
      gap      <= oldest_deadline - now;
      gap_open <= oldest_open != '0;
      for (int s = 0; s < SLOTS; s++) begin
        fits[s] <= !gap_open || (!gap[31] && (gap[30:10] != '0 || span[s] < gap[9:0]));
      end
    end
  end

  // An expired ticket is exempt, because every older one has expired too and
  // is served first by the pick.
  assign fit = fits | oldest_open | expired;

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

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $onehot0(oldest_open));

  // with the oldest ticket unchanged, the gap shrinks by one per cycle
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) gap_open && $stable(
      oldest_open
  ) && $stable(
      oldest_deadline
  ) |=> gap == $past(
      gap
  ) - 32'd1);

  // the sign of the gap is its expiry, so it never turns back once negative
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      gap_open && gap[31] && $stable(oldest_open) && $stable(oldest_deadline) |=> gap[31]);
`endif

endmodule
