// Receive transaction layer: decode, checks, class buffers, commit and rollback, receive credits.
module lrc_rx_tl
  import lrc_pkg::*;
  import lrc_receive_pkg::*;
#(
    parameter lrc_config_t CFG = LRC_DEFAULT_CONFIG
) (
    input  logic                            clk,
    // verilator lint_off SYNCASYNCNET
    // the assertions also sample the reset synchronously
    input  logic                            rst_n,
    // verilator lint_on SYNCASYNCNET
    input  settings_t                       settings,
    input  drain_t                          drain,
    // from lrc_dl_rx
    input  logic                            rx_valid,
    input  rx_stream_t                      rx_stream,
    input  rx_verdict_t                     rx_verdict,
    // completion checks in lrc_tag_tracker
    output cpl_lookup_t      [         2:0] cpl_lookup,
    input  cpl_match_t       [         2:0] cpl_match,
    // posted ring, read by lrc_axi_in
    input  line_read_t                      posted_ring_read,
    output logic                            posted_ring_read_ready,
    output line_data_t                      posted_ring_data,
    input  ring_ptr_t                       posted_ring_free_ptr,
    // completion ring, read by lrc_tag_tracker
    input  line_read_t                      cpl_ring_read,
    output logic                            cpl_ring_read_ready,
    output line_data_t                      cpl_ring_data,
    input  ring_ptr_t                       cpl_ring_free_ptr,
    // UR and CA completions to lrc_tx_tl
    output logic                            cpl_request_valid,
    input  logic                            cpl_request_ready,
    output cpl_request_t                    cpl_request,
    // receive credits allocated, for UpdateFC
    input  logic                            np_credit_return,
    output fc_credits_t                     rx_credits,
    // errors and error messages
    output err_report_t                     err,
    output err_message_t                    err_message,
    output logic                            receive_empty,
    output ecc_event_t                      posted_ring_ecc,
    output ecc_event_t                      cpl_ring_ecc,
    // committed TLPs to lrc_order in arrival order, stamped there in the same cycle
    output arrival_t         [ARRIVALS-1:0] arrival,
    input  stamp_t           [ARRIVALS-1:0] arrival_stamp,
    // committed class queue heads to lrc_order
    output logic                            posted_head_valid,
    output inbound_request_t                posted_head,
    input  logic                            posted_head_pop,
    output logic                            np_head_valid,
    output inbound_request_t                np_head,
    output stamp_t                          np_head_stamp,
    input  logic                            np_head_pop,
    output logic                            cpl_head_valid,
    output cpl_release_t                    cpl_head,
    output stamp_t                          cpl_head_stamp,
    input  logic                            cpl_head_pop,
    input  logic                            order_idle
);

  localparam int unsigned RING_POSTED = 0;
  localparam int unsigned RING_CPL = 1;
  localparam int unsigned RINGS = 2;


  logic flush;
  assign flush = drain.drain || drain.link_reset;

  // ===========================================================================
  // DECODE STAGE
  // ===========================================================================
  logic                    beat_valid;
  beat_t                   beat_data;
  segment_t [SEGMENTS-1:0] segment;
  logic     [   LANES-1:0] ecrc_valid;
  logic     [   LANES-1:0] ecrc_good;

  // The parser keeps following packet boundaries through a drain, because
  // lrc_dl_rx still ends a TLP that had started. Only link_reset clears it.
  lrc_rx_parse u_parse (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (drain.link_reset),
      .rx_valid  (rx_valid),
      .rx_stream (rx_stream),
      .rx_verdict(rx_verdict),
      .cpl_lookup(cpl_lookup),
      .beat_valid(beat_valid),
      .beat_data (beat_data),
      .segment   (segment),
      .ecrc_valid(ecrc_valid),
      .ecrc_good (ecrc_good)
  );

  // ===========================================================================
  // CARRIED TLP CONTEXT
  // ===========================================================================
  logic                     ctx_valid;
  tlp_hdr_t                 ctx_hdr;
  hdr_wire_t                ctx_wire;
  check_t                   ctx_check;
  logic                     ctx_expected;
  logic                     ctx_overflow;
  ring_ptr_t                ctx_ring_pos;

  // ===========================================================================
  // HEADER CHECKS
  // ===========================================================================
  tlp_hdr_t  [SEGMENTS-1:0] seg_hdr;
  hdr_wire_t [SEGMENTS-1:0] seg_wire;
  check_t    [SEGMENTS-1:0] seg_new_check;
  check_t    [SEGMENTS-1:0] seg_check;
  logic      [SEGMENTS-1:0] seg_expected;
  logic      [SEGMENTS-1:0] seg_overflowed;
  logic      [SEGMENTS-1:0] seg_from_ctx;

  for (genvar seg = 0; seg < SEGMENTS; seg++) begin : g_check
    tlp_hdr_t new_hdr;
    assign new_hdr = hdr_decode(segment[seg].hdr_wire);

    lrc_rx_check u_check (
        .settings(settings),
        .hdr     (new_hdr),
        .check   (seg_new_check[seg])
    );

    assign seg_from_ctx[seg] = seg == SEG_CARRY && !segment[seg].hdr_event;

    always_comb begin
      if (seg_from_ctx[seg]) begin
        seg_hdr[seg] = ctx_hdr;
        seg_wire[seg] = ctx_wire;
        seg_check[seg] = ctx_check;
        seg_expected[seg] = ctx_expected;
        seg_overflowed[seg] = ctx_overflow;
      end else begin
        seg_hdr[seg] = new_hdr;
        seg_wire[seg] = segment[seg].hdr_wire;
        seg_check[seg] = seg_new_check[seg];
        seg_expected[seg] = cpl_match[segment[seg].lookup_slot].expected;
        seg_overflowed[seg] = 1'b0;
        if (segment[seg].short_tlp) begin
          seg_check[seg].action = ACT_DROP;
          seg_check[seg].err_valid = 1'b1;
          seg_check[seg].err_kind = ERR_MALFORMED;
        end
      end
    end
  end

  // ===========================================================================
  // PAYLOAD PLACEMENT
  // ===========================================================================
  logic [SEGMENTS-1:0][RINGS-1:0] seg_ring;  // header routes the payload to this ring
  logic [SEGMENTS-1:0][      4:0] pay_pos;
  logic [SEGMENTS-1:0][      4:0] pay_count;
  logic [SEGMENTS-1:0]            seg_live;

  always_comb begin
    for (int seg = 0; seg < SEGMENTS; seg++) begin
      logic [TLP_DW_BITS-1:0] hdr_end;
      logic [TLP_DW_BITS-1:0] pay_end;
      logic [TLP_DW_BITS-1:0] beat_end;
      logic [TLP_DW_BITS-1:0] low;
      logic [TLP_DW_BITS-1:0] high;
      seg_live[seg] = beat_valid && segment[seg].present;
      seg_ring[seg] = '0;
      if (seg_check[seg].action inside {ACT_POSTED_WRITE, ACT_POSTED_DROP}) begin
        seg_ring[seg][RING_POSTED] = 1'b1;
      end
      if (seg_check[seg].action == ACT_CPL && seg_expected[seg] &&
          seg_check[seg].payload_dws != '0) begin
        seg_ring[seg][RING_CPL] = 1'b1;
      end
      hdr_end = TLP_DW_BITS'(seg_check[seg].hdr_dws);
      pay_end = hdr_end + seg_check[seg].payload_dws;
      beat_end = segment[seg].offset + TLP_DW_BITS'(segment[seg].count);
      low = (segment[seg].offset > hdr_end) ? segment[seg].offset : hdr_end;
      high = (beat_end < pay_end) ? beat_end : pay_end;
      pay_count[seg] = (high > low) ? 5'(high - low) : '0;
      pay_pos[seg] = segment[seg].first_pos + 5'(low - segment[seg].offset);
    end
  end

  // ===========================================================================
  // VERDICTS AND CREDIT CHECKS
  // ===========================================================================
  logic [7:0] p_hdr_alloc;
  logic [11:0] p_data_alloc;
  logic [7:0] np_hdr_alloc;
  logic [11:0] np_data_alloc;
  logic [7:0] p_hdr_received;
  logic [11:0] p_data_received;
  logic [7:0] np_hdr_received;
  logic [11:0] np_data_received;
  logic [7:0] p_hdr_received_next;
  logic [11:0] p_data_received_next;
  logic [7:0] np_hdr_received_next;
  logic [11:0] np_data_received_next;

  logic [SEGMENTS-1:0] seg_good;  // stops here with a good verdict
  logic [SEGMENTS-1:0] seg_bad_length;
  logic [SEGMENTS-1:0] seg_credit_overflow;
  logic [SEGMENTS-1:0] seg_drop;  // ends here and is not kept, whatever the rings do

  always_comb begin
    p_hdr_received_next   = p_hdr_received;
    p_data_received_next  = p_data_received;
    np_hdr_received_next  = np_hdr_received;
    np_data_received_next = np_data_received;
    for (int seg = 0; seg < SEGMENTS; seg++) begin
      logic [TLP_DW_BITS-1:0] total;
      logic [TLP_DW_BITS-1:0] expected_total;
      logic [11:0] data_need;
      total = segment[seg].offset + TLP_DW_BITS'(segment[seg].count);
      expected_total = TLP_DW_BITS'(seg_check[seg].hdr_dws) + seg_check[seg].payload_dws +
          TLP_DW_BITS'(seg_hdr[seg].td);
      seg_good[seg] = seg_live[seg] && segment[seg].stop && segment[seg].verdict == VERDICT_GOOD;
      seg_bad_length[seg] = total != expected_total;
      seg_credit_overflow[seg] = 1'b0;
      data_need = 12'(seg_check[seg].data_credits);
      if (seg_good[seg] && seg_check[seg].fc_class == FC_P) begin
        seg_credit_overflow[seg] = (p_hdr_alloc - p_hdr_received_next) == '0 ||
            data_need > p_data_alloc - p_data_received_next;
        p_hdr_received_next = p_hdr_received_next + 1'b1;
        p_data_received_next = p_data_received_next + data_need;
      end
      if (seg_good[seg] && seg_check[seg].fc_class == FC_NP) begin
        seg_credit_overflow[seg] = (np_hdr_alloc - np_hdr_received_next) == '0 ||
            data_need > np_data_alloc - np_data_received_next;
        np_hdr_received_next = np_hdr_received_next + 1'b1;
        np_data_received_next = np_data_received_next + data_need;
      end
      seg_drop[seg] = segment[seg].stop && (!seg_good[seg] || seg_bad_length[seg] ||
          seg_credit_overflow[seg] || seg_overflowed[seg] ||
          seg_check[seg].action == ACT_DROP ||
          (seg_check[seg].action == ACT_CPL && !seg_expected[seg]));
    end
  end

  // ===========================================================================
  // RING APPEND, COMMIT AND ROLLBACK
  // ===========================================================================
  // The rings apply rollback, then the append, then the commit in one cycle.
  // Only the carried TLP can own uncommitted data when a beat begins, so a
  // rollback is issued when that TLP is not kept, or to clear a dropped append.
  ring_ptr_t [RINGS-1:0] ring_wr_ptr;
  ring_ptr_t [RINGS-1:0] ring_committed_ptr;
  logic [RINGS-1:0] ring_overflow;
  logic [RINGS-1:0] ring_hold;  // the ring drops appends until a commit or rollback
  logic [RINGS-1:0] ring_wr_valid;
  beat_t [RINGS-1:0] ring_wr_data;
  logic [RINGS-1:0][4:0] ring_wr_count;
  logic [RINGS-1:0] ring_commit;
  ring_ptr_t [RINGS-1:0] ring_commit_ptr;
  logic [RINGS-1:0] ring_rollback;
  ring_ptr_t [RINGS-1:0] ring_base;
  logic [SEGMENTS-1:0][RINGS-1:0] seg_append;
  logic [SEGMENTS-1:0][RINGS-1:0][4:0] prefix_before;
  logic [SEGMENTS-1:0][RINGS-1:0][4:0] prefix_through;
  logic [SEGMENTS-1:0][RINGS-1:0] seg_commit;
  logic [SEGMENTS-1:0] seg_ring_lost;  // data dropped by a ring this beat

  always_comb begin
    for (int ring = 0; ring < RINGS; ring++) begin
      logic [4:0] total;
      logic carry_keeps;
      total = '0;
      for (int seg = 0; seg < SEGMENTS; seg++) begin
        seg_append[seg][ring] = seg_live[seg] && seg_ring[seg][ring] && !seg_overflowed[seg] &&
            !seg_drop[seg] && pay_count[seg] != '0;
        prefix_before[seg][ring] = total;
        if (seg_append[seg][ring]) begin
          total = total + pay_count[seg];
        end
        prefix_through[seg][ring] = total;
      end
      carry_keeps = seg_live[SEG_CARRY] && seg_ring[SEG_CARRY][ring] &&
          !seg_overflowed[SEG_CARRY] && !seg_drop[SEG_CARRY];
      ring_rollback[ring] = beat_valid && !flush && !carry_keeps &&
          (ring_hold[ring] || ring_wr_ptr[ring] != ring_committed_ptr[ring]);
      ring_base[ring] = ring_rollback[ring] ? ring_committed_ptr[ring] : ring_wr_ptr[ring];
      ring_wr_valid[ring] = total != '0 && !flush;
      ring_wr_count[ring] = total;
    end
  end

  // pack the kept payload DWs of each ring from DW 0
  always_comb begin
    for (int ring = 0; ring < RINGS; ring++) begin
      ring_wr_data[ring] = '0;
      for (int position = 0; position < DW_PER_BEAT; position++) begin
        for (int seg = 0; seg < SEGMENTS; seg++) begin
          logic [3:0] source;
          source = 4'(pay_pos[seg] + 5'(position) - prefix_before[seg][ring]);
          if (seg_append[seg][ring] && 5'(position) >= prefix_before[seg][ring] &&
              5'(position) < prefix_through[seg][ring]) begin
            ring_wr_data[ring][32*position+:32] = beat_data[32*source+:32];
          end
        end
      end
    end
  end

  always_comb begin
    for (int ring = 0; ring < RINGS; ring++) begin
      ring_commit[ring] = 1'b0;
      ring_commit_ptr[ring] = ring_base[ring];
      for (int seg = 0; seg < SEGMENTS; seg++) begin
        seg_commit[seg][ring] = seg_live[seg] && seg_ring[seg][ring] && segment[seg].stop &&
            !seg_drop[seg] && !(ring_overflow[ring] && prefix_through[seg][ring] != '0);
        if (seg_commit[seg][ring]) begin
          ring_commit[ring] = 1'b1;
          ring_commit_ptr[ring] = ring_base[ring] + ring_ptr_t'(prefix_through[seg][ring]);
        end
      end
      if (flush) begin
        ring_commit[ring] = 1'b0;
      end
    end
    for (int seg = 0; seg < SEGMENTS; seg++) begin
      seg_ring_lost[seg] = (seg_append[seg][RING_POSTED] && ring_overflow[RING_POSTED]) ||
          (seg_append[seg][RING_CPL] && ring_overflow[RING_CPL]);
    end
  end

  lrc_ring #(
      .BYTES(CFG.posted_ring_bytes)
  ) u_posted_ring (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (drain.link_reset),
      .wr_valid     (ring_wr_valid[RING_POSTED]),
      .wr_data      (ring_wr_data[RING_POSTED]),
      .wr_count     (ring_wr_count[RING_POSTED]),
      .wr_ptr       (ring_wr_ptr[RING_POSTED]),
      .overflow     (ring_overflow[RING_POSTED]),
      .commit       (ring_commit[RING_POSTED]),
      .commit_ptr   (ring_commit_ptr[RING_POSTED]),
      .rollback     (ring_rollback[RING_POSTED]),
      .committed_ptr(ring_committed_ptr[RING_POSTED]),
      .free_ptr     (posted_ring_free_ptr),
      .rd_req       (posted_ring_read),
      .rd_ready     (posted_ring_read_ready),
      .rd_data      (posted_ring_data),
      .inject       (settings.ecc_inject[RAM_POSTED_RING]),
      .ecc          (posted_ring_ecc)
  );

  lrc_ring #(
      .BYTES(CFG.cpl_ring_bytes)
  ) u_cpl_ring (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (drain.link_reset),
      .wr_valid     (ring_wr_valid[RING_CPL]),
      .wr_data      (ring_wr_data[RING_CPL]),
      .wr_count     (ring_wr_count[RING_CPL]),
      .wr_ptr       (ring_wr_ptr[RING_CPL]),
      .overflow     (ring_overflow[RING_CPL]),
      .commit       (ring_commit[RING_CPL]),
      .commit_ptr   (ring_commit_ptr[RING_CPL]),
      .rollback     (ring_rollback[RING_CPL]),
      .committed_ptr(ring_committed_ptr[RING_CPL]),
      .free_ptr     (cpl_ring_free_ptr),
      .rd_req       (cpl_ring_read),
      .rd_ready     (cpl_ring_read_ready),
      .rd_data      (cpl_ring_data),
      .inject       (settings.ecc_inject[RAM_CPL_RING]),
      .ecc          (cpl_ring_ecc)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_hold <= '0;
    end else if (drain.link_reset) begin
      ring_hold <= '0;
    end else begin
      ring_hold <= ring_overflow & ~ring_commit;
    end
  end

  // ===========================================================================
  // ARRIVALS AND COMPLETION PUSHES
  // ===========================================================================
  action_e    [SEGMENTS-1:0] seg_action;  // final action of a TLP that ends here
  err_kind_e  [SEGMENTS-1:0] seg_err_kind;
  logic       [SEGMENTS-1:0] seg_err;
  ring_ptr_t  [SEGMENTS-1:0] seg_ring_pos;
  logic       [         1:0] cpl_push;
  cpl_entry_t                cpl_push_data                                       [2];
  event_t     [ARRIVALS-1:0] event_next;

  always_comb begin
    for (int seg = 0; seg < SEGMENTS; seg++) begin
      seg_action[seg] = seg_check[seg].action;
      seg_err[seg] = seg_check[seg].err_valid;
      seg_err_kind[seg] = seg_check[seg].err_kind;
      if (seg_bad_length[seg] || seg_check[seg].action == ACT_DROP) begin
        seg_action[seg] = ACT_DROP;
        seg_err[seg] = 1'b1;
        seg_err_kind[seg] = ERR_MALFORMED;
      end else if (seg_credit_overflow[seg] || seg_overflowed[seg] || seg_ring_lost[seg]) begin
        seg_action[seg] = ACT_DROP;
        seg_err[seg] = 1'b1;
        seg_err_kind[seg] = ERR_RX_OVERFLOW;
      end else if (seg_check[seg].action == ACT_CPL && !seg_expected[seg]) begin
        seg_action[seg] = ACT_DROP;
        seg_err[seg] = 1'b1;
        seg_err_kind[seg] = ERR_UNEXPECTED_CPL;
      end
      if (seg_from_ctx[seg]) begin
        seg_ring_pos[seg] = ctx_ring_pos;
      end else begin
        seg_ring_pos[seg] = ring_base[seg_ring[seg][RING_CPL] ? RING_CPL : RING_POSTED] +
            ring_ptr_t'(prefix_before[seg][seg_ring[seg][RING_CPL] ? RING_CPL : RING_POSTED]);
      end
    end
  end

  always_comb begin
    logic   slot;
    logic   event_slot;
    logic   cpl_slot;
    event_t item;
    slot = 1'b0;
    event_slot = 1'b0;
    cpl_slot = 1'b0;
    arrival = '0;
    cpl_push = '0;
    cpl_push_data[0] = '0;
    cpl_push_data[1] = '0;
    event_next = '0;
    item = '0;
    for (int seg = 0; seg < SEGMENTS; seg++) begin
      item = '0;
      if (seg_good[seg] && !flush) begin
        item.valid = 1'b1;
        item.action = seg_action[seg];
        item.check = seg_check[seg];
        item.hdr = seg_hdr[seg];
        item.hdr_wire = seg_wire[seg];
        item.ring_pos = seg_ring_pos[seg];
        item.lane = segment[seg].lane;
        item.ecrc_check = seg_hdr[seg].td && settings.ecrc_check_enable;
        item.err_valid = seg_err[seg];
        item.err_kind = seg_err_kind[seg];
        case (seg_action[seg])
          ACT_POSTED_WRITE, ACT_POSTED_DROP, ACT_INTX: begin
            arrival[slot] = '{
                valid: 1'b1,
                kind: ARRIVAL_POSTED,
                id: seg_hdr[seg].requester_id,
                ido: seg_hdr[seg].ido,
                ro: seg_hdr[seg].ro
            };
          end
          ACT_NP_READ: begin
            arrival[slot] = '{
                valid: 1'b1,
                kind: ARRIVAL_NP,
                id: seg_hdr[seg].requester_id,
                ido: seg_hdr[seg].ido,
                ro: seg_hdr[seg].ro
            };
          end
          ACT_CPL: begin
            arrival[slot] = '{
                valid: 1'b1,
                kind: ARRIVAL_CPL,
                id: seg_hdr[seg].completer_id,
                ido: seg_hdr[seg].ido,
                ro: seg_hdr[seg].ro
            };
          end
          default: ;
        endcase
        item.stamp = arrival_stamp[slot];
        if (arrival[slot].valid) begin
          slot = 1'b1;
        end
        if (seg_action[seg] == ACT_CPL) begin
          cpl_push[cpl_slot] = 1'b1;
          cpl_push_data[cpl_slot] = '{
              stamp: item.stamp,
              completion: '{hdr: seg_hdr[seg], ring_pos: seg_ring_pos[seg]},
              ecrc_bad: 1'b0
          };
          item.cpl_slot = cpl_slot;
          cpl_slot = 1'b1;
        end
        event_next[event_slot] = item;
        event_slot = 1'b1;
      end
    end
  end

  // ===========================================================================
  // CONTEXT AND COUNTERS
  // ===========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_valid <= 1'b0;
      ctx_overflow <= 1'b0;
      ctx_expected <= 1'b0;
      p_hdr_received <= '0;
      p_data_received <= '0;
      np_hdr_received <= '0;
      np_data_received <= '0;
    end else if (flush) begin
      ctx_valid <= 1'b0;
      ctx_overflow <= 1'b0;
      if (drain.link_reset) begin
        p_hdr_received   <= '0;
        p_data_received  <= '0;
        np_hdr_received  <= '0;
        np_data_received <= '0;
      end
    end else if (beat_valid) begin
      p_hdr_received <= p_hdr_received_next;
      p_data_received <= p_data_received_next;
      np_hdr_received <= np_hdr_received_next;
      np_data_received <= np_data_received_next;
      ctx_valid <= 1'b0;
      for (int seg = 0; seg < SEGMENTS; seg++) begin
        if (seg_live[seg] && !segment[seg].stop) begin
          ctx_valid <= 1'b1;
          ctx_expected <= seg_expected[seg];
          ctx_overflow <= seg_overflowed[seg] || seg_ring_lost[seg];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int seg = 0; seg < SEGMENTS; seg++) begin
      if (beat_valid && seg_live[seg] && !segment[seg].stop) begin
        ctx_hdr <= seg_hdr[seg];
        ctx_wire <= seg_wire[seg];
        ctx_check <= seg_check[seg];
        ctx_ring_pos <= seg_ring_pos[seg];
      end
    end
  end

  // ===========================================================================
  // BUFFERS
  // ===========================================================================
  logic store_empty;

  lrc_rx_store #(
      .CFG(CFG)
  ) u_store (
      .clk                 (clk),
      .rst_n               (rst_n),
      .settings            (settings),
      .drain               (drain),
      .beat_valid          (beat_valid),
      .event_next          (event_next),
      .cpl_push            (cpl_push),
      .cpl_push_data       (cpl_push_data),
      .ecrc_valid          (ecrc_valid),
      .ecrc_good           (ecrc_good),
      .posted_head_valid   (posted_head_valid),
      .posted_head         (posted_head),
      .posted_head_pop     (posted_head_pop),
      .np_head_valid       (np_head_valid),
      .np_head             (np_head),
      .np_head_stamp       (np_head_stamp),
      .np_head_pop         (np_head_pop),
      .cpl_head_valid      (cpl_head_valid),
      .cpl_head            (cpl_head),
      .cpl_head_stamp      (cpl_head_stamp),
      .cpl_head_pop        (cpl_head_pop),
      .posted_ring_free_ptr(posted_ring_free_ptr),
      .cpl_request_valid   (cpl_request_valid),
      .cpl_request_ready   (cpl_request_ready),
      .cpl_request         (cpl_request),
      .np_credit_return    (np_credit_return),
      .p_hdr_alloc         (p_hdr_alloc),
      .p_data_alloc        (p_data_alloc),
      .np_hdr_alloc        (np_hdr_alloc),
      .np_data_alloc       (np_data_alloc),
      .err                 (err),
      .err_message         (err_message),
      .store_empty         (store_empty)
  );

  always_comb begin
    rx_credits = '0;
    rx_credits.p.hdr = p_hdr_alloc;
    rx_credits.p.data = p_data_alloc;
    rx_credits.np.hdr = np_hdr_alloc;
    rx_credits.np.data = np_data_alloc;
    rx_credits.cpl.hdr_inf = 1'b1;
    rx_credits.cpl.data_inf = 1'b1;
  end

  // ===========================================================================
  // DRAIN STATUS
  // ===========================================================================
  assign receive_empty = !ctx_valid && !beat_valid && store_empty && order_idle;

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

  // ring commit order: a commit ends inside the data appended since the last one
  for (genvar ring = 0; ring < RINGS; ring++) begin : g_ring_check
    ring_ptr_t commit_span;
    ring_ptr_t base_span;
    ring_ptr_t open_span;
    assign commit_span = ring_commit_ptr[ring] - ring_base[ring];
    assign base_span   = ring_base[ring] - ring_committed_ptr[ring];
    assign open_span   = ring_wr_ptr[ring] - ring_committed_ptr[ring];

    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || flush)
        ring_commit[ring] |-> commit_span <= ring_ptr_t'(ring_wr_count[ring]));
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || flush)
        ring_commit[ring] |-> base_span <= open_span);
  end
  // one verdict per TLP: at most two TLPs end in a beat
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) beat_valid |-> $countones(
      {segment[2].stop, segment[1].stop, segment[0].stop}
  ) <= 2);
  // the completion ring never takes data that the tracker did not expect
  for (genvar seg = 0; seg < SEGMENTS; seg++) begin : g_expected_check
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        seg_append[seg][RING_CPL] |-> seg_expected[seg]);
  end
  // arrivals fill slot 0 first
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      arrival[1].valid |-> arrival[0].valid);
`endif

endmodule
