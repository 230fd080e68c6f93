// Receive check stage: header decode and checks, credit checks and payload placement per TLP.
module lrc_rx_header
  import lrc_pkg::*;
  import lrc_receive_pkg::*;
#(
    parameter lrc_config_t CFG = LRC_DEFAULT_CONFIG
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  settings_t                            settings,
    input  drain_t                               drain,
    // from the decode stage, registered here
    input  logic                                 rx_valid,
    input  beat_t                                rx_data,
    input  segment_t   [SEGMENTS-1:0]            rx_segment,
    input  cpl_match_t [         2:0]            cpl_match,
    // credits allocated, from the store's sums and the late pops and returns
    input  logic       [         7:0]            p_hdr_base,
    input  logic       [        11:0]            p_data_next,
    input  logic       [         7:0]            np_hdr_base,
    input  logic       [        11:0]            np_data_base,
    input  logic [NP_DATA_CREDIT_BITS-1:0]       reject_credits,
    input  logic                                 posted_head_pop,
    input  logic                                 np_credit_return,
    input  logic                                 cpl_request_valid,
    input  logic                                 cpl_request_ready,
    // registered for the commit stage
    output logic                                 beat_valid,     // a beat in the check stage
    output logic                                 check_valid,
    output beat_t                                check_data,
    output decoded_t   [SEGMENTS-1:0]            decoded,
    output ring_plan_t [         1:0][RINGS-1:0] plan,           // carry kept, carry refused
    output logic                                 ctx_valid
);

  // ===========================================================================
  // INPUT REGISTERS
  // ===========================================================================
  // The decode stage register, drain and settings are all taken here, so that
  // the check stage runs a whole cycle from registers. Drain and settings
  // repeat the unit's own input registers.
  // verilator lint_off UNUSEDSIGNAL
  // the checks read a part of the settings, and containment comes through drain
  settings_t                settings_q;
  drain_t                   drain_q;
  // verilator lint_on UNUSEDSIGNAL
  logic                     flush;
  logic                     link_reset;
  beat_t                    beat_data;
  segment_t  [SEGMENTS-1:0] segment;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_q    <= '0;
      settings_q <= '0;
      beat_valid <= 1'b0;
    end else begin
      drain_q    <= drain;
      settings_q <= settings;
      beat_valid <= rx_valid && !drain_q.link_reset;
    end
  end

  always_ff @(posedge clk) begin
    beat_data <= rx_data;
    segment   <= rx_segment;
  end

  assign flush      = drain_q.drain || drain_q.link_reset;
  assign link_reset = drain_q.link_reset;

  // ===========================================================================
  // CARRIED TLP HEADER
  // ===========================================================================
  tlp_hdr_t                 ctx_hdr;
  hdr_wire_t                ctx_wire;
  check_t                   ctx_check;
  logic                     ctx_expected;

  // ===========================================================================
  // HEADER DECODE AND CHECKS
  // ===========================================================================
  tlp_hdr_t  [SEGMENTS-1:0] seg_hdr;
  hdr_wire_t [SEGMENTS-1:0] seg_wire;
  check_t    [SEGMENTS-1:0] seg_check;
  logic      [SEGMENTS-1:0] seg_expected;
  logic      [SEGMENTS-1:0] seg_from_ctx;

  // A memory read with TH set carries ST[7:0] in its byte-enable field, and
  // its enables are implied, so they are put back before any check.
  function automatic tlp_hdr_t normalize(input tlp_hdr_t hdr);
    tlp_hdr_t result;
    result = hdr;
    if (hdr.th && (hdr.fmt_type == FT_MRD32 || hdr.fmt_type == FT_MRD64)) begin
      result.first_be = 4'hF;
      result.last_be  = (hdr.length == 10'd1) ? 4'h0 : 4'hF;
    end
    return result;
  endfunction

  for (genvar seg = 0; seg < SEGMENTS; seg++) begin : g_check
    tlp_hdr_t new_hdr;
    check_t   new_check;
    assign new_hdr = normalize(hdr_decode(segment[seg].hdr_wire));

    lrc_rx_check u_check (
        .settings(settings_q),
        .hdr     (new_hdr),
        .check   (new_check)
    );

    assign seg_from_ctx[seg] = seg == SEG_CARRY && !segment[seg].hdr_event;

    always_comb begin
      if (seg_from_ctx[seg]) begin
        seg_hdr[seg] = ctx_hdr;
        seg_wire[seg] = ctx_wire;
        seg_check[seg] = ctx_check;
        seg_expected[seg] = ctx_expected;
      end else begin
        seg_hdr[seg] = new_hdr;
        seg_wire[seg] = segment[seg].hdr_wire;
        seg_check[seg] = new_check;
        seg_expected[seg] = cpl_match[segment[seg].lookup_slot].expected;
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
  logic [SEGMENTS-1:0][RINGS-1:0] seg_ring;
  logic [SEGMENTS-1:0][      4:0] pay_pos;
  logic [SEGMENTS-1:0][      4:0] pay_count;
  logic [SEGMENTS-1:0]            seg_live;
  logic [SEGMENTS-1:0]            seg_good;
  logic [SEGMENTS-1:0]            seg_bad_length;

  always_comb begin
    for (int seg = 0; seg < SEGMENTS; seg++) begin
      logic [TLP_DW_BITS-1:0] hdr_end;
      logic [TLP_DW_BITS-1:0] pay_end;
      logic [TLP_DW_BITS-1:0] beat_end;
      logic [TLP_DW_BITS-1:0] low;
      logic [TLP_DW_BITS-1:0] high;
      logic [TLP_DW_BITS-1:0] expected_total;
      seg_live[seg] = beat_valid && !flush && segment[seg].present;
      seg_good[seg] = seg_live[seg] && segment[seg].stop && segment[seg].verdict == VERDICT_GOOD;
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
      expected_total = pay_end + TLP_DW_BITS'(seg_hdr[seg].td);
      seg_bad_length[seg] = beat_end != expected_total;
    end
  end

  // ===========================================================================
  // CREDIT CHECKS
  // ===========================================================================
  // Every TLP with a good verdict counts as received, a dropped one too, so the
  // counters keep step with the transmitter's. The credits of a dropped TLP
  // come back two cycles later, and until then received is ahead of allocated.
  // The room left is therefore read as a signed value (the base
  // specification's receiver overflow rule), and a TLP overflows when it
  // would leave it negative. Each TLP is checked behind the ones ahead of it
  // in the beat.
  localparam int unsigned HDR_CREDIT_BITS = 8;
  localparam int unsigned DATA_CREDIT_BITS = 12;

  logic [HDR_CREDIT_BITS-1:0] p_hdr_alloc;
  logic [DATA_CREDIT_BITS-1:0] p_data_alloc;
  logic [HDR_CREDIT_BITS-1:0] np_hdr_alloc;
  logic [DATA_CREDIT_BITS-1:0] np_data_alloc;
  logic [HDR_CREDIT_BITS-1:0] p_hdr_received;
  logic [DATA_CREDIT_BITS-1:0] p_data_received;
  logic [HDR_CREDIT_BITS-1:0] np_hdr_received;
  logic [DATA_CREDIT_BITS-1:0] np_data_received;
  logic [HDR_CREDIT_BITS-1:0] p_hdr_room;
  logic [DATA_CREDIT_BITS-1:0] p_data_room;
  logic [HDR_CREDIT_BITS-1:0] np_hdr_room;
  logic [DATA_CREDIT_BITS-1:0] np_data_room;
  logic [SEGMENTS-1:0] seg_credit_overflow;
  logic [HDR_CREDIT_BITS-1:0] p_hdr_taken;
  logic [DATA_CREDIT_BITS-1:0] p_data_taken;
  logic [HDR_CREDIT_BITS-1:0] np_hdr_taken;
  logic [DATA_CREDIT_BITS-1:0] np_data_taken;

  // ALLOCATED COPY
  // The allocated counts are kept here as well as in the store, from the
  // store's sums and the pops and returns of this cycle, so that the credit
  // checks start from registers of this stage.
  localparam int unsigned P_HDR_CREDITS = (CFG.p_hdr_depth < HDR_CREDIT_LIMIT) ? CFG.p_hdr_depth :
      HDR_CREDIT_LIMIT;
  localparam int unsigned NP_HDR_CREDITS = (CFG.np_hdr_depth < HDR_CREDIT_LIMIT) ?
      CFG.np_hdr_depth : HDR_CREDIT_LIMIT;
  logic reject_pop;

  assign reject_pop = cpl_request_valid && cpl_request_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p_hdr_alloc   <= HDR_CREDIT_BITS'(P_HDR_CREDITS);
      p_data_alloc  <= DATA_CREDIT_BITS'(cfg_posted_data_credits(CFG));
      np_hdr_alloc  <= HDR_CREDIT_BITS'(NP_HDR_CREDITS);
      np_data_alloc <= DATA_CREDIT_BITS'(NP_DATA_CREDITS);
    end else if (link_reset) begin
      p_hdr_alloc   <= HDR_CREDIT_BITS'(P_HDR_CREDITS);
      p_data_alloc  <= DATA_CREDIT_BITS'(cfg_posted_data_credits(CFG));
      np_hdr_alloc  <= HDR_CREDIT_BITS'(NP_HDR_CREDITS);
      np_data_alloc <= DATA_CREDIT_BITS'(NP_DATA_CREDITS);
    end else begin
      p_hdr_alloc   <= posted_head_pop ? p_hdr_base + 8'd1 : p_hdr_base;
      p_data_alloc  <= p_data_next;
      np_hdr_alloc  <= np_hdr_base + 8'(np_credit_return) + 8'(reject_pop);
      np_data_alloc <= np_data_base + (reject_pop ? 12'(reject_credits) : 12'd0);
    end
  end

  assign p_hdr_room   = p_hdr_alloc - p_hdr_received;
  assign p_data_room  = p_data_alloc - p_data_received;
  assign np_hdr_room  = np_hdr_alloc - np_hdr_received;
  assign np_data_room = np_data_alloc - np_data_received;

  always_comb begin
    p_hdr_taken   = '0;
    p_data_taken  = '0;
    np_hdr_taken  = '0;
    np_data_taken = '0;
    for (int seg = 0; seg < SEGMENTS; seg++) begin
      logic [DATA_CREDIT_BITS-1:0] data_need;
      logic [ HDR_CREDIT_BITS-1:0] hdr_left;
      logic [DATA_CREDIT_BITS-1:0] data_left;
      data_need = DATA_CREDIT_BITS'(seg_check[seg].data_credits);
      hdr_left = '0;
      data_left = '0;
      seg_credit_overflow[seg] = 1'b0;
      if (seg_good[seg] && seg_check[seg].fc_class == FC_P) begin
        p_hdr_taken = p_hdr_taken + 1'b1;
        p_data_taken = p_data_taken + data_need;
        hdr_left = p_hdr_room - p_hdr_taken;
        data_left = p_data_room - p_data_taken;
      end
      if (seg_good[seg] && seg_check[seg].fc_class == FC_NP) begin
        np_hdr_taken = np_hdr_taken + 1'b1;
        np_data_taken = np_data_taken + data_need;
        hdr_left = np_hdr_room - np_hdr_taken;
        data_left = np_data_room - np_data_taken;
      end
      seg_credit_overflow[seg] = hdr_left[HDR_CREDIT_BITS-1] ||
          (data_need != '0 && data_left[DATA_CREDIT_BITS-1]);
    end
  end

  // ===========================================================================
  // RING PLANS
  // ===========================================================================
  // The commit stage learns only in its own cycle whether the carried TLP
  // lost data to a refused append, so both packings are prepared here.
  logic       [SEGMENTS-1:0]            seg_drop;
  ring_plan_t [         1:0][RINGS-1:0] plan_next;

  always_comb begin
    for (int seg = 0; seg < SEGMENTS; seg++) begin
      seg_drop[seg] = segment[seg].stop && (!seg_good[seg] || seg_bad_length[seg] ||
          seg_credit_overflow[seg] || seg_check[seg].action == ACT_DROP ||
          (seg_check[seg].action == ACT_CPL && !seg_expected[seg]));
    end
    for (int variant = 0; variant < 2; variant++) begin
      for (int ring = 0; ring < RINGS; ring++) begin
        logic [4:0] total;
        total = '0;
        for (int seg = 0; seg < SEGMENTS; seg++) begin
          plan_next[variant][ring].append[seg] = seg_live[seg] && seg_ring[seg][ring] &&
              !seg_drop[seg] && pay_count[seg] != '0 && !(variant == 1 && seg == int'(SEG_CARRY));
          plan_next[variant][ring].ahead[seg] = total;
          if (plan_next[variant][ring].append[seg]) begin
            total = total + pay_count[seg];
          end
          plan_next[variant][ring].through[seg] = total;
        end
      end
    end
  end

  // ===========================================================================
  // STAGE REGISTER
  // ===========================================================================
  decoded_t [SEGMENTS-1:0] decoded_q;
  logic     [SEGMENTS-1:0] live_q;
  logic     [SEGMENTS-1:0] stop_q;
  logic     [SEGMENTS-1:0] good_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_valid <= 1'b0;
      live_q <= '0;
      stop_q <= '0;
      good_q <= '0;
    end else begin
      check_valid <= beat_valid && !flush;
      live_q <= seg_live;
      good_q <= seg_good;
      for (int seg = 0; seg < SEGMENTS; seg++) begin
        stop_q[seg] <= segment[seg].stop;
      end
    end
  end

  always_ff @(posedge clk) begin
    check_data <= beat_data;
    plan <= plan_next;
    for (int seg = 0; seg < SEGMENTS; seg++) begin
      decoded_q[seg].from_ctx <= seg_from_ctx[seg];
      decoded_q[seg].hdr <= seg_hdr[seg];
      decoded_q[seg].hdr_wire <= seg_wire[seg];
      decoded_q[seg].check <= seg_check[seg];
      decoded_q[seg].expected <= seg_expected[seg];
      decoded_q[seg].bad_length <= seg_bad_length[seg];
      decoded_q[seg].credit_overflow <= seg_credit_overflow[seg];
      decoded_q[seg].drop <= seg_drop[seg];
      decoded_q[seg].ring <= seg_ring[seg];
      decoded_q[seg].pay_pos <= pay_pos[seg];
      decoded_q[seg].pay_count <= pay_count[seg];
      decoded_q[seg].lane <= segment[seg].lane;
    end
  end

  always_comb begin
    for (int seg = 0; seg < SEGMENTS; seg++) begin
      decoded[seg] = decoded_q[seg];
      decoded[seg].live = live_q[seg];
      decoded[seg].stop = stop_q[seg];
      decoded[seg].good = good_q[seg];
    end
  end

  // ===========================================================================
  // CONTEXT AND COUNTERS
  // ===========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_valid <= 1'b0;
      ctx_expected <= 1'b0;
      p_hdr_received <= '0;
      p_data_received <= '0;
      np_hdr_received <= '0;
      np_data_received <= '0;
    end else if (flush) begin
      ctx_valid <= 1'b0;
      if (link_reset) begin
        p_hdr_received   <= '0;
        p_data_received  <= '0;
        np_hdr_received  <= '0;
        np_data_received <= '0;
      end
    end else if (beat_valid) begin
      p_hdr_received <= p_hdr_received + p_hdr_taken;
      p_data_received <= p_data_received + p_data_taken;
      np_hdr_received <= np_hdr_received + np_hdr_taken;
      np_data_received <= np_data_received + np_data_taken;
      ctx_valid <= 1'b0;
      for (int seg = 0; seg < SEGMENTS; seg++) begin
        if (seg_live[seg] && !segment[seg].stop) begin
          ctx_valid <= 1'b1;
          ctx_expected <= seg_expected[seg];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int seg = 0; seg < SEGMENTS; seg++) begin
      if (seg_live[seg] && !segment[seg].stop) begin
        ctx_hdr   <= seg_hdr[seg];
        ctx_wire  <= seg_wire[seg];
        ctx_check <= seg_check[seg];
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

  // one verdict per TLP: at most two TLPs end in a beat
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) beat_valid |-> $countones(
      {segment[2].stop, segment[1].stop, segment[0].stop}
  ) <= 2);
`endif

endmodule
