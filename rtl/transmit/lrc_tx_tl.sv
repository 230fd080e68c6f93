// Transmit transaction layer: P, NP and Cpl queues, credit gating, ordering and arbitration.
module lrc_tx_tl
  import lrc_pkg::*;
  import lrc_transmit_pkg::*;
#(
    parameter lrc_config_t CFG = LRC_DEFAULT_CONFIG
) (
    input  logic                            clk,
    input  logic                            rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // shared structs: other units use the remaining fields
    input  settings_t                       settings,
    input  drain_t                          drain,
    // verilator lint_on UNUSEDSIGNAL
    // CPU requests from lrc_axi_out
    input  logic                            p_valid,
    output logic                            p_ready,
    // verilator lint_off UNUSEDSIGNAL
    // requests from the bridge never carry the bad flag
    input  tlp_beat_t                       p_tlp,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                            np_valid,
    output logic                            np_ready,
    // verilator lint_off UNUSEDSIGNAL
    // only the first DW of a non-posted payload exists
    input  tlp_beat_t                       np_tlp,
    // verilator lint_on UNUSEDSIGNAL
    // UR and CA completions from lrc_rx_tl
    input  logic                            cpl_request_valid,
    output logic                            cpl_request_ready,
    input  cpl_request_t                    cpl_request,
    // DMA read completions from lrc_axi_in, data read from its read buffer
    input  logic                            dma_cpl_valid,
    output logic                            dma_cpl_ready,
    input  dma_cpl_t                        dma_cpl,
    output line_read_t                      read_buffer_read,
    input  line_data_t                      read_buffer_data,
    output logic                            slot_release_valid,
    output logic         [   SLOT_BITS-1:0] slot_release,
    // credit limits granted by the device
    input  dl_state_e                       dl_state,
    input  fc_credits_t                     tx_credit_limit,
    // to lrc_dl_tx
    output logic                            tlp_valid,
    input  logic                            tlp_ready,
    output tlp_beat_t                       tlp,
    // to lrc_tag_tracker
    output logic                            np_sent_valid,
    output logic         [    TAG_BITS-1:0] np_sent_tag,
    output logic                            np_cancel_valid,
    output logic         [    TAG_BITS-1:0] np_cancel_tag,
    input  logic         [CFG.num_tags-1:0] tag_expired,
    output logic                            transmit_empty,
    output err_report_t                     err,
    output ecc_event_t                      posted_data_ecc
);

  localparam int unsigned DEPTH = CFG.tx_hdr_depth;
  localparam int unsigned LINES = CFG.tx_p_data_bytes / BYTES_PER_BEAT;
  localparam int unsigned LINE_COUNT_BITS = $clog2(LINES + 1);
  localparam int unsigned QUEUE_COUNT_BITS = $clog2(DEPTH + 1);
  localparam int unsigned TAG_INDEX_BITS = $clog2(CFG.num_tags);
  localparam int unsigned STAMP_BITS = 32;
  localparam logic [31:0] DEFAULT_TIMEOUT_CYCLES = 32'd26_650_000;  // 50 ms at 533 MHz

  typedef struct packed {
    tlp_hdr_t             hdr;
    logic [NEED_BITS-1:0] need;
  } p_entry_t;

  typedef struct packed {
    tlp_hdr_t              hdr;
    logic [NEED_BITS-1:0]  need;
    logic [STAMP_BITS-1:0] stamp;
    logic [31:0]           data;
  } np_entry_t;

  typedef struct packed {
    tlp_hdr_t              hdr;
    logic [NEED_BITS-1:0]  need;
    logic [STAMP_BITS-1:0] stamp;
    logic                  dma;
    logic [LINE_BITS-1:0]  line;
    dw_index_t             dw;
    logic                  release_slot;
  } cpl_entry_t;

  // ===========================================================================
  // DRAIN REGISTER
  // ===========================================================================
  // The drain is registered here first, so that no path runs from the port
  // through the unit to the ready outputs. It acts a cycle after lrc_err
  // raises it, as it does in every other unit.
  // verilator lint_off UNUSEDSIGNAL
  // contain is not read here
  drain_t drain_q;
  // verilator lint_on UNUSEDSIGNAL

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_q <= '0;
    end else begin
      drain_q <= drain;
    end
  end

  logic flush;
  logic running;  // low in reset, so that no input is accepted
  assign flush = drain_q.drain || drain_q.link_reset;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running <= 1'b0;
    end else begin
      running <= 1'b1;
    end
  end

  // ===========================================================================
  // POSTED INPUT
  // ===========================================================================
  logic                            p_push;
  p_entry_t                        p_in;
  tlp_hdr_t                        p_hdr_held;  // header of a TLP still arriving
  tlp_hdr_t                        p_hdr_now;
  logic                            p_queue_ready;
  logic                            p_data_ready;
  logic                            p_beat;
  logic                            p_data_write;
  p_entry_t                        p_head;
  logic                            p_head_valid;
  // verilator lint_off UNUSEDSIGNAL
  // a follower is only qualified, never launched
  p_entry_t                        p_follow;
  // verilator lint_on UNUSEDSIGNAL
  logic                            p_follow_valid;
  logic                            p_pop;
  logic     [QUEUE_COUNT_BITS-1:0] p_queue_count;

  assign p_ready = running && (flush || (p_queue_ready && p_data_ready));
  assign p_beat = p_valid && p_ready && !flush;
  assign p_hdr_now = p_tlp.sop ? p_tlp.hdr : p_hdr_held;
  assign p_in.hdr = p_hdr_now;
  assign p_in.need = data_credits(p_hdr_now.fmt_type, p_hdr_now.length);
  assign p_push = p_beat && p_tlp.eop;
  assign p_data_write = running && p_valid && p_queue_ready && !flush && hdr_has_data(
      p_hdr_now.fmt_type
  );

  always_ff @(posedge clk) begin
    if (p_beat && p_tlp.sop) begin
      p_hdr_held <= p_tlp.hdr;
    end
  end

  lrc_tx_queue #(
      .T    (p_entry_t),
      .DEPTH(DEPTH)
  ) u_p_queue (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (flush),
      .in_valid    (p_push),
      .in_ready    (p_queue_ready),
      .in_data     (p_in),
      .out_valid   (p_head_valid),
      .out_ready   (p_pop),
      .out_data    (p_head),
      .follow_valid(p_follow_valid),
      .follow_data (p_follow),
      .count       (p_queue_count)
  );

  // posted payload
  logic                        posted_read_next;
  logic  [LINE_COUNT_BITS-1:0] posted_lines_ready;
  logic                        posted_valid;
  beat_t                       posted_data;
  logic  [                7:0] posted_uncorrectable;
  logic                        posted_recent_valid;
  beat_t                       posted_recent_data;
  logic                        posted_take;
  logic                        posted_empty;

  lrc_tx_posted_data #(
      .LINES(LINES)
  ) u_posted_data (
      .clk               (clk),
      .rst_n             (rst_n),
      .flush             (flush),
      .inject            (settings.ecc_inject[RAM_TX_POSTED]),
      .write_valid       (p_data_write),
      .write_ready       (p_data_ready),
      .write_data        (p_tlp.data),
      .read_next         (posted_read_next),
      .lines_ready       (posted_lines_ready),
      .read_valid        (posted_valid),
      .read_data         (posted_data),
      .read_uncorrectable(posted_uncorrectable),
      .recent_valid      (posted_recent_valid),
      .recent_data       (posted_recent_data),
      .take              (posted_take),
      .ecc               (posted_data_ecc),
      .empty             (posted_empty)
  );

  // ===========================================================================
  // ORDERING STAMPS
  // ===========================================================================
  // A stamp is the posted enqueue count when the entry arrived. An entry is
  // held while that count is still ahead of the dequeue count by no more
  // than the posted queue holds, so a counter wrap can only make it wait
  // longer, never pass.
  logic [STAMP_BITS-1:0] p_enqueued;
  logic [STAMP_BITS-1:0] p_dequeued;
  logic [STAMP_BITS-1:0] p_outstanding;

  assign p_outstanding = p_enqueued - p_dequeued;

  function automatic logic behind_posted(input logic [STAMP_BITS-1:0] stamp,
                                         input logic [STAMP_BITS-1:0] dequeued,
                                         input logic [STAMP_BITS-1:0] outstanding);
    logic [STAMP_BITS-1:0] ahead;
    ahead = stamp - dequeued;
    return ahead != '0 && ahead <= outstanding;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p_enqueued <= '0;
      p_dequeued <= '0;
    end else if (flush) begin
      p_enqueued <= '0;
      p_dequeued <= '0;
    end else begin
      p_enqueued <= p_enqueued + STAMP_BITS'(p_push);
      p_dequeued <= p_dequeued + STAMP_BITS'(p_pop);
    end
  end

  // ===========================================================================
  // NON-POSTED INPUT
  // ===========================================================================
  np_entry_t                        np_in;
  np_entry_t                        np_head;
  logic                             np_head_valid;
  // verilator lint_off UNUSEDSIGNAL
  // a follower is only qualified, never launched
  np_entry_t                        np_follow;
  // verilator lint_on UNUSEDSIGNAL
  logic                             np_follow_valid;
  logic      [QUEUE_COUNT_BITS-1:0] np_queue_count;
  logic                             np_queue_ready;
  logic                             np_push;
  logic                             np_pop;

  assign np_ready = running && (flush || np_queue_ready);
  assign np_push = np_valid && np_ready && !flush;
  assign np_in.hdr = np_tlp.hdr;
  assign np_in.need = data_credits(np_tlp.hdr.fmt_type, np_tlp.hdr.length);
  assign np_in.stamp = p_enqueued;
  assign np_in.data = np_tlp.data[31:0];

  lrc_tx_queue #(
      .T    (np_entry_t),
      .DEPTH(DEPTH)
  ) u_np_queue (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (flush),
      .in_valid    (np_push),
      .in_ready    (np_queue_ready),
      .in_data     (np_in),
      .out_valid   (np_head_valid),
      .out_ready   (np_pop),
      .out_data    (np_head),
      .follow_valid(np_follow_valid),
      .follow_data (np_follow),
      .count       (np_queue_count)
  );

  // ===========================================================================
  // COMPLETION INPUT
  // ===========================================================================
  cpl_entry_t                        cpl_in;
  cpl_entry_t                        cpl_head;
  logic                              cpl_head_valid;
  // verilator lint_off UNUSEDSIGNAL
  // a follower is only qualified, never launched
  cpl_entry_t                        cpl_follow;
  // verilator lint_on UNUSEDSIGNAL
  logic                              cpl_follow_valid;
  logic       [QUEUE_COUNT_BITS-1:0] cpl_queue_count;
  logic                              cpl_queue_ready;
  logic                              cpl_pop;
  logic                              take_dma;  // the DMA source has this cycle
  logic                              dma_turn;

  assign take_dma = dma_cpl_valid && (!cpl_request_valid || dma_turn);
  assign dma_cpl_ready = running && (flush || (cpl_queue_ready && take_dma));
  assign cpl_request_ready = running && (flush || (cpl_queue_ready && !take_dma));

  always_comb begin
    cpl_in       = '0;
    cpl_in.stamp = p_enqueued;
    if (take_dma) begin
      cpl_in.hdr          = dma_cpl.hdr;
      cpl_in.dma          = 1'b1;
      cpl_in.line         = dma_cpl.line;
      cpl_in.dw           = dma_cpl.dw;
      cpl_in.release_slot = dma_cpl.release_slot;
    end else begin
      cpl_in.hdr = cpl_request.hdr;
    end
    cpl_in.need = data_credits(cpl_in.hdr.fmt_type, cpl_in.hdr.length);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dma_turn <= 1'b0;
    end else if (dma_cpl_valid && cpl_request_valid && cpl_queue_ready) begin
      dma_turn <= !take_dma;
    end
  end

  lrc_tx_queue #(
      .T    (cpl_entry_t),
      .DEPTH(DEPTH)
  ) u_cpl_queue (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (flush),
      .in_valid    ((dma_cpl_valid || cpl_request_valid) && !flush),
      .in_ready    (cpl_queue_ready),
      .in_data     (cpl_in),
      .out_valid   (cpl_head_valid),
      .out_ready   (cpl_pop),
      .out_data    (cpl_head),
      .follow_valid(cpl_follow_valid),
      .follow_data (cpl_follow),
      .count       (cpl_queue_count)
  );

  // ===========================================================================
  // CREDITS
  // ===========================================================================
  fc_credit_t [2:0]                limit;
  logic       [2:0][          7:0] hdr_consumed;
  logic       [2:0][         11:0] data_consumed;
  logic       [2:0][NEED_BITS-1:0] need;
  logic       [2:0][NEED_BITS-1:0] follow_need;
  logic       [2:0]                grant;
  logic                            grant_p;
  logic                            grant_np;
  logic                            grant_cpl;

  assign need[FC_P] = p_head.need;
  assign need[FC_NP] = np_head.need;
  assign need[FC_CPL] = cpl_head.need;
  assign follow_need[FC_P] = p_follow.need;
  assign follow_need[FC_NP] = np_follow.need;
  assign follow_need[FC_CPL] = cpl_follow.need;

  // One header and the data of one TLP fit the credits left
  function automatic logic fits(input fc_credit_t class_limit, input logic [7:0] hdr_used,
                                input logic [11:0] data_used,
                                input logic [NEED_BITS-1:0] data_need);
    return (class_limit.hdr_inf || credit_fits({4'h0, class_limit.hdr}, {4'h0, hdr_used}, 12'd1, 8))
        && (data_need == '0 || class_limit.data_inf ||
            credit_fits(class_limit.data, data_used, 12'(data_need), 12));
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      limit         <= '0;
      hdr_consumed  <= '0;
      data_consumed <= '0;
    end else begin
      limit[FC_P]   <= tx_credit_limit.p;
      limit[FC_NP]  <= tx_credit_limit.np;
      limit[FC_CPL] <= tx_credit_limit.cpl;
      if (drain_q.link_reset) begin
        hdr_consumed  <= '0;
        data_consumed <= '0;
      end else begin
        for (int c = 0; c < 3; c++) begin
          if (grant[c]) begin
            hdr_consumed[c]  <= hdr_consumed[c] + 8'd1;
            data_consumed[c] <= data_consumed[c] + 12'(need[c]);
          end
        end
      end
    end
  end

  // ===========================================================================
  // HEAD QUALIFICATION
  // ===========================================================================
  // Every head is qualified a cycle ahead, for the entry that will be the head
  // in the next cycle. When a class is granted, its next head is checked
  // against the credits that include the grant, so a stale check never lets
  // the class through. A limit that rises meanwhile is seen a cycle later.
  logic [2:0] head_valid;
  logic [2:0] follow_valid;
  logic [2:0] pop;
  logic [2:0] head_stays;
  logic [2:0] fit_stay;
  logic [2:0] fit_follow;
  logic [2:0] fit_after_grant;
  logic [2:0] fit_next;
  logic [2:0] next_valid;
  logic [2:0] qualified;  // the head may be granted

  assign head_valid = {cpl_head_valid, np_head_valid, p_head_valid};
  assign follow_valid = {cpl_follow_valid, np_follow_valid, p_follow_valid};
  assign pop = {cpl_pop, np_pop, p_pop};

  always_comb begin
    for (int c = 0; c < 3; c++) begin
      head_stays[c] = head_valid[c] && !pop[c];
      next_valid[c] = head_stays[c] || follow_valid[c];
      fit_stay[c] = fits(limit[c], hdr_consumed[c], data_consumed[c], need[c]);
      fit_follow[c] = fits(limit[c], hdr_consumed[c], data_consumed[c], follow_need[c]);
      fit_after_grant[c] =
          fits(limit[c], hdr_consumed[c] + 8'd1, data_consumed[c] + 12'(need[c]), follow_need[c]);
      fit_next[c] = head_stays[c] ? fit_stay[c] : grant[c] ? fit_after_grant[c] : fit_follow[c];
    end
  end

  // Ordering: a head seen clear of its posted writes stays clear until it leaves
  logic                      active;
  logic                      launch_ready;
  logic                      np_ordered;
  logic                      cpl_ordered;
  logic                      np_ordered_next;
  logic                      cpl_ordered_next;
  logic                      np_expired;
  logic                      np_expired_next;
  logic                      cpl_next_ro;
  logic [TAG_INDEX_BITS-1:0] np_next_tag;
  logic [               2:0] eligible;

  assign np_ordered_next = head_stays[FC_NP] ? np_ordered || !behind_posted(
      np_head.stamp, p_dequeued, p_outstanding
  ) : !behind_posted(
      np_follow.stamp, p_dequeued, p_outstanding
  );
  assign cpl_next_ro = head_stays[FC_CPL] ? cpl_head.hdr.ro : cpl_follow.hdr.ro;
  assign cpl_ordered_next = (head_stays[FC_CPL] ? cpl_ordered || !behind_posted(
      cpl_head.stamp, p_dequeued, p_outstanding
  ) : !behind_posted(
      cpl_follow.stamp, p_dequeued, p_outstanding
  )) || (cpl_next_ro && settings.relaxed_ordering_enable);
  assign np_next_tag = TAG_INDEX_BITS'(head_stays[FC_NP] ? np_head.hdr.tag : np_follow.hdr.tag);
  assign np_expired_next = tag_expired[np_next_tag];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qualified   <= '0;
      np_ordered  <= 1'b0;
      cpl_ordered <= 1'b0;
      np_expired  <= 1'b0;
    end else if (flush) begin
      qualified   <= '0;
      np_ordered  <= 1'b0;
      cpl_ordered <= 1'b0;
      np_expired  <= 1'b0;
    end else begin
      qualified[FC_P] <= next_valid[FC_P] && fit_next[FC_P];
      qualified[FC_NP] <= next_valid[FC_NP] && fit_next[FC_NP] && np_ordered_next && !np_expired_next;
      qualified[FC_CPL] <= next_valid[FC_CPL] && fit_next[FC_CPL] && cpl_ordered_next;
      np_ordered <= next_valid[FC_NP] && np_ordered_next;
      cpl_ordered <= next_valid[FC_CPL] && cpl_ordered_next;
      np_expired <= next_valid[FC_NP] && np_expired_next;
    end
  end

  // ===========================================================================
  // ELIGIBILITY
  // ===========================================================================
  assign active   = dl_state == DL_ACTIVE && !flush;
  assign eligible = {3{active && launch_ready}} & qualified;

  // ===========================================================================
  // ARBITRATION
  // ===========================================================================
  // Round robin between CPU requests and completions, then between P and NP
  logic cpu_eligible;
  logic last_was_cpl;
  logic last_was_np;

  assign cpu_eligible = eligible[FC_P] || eligible[FC_NP];
  assign grant_cpl = eligible[FC_CPL] && (!cpu_eligible || !last_was_cpl);
  assign grant_np = !grant_cpl && eligible[FC_NP] && (!eligible[FC_P] || !last_was_np);
  assign grant_p = !grant_cpl && !grant_np && eligible[FC_P];
  assign grant = {grant_cpl, grant_np, grant_p};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_was_cpl <= 1'b0;
      last_was_np  <= 1'b0;
    end else if (|grant) begin
      last_was_cpl <= grant[FC_CPL];
      if (!grant[FC_CPL]) begin
        last_was_np <= grant[FC_NP];
      end
    end
  end

  // expired requests leave without a TLP
  logic np_cancel;
  assign np_cancel = np_expired && !flush;
  assign p_pop = grant[FC_P];
  assign np_pop = grant[FC_NP] || np_cancel;
  assign cpl_pop = grant[FC_CPL];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      np_cancel_valid <= 1'b0;
      np_cancel_tag   <= '0;
    end else begin
      np_cancel_valid <= np_cancel;
      np_cancel_tag   <= np_head.hdr.tag;
    end
  end

  // ===========================================================================
  // LAUNCH
  // ===========================================================================
  tx_launch_t launch;

  always_comb begin
    launch = '0;
    if (grant[FC_CPL]) begin
      launch.hdr = cpl_head.hdr;
      launch.kind = FC_CPL;
      launch.source = (cpl_head.dma && hdr_has_data(cpl_head.hdr.fmt_type)) ? SOURCE_READ_BUFFER :
          SOURCE_NONE;
      launch.line = cpl_head.line;
      launch.dw = cpl_head.dw;
      launch.release_slot = cpl_head.dma && cpl_head.release_slot;
    end else if (grant[FC_NP]) begin
      launch.hdr     = np_head.hdr;
      launch.kind    = FC_NP;
      launch.np_data = np_head.data;
    end else begin
      launch.hdr    = p_head.hdr;
      launch.kind   = FC_P;
      launch.source = hdr_has_data(p_head.hdr.fmt_type) ? SOURCE_POSTED : SOURCE_NONE;
    end
  end

  logic        issue_idle;
  err_report_t issue_err;

  lrc_tx_tl_issue #(
      .POSTED_COUNT_BITS(LINE_COUNT_BITS)
  ) u_issue (
      .clk                 (clk),
      .rst_n               (rst_n),
      .flush               (flush),
      .launch_valid        (|grant),
      .launch_ready        (launch_ready),
      .launch              (launch),
      .posted_read_next    (posted_read_next),
      .posted_lines_ready  (posted_lines_ready),
      .posted_valid        (posted_valid),
      .posted_data         (posted_data),
      .posted_uncorrectable(posted_uncorrectable),
      .posted_recent_valid (posted_recent_valid),
      .posted_recent_data  (posted_recent_data),
      .posted_take         (posted_take),
      .read_buffer_read    (read_buffer_read),
      .read_buffer_data    (read_buffer_data),
      .slot_release_valid  (slot_release_valid),
      .slot_release        (slot_release),
      .tlp_valid           (tlp_valid),
      .tlp_ready           (tlp_ready),
      .tlp                 (tlp),
      .np_sent_valid       (np_sent_valid),
      .np_sent_tag         (np_sent_tag),
      .idle                (issue_idle),
      .err                 (issue_err)
  );

  // ===========================================================================
  // POSTED PROGRESS TIMER
  // ===========================================================================
  // A device that withholds posted credits would otherwise hold the host
  // write channel forever, so a long wait is reported as a flow control
  // protocol error, which is fatal by default and starts containment.
  logic [31:0] p_wait;
  logic [31:0] p_wait_limit;
  logic        p_wait_reported;
  logic        p_stuck;
  logic        p_waiting;

  assign p_wait_limit = (settings.cpl_timeout_cycles == '0) ? DEFAULT_TIMEOUT_CYCLES :
                        settings.cpl_timeout_cycles;
  assign p_waiting = active && p_head_valid && !qualified[FC_P];
  assign p_stuck = p_waiting && p_wait >= p_wait_limit && !p_wait_reported;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p_wait          <= '0;
      p_wait_reported <= 1'b0;
    end else if (!p_waiting) begin
      p_wait          <= '0;
      p_wait_reported <= 1'b0;
    end else begin
      if (p_wait != '1) begin
        p_wait <= p_wait + 32'd1;
      end
      if (p_stuck) begin
        p_wait_reported <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // STATUS AND ERRORS
  // ===========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err <= '0;
    end else begin
      err                      <= issue_err;
      err.set[ERR_FC_PROTOCOL] <= p_stuck;
      if (p_stuck && !issue_err.log_valid) begin
        err.log_valid <= 1'b1;
        err.log_kind  <= ERR_FC_PROTOCOL;
        err.log_hdr   <= hdr_encode(p_head.hdr);
      end
    end
  end

  assign transmit_empty = p_queue_count == '0 && np_queue_count == '0 && cpl_queue_count == '0 &&
                          issue_idle && posted_empty;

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

  // credits consumed never pass the limit, checked on the live counters
  for (genvar c = 0; c < 3; c++) begin : g_credit_check
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) grant[c] |-> fits(
        limit[c], hdr_consumed[c], data_consumed[c], need[c]
    ));
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) grant[c] |-> head_valid[c]);
  end
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $onehot0(grant));
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) |grant |-> dl_state == DL_ACTIVE);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) np_cancel |-> np_head_valid && !grant_np);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                   np_valid && np_ready && !flush |-> np_tlp.sop && np_tlp.eop);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      grant[FC_NP] |-> !behind_posted(
      np_head.stamp, p_dequeued, p_outstanding
  ));
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                   grant[FC_CPL] && !cpl_head.hdr.ro |->
                   !behind_posted(
      cpl_head.stamp, p_dequeued, p_outstanding
  ));
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) p_outstanding == STAMP_BITS'(p_queue_count));

  // a posted TLP brings exactly ceil(length / 16) payload beats
  // A TLP cut or continued across a flush is not checked; the count starts
  // again at the next start or end.
  logic [6:0] p_beats_seen;
  logic       p_resync;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p_beats_seen <= '0;
      p_resync <= 1'b0;
    end else if (flush) begin
      p_beats_seen <= '0;
      p_resync <= 1'b1;
    end else if (p_beat) begin
      p_beats_seen <= p_tlp.eop ? '0 : p_beats_seen + 7'd1;
      if (p_tlp.sop || p_tlp.eop) p_resync <= 1'b0;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                   p_beat && !p_resync && p_tlp.eop && hdr_has_data(
      p_hdr_now.fmt_type
  ) |-> 11'(p_beats_seen) == (hdr_length_dw(
      p_hdr_now.length
  ) - 11'd1) >> 4);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                   p_beat && !(p_resync && !p_tlp.sop) |-> p_tlp.sop == (p_beats_seen == '0));
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                   dma_cpl_valid && !dma_cpl_ready |=> dma_cpl_valid && $stable(
      dma_cpl
  ));
`endif

endmodule
