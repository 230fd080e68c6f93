// Receive buffers: ECRC results, class queues, UR and CA completions, error messages and credits.
module lrc_rx_store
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
    // events of TLPs that ended with a good verdict, and completion pushes
    input  logic                            beat_valid,
    input  event_t           [ARRIVALS-1:0] event_next,
    input  logic             [         1:0] cpl_push,
    input  cpl_entry_t                      cpl_push_data       [2],
    // ECRC lane results, registered here
    input  logic             [   LANES-1:0] ecrc_valid,
    input  logic             [   LANES-1:0] ecrc_good,
    // class queue heads to lrc_order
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
    // stamps of the events in event_q, by slot
    input  stamp_t           [ARRIVALS-1:0] arrival_stamp,
    // posted ring release, for data credits, registered here
    input  ring_ptr_t                       posted_ring_free_ptr,
    // UR and CA completions to lrc_tx_tl
    output logic                            cpl_request_valid,
    input  logic                            cpl_request_ready,
    output cpl_request_t                    cpl_request,
    // credits allocated
    input  logic                            np_credit_return,
    output logic             [         7:0] p_hdr_alloc,
    output logic             [        11:0] p_data_alloc,
    output logic             [         7:0] np_hdr_alloc,
    output logic             [        11:0] np_data_alloc,
    // the same counts before the pops and returns that arrive late in the cycle
    output logic             [         7:0] p_hdr_base,
    output logic             [        11:0] p_data_next,
    output logic             [         7:0] np_hdr_base,
    output logic             [        11:0] np_data_base,
    output logic [NP_DATA_CREDIT_BITS-1:0] reject_credits,  // NP data credits of the UR/CA head
    // errors and status
    output err_report_t                     err,
    output err_message_t                    err_message,
    output logic                            store_empty
);

  // ADVERTISED CREDITS
  // A posted header takes a posted or error message queue entry, a non-posted
  // one an NP or UR/CA queue entry, and a posted data credit 16 bytes of the
  // posted ring, so the credits are what those hold. The spare line of the
  // ring is not advertised, because lrc_ring never fills it. The data of the
  // writes waiting for their data credits then also stays below the ring
  // size, which keeps the release compare below unambiguous.
  // Max_Payload_Size Supported in lrc_cfg is derived from the same count, so
  // the credits always cover a write of the supported size.
  function automatic int unsigned capped(input int unsigned held, input int unsigned limit);
    return (held < limit) ? held : limit;
  endfunction

  localparam logic [7:0] P_HDR_CREDITS = 8'(capped(CFG.p_hdr_depth, HDR_CREDIT_LIMIT));
  localparam logic [11:0] P_DATA_CREDITS = 12'(cfg_posted_data_credits(CFG));
  localparam logic [7:0] NP_HDR_CREDITS = 8'(capped(CFG.np_hdr_depth, HDR_CREDIT_LIMIT));

  localparam int unsigned RING_DWS_POSTED = CFG.posted_ring_bytes / 4;
  localparam int unsigned RING_POS_BITS = $clog2(RING_DWS_POSTED) + 1;
  localparam int unsigned GRANULE_BITS = 12;

  // ===========================================================================
  // INPUT REGISTERS
  // ===========================================================================
  // Drain, settings, the ECRC results and the posted ring's free pointer are
  // registered here as the unit registers them, so that no input of the store
  // reaches one of its outputs without a register. The ECRC results are taken
  // one stage after the commit.
  // verilator lint_off UNUSEDSIGNAL
  // only the own ID and the MSI window are used here
  settings_t        settings_q;
  // containment is handled through drain
  drain_t           drain_q;
  // verilator lint_on UNUSEDSIGNAL
  logic [LANES-1:0] lane_valid;
  logic [LANES-1:0] lane_good;
  // verilator lint_off UNUSEDSIGNAL
  // a ring below 32 KB ignores the upper pointer bits
  ring_ptr_t        free_ptr;
  // verilator lint_on UNUSEDSIGNAL

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_q    <= '0;
      settings_q <= '0;
      lane_valid <= '0;
      free_ptr   <= '0;
    end else begin
      drain_q    <= drain;
      settings_q <= settings;
      lane_valid <= ecrc_valid;
      free_ptr   <= drain_q.link_reset ? '0 : posted_ring_free_ptr;
    end
  end

  always_ff @(posedge clk) begin
    lane_good <= ecrc_good;
  end

  logic flush;
  assign flush = drain_q.drain || drain_q.link_reset;

  // ===========================================================================
  // UR AND CA COMPLETION FIELDS
  // ===========================================================================
  localparam logic [4:0] TYPE_MRDLK = 5'b00001;
  localparam logic [4:0] TYPE_CAS = 5'b01110;

  function automatic logic [1:0] lowest_enabled(input logic [3:0] be);
    return be[0] ? 2'd0 : be[1] ? 2'd1 : be[2] ? 2'd2 : be[3] ? 2'd3 : 2'd0;
  endfunction

  function automatic logic [1:0] highest_enabled(input logic [3:1] be);
    return be[3] ? 2'd3 : be[2] ? 2'd2 : be[1] ? 2'd1 : 2'd0;
  endfunction

  function automatic logic is_read_request(input logic [7:0] fmt_type);
    return !hdr_has_data(fmt_type) && (hdr_is_mem(fmt_type) || fmt_type[4:0] == TYPE_MRDLK);
  endfunction

  function automatic logic is_atomic_request(input logic [7:0] fmt_type);
    return hdr_has_data(fmt_type) && fmt_type[4:2] == 3'b011 && fmt_type[1:0] != 2'b11;
  endfunction

  // verilator lint_off UNUSEDSIGNAL
  // each helper reads only the header fields it needs

  // A read is answered as a whole, so the count covers every enabled byte.
  // The 12-bit result of a 4096-byte read is zero, which is its encoding.
  function automatic logic [11:0] reject_byte_count(input tlp_hdr_t hdr);
    logic [11:0] length_bytes;
    logic [11:0] first_lane;
    logic [11:0] last_lane;
    length_bytes = 12'({hdr_length_dw(hdr.length), 2'b00});
    first_lane   = 12'(lowest_enabled(hdr.first_be));
    if (is_read_request(hdr.fmt_type) && hdr.length == 10'd1) begin
      last_lane = 12'(highest_enabled(hdr.first_be[3:1]));
      return (hdr.first_be == '0) ? 12'd1 : last_lane - first_lane + 12'd1;
    end
    if (is_read_request(hdr.fmt_type)) begin
      last_lane = 12'(highest_enabled(hdr.last_be[3:1]));
      return length_bytes - first_lane - 12'd3 + last_lane;
    end
    if (is_atomic_request(hdr.fmt_type)) begin
      return (hdr.fmt_type[4:0] == TYPE_CAS) ? length_bytes >> 1 : length_bytes;
    end
    return 12'd4;
  endfunction

  function automatic logic [6:0] reject_lower_address(input tlp_hdr_t hdr);
    return is_read_request(hdr.fmt_type) ? {hdr.address[6:2], lowest_enabled(hdr.first_be)} : '0;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // ===========================================================================
  // ECRC RESULTS AND QUEUE PUSHES
  // ===========================================================================
  event_t [ARRIVALS-1:0] event_q;
  logic [1:0] cpl_mark;
  stamp_t cpl_stamp[2];  // late stamps of the last cycle's completion pushes
  logic [1:0] posted_push;
  inbound_request_t posted_push_data[2];
  logic [1:0] np_push;
  np_entry_t np_push_data[2];
  logic [1:0] reject_push;
  reject_entry_t reject_push_data[2];
  logic [1:0] message_push;
  message_entry_t message_push_data[2];
  logic [7:0] p_hdr_dropped;
  logic [11:0] p_data_dropped;
  logic [7:0] np_hdr_dropped;
  logic [11:0] np_data_dropped;
  logic [1:0] fail_valid;  // failing TLPs of the cycle, in arrival order
  err_kind_e fail_kind[2];
  hdr_wire_t fail_hdr[2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_q <= '0;
    end else if (flush) begin
      event_q <= '0;
    end else begin
      event_q <= beat_valid ? event_next : '0;
    end
  end

  // MSI WINDOW
  // A posted write is classified against the MSI window as it enters the
  // posted queue, so lrc_order reads a single flag at the head. The low twelve
  // bits of the window are fixed (4 KB granules), so only bits 63:12 are compared.
  logic [ARRIVALS-1:0] in_msi_window;

  always_comb begin
    for (int slot = 0; slot < ARRIVALS; slot++) begin
      in_msi_window[slot] =
          event_q[slot].hdr.address[63:GRANULE_BITS] >= settings_q.msi_base[63:GRANULE_BITS] &&
          event_q[slot].hdr.address[63:GRANULE_BITS] <= settings_q.msi_limit[63:GRANULE_BITS];
    end
  end

  always_comb begin
    logic posted_slot;
    logic np_slot;
    logic reject_slot;
    logic message_slot;
    logic fail_slot;
    logic [11:0] request_count;
    logic [6:0] request_lower;
    event_t item;
    logic ecrc_bad;
    logic queued;
    err_kind_e kind;
    item = '0;
    ecrc_bad = 1'b0;
    queued = 1'b0;
    kind = ERR_BAD_TLP;
    posted_slot = 1'b0;
    np_slot = 1'b0;
    reject_slot = 1'b0;
    message_slot = 1'b0;
    posted_push = '0;
    np_push = '0;
    reject_push = '0;
    message_push = '0;
    cpl_mark = '0;
    cpl_stamp = '{default: '0};
    for (int slot = 0; slot < 2; slot++) begin
      posted_push_data[slot] = '0;
      np_push_data[slot] = '0;
      reject_push_data[slot] = '0;
      message_push_data[slot] = '0;
    end
    p_hdr_dropped = '0;
    p_data_dropped = '0;
    np_hdr_dropped = '0;
    np_data_dropped = '0;
    fail_slot = 1'b0;
    request_count = '0;
    request_lower = '0;
    fail_valid = '0;
    fail_kind = '{default: ERR_BAD_TLP};
    fail_hdr = '{default: '0};
    for (int slot = 0; slot < ARRIVALS; slot++) begin
      item = event_q[slot];
      ecrc_bad = item.valid && item.ecrc_check && !lane_good[item.lane];
      queued = 1'b0;
      if (item.valid) begin
        case (item.action)
          ACT_POSTED_WRITE, ACT_POSTED_DROP, ACT_INTX: begin
            posted_push[posted_slot] = 1'b1;
            posted_push_data[posted_slot] = '{
                hdr: item.hdr,
                ring_pos: item.ring_pos,
                no_write: item.action == ACT_POSTED_DROP || ecrc_bad,
                msi: item.action == ACT_POSTED_WRITE && !ecrc_bad && in_msi_window[slot]
            };
            posted_slot = 1'b1;
            queued = 1'b1;
          end
          ACT_NP_READ: begin
            if (!ecrc_bad) begin
              np_push[np_slot] = 1'b1;
              np_push_data[np_slot] = '{
                  stamp: arrival_stamp[slot],
                  request: '{hdr: item.hdr, ring_pos: '0, no_write: 1'b0, msi: 1'b0}
              };
              np_slot = 1'b1;
              queued = 1'b1;
            end
          end
          ACT_ERR_MESSAGE: begin
            if (!ecrc_bad) begin
              message_push[message_slot] = 1'b1;
              message_push_data[message_slot].source_id = item.hdr.requester_id;
              message_push_data[message_slot].severity =
                  (item.hdr.msg_code == MSG_ERR_COR) ? MSG_SEV_COR :
                  (item.hdr.msg_code == MSG_ERR_NONFATAL) ? MSG_SEV_NONFATAL : MSG_SEV_FATAL;
              message_slot = 1'b1;
              queued = 1'b1;
            end
          end
          ACT_CPL: begin
            cpl_mark[item.cpl_slot] = ecrc_bad;
            cpl_stamp[item.cpl_slot] = arrival_stamp[slot];
            queued = 1'b1;
          end
          default: ;
        endcase
        request_count = reject_byte_count(item.hdr);
        request_lower = reject_lower_address(item.hdr);
        if ((item.action == ACT_NP_REJECT || (item.action == ACT_NP_READ && ecrc_bad))) begin
          reject_push[reject_slot] = 1'b1;
          reject_push_data[reject_slot] = '{
              requester_id: item.hdr.requester_id,
              tag: item.hdr.tag,
              ido: item.hdr.ido,
              ro: item.hdr.ro,
              ns: item.hdr.ns,
              completer_abort: item.check.reject_ca || ecrc_bad,
              locked: !hdr_has_data(item.hdr.fmt_type) && item.hdr.fmt_type[4:0] == TYPE_MRDLK,
              data_credits: NP_DATA_CREDIT_BITS'(item.check.data_credits),
              byte_count: request_count,
              lower_address: request_lower
          };
          reject_slot = 1'b1;
          queued = 1'b1;
        end

        // credits of TLPs that leave no buffer behind come back at once
        if (!queued && item.check.fc_class == FC_P) begin
          p_hdr_dropped  = p_hdr_dropped + 1'b1;
          p_data_dropped = p_data_dropped + 12'(item.check.data_credits);
        end
        if (!queued && item.check.fc_class == FC_NP) begin
          np_hdr_dropped  = np_hdr_dropped + 1'b1;
          np_data_dropped = np_data_dropped + 12'(item.check.data_credits);
        end
        if (item.err_valid || ecrc_bad) begin
          kind = ecrc_bad ? ERR_ECRC : item.err_kind;
          fail_valid[fail_slot] = 1'b1;
          fail_kind[fail_slot] = kind;
          fail_hdr[fail_slot] = item.hdr_wire;
          fail_slot = 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // QUEUES
  // ===========================================================================
  localparam int unsigned P_WIDTH = $bits(inbound_request_t);
  localparam int unsigned NP_WIDTH = $bits(np_entry_t);
  localparam int unsigned CPL_WIDTH = $bits(cpl_entry_t);
  localparam int unsigned REJECT_WIDTH = $bits(reject_entry_t);
  localparam int unsigned MESSAGE_WIDTH = $bits(message_entry_t);

  logic [P_WIDTH-1:0] posted_push_bits[2];
  logic [NP_WIDTH-1:0] np_push_bits[2];
  logic [CPL_WIDTH-1:0] cpl_push_bits[2];
  logic [REJECT_WIDTH-1:0] reject_push_bits[2];
  logic [MESSAGE_WIDTH-1:0] message_push_bits[2];
  logic [P_WIDTH-1:0] posted_head_bits;
  logic [NP_WIDTH-1:0] np_head_bits;
  logic [CPL_WIDTH-1:0] cpl_head_bits;
  logic [REJECT_WIDTH-1:0] reject_head_bits;
  logic [MESSAGE_WIDTH-1:0] message_head_bits;
  logic posted_queue_valid;
  logic reject_valid;
  logic message_valid;
  logic reject_pop;
  ecc_event_t [4:0] queue_ecc;
  // verilator lint_off UNUSEDSIGNAL
  // only the completion queue has a late field
  logic [3:0] plain_head_late;
  // verilator lint_on UNUSEDSIGNAL
  logic [$clog2(CFG.p_hdr_depth+1)-1:0] posted_count;
  logic [$clog2(CFG.np_hdr_depth+1)-1:0] np_count;
  logic [$clog2(CFG.cpl_hdr_depth+1)-1:0] cpl_count;
  logic [$clog2(CFG.np_hdr_depth+1)-1:0] reject_count;
  // verilator lint_off UNUSEDSIGNAL
  // the message queue's count is not checked
  logic [$clog2(CFG.p_hdr_depth+1)-1:0] message_count;
  // verilator lint_on UNUSEDSIGNAL
  logic [4:0] queue_empty;

  for (genvar slot = 0; slot < 2; slot++) begin : g_push_bits
    assign posted_push_bits[slot] = posted_push_data[slot];
    assign np_push_bits[slot] = np_push_data[slot];
    assign cpl_push_bits[slot] = cpl_push_data[slot];
    assign reject_push_bits[slot] = reject_push_data[slot];
    assign message_push_bits[slot] = message_push_data[slot];
  end

  lrc_rx_queue #(
      .WIDTH(P_WIDTH),
      .DEPTH(CFG.p_hdr_depth)
  ) u_posted_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (flush),
      .push      (posted_push),
      .push_data (posted_push_bits),
      .mark      ('0),
      .late      ('{default: '0}),
      .head_valid(posted_queue_valid),
      .head_data (posted_head_bits),
      .head_late (plain_head_late[0]),
      .pop       (posted_head_pop),
      .count     (posted_count),
      .empty     (queue_empty[0]),
      .ecc       (queue_ecc[0])
  );

  lrc_rx_queue #(
      .WIDTH(NP_WIDTH),
      .DEPTH(CFG.np_hdr_depth)
  ) u_np_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (flush),
      .push      (np_push),
      .push_data (np_push_bits),
      .mark      ('0),
      .late      ('{default: '0}),
      .head_valid(np_head_valid),
      .head_data (np_head_bits),
      .head_late (plain_head_late[1]),
      .pop       (np_head_pop),
      .count     (np_count),
      .empty     (queue_empty[1]),
      .ecc       (queue_ecc[1])
  );

  lrc_rx_queue #(
      .WIDTH   (CPL_WIDTH),
      .DEPTH   (CFG.cpl_hdr_depth),
      .MARK_BIT(0),
      .LATE_LSB(CPL_WIDTH - $bits(stamp_t)),
      .LATE_BITS($bits(stamp_t))
  ) u_cpl_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (flush),
      .push      (cpl_push & {2{beat_valid}}),
      .push_data (cpl_push_bits),
      .mark      (cpl_mark),
      .late      (cpl_stamp),
      .head_valid(cpl_head_valid),
      .head_data (cpl_head_bits),
      .head_late (cpl_head_late),
      .pop       (cpl_head_pop),
      .count     (cpl_count),
      .empty     (queue_empty[2]),
      .ecc       (queue_ecc[2])
  );

  lrc_rx_queue #(
      .WIDTH(REJECT_WIDTH),
      .DEPTH(CFG.np_hdr_depth)
  ) u_reject_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (flush),
      .push      (reject_push),
      .push_data (reject_push_bits),
      .mark      ('0),
      .late      ('{default: '0}),
      .head_valid(reject_valid),
      .head_data (reject_head_bits),
      .head_late (plain_head_late[2]),
      .pop       (reject_pop),
      .count     (reject_count),
      .empty     (queue_empty[3]),
      .ecc       (queue_ecc[3])
  );

  lrc_rx_queue #(
      .WIDTH(MESSAGE_WIDTH),
      .DEPTH(CFG.p_hdr_depth)
  ) u_message_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (flush),
      .push      (message_push),
      .push_data (message_push_bits),
      .mark      ('0),
      .late      ('{default: '0}),
      .head_valid(message_valid),
      .head_data (message_head_bits),
      .head_late (plain_head_late[3]),
      .pop       (message_valid),
      .count     (message_count),
      .empty     (queue_empty[4]),
      .ecc       (queue_ecc[4])
  );

  // ===========================================================================
  // HEADS TO LRC_ORDER
  // ===========================================================================
  np_entry_t np_head_entry;
  cpl_entry_t cpl_head_entry;
  inbound_request_t posted_queue_head;

  assign posted_queue_head = posted_head_bits;
  assign np_head_entry = np_head_bits;
  assign cpl_head_entry = cpl_head_bits;

  assign posted_head = posted_queue_head;
  assign np_head = np_head_entry.request;
  assign np_head_stamp = np_head_entry.stamp;
  assign cpl_head_stamp = cpl_head_entry.stamp;

  always_comb begin
    cpl_head = cpl_head_entry.completion;
    cpl_head.hdr.ep = cpl_head_entry.completion.hdr.ep || cpl_head_entry.ecrc_bad;
  end

  // ===========================================================================
  // POSTED DATA CREDITS
  // ===========================================================================
  // Data credits count 4-DW units per TLP while the ring packs DWs, so the
  // credit of each released write is held until the ring frees its last DW.
  // The pop comes back from lrc_order late in the cycle, so a popped write
  // enters the FIFO from a register one cycle later. The posted head is held
  // back while that register would take the last free entry. The header credit
  // of the pop is not delayed.
  typedef struct packed {
    ring_ptr_t  end_ptr;
    logic [8:0] credits;
  } data_return_t;

  localparam int unsigned RETURN_DEPTH = 64;
  localparam int unsigned RETURN_COUNT_BITS = $clog2(RETURN_DEPTH + 1);

  logic                                 return_in_ready;
  logic                                 return_room;
  logic                                 return_push;  // write popped in the last cycle
  data_return_t                         return_push_data;
  logic                                 return_valid;
  data_return_t                         return_head;
  logic                                 return_pop;
  logic         [    RING_POS_BITS-1:0] free_distance;
  logic         [RETURN_COUNT_BITS-1:0] return_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      return_push <= 1'b0;
    end else if (drain_q.link_reset) begin
      return_push <= 1'b0;
    end else begin
      return_push <= posted_head_pop && hdr_has_data(
          posted_queue_head.hdr.fmt_type
      ) && !hdr_is_msg(
          posted_queue_head.hdr.fmt_type
      );
    end
  end

  always_ff @(posedge clk) begin
    return_push_data.end_ptr <= posted_queue_head.ring_pos + ring_ptr_t'(hdr_length_dw(
        posted_queue_head.hdr.length
    ));
    return_push_data.credits <= 9'((hdr_length_dw(posted_queue_head.hdr.length) + 11'd3) >> 2);
  end

  assign return_room = return_in_ready &&
      !(return_push && return_count == RETURN_COUNT_BITS'(RETURN_DEPTH - 1));
  assign posted_head_valid = posted_queue_valid && return_room;
  // A ring below 32 KB wraps its positions below the width of ring_ptr_t, so
  // the distance is taken at the ring's own width.
  assign free_distance = free_ptr[RING_POS_BITS-1:0] -
      return_head.end_ptr[RING_POS_BITS-1:0];
  assign return_pop = return_valid && free_distance <= RING_POS_BITS'(RING_DWS_POSTED);

  lrc_fifo #(
      .T    (data_return_t),
      .DEPTH(RETURN_DEPTH)
  ) u_data_return (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (drain_q.link_reset),
      .in_valid (return_push),
      .in_ready (return_in_ready),
      .in_data  (return_push_data),
      .out_valid(return_valid),
      .out_ready(return_pop),
      .out_data (return_head),
      .count    (return_count)
  );

  // ===========================================================================
  // UR AND CA COMPLETIONS
  // ===========================================================================
  reject_entry_t reject_head;
  assign reject_head = reject_head_bits;
  assign cpl_request_valid = reject_valid && !drain_q.drain;
  assign reject_pop = cpl_request_valid && cpl_request_ready;

  always_comb begin
    cpl_request = '0;
    cpl_request.hdr.fmt_type = reject_head.locked ? FT_CPLLK : FT_CPL;
    cpl_request.hdr.completer_id = settings_q.requester_id;
    cpl_request.hdr.requester_id = reject_head.requester_id;
    cpl_request.hdr.tag = reject_head.tag;
    cpl_request.hdr.ido = reject_head.ido;
    cpl_request.hdr.ro = reject_head.ro;
    cpl_request.hdr.ns = reject_head.ns;
    cpl_request.hdr.cpl_status = reject_head.completer_abort ? CPL_CA : CPL_UR;
    cpl_request.hdr.byte_count = reject_head.byte_count;
    cpl_request.hdr.lower_address = reject_head.lower_address;
  end

  // ===========================================================================
  // FAILING TLP REPORTS
  // ===========================================================================
  // A report carries one header, so the second failing TLP of a cycle is
  // held and reported in the next cycle with its header. When two more fail
  // while one is held, both wait a cycle and the second goes out without its
  // header, which keeps arrival order without a queue.
  logic        held_valid;
  err_kind_e   held_kind;
  hdr_wire_t   held_hdr;
  logic        trailing_valid;  // follows the held TLP, header dropped
  err_kind_e   trailing_kind;
  err_report_t err_next;

  always_comb begin
    err_next = '0;
    if (held_valid) begin
      err_next.set[held_kind] = 1'b1;
      err_next.log_valid = 1'b1;
      err_next.log_kind = held_kind;
      err_next.log_hdr = held_hdr;
      if (trailing_valid) begin
        err_next.set[trailing_kind] = 1'b1;
      end
    end else if (fail_valid[0]) begin
      err_next.set[fail_kind[0]] = 1'b1;
      err_next.log_valid = 1'b1;
      err_next.log_kind = fail_kind[0];
      err_next.log_hdr = fail_hdr[0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_valid     <= 1'b0;
      held_kind      <= ERR_BAD_TLP;
      held_hdr       <= '0;
      trailing_valid <= 1'b0;
      trailing_kind  <= ERR_BAD_TLP;
    end else if (held_valid) begin
      held_valid     <= fail_valid[0];
      held_kind      <= fail_kind[0];
      held_hdr       <= fail_hdr[0];
      trailing_valid <= fail_valid[1];
      trailing_kind  <= fail_kind[1];
    end else begin
      held_valid     <= fail_valid[1];
      held_kind      <= fail_kind[1];
      held_hdr       <= fail_hdr[1];
      trailing_valid <= 1'b0;
    end
  end

  // ===========================================================================
  // ERROR MESSAGES AND REPORTS
  // ===========================================================================
  message_entry_t message_head;
  assign message_head = message_head_bits;
  assign err_message = '{
          valid: message_valid,
          severity: message_head.severity,
          source_id: message_head.source_id
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err <= '0;
    end else begin
      err <= err_next;
      for (int queue = 0; queue < 5; queue++) begin
        if (queue_ecc[queue].corrected) begin
          err.set[ERR_CORRECTED_INT] <= 1'b1;
        end
        if (queue_ecc[queue].uncorrectable) begin
          err.set[ERR_UNCORRECTABLE_INT] <= 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // RECEIVE CREDITS
  // ===========================================================================
  // The posted pop arrives late, so it only picks between two sums made ahead.
  // The check stage keeps its own copy of these counters from the same sums.
  assign p_hdr_base = p_hdr_alloc + p_hdr_dropped + 8'(message_valid);
  assign p_data_next = p_data_alloc + p_data_dropped +
      (return_pop ? 12'(return_head.credits) : 12'd0);
  assign np_hdr_base = np_hdr_alloc + np_hdr_dropped;
  assign np_data_base = np_data_alloc + np_data_dropped;
  assign reject_credits = reject_head.data_credits;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p_hdr_alloc   <= P_HDR_CREDITS;
      p_data_alloc  <= P_DATA_CREDITS;
      np_hdr_alloc  <= NP_HDR_CREDITS;
      np_data_alloc <= 12'(NP_DATA_CREDITS);
    end else if (drain_q.link_reset) begin
      p_hdr_alloc   <= P_HDR_CREDITS;
      p_data_alloc  <= P_DATA_CREDITS;
      np_hdr_alloc  <= NP_HDR_CREDITS;
      np_data_alloc <= 12'(NP_DATA_CREDITS);
    end else begin
      p_hdr_alloc <= posted_head_pop ? p_hdr_base + 8'd1 : p_hdr_base;
      p_data_alloc <= p_data_next;
      np_hdr_alloc <= np_hdr_base + 8'(np_credit_return) + 8'(reject_pop);
      np_data_alloc <= np_data_base + (reject_pop ? 12'(reject_credits) : 12'd0);
    end
  end

  // Each queue is empty when its front, reads and RAM are, which takes no count adders
  assign store_empty = event_q == '0 && queue_empty == '1;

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

  // credits never let the class queues overflow
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || flush)
      32'(posted_count) + $countones(
      posted_push
  ) <= CFG.p_hdr_depth);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || flush)
      32'(np_count) + $countones(
      np_push
  ) <= CFG.np_hdr_depth);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || flush)
      32'(cpl_count) + $countones(
      cpl_push
  ) <= CFG.cpl_hdr_depth);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || flush)
      32'(reject_count) + $countones(
      reject_push
  ) <= CFG.np_hdr_depth);
  // ECRC results are back for every TLP that needs one
  for (genvar slot = 0; slot < ARRIVALS; slot++) begin : g_ecrc_check
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || flush)
        event_q[slot].valid && event_q[slot].ecrc_check |-> lane_valid[event_q[slot].lane]);
  end
  // the order side pops only valid heads
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      posted_head_pop |-> posted_head_valid);
  // a registered pop always finds room in the data credit FIFO
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || drain_q.link_reset)
      return_push |-> return_in_ready);
  // the data credit kept back leaves a write's end and the free pointer less than a ring apart
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || drain_q.link_reset)
      return_valid |-> free_distance != RING_POS_BITS'(RING_DWS_POSTED));
`endif

endmodule
