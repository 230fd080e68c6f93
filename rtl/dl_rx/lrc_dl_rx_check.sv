// TLP verdicts from LCRC and sequence checks, NEXT_RCV_SEQ and ACK/NAK scheduling.
module lrc_dl_rx_check
  import lrc_pkg::*;
  import lrc_dl_rx_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [15:0] acknak_latency_limit,  // cycles, zero: default
    input logic hold,  // drain or restart
    input logic restart,  // link down, link reset, DL_INACTIVE
    // stream and ending TLPs, three cycles after the link beat
    input logic stream_valid,
    input rx_stream_t stream,
    input tlp_end_t [NUM_ENDS-1:0] tlp_end,
    // LCRC lanes
    input logic [NUM_LANES-1:0] lane_valid,
    input logic [NUM_LANES-1:0][31:0] lane_crc,
    // to lrc_rx_tl
    output logic rx_valid,
    output rx_stream_t rx_stream,
    output rx_verdict_t rx_verdict,
    // to lrc_dl_tx and the FC state machine
    output acknak_t acknak_request,
    output logic tlp_good,
    output err_set_t err_set
);

  typedef struct packed {
    logic in_order;
    logic duplicate;
  } seq_class_t;

  // Duplicates are the 2048 numbers below NEXT_RCV_SEQ, the rest is ahead
  function automatic seq_class_t classify(input seq_t expected, input seq_t seq);
    seq_t       distance;
    seq_class_t result;
    distance = expected - seq;
    result.in_order = distance == '0;
    result.duplicate = distance != '0 && 32'(distance) <= DUPLICATE_WINDOW;
    return result;
  endfunction

  // ===========================================================================
  // SEQUENCE STATE
  // ===========================================================================
  seq_t                      next_rcv_seq_q;
  logic                      nak_scheduled_q;
  logic                      ack_pending_q;
  logic       [        15:0] ack_timer_q;

  // ===========================================================================
  // VERDICTS
  // ===========================================================================
  logic       [        15:0] latency_limit;
  logic                      timer_expired;
  seq_class_t                class_first;
  seq_class_t                class_second;
  seq_class_t                class_second_after_good;
  verdict_e   [NUM_ENDS-1:0] kind;
  logic       [NUM_ENDS-1:0] lcrc_ok;
  logic       [NUM_ENDS-1:0] lcrc_inverted;
  seq_t                      next_rcv_seq_d;
  seq_t                      last_rcv_seq_d;  // NEXT_RCV_SEQ - 1 after this beat
  seq_t                      seq_minus_one;
  seq_t                      seq_plus_one;
  logic       [         1:0] good_count;
  logic                      nak_scheduled_d;
  logic                      ack_pending_d;
  logic       [        15:0] ack_timer_d;
  logic                      nak_now;
  logic                      ack_now;
  logic                      any_good;
  acknak_t                   acknak_d;
  err_set_t                  err_set_d;

  assign latency_limit = (acknak_latency_limit == '0) ? ACKNAK_LATENCY_DEFAULT : acknak_latency_limit;
  assign timer_expired = ack_pending_q && ack_timer_q >= latency_limit - 16'd1;

  // Sequence arithmetic is formed from the register in parallel, so the
  // verdict chain only selects.
  assign seq_minus_one = next_rcv_seq_q - seq_t'(1);
  assign seq_plus_one = next_rcv_seq_q + seq_t'(1);
  assign class_first = classify(next_rcv_seq_q, tlp_end[0].seq);
  assign class_second = classify(next_rcv_seq_q, tlp_end[1].seq);
  assign class_second_after_good = classify(seq_plus_one, tlp_end[1].seq);

  always_comb begin
    for (int i = 0; i < NUM_ENDS; i++) begin
      lcrc_ok[i] = lane_crc[tlp_end[i].lane] == tlp_end[i].lcrc;
      lcrc_inverted[i] = lane_crc[tlp_end[i].lane] == ~tlp_end[i].lcrc;
    end
  end

  always_comb begin
    logic       bad;
    logic       first_good;
    seq_class_t seq_class;

    kind = {VERDICT_NULLIFIED, VERDICT_NULLIFIED};
    good_count = '0;
    nak_scheduled_d = nak_scheduled_q;
    nak_now = 1'b0;
    ack_now = 1'b0;
    any_good = 1'b0;
    first_good = 1'b0;
    err_set_d = '0;

    for (int i = 0; i < NUM_ENDS; i++) begin
      bad = 1'b0;
      seq_class = (i == 0) ? class_first : (first_good ? class_second_after_good : class_second);

      // checks in order of precedence
      if (!tlp_end[i].valid || hold) begin
        kind[i] = VERDICT_NULLIFIED;
      end else if (tlp_end[i].rx_err || !tlp_end[i].framing_ok) begin
        kind[i] = VERDICT_BAD;
        bad = 1'b1;
        err_set_d[ERR_RECEIVER] = 1'b1;
      end else if (tlp_end[i].stop_bad) begin
        kind[i] = lcrc_inverted[i] ? VERDICT_NULLIFIED : VERDICT_BAD;
        bad = !lcrc_inverted[i];
        err_set_d[ERR_BAD_TLP] |= !lcrc_inverted[i];
      end else if (!lcrc_ok[i]) begin
        kind[i] = VERDICT_BAD;
        bad = 1'b1;
        err_set_d[ERR_BAD_TLP] = 1'b1;
      end else if (seq_class.in_order) begin
        kind[i] = VERDICT_GOOD;
        good_count = good_count + 2'd1;
        nak_scheduled_d = 1'b0;
        any_good = 1'b1;
        first_good = (i == 0);
      end else if (seq_class.duplicate) begin
        kind[i] = VERDICT_DUPLICATE;
        ack_now |= !nak_scheduled_d;
      end else begin
        kind[i] = VERDICT_BAD;
        bad = 1'b1;
        err_set_d[ERR_BAD_TLP] = 1'b1;
      end

      // one NAK until a good TLP clears NAK_SCHEDULED
      if (bad && !nak_scheduled_d) begin
        nak_now = 1'b1;
        nak_scheduled_d = 1'b1;
      end
    end

    case (good_count)
      2'd1: begin
        next_rcv_seq_d = seq_plus_one;
        last_rcv_seq_d = next_rcv_seq_q;
      end
      2'd2: begin
        next_rcv_seq_d = next_rcv_seq_q + seq_t'(2);
        last_rcv_seq_d = seq_plus_one;
      end
      default: begin
        next_rcv_seq_d = next_rcv_seq_q;
        last_rcv_seq_d = seq_minus_one;
      end
    endcase
  end

  // ===========================================================================
  // ACK AND NAK REQUESTS
  // ===========================================================================
  // Every request carries the newest NEXT_RCV_SEQ - 1, so it covers the good
  // TLPs of this beat too. A NAK is never followed by a coalesced ACK of the
  // same beat because dl_tx keeps only the latest request.
  always_comb begin
    acknak_d = '0;
    ack_pending_d = ack_pending_q || any_good;
    ack_timer_d = ack_pending_q ? ack_timer_q + 16'd1 : '0;

    if (nak_now || ack_now || timer_expired) begin
      acknak_d.valid = 1'b1;
      acknak_d.nak = nak_now;
      acknak_d.seq = last_rcv_seq_d;
      ack_pending_d = 1'b0;
      ack_timer_d = '0;
    end

    if (hold || restart) begin
      acknak_d = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_rcv_seq_q  <= '0;
      nak_scheduled_q <= 1'b0;
      ack_pending_q   <= 1'b0;
      ack_timer_q     <= '0;
    end else if (restart) begin
      next_rcv_seq_q  <= '0;
      nak_scheduled_q <= 1'b0;
      ack_pending_q   <= 1'b0;
      ack_timer_q     <= '0;
    end else if (!hold) begin
      next_rcv_seq_q  <= next_rcv_seq_d;
      nak_scheduled_q <= nak_scheduled_d;
      ack_pending_q   <= ack_pending_d;
      ack_timer_q     <= ack_pending_d ? ack_timer_d : '0;
    end
  end

  assign tlp_good = any_good && !hold && !restart;

  // ===========================================================================
  // OUTPUT REGISTERS
  // ===========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_valid       <= 1'b0;
      rx_verdict     <= '0;
      acknak_request <= '0;
      err_set        <= '0;
    end else begin
      rx_valid         <= stream_valid;
      rx_verdict.valid <= {tlp_end[1].valid, tlp_end[0].valid};
      rx_verdict.kind  <= kind;
      acknak_request   <= acknak_d;
      err_set          <= (hold || restart) ? '0 : err_set_d;
    end
  end

  always_ff @(posedge clk) begin
    rx_stream <= stream;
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

  // one verdict per stop, on the beat of the stop
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      rx_valid |-> rx_verdict.valid == rx_stream.stop);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      !rx_valid |-> rx_verdict.valid == '0);

  // the lane result of every ending TLP is ready on time
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      tlp_end[0].valid |-> lane_valid[tlp_end[0].lane]);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      tlp_end[1].valid |-> lane_valid[tlp_end[1].lane]);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      tlp_end[0].valid && tlp_end[1].valid |-> tlp_end[0].lane != tlp_end[1].lane);

  // verdict slots fill from slot 0
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      rx_verdict.valid[1] |-> rx_verdict.valid[0]);

  // NEXT_RCV_SEQ moves by the good verdicts only
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      !restart && !hold |=> next_rcv_seq_q == $past(
      next_rcv_seq_q
  ) + seq_t'((rx_verdict.valid[0] && rx_verdict.kind[0] == VERDICT_GOOD) ? 1 : 0) +
      seq_t'((rx_verdict.valid[1] && rx_verdict.kind[1] == VERDICT_GOOD) ? 1 : 0));

  // a NAK only when NAK_SCHEDULED was clear or cleared in the same beat
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      acknak_d.valid && acknak_d.nak |-> !nak_scheduled_q || any_good);
`endif

endmodule
