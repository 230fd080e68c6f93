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
    // answers of lrc_tag_tracker to the lookups that lrc_dl_rx made for this beat
    input  cpl_match_t       [         2:0] cpl_match,
    // posted ring, read by lrc_axi_in
    input  line_read_t                      posted_ring_read,
    output logic                            posted_ring_read_ready,
    output line_data_t                      posted_ring_data,
    input  ring_ptr_t                       posted_ring_free_ptr,
    // completion ring, read by lrc_tag_tracker
    input  pair_read_t                      cpl_ring_read,
    output pair_data_t                      cpl_ring_data,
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
    // committed TLPs to lrc_order in the slots of their events, stamped there in the next cycle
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
    output logic                            cpl_head_late,
    input  logic                            cpl_head_pop,
    // completions queued this cycle, in queue order, for the release lookahead
    output cpl_ahead_t       [         1:0] cpl_ahead,
    input  logic                            order_idle
);

  // ===========================================================================
  // INPUT REGISTERS
  // ===========================================================================
  // Drain and settings come from other units and are registered here first,
  // so that no path runs from those ports through the unit. The drain acts a
  // cycle after lrc_err raises it, as it does in every other unit. The check
  // stage and the store keep copies of these registers.
  // verilator lint_off UNUSEDSIGNAL
  // the rest of both is read by the check stage and the store from their own copies
  drain_t    drain_q;
  settings_t settings_q;
  // verilator lint_on UNUSEDSIGNAL

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_q    <= '0;
      settings_q <= '0;
    end else begin
      drain_q    <= drain;
      settings_q <= settings;
    end
  end

  logic flush;
  assign flush = drain_q.drain || drain_q.link_reset;

  // ===========================================================================
  // DECODE STAGE
  // ===========================================================================
  segment_t [SEGMENTS-1:0] segment;
  logic     [   LANES-1:0] lane_valid;
  logic     [   LANES-1:0] lane_good;

  // The parser keeps following packet boundaries through a drain, because
  // lrc_dl_rx still ends a TLP that had started. Only link_reset clears it.
  lrc_rx_parse u_parse (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (drain_q.link_reset),
      .rx_valid  (rx_valid),
      .rx_stream (rx_stream),
      .rx_verdict(rx_verdict),
      .segment   (segment),
      .ecrc_valid(lane_valid),
      .ecrc_good (lane_good)
  );

  // ===========================================================================
  // CHECK STAGE
  // ===========================================================================
  logic [7:0] p_hdr_alloc;
  logic [11:0] p_data_alloc;
  logic [7:0] np_hdr_alloc;
  logic [11:0] np_data_alloc;
  logic [7:0] p_hdr_base;
  logic [11:0] p_data_next;
  logic [7:0] np_hdr_base;
  logic [11:0] np_data_base;
  logic [NP_DATA_CREDIT_BITS-1:0] reject_credits;
  logic beat_valid;
  logic check_valid;
  beat_t check_data;
  decoded_t [SEGMENTS-1:0] decoded;
  ring_plan_t [1:0][RINGS-1:0] plan;
  logic header_ctx_valid;

  lrc_rx_header #(
      .CFG(CFG)
  ) u_header (
      .clk              (clk),
      .rst_n            (rst_n),
      .settings         (settings),
      .drain            (drain),
      .rx_valid         (rx_valid),
      .rx_data          (rx_stream.data),
      .rx_segment       (segment),
      .cpl_match        (cpl_match),
      .p_hdr_base       (p_hdr_base),
      .p_data_next      (p_data_next),
      .np_hdr_base      (np_hdr_base),
      .np_data_base     (np_data_base),
      .reject_credits   (reject_credits),
      .posted_head_pop  (posted_head_pop),
      .np_credit_return (np_credit_return),
      .cpl_request_valid(cpl_request_valid),
      .cpl_request_ready(cpl_request_ready),
      .beat_valid       (beat_valid),
      .check_valid      (check_valid),
      .check_data       (check_data),
      .decoded          (decoded),
      .plan             (plan),
      .ctx_valid        (header_ctx_valid)
  );

  // ===========================================================================
  // CARRIED TLP CONTEXT
  // ===========================================================================
  logic                      ctx_valid;
  logic                      ctx_overflow;  // lost data to a refused append
  ring_ptr_t                 ctx_ring_pos;
  logic                      carry_refused;
  logic       [SEGMENTS-1:0] seg_overflowed;
  logic       [SEGMENTS-1:0] seg_drop;
  ring_plan_t [   RINGS-1:0] ring_plan;

  assign carry_refused = decoded[SEG_CARRY].from_ctx && ctx_overflow;

  always_comb begin
    for (int seg = 0; seg < SEGMENTS; seg++) begin
      seg_overflowed[seg] = seg == int'(SEG_CARRY) && carry_refused;
      seg_drop[seg] = decoded[seg].drop || (decoded[seg].stop && seg_overflowed[seg]);
    end
    for (int ring = 0; ring < RINGS; ring++) begin
      ring_plan[ring] = carry_refused ? plan[1][ring] : plan[0][ring];
    end
  end

  // ===========================================================================
  // RING ROOM, COMMIT AND ROLLBACK
  // ===========================================================================
  // The rings take this stage's decisions one cycle later. Room is checked
  // here against copies of their pointers, so the rings never refuse an
  // append and the arrivals of a beat need no answer from them. The free
  // pointers are registered first, which only ever understates the room.
  ring_ptr_t [   RINGS-1:0]      ring_wr_ptr;
  ring_ptr_t [   RINGS-1:0]      ring_committed_ptr;
  ring_ptr_t [   RINGS-1:0]      ring_free_ptr;
  ring_ptr_t [   RINGS-1:0]      ring_base;
  logic      [   RINGS-1:0]      ring_hold;  // appends are refused until a commit or rollback
  logic      [   RINGS-1:0]      ring_overflow;
  logic      [   RINGS-1:0]      ring_accept;
  logic      [   RINGS-1:0]      ring_commit;
  ring_ptr_t [   RINGS-1:0]      ring_commit_ptr;
  logic      [   RINGS-1:0]      ring_rollback;
  logic      [   RINGS-1:0][4:0] ring_total;
  logic      [SEGMENTS-1:0]      seg_ring_lost;  // data refused by a ring this beat

  for (genvar ring = 0; ring < RINGS; ring++) begin : g_ring_room
    localparam int unsigned BYTES = (ring == RING_POSTED) ? CFG.posted_ring_bytes :
        CFG.cpl_ring_bytes;
    localparam int unsigned CAPACITY = BYTES / 4;
    localparam int unsigned FILL_LIMIT = CAPACITY - RING_SPARE_DW;  // as lrc_ring admits
    localparam int unsigned PTR_BITS = $clog2(CAPACITY) + 1;
    localparam int unsigned ROOM_BITS = PTR_BITS + 1;
    typedef logic [PTR_BITS-1:0] pos_t;

    logic                 carry_keeps;
    logic                 rollback_live;
    logic                 hold_active;
    logic                 fits;
    pos_t                 wr_pos;
    pos_t                 committed_pos;
    pos_t                 free_pos;
    pos_t                 base_pos;
    pos_t                 used;
    pos_t                 wr_next;
    pos_t                 committed_next;
    logic [ROOM_BITS-1:0] room_needed;

    assign wr_pos = ring_wr_ptr[ring][PTR_BITS-1:0];
    assign committed_pos = ring_committed_ptr[ring][PTR_BITS-1:0];
    assign free_pos = ring_free_ptr[ring][PTR_BITS-1:0];

    assign ring_total[ring] = ring_plan[ring].through[SEGMENTS-1];
    assign carry_keeps = decoded[SEG_CARRY].live && decoded[SEG_CARRY].ring[ring] &&
        !seg_overflowed[SEG_CARRY] && !seg_drop[SEG_CARRY];

    // The decisions below leave out the flush, which gates only what changes
    // state. Arrivals are dropped by the flush anyway, so it stays off their
    // path to lrc_order.
    assign rollback_live = check_valid && !carry_keeps &&
        (ring_hold[ring] || wr_pos != committed_pos);
    assign ring_rollback[ring] = rollback_live && !flush;
    assign base_pos = rollback_live ? committed_pos : wr_pos;
    assign ring_base[ring] = ring_ptr_t'(base_pos);

    // both differences are formed before the rollback selects one
    assign used = rollback_live ? pos_t'(committed_pos - free_pos) : pos_t'(wr_pos - free_pos);
    assign room_needed = ROOM_BITS'(used) + ROOM_BITS'(ring_total[ring]);
    assign fits = room_needed <= ROOM_BITS'(FILL_LIMIT);
    assign hold_active = ring_hold[ring] && !rollback_live;
    assign ring_accept[ring] = ring_total[ring] != '0 && fits && !hold_active && !flush;
    assign ring_overflow[ring] = hold_active || (ring_total[ring] != '0 && !fits);

    always_comb begin
      ring_commit[ring] = 1'b0;
      ring_commit_ptr[ring] = ring_base[ring];
      for (int seg = 0; seg < SEGMENTS; seg++) begin
        if (decoded[seg].live && decoded[seg].ring[ring] && decoded[seg].stop && !seg_drop[seg] &&
            !(ring_overflow[ring] && ring_plan[ring].through[seg] != '0)) begin
          ring_commit[ring] = 1'b1;
          ring_commit_ptr[ring] = ring_ptr_t'(pos_t'(base_pos + pos_t'(ring_plan[ring].through[seg])));
        end
      end
      if (flush) begin
        ring_commit[ring] = 1'b0;
      end
    end

    always_comb begin
      wr_next = base_pos;
      if (flush) begin
        wr_next = wr_pos;
      end else if (ring_accept[ring]) begin
        wr_next = pos_t'(base_pos + pos_t'(ring_total[ring]));
      end
    end

    assign committed_next = ring_commit[ring] ? ring_commit_ptr[ring][PTR_BITS-1:0] : committed_pos;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ring_wr_ptr[ring] <= '0;
        ring_committed_ptr[ring] <= '0;
        ring_hold[ring] <= 1'b0;
      end else if (drain_q.link_reset) begin
        ring_wr_ptr[ring] <= '0;
        ring_committed_ptr[ring] <= '0;
        ring_hold[ring] <= 1'b0;
      end else begin
        ring_wr_ptr[ring] <= ring_ptr_t'(wr_next);
        ring_committed_ptr[ring] <= ring_ptr_t'(committed_next);
        ring_hold[ring] <= flush ? ring_hold[ring] : ring_overflow[ring] && !ring_commit[ring];
      end
    end
  end

  always_comb begin
    for (int seg = 0; seg < SEGMENTS; seg++) begin
      seg_ring_lost[seg] = (ring_plan[RING_POSTED].append[seg] && ring_overflow[RING_POSTED]) ||
          (ring_plan[RING_CPL].append[seg] && ring_overflow[RING_CPL]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_free_ptr <= '0;
    end else if (drain_q.link_reset) begin
      ring_free_ptr <= '0;
    end else begin
      ring_free_ptr[RING_POSTED] <= posted_ring_free_ptr;
      ring_free_ptr[RING_CPL] <= cpl_ring_free_ptr;
    end
  end

  // ===========================================================================
  // RING LINE WRITE STAGE
  // ===========================================================================
  // Each ring registers the decisions below with its own copy of the beat,
  // packs it and writes its lines in the next cycle. A TLP's payload goes to
  // one ring at most, so one shift per TLP serves both rings, and the masks
  // pick each TLP's DWs in the packed line.
  logic [SEGMENTS-1:0][3:0] append_shift;  // beat DW of the first packed DW
  logic [RINGS-1:0][SEGMENTS-1:0][DW_PER_BEAT-1:0] append_mask;
  ring_ptr_t [RINGS-1:0] applied_wr_ptr;
  ring_ptr_t [RINGS-1:0] applied_committed_ptr;
  logic [1:0] posted_bank_busy;

  always_comb begin
    for (int seg = 0; seg < SEGMENTS; seg++) begin
      append_shift[seg] = 4'(decoded[seg].pay_pos - ring_plan[decoded[seg].ring[RING_CPL] ?
          RING_CPL : RING_POSTED].ahead[seg]);
      for (int ring = 0; ring < RINGS; ring++) begin
        for (int position = 0; position < DW_PER_BEAT; position++) begin
          append_mask[ring][seg][position] = ring_plan[ring].append[seg] &&
              5'(position) >= ring_plan[ring].ahead[seg] &&
              5'(position) < ring_plan[ring].through[seg];
        end
      end
    end
  end

  lrc_rx_posted_ring #(
      .CFG(CFG)
  ) u_posted_ring (
      .clk          (clk),
      .rst_n        (rst_n),
      .link_reset   (drain_q.link_reset),
      .accept       (ring_accept[RING_POSTED]),
      .total        (ring_total[RING_POSTED]),
      .commit       (ring_commit[RING_POSTED]),
      .commit_ptr   (ring_commit_ptr[RING_POSTED]),
      .rollback     (ring_rollback[RING_POSTED]),
      .base_ptr     (ring_base[RING_POSTED]),
      .beat         (check_data),
      .shift        (append_shift),
      .mask         (append_mask[RING_POSTED]),
      .wr_ptr       (applied_wr_ptr[RING_POSTED]),
      .committed_ptr(applied_committed_ptr[RING_POSTED]),
      .free_ptr     (posted_ring_free_ptr),
      .rd_req       (posted_ring_read),
      .bank_busy    (posted_bank_busy),
      .rd_data      (posted_ring_data),
      .inject       (settings_q.ecc_inject[RAM_POSTED_RING]),
      .ecc          (posted_ring_ecc)
  );

  // A read waits while its bank takes a line write, which the ring forecasts
  // a cycle ahead. The link reset writes no line.
  assign posted_ring_read_ready =
      !(posted_bank_busy[posted_ring_read.line[0]] && !drain_q.link_reset);

  lrc_rx_cpl_ring #(
      .CFG(CFG)
  ) u_cpl_ring (
      .clk          (clk),
      .rst_n        (rst_n),
      .link_reset   (drain_q.link_reset),
      .accept       (ring_accept[RING_CPL]),
      .total        (ring_total[RING_CPL]),
      .commit       (ring_commit[RING_CPL]),
      .commit_ptr   (ring_commit_ptr[RING_CPL]),
      .rollback     (ring_rollback[RING_CPL]),
      .beat         (check_data),
      .shift        (append_shift),
      .mask         (append_mask[RING_CPL]),
      .wr_ptr       (applied_wr_ptr[RING_CPL]),
      .committed_ptr(applied_committed_ptr[RING_CPL]),
      .free_ptr     (cpl_ring_free_ptr),
      .rd_req       (cpl_ring_read),
      .rd_data      (cpl_ring_data),
      .inject       (settings_q.ecc_inject[RAM_CPL_RING]),
      .ecc          (cpl_ring_ecc)
  );

  // ===========================================================================
  // ARRIVALS AND COMPLETION PUSHES
  // ===========================================================================
  // A ring below 32 KB wraps its positions below the width of ring_ptr_t.
  localparam ring_ptr_t POSTED_POS_MASK = ring_ptr_t'(CFG.posted_ring_bytes / 2 - 1);
  localparam ring_ptr_t CPL_POS_MASK = ring_ptr_t'(CFG.cpl_ring_bytes / 2 - 1);

  action_e    [SEGMENTS-1:0] seg_action;  // final action of a TLP that ends here
  err_kind_e  [SEGMENTS-1:0] seg_err_kind;
  logic       [SEGMENTS-1:0] seg_err;
  ring_ptr_t  [SEGMENTS-1:0] seg_ring_pos;
  logic       [         1:0] cpl_push;
  cpl_entry_t                cpl_push_data                                       [2];
  event_t     [ARRIVALS-1:0] event_next;

  always_comb begin
    for (int seg = 0; seg < SEGMENTS; seg++) begin
      int unsigned ring;
      ring = decoded[seg].ring[RING_CPL] ? RING_CPL : RING_POSTED;
      seg_action[seg] = decoded[seg].check.action;
      seg_err[seg] = decoded[seg].check.err_valid;
      seg_err_kind[seg] = decoded[seg].check.err_kind;
      if (decoded[seg].bad_length || decoded[seg].check.action == ACT_DROP) begin
        seg_action[seg] = ACT_DROP;
        seg_err[seg] = 1'b1;
        seg_err_kind[seg] = ERR_MALFORMED;
      end else if (decoded[seg].credit_overflow || seg_overflowed[seg] || seg_ring_lost[seg]) begin
        seg_action[seg] = ACT_DROP;
        seg_err[seg] = 1'b1;
        seg_err_kind[seg] = ERR_RX_OVERFLOW;
      end else if (decoded[seg].check.action == ACT_CPL && !decoded[seg].expected) begin
        seg_action[seg] = ACT_DROP;
        seg_err[seg] = 1'b1;
        seg_err_kind[seg] = ERR_UNEXPECTED_CPL;
      end
      if (decoded[seg].from_ctx) begin
        seg_ring_pos[seg] = ctx_ring_pos;
      end else begin
        seg_ring_pos[seg] = (ring_base[ring] + ring_ptr_t'(ring_plan[ring].ahead[seg])) &
            ((ring == RING_CPL) ? CPL_POS_MASK : POSTED_POS_MASK);
      end
    end
  end

  // An arrival takes the slot of its event, so slot 1 can be valid alone.
  // The store then finds the stamp of each event in the same slot.
  always_comb begin
    logic   event_slot;
    logic   cpl_slot;
    event_t item;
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
      if (decoded[seg].good && !flush) begin
        item.valid = 1'b1;
        item.action = seg_action[seg];
        item.check = decoded[seg].check;
        item.hdr = decoded[seg].hdr;
        item.hdr_wire = decoded[seg].hdr_wire;
        item.ring_pos = seg_ring_pos[seg];
        item.lane = decoded[seg].lane;
        item.ecrc_check = decoded[seg].hdr.td && settings_q.ecrc_check_enable;
        item.err_valid = seg_err[seg];
        item.err_kind = seg_err_kind[seg];
        case (seg_action[seg])
          ACT_POSTED_WRITE, ACT_POSTED_DROP, ACT_INTX: begin
            arrival[event_slot] = '{
                valid: 1'b1,
                kind: ARRIVAL_POSTED,
                id: decoded[seg].hdr.requester_id,
                ido: decoded[seg].hdr.ido,
                ro: decoded[seg].hdr.ro
            };
          end
          ACT_NP_READ: begin
            arrival[event_slot] = '{
                valid: 1'b1,
                kind: ARRIVAL_NP,
                id: decoded[seg].hdr.requester_id,
                ido: decoded[seg].hdr.ido,
                ro: decoded[seg].hdr.ro
            };
          end
          ACT_CPL: begin
            arrival[event_slot] = '{
                valid: 1'b1,
                kind: ARRIVAL_CPL,
                id: decoded[seg].hdr.completer_id,
                ido: decoded[seg].hdr.ido,
                ro: decoded[seg].hdr.ro
            };
          end
          default: ;
        endcase
        if (seg_action[seg] == ACT_CPL) begin
          cpl_push[cpl_slot] = 1'b1;
          cpl_push_data[cpl_slot] = '{
              stamp: '0,
              completion: '{hdr: decoded[seg].hdr, ring_pos: seg_ring_pos[seg]},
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

  always_comb begin
    for (int slot = 0; slot < 2; slot++) begin
      cpl_ahead[slot] = '{valid: cpl_push[slot], completion: cpl_push_data[slot].completion};
    end
  end

  // ===========================================================================
  // COMMIT STAGE CONTEXT
  // ===========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_valid <= 1'b0;
      ctx_overflow <= 1'b0;
    end else if (flush) begin
      ctx_valid <= 1'b0;
      ctx_overflow <= 1'b0;
    end else if (check_valid) begin
      ctx_valid <= 1'b0;
      for (int seg = 0; seg < SEGMENTS; seg++) begin
        if (decoded[seg].live && !decoded[seg].stop) begin
          ctx_valid <= 1'b1;
          ctx_overflow <= seg_overflowed[seg] || seg_ring_lost[seg];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int seg = 0; seg < SEGMENTS; seg++) begin
      if (check_valid && decoded[seg].live && !decoded[seg].stop) begin
        ctx_ring_pos <= seg_ring_pos[seg];
      end
    end
  end

  // ===========================================================================
  // BUFFERS
  // ===========================================================================
  // The store registers drain, settings and the ECRC results itself
  logic store_empty;

  lrc_rx_store #(
      .CFG(CFG)
  ) u_store (
      .clk                 (clk),
      .rst_n               (rst_n),
      .settings            (settings),
      .drain               (drain),
      .beat_valid          (check_valid && !flush),
      .event_next          (event_next),
      .cpl_push            (cpl_push),
      .cpl_push_data       (cpl_push_data),
      .ecrc_valid          (lane_valid),
      .ecrc_good           (lane_good),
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
      .cpl_head_late       (cpl_head_late),
      .cpl_head_pop        (cpl_head_pop),
      .arrival_stamp       (arrival_stamp),
      .posted_ring_free_ptr(posted_ring_free_ptr),
      .cpl_request_valid   (cpl_request_valid),
      .cpl_request_ready   (cpl_request_ready),
      .cpl_request         (cpl_request),
      .np_credit_return    (np_credit_return),
      .p_hdr_alloc         (p_hdr_alloc),
      .p_data_alloc        (p_data_alloc),
      .np_hdr_alloc        (np_hdr_alloc),
      .np_data_alloc       (np_data_alloc),
      .p_hdr_base          (p_hdr_base),
      .p_data_next         (p_data_next),
      .np_hdr_base         (np_hdr_base),
      .np_data_base        (np_data_base),
      .reject_credits      (reject_credits),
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
  assign receive_empty = !header_ctx_valid && !ctx_valid && !beat_valid && !check_valid &&
      store_empty && order_idle;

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

  logic link_reset_q;

  always_ff @(posedge clk) begin
    link_reset_q <= drain_q.link_reset;
  end

  for (genvar ring = 0; ring < RINGS; ring++) begin : g_ring_check
    // positions wrap at the ring's own pointer width
    localparam int unsigned BYTES = (ring == RING_POSTED) ? CFG.posted_ring_bytes :
        CFG.cpl_ring_bytes;
    localparam int unsigned PTR_BITS = $clog2(BYTES / 4) + 1;
    logic [PTR_BITS-1:0] commit_span;
    logic [PTR_BITS-1:0] base_span;
    logic [PTR_BITS-1:0] open_span;
    assign commit_span = PTR_BITS'(ring_commit_ptr[ring] - ring_base[ring]);
    assign base_span   = PTR_BITS'(ring_base[ring] - ring_committed_ptr[ring]);
    assign open_span   = PTR_BITS'(ring_wr_ptr[ring] - ring_committed_ptr[ring]);

    // ring commit order: a commit ends inside the data appended since the last one
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || flush)
        ring_commit[ring] |-> commit_span <= PTR_BITS'(ring_total[ring]));
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || flush)
        ring_commit[ring] |-> base_span <= open_span);
    // the rings follow the copies here one cycle later
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || drain_q.link_reset || link_reset_q)
        applied_wr_ptr[ring] == $past(
        ring_wr_ptr[ring]
    ) && applied_committed_ptr[ring] == $past(
        ring_committed_ptr[ring]
    ));
  end
  // the completion ring never takes data that the tracker did not expect
  for (genvar seg = 0; seg < SEGMENTS; seg++) begin : g_expected_check
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        ring_plan[RING_CPL].append[seg] |-> decoded[seg].expected);
  end
  // the check stage's copy of the allocated credits is the store's
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      u_header.p_hdr_alloc == p_hdr_alloc && u_header.p_data_alloc == p_data_alloc &&
      u_header.np_hdr_alloc == np_hdr_alloc && u_header.np_data_alloc == np_data_alloc);
  // an arrival is always an event in the same slot
  for (genvar slot = 0; slot < ARRIVALS; slot++) begin : g_arrival_check
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        arrival[slot].valid |-> check_valid && event_next[slot].valid);
  end
`endif

endmodule
