// Data link receive: LCRC and sequence checks, ACK/NAK scheduling, DLLPs and FC initialization.
module lrc_dl_rx
  import lrc_pkg::*;
  import lrc_dl_rx_pkg::*;
#(
    // verilator lint_off UNUSEDPARAM
    // Kept for the common unit parameter list, no size here depends on it.
    parameter lrc_config_t CFG = LRC_DEFAULT_CONFIG
    // verilator lint_on UNUSEDPARAM
) (
    input  logic                clk,
    // verilator lint_off SYNCASYNCNET
    // Assertions are disabled by rst_n, every flop resets asynchronously.
    input  logic                rst_n,
    // verilator lint_on SYNCASYNCNET
    input  settings_t           settings,
    input  drain_t              drain,
    // link receive
    input  logic                link_rx_valid,
    input  link_beat_t          link_rx,
    input  logic                link_up,
    input  logic                initfc2_sent,     // from lrc_dl_tx, a whole InitFC2 set has left
    // data link state and DLLPs to send, to lrc_dl_tx
    output dl_state_e           dl_state,
    output dllp_request_t       dllp_request,
    output acknak_t             acknak_received,
    // credit limits granted by the device, to lrc_tx_tl
    output fc_credits_t         tx_credit_limit,
    // receive stream and verdicts, to lrc_rx_tl
    output logic                rx_valid,
    output rx_stream_t          rx_stream,
    output rx_verdict_t         rx_verdict,
    // completion lookups of the headers in the next rx_stream beat, to lrc_tag_tracker
    output cpl_lookup_t   [2:0] cpl_lookup,
    output err_report_t         err
);

  // ===========================================================================
  // INPUT REGISTERS
  // ===========================================================================
  // Drain and settings are registered here first, so that no path runs from
  // those ports through the unit. The drain acts a cycle after lrc_err raises
  // it, as it does in every other unit.
  // verilator lint_off UNUSEDSIGNAL
  // Only the Ack latency limit and the drain and link reset bits are read.
  settings_t settings_q;
  drain_t    drain_q;
  // verilator lint_on UNUSEDSIGNAL

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settings_q <= '0;
      drain_q    <= '0;
    end else begin
      settings_q <= settings;
      drain_q    <= drain;
    end
  end

  // ===========================================================================
  // ACCEPTANCE
  // ===========================================================================
  // Packets are accepted or dropped as a whole when they start. TLPs are taken
  // from DL_INIT2 on because the device may reach DL_ACTIVE first.
  logic link_clear;
  logic tlp_enable;
  logic dllp_enable;
  logic hold;
  logic restart;

  assign link_clear = !link_up || drain_q.link_reset;
  assign dllp_enable = !link_clear && !drain_q.drain && dl_state != DL_INACTIVE;
  assign tlp_enable = dllp_enable && dl_state inside {DL_INIT2, DL_ACTIVE};
  assign restart = link_clear || dl_state == DL_INACTIVE;
  assign hold = drain_q.drain || restart;

  // ===========================================================================
  // FRAMING
  // ===========================================================================
  lane_input_t [NUM_LANES-1:0] lane_input;
  beat_t                       lane_data;
  logic                        lane_abandon;
  dllp_end_t   [ NUM_ENDS-1:0] dllp_end;
  logic                        stream_valid;
  rx_stream_t                  stream;
  tlp_end_t    [ NUM_ENDS-1:0] tlp_end;

  lrc_dl_rx_frame u_frame (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (link_clear),
      .tlp_enable   (tlp_enable),
      .dllp_enable  (dllp_enable),
      .link_rx_valid(link_rx_valid),
      .link_rx      (link_rx),
      .lane_input   (lane_input),
      .lane_data    (lane_data),
      .lane_abandon (lane_abandon),
      .dllp_end     (dllp_end),
      .stream_valid (stream_valid),
      .stream       (stream),
      .tlp_end      (tlp_end)
  );

  // ===========================================================================
  // LCRC LANES
  // ===========================================================================
  // A TLP keeps its lane for all of its beats. The lane of the open TLP
  // rotates, so the two starts of a beat always find two free lanes. Link
  // down and link reset drop the open TLP in framing, and its lane forgets it
  // a cycle later, after taking the last beat it got.
  logic [NUM_LANES-1:0]       lane_valid;
  logic [NUM_LANES-1:0][31:0] lane_crc;

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : gen_lane
    lrc_crc32_lane #(
        .ECRC(1'b0)
    ) u_lane (
        .clk       (clk),
        .rst_n     (rst_n),
        .in_valid  (lane_input[lane].valid),
        .in_data   (lane_data),
        .in_dw_mask(lane_input[lane].mask),
        .in_first  (lane_input[lane].first),
        .in_last   (lane_input[lane].last),
        .in_seq    (lane_input[lane].seq),
        .in_abandon(lane_abandon),
        .out_valid (lane_valid[lane]),
        .out_crc   (lane_crc[lane])
    );
  end

  // ===========================================================================
  // VERDICTS AND ACK/NAK
  // ===========================================================================
  acknak_t  acknak_request;
  logic     tlp_good;
  err_set_t check_err;
  err_set_t dllp_err;

  lrc_dl_rx_check u_check (
      .clk                 (clk),
      .rst_n               (rst_n),
      .acknak_latency_limit(settings_q.acknak_latency_limit),
      .hold                (hold),
      .restart             (restart),
      .stream_valid        (stream_valid),
      .stream              (stream),
      .tlp_end             (tlp_end),
      .lane_valid          (lane_valid),
      .lane_crc            (lane_crc),
      .rx_valid            (rx_valid),
      .rx_stream           (rx_stream),
      .rx_verdict          (rx_verdict),
      .acknak_request      (acknak_request),
      .tlp_good            (tlp_good),
      .err_set             (check_err)
  );

  // ===========================================================================
  // COMPLETION LOOKUPS
  // ===========================================================================
  // The check stage holds every beat a cycle for its verdict, and the tag
  // tracker answers a lookup a cycle after it sees it. Lookups formed here,
  // from the stream that enters the check stage, reach the tracker from a
  // register and get their answer in the cycle lrc_rx_tl checks the beat.
  // They follow the packet boundaries a cycle ahead of lrc_rx_tl, so they
  // clear on the unregistered link_reset, which lrc_rx_tl acts on a cycle later.
  lrc_rx_lookup u_lookup (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (drain.link_reset),
      .rx_valid  (stream_valid),
      .rx_stream (stream),
      .cpl_lookup(cpl_lookup)
  );

  // ===========================================================================
  // DLLPS AND FLOW CONTROL
  // ===========================================================================
  lrc_dl_rx_dllp u_dllp (
      .clk            (clk),
      .rst_n          (rst_n),
      .link_up        (link_up),
      .drain          (drain_q.drain),
      .link_reset     (drain_q.link_reset),
      .dllp_end       (dllp_end),
      .tlp_good       (tlp_good),
      .initfc2_sent   (initfc2_sent),
      .dl_state       (dl_state),
      .tx_credit_limit(tx_credit_limit),
      .acknak_received(acknak_received),
      .err_set        (dllp_err)
  );

  // ===========================================================================
  // OUTPUTS
  // ===========================================================================
  assign dllp_request.acknak = acknak_request;
  assign dllp_request.send_initfc1 = dl_state == DL_INIT1;
  assign dllp_request.send_initfc2 = dl_state == DL_INIT2;

  // DL errors carry no header log
  assign err.set = check_err | dllp_err;
  assign err.log_valid = 1'b0;
  assign err.log_kind = ERR_BAD_TLP;
  assign err.log_hdr = '0;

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

  // TLP verdicts only while TLPs are accepted
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      rx_verdict.valid != '0 |-> rx_valid);

  // TLP starts and stops alternate on the stream, so verdicts stay in order
  logic tlp_open_q;
  logic tlp_open_d;

  always_comb begin
    tlp_open_d = tlp_open_q;
    if (rx_valid) begin
      tlp_open_d = tlp_open_q ^ rx_stream.start[0] ^ rx_stream.start[1]
          ^ rx_stream.stop[0] ^ rx_stream.stop[1];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tlp_open_q <= 1'b0;
    end else if (drain_q.link_reset || !link_up) begin
      tlp_open_q <= 1'b0;
    end else begin
      tlp_open_q <= tlp_open_d;
    end
  end

  // a stop in slot 0 closes the open TLP or one started before it
  assert property (@(posedge clk)
      disable iff (!rst_n || !reset_seen || drain_q.link_reset || !link_up)
      rx_valid && rx_stream.stop[0] && !tlp_open_q |-> rx_stream.start[0]
          && rx_stream.start_dw[0] < rx_stream.stop_dw[0]);
  assert property (@(posedge clk)
      disable iff (!rst_n || !reset_seen || drain_q.link_reset || !link_up)
      rx_valid && rx_stream.start[0] && tlp_open_q |-> rx_stream.stop[0]
          && rx_stream.stop_dw[0] < rx_stream.start_dw[0]);

  // requests only while the link is up and not draining
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      dllp_request.acknak.valid |-> $past(
      !drain_q.drain && link_up
  ));
`endif

endmodule
